// Sequencer and scheduler on the real macro port, line codec, C macro model and budget model
module tb_pv_real
  import lzf_pkg::*;
  import lzf_ref_codec_pkg::*;
#(
    parameter int unsigned SEED = 1
) (
    input  logic clk,
    input  logic rst_n,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned ROWS_USED = 6;
  localparam int unsigned JOB_TIMEOUT = 200000;
  localparam int unsigned JOBS = 14;
  localparam int unsigned BUDGET = 64;
  localparam ref_set_t READ_REFS = '{r2: 6'd40, r1: 6'd22, r0: 6'd17};

  row_t rows[ROWS_USED] = '{16'd10, 16'd11, 16'd1023, 16'd2000, 16'd32768, 16'd32800};

  cfg_t cfg;
  int errors = 0;
  int unsigned rng;

  assign errors_o = errors;

  function automatic int unsigned below(int unsigned limit);
    rng = rng * 32'd1664525 + 32'd1013904223;
    return (rng >> 8) % limit;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("real: %s", text);
  endfunction

  // Units under test with the macro port and the line codec
  job_grant_t arb_pv_job = '0;
  logic pv_arb_done;
  lb_idx_t pv_lb_rd_entry;
  lb_line_t lb_pv_line;
  lb_fill_t pv_lb_fill;
  job_done_t pv_job_done;
  enc_req_t pv_enc_req;
  enc_res_t enc_pv_res;
  sense_cmd_t pv_mp_sense;
  logic mp_pv_sense_ready;
  sense_res_t mp_sense;
  dec_res_t dec_res;
  logic dec_arb_ready;
  logic dec_idle;
  region_t pv_ref_region;
  region_event_t pv_ref_prog;
  pulse_cmd_t pv_cs_phase;
  logic cs_pv_phase_done;
  logic pv_fill_fail;
  logic pv_write_fail;
  logic pv_idle;
  logic [SPARE_W:0] spare_ptr = 7'(SPARES);
  job_result_t pv_job_result;
  line_event_t pv_line_event;
  resid_event_t pv_resid_event;
  pulse_cmd_t cs_mp_pulse;
  logic mp_cs_pulse_ready;
  logic mp_cs_pulse_done;
  units_t cur_req_units;
  units_t cur_req_min;
  units_t cur_grant_units;
  logic cs_idle;
  logic mp_arb_issue_ok;
  logic mp_idle;

  logic mac_cmd_valid;
  macro_op_e mac_cmd_op;
  row_t mac_cmd_row;
  ref_set_t mac_cmd_refs;
  pulse_kind_e mac_cmd_kind;
  cell_mask_t mac_cmd_mask;
  logic mac_pulse_en;
  levels_t mac_levels;
  logic mac_power_down;
  logic mac_ready;
  logic [31:0] mac_units_in_flight;

  lzf_pv_seq u_pv_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_i              (cfg),
      .arb_pv_job_i       (arb_pv_job),
      .wl_pv_spare_ptr_i  (spare_ptr),
      .pv_arb_done_o      (pv_arb_done),
      .pv_lb_rd_entry_o   (pv_lb_rd_entry),
      .lb_pv_line_i       (lb_pv_line),
      .pv_lb_fill_o       (pv_lb_fill),
      .pv_job_done_o      (pv_job_done),
      .pv_enc_req_o       (pv_enc_req),
      .enc_pv_res_i       (enc_pv_res),
      .pv_mp_sense_o      (pv_mp_sense),
      .mp_pv_sense_ready_i(mp_pv_sense_ready),
      .mp_sense_i         (mp_sense),
      .dec_pv_res_i       (dec_res),
      .pv_ref_region_o    (pv_ref_region),
      .ref_pv_codes_i     (READ_REFS),
      .pv_ref_prog_o      (pv_ref_prog),
      .pv_cs_phase_o      (pv_cs_phase),
      .cs_pv_phase_done_i (cs_pv_phase_done),
      .pv_fill_fail_o     (pv_fill_fail),
      .pv_write_fail_o    (pv_write_fail),
      .pv_job_result_o    (pv_job_result),
      .pv_line_event_o    (pv_line_event),
      .pv_resid_event_o   (pv_resid_event),
      .pv_idle_o          (pv_idle)
  );

  lzf_cur_sched u_cur_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_i              (cfg),
      .pv_cs_phase_i      (pv_cs_phase),
      .cs_pv_phase_done_o (cs_pv_phase_done),
      .cs_mp_pulse_o      (cs_mp_pulse),
      .mp_cs_pulse_ready_i(mp_cs_pulse_ready),
      .mp_cs_pulse_done_i (mp_cs_pulse_done),
      .cur_req_units      (cur_req_units),
      .cur_req_min        (cur_req_min),
      .cur_grant_units    (cur_grant_units),
      .cs_idle_o          (cs_idle)
  );

  lzf_line_enc u_line_enc (
      .clk      (clk),
      .rst_n    (rst_n),
      .enc_req_i(pv_enc_req),
      .enc_res_o(enc_pv_res)
  );

  lzf_line_dec u_line_dec (
      .clk            (clk),
      .rst_n          (rst_n),
      .mp_sense_i     (mp_sense),
      .dec_arb_ready_o(dec_arb_ready),
      .dec_res_o      (dec_res),
      .dec_idle_o     (dec_idle)
  );

  lzf_macro_port u_macro_port (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_i              (cfg),
      .arb_mp_sense_i     ('0),
      .mp_arb_issue_ok_o  (mp_arb_issue_ok),
      .pv_mp_sense_i      (pv_mp_sense),
      .mp_pv_sense_ready_o(mp_pv_sense_ready),
      .cs_mp_pulse_i      (cs_mp_pulse),
      .mp_cs_pulse_ready_o(mp_cs_pulse_ready),
      .mp_cs_pulse_done_o (mp_cs_pulse_done),
      .mp_sense_o         (mp_sense),
      .mac_cmd_valid      (mac_cmd_valid),
      .mac_cmd_op         (mac_cmd_op),
      .mac_cmd_row        (mac_cmd_row),
      .mac_cmd_refs       (mac_cmd_refs),
      .mac_cmd_kind       (mac_cmd_kind),
      .mac_cmd_mask       (mac_cmd_mask),
      .mac_pulse_en       (mac_pulse_en),
      .mac_levels         (mac_levels),
      .mac_power_down     (mac_power_down),
      .mac_ready          (mac_ready),
      .mp_idle_o          (mp_idle)
  );

  lzf_macro_model #(
      .SEED(SEED),
      .NAME("pv macro")
  ) u_macro (
      .clk                (clk),
      .rst_n              (rst_n),
      .mac_cmd_valid      (mac_cmd_valid),
      .mac_cmd_op         (mac_cmd_op),
      .mac_cmd_row        (mac_cmd_row),
      .mac_cmd_refs       (mac_cmd_refs),
      .mac_cmd_kind       (mac_cmd_kind),
      .mac_cmd_mask       (mac_cmd_mask),
      .mac_pulse_en       (mac_pulse_en),
      .mac_levels         (mac_levels),
      .mac_power_down     (mac_power_down),
      .mac_ready          (mac_ready),
      .mac_units_in_flight(mac_units_in_flight)
  );

  lzf_budget_model #(
      .CONTROLLERS(1),
      .BUDGET     (BUDGET),
      .WATCHDOG   (20000),
      .SEED       (SEED),
      .NAME       ("pv budget")
  ) u_budget (
      .clk            (clk),
      .rst_n          (rst_n),
      .cur_req_units  (cur_req_units),
      .cur_req_min    (cur_req_min),
      .cur_grant_units(cur_grant_units),
      .units_in_flight(mac_units_in_flight)
  );

  // Line buffer stand-in
  lb_line_t lb_entry[LB_ENTRIES];

  assign lb_pv_line = lb_entry[pv_lb_rd_entry];

  always @(posedge clk) begin
    if (pv_lb_fill.valid) begin
      lb_entry[pv_lb_fill.entry].data <= pv_lb_fill.data;
      lb_entry[pv_lb_fill.entry].mask <= '1;
    end
  end

  // Monitors
  int done_count;
  job_done_t done_seen;
  int write_fail_count;
  int fill_writes;
  line_t fill_data;
  int phase_count;
  int fill_fail_count;
  int fill_steps[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (pv_job_done.valid) begin
        done_count++;
        done_seen = pv_job_done;
      end
      if (pv_write_fail) write_fail_count++;
      if (pv_fill_fail) fill_fail_count++;
      if (pv_mp_sense.valid && mp_pv_sense_ready && pv_mp_sense.tag.src == SRC_JOB) begin
        fill_steps.push_back(int'(pv_mp_sense.tag.step));
      end
      if (pv_lb_fill.valid) begin
        fill_writes++;
        fill_data = pv_lb_fill.data;
      end
      if (pv_cs_phase.valid) phase_count++;
    end
  end

  // Line last written to each row
  line_t row_data[ROWS_USED];
  fmt_e row_fmt[ROWS_USED];
  bit row_bad[ROWS_USED];

  function automatic void residual(levels_t target, levels_t lo, levels_t hi, fmt_e fmt,
                                   output int odd, output int even, output int off);
    odd  = 0;
    even = 0;
    off  = 0;
    for (int c = 0; c < CELLS; c++) begin
      logic [1:0] t, l, h, seen;
      t = target[2*c+:2];
      l = lo[2*c+:2];
      h = hi[2*c+:2];
      if (l == t && h == t) continue;
      off++;
      seen = (l != t) ? l : h;
      if (c < ODD_N && seen[1] != t[1]) odd++;
      if ((c < BCH_N_T2 || fmt == FMT_T4) && ((seen[1] ^ seen[0]) != (t[1] ^ t[0]))) even++;
    end
  endfunction

  // Expected fill reads of the next job and whether its fill fails, -1 for one fill read of a
  // partial entry and none of a full one
  int fill_reads_expected = -1;
  bit fill_fail_expected = 1'b0;

  task automatic run_job(string name, int index, bit partial, fmt_e fmt, int stuck_cells);
    row_t row;
    line_t data;
    byte_mask_t mask;
    line_t merged;
    levels_t target;
    levels_t start_lo;
    levels_t start_hi;
    levels_t end_lo;
    levels_t end_hi;
    levels_t readback;
    levels_t row_before;
    line_t decoded;
    int odd_status;
    int even_status;
    int even_bits;
    bit decoded_fmt;
    bit [7:0] decoded_flags;
    int pulses_before[CELLS];
    int odd;
    int even;
    int off;
    bit expect_fail;
    bit expect_write_fail;
    int guard;
    lb_idx_t entry;
    int errors_before;

    errors_before = errors;
    row = rows[index];
    entry = lb_idx_t'(below(LB_ENTRIES));
    for (int w = 0; w < LINE_BITS / 32; w++) data[32*w+:32] = 32'(below(32'hffff_ffff));
    mask = '1;
    if (partial) begin
      for (int k = 0; k < LINE_BYTES; k++) mask[k] = (below(2) == 0);
      if (mask == '1) mask[0] = 1'b0;
    end
    for (int k = 0; k < LINE_BYTES; k++) begin
      merged[8*k+:8] = mask[k] ? data[8*k+:8] : row_data[index][8*k+:8];
    end
    lzf_ref_encode(merged, 8'h00, fmt, target);
    for (int n = 0; n < stuck_cells; n++) begin
      int c;
      int level;
      c = below(CELLS);
      level = (int'(target[2*c+:2]) + 1 + below(3)) % 4;
      u_macro.set_stuck(row, c, level);
    end
    for (int c = 0; c < CELLS; c++) pulses_before[c] = u_macro.pulses(row, c);
    start_lo = u_macro.peek_row(row, cfg.verify_lo);
    start_hi = u_macro.peek_row(row, cfg.verify_hi);
    row_before = u_macro.peek_row(row, READ_REFS);
    lb_entry[entry] = '{mask: mask, data: data};
    done_count = 0;
    write_fail_count = 0;
    fill_writes = 0;
    phase_count = 0;
    fill_fail_count = 0;
    fill_steps.delete();

    guard = 0;
    while (!pv_idle || !cs_idle) begin
      @(posedge clk);
      if (++guard > JOB_TIMEOUT) break;
    end
    @(negedge clk);
    arb_pv_job = '{
        valid: 1'b1,
        kind: JOB_HOST,
        entry: entry,
        la: la_t'(row),
        xl: '{
            slot: slot_t'(row),
            row: row,
            region: region_t'(row >> REGION_SHIFT),
            fmt: fmt,
            retired: 1'b0
        },
        src: '0,
        rewrite_all: 1'b0,
        migrating: 1'b0
    };
    @(negedge clk);
    arb_pv_job = '0;
    guard = 0;
    while (done_count == 0 && guard < JOB_TIMEOUT) begin
      @(posedge clk);
      guard++;
    end
    if (done_count == 0) begin
      fail($sformatf("%s: job did not complete", name));
      return;
    end
    repeat (2) @(posedge clk);

    // Fill reads, one step after another from step 0
    if (fill_steps.size() != ((fill_reads_expected < 0) ? int'(partial) : fill_reads_expected)) begin
      fail($sformatf("%s: %0d fill reads", name, fill_steps.size()));
    end
    foreach (fill_steps[k]) begin
      if (fill_steps[k] != k)
        fail($sformatf("%s: fill read %0d at step %0d", name, k, fill_steps[k]));
    end
    if (fill_fail_count != int'(fill_fail_expected)) begin
      fail($sformatf("%s: %0d fill failures", name, fill_fail_count));
    end
    if (fill_fail_expected) begin
      if (!done_seen.slverr || fill_writes != 0 || phase_count != 0)
        fail($sformatf("%s: failed fill without SLVERR, or with a fill write or a phase", name));
      if (u_macro.peek_row(row, READ_REFS) != row_before)
        fail($sformatf("%s: row changed by a job whose fill failed", name));
      $display("%s: real %s row %0d fill reads %0d, fill failed",
               (errors == errors_before) ? "ok  " : "FAIL", name, row, fill_steps.size());
      return;
    end

    if (partial && (fill_writes != 1 || fill_data != merged))
      fail($sformatf("%s: fill write wrong", name));
    if (!partial && fill_writes != 0) fail($sformatf("%s: fill write for a full entry", name));

    // No pulse on a cell that read at its target errors_before the job
    for (int c = 0; c < CELLS; c++) begin
      int pulses;
      pulses = u_macro.pulses(row, c) - pulses_before[c];
      if (start_lo[2*c+:2] == target[2*c+:2] && start_hi[2*c+:2] == target[2*c+:2] && pulses != 0) begin
        fail($sformatf(
             "%s: cell %0d pulsed %0d times although it read at its target", name, c, pulses));
      end
      if (pulses > int'(cfg.pv.set_max + cfg.pv.reset_max + cfg.pv.pset_max) + 1) begin
        fail($sformatf("%s: cell %0d pulsed %0d times", name, c, pulses));
      end
    end

    // Residual against the completion
    end_lo = u_macro.peek_row(row, cfg.verify_lo);
    end_hi = u_macro.peek_row(row, cfg.verify_hi);
    residual(target, end_lo, end_hi, fmt, odd, even, off);
    expect_fail = (odd > 1) || (even > ((fmt == FMT_T4) ? 4 : 2));
    expect_write_fail = (odd > int'(cfg.pv.retire_odd)) || (even > int'(cfg.pv.retire_even));
    if (done_seen.slverr != expect_fail || write_fail_count != int'(expect_write_fail)) begin
      fail($sformatf(
           "%s: residual odd %0d even %0d, write fail %0d slverr %0d",
           name,
           odd,
           even,
           write_fail_count,
           done_seen.slverr
           ));
    end

    // Read back through the reference decoder with the read references
    readback = u_macro.peek_row(row, READ_REFS);
    lzf_ref_decode(readback, fmt, decoded, odd_status, even_status, even_bits, decoded_fmt,
                   decoded_flags);
    if (!expect_fail && (odd_status == REF_UNCORR || even_status == REF_UNCORR || decoded != merged)) begin
      fail($sformatf("%s: line does not read back (status %0d/%0d)", name, odd_status, even_status
           ));
    end
    row_data[index] = merged;
    row_fmt[index]  = fmt;
    row_bad[index]  = expect_fail;
    $display(
        "%s: real %s row %0d fmt %0d fill reads %0d phases %0d off target %0d residual %0d/%0d slverr %0d",
        (errors == errors_before) ? "ok  " : "FAIL", name, row, fmt, fill_steps.size(),
        phase_count, off, odd, even, done_seen.slverr);
  endtask

  // A row of known data, aged so that its fill read needs a later ladder step. Many wrong odd
  // bits can look like one that the odd code corrects, so data are drawn until steps 0 and 1
  // decode as uncorrectable and step 2 decodes to the data.
  function automatic bit ladder_setup_holds(int index);
    line_t decoded;
    int odd_status;
    int even_status;
    int even_bits;
    bit decoded_fmt;
    bit [7:0] decoded_flags;
    ref_set_t refs;
    bit good;
    for (int step = 0; step <= 2; step++) begin
      refs = READ_REFS;
      if (step > 0) refs.r1 = 6'(int'(READ_REFS.r1) + $signed(cfg.ladder[step-1].d1));
      lzf_ref_decode(u_macro.peek_row(int'(rows[index]), refs), row_fmt[index], decoded, odd_status,
                     even_status, even_bits, decoded_fmt, decoded_flags);
      good = (odd_status != REF_UNCORR) && (even_status != REF_UNCORR) && (decoded == row_data[index]);
      if ((step == 2) != good || ((step < 2) && (odd_status != REF_UNCORR) && (even_status != REF_UNCORR))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic age_row(int index, real seconds);
    levels_t levels;
    int draws;
    row_bad[index] = 1'b0;
    for (int c = 0; c < CELLS; c++) u_macro.set_stuck(int'(rows[index]), c, -1);
    draws = 0;
    do begin
      for (int w = 0; w < LINE_BITS / 32; w++)
      row_data[index][32*w+:32] = 32'(below(32'hffff_ffff));
      lzf_ref_encode(row_data[index], 8'h00, row_fmt[index], levels);
      u_macro.load_row(int'(rows[index]), levels);
      u_macro.set_age(int'(rows[index]), seconds);
      draws++;
    end while (!ladder_setup_holds(
        index
    ) && draws < 20);
    if (!ladder_setup_holds(index))
      fail($sformatf("aged row %0d: no data for the ladder set-up", rows[index]));
  endtask

  initial begin
    cfg = '0;
    cfg.timing = '{t_sense: 4'd8, t_reset: 8'd4, t_set: 8'd24, t_pset: 8'd8, t_pwrup: 8'd16};
    cfg.pv = '{
        set_max: 4'd4,
        reset_max: 4'd4,
        pset_max: 4'd8,
        retire_odd: 3'd0,
        retire_even: 3'd1
    };
    cfg.current = '{
        reset_weight: 8'd4,
        set_weight: 8'd2,
        pset_weight: 8'd1,
        max_request: 8'd128
    };
    cfg.verify_lo = '{r2: 6'd38, r1: 6'd21, r0: 6'd16};
    cfg.verify_hi = '{r2: 6'd42, r1: 6'd23, r0: 6'd18};
    cfg.host_en = 1'b1;
    rng = SEED * 32'd2891336453 + 32'd12345;
    done_o = 1'b0;
    for (int e = 0; e < LB_ENTRIES; e++) lb_entry[e] = '0;

    wait (start_i);
    u_macro.set_time_scale(0.0);
    for (int i = 0; i < ROWS_USED; i++) begin
      levels_t levels;
      for (int w = 0; w < LINE_BITS / 32; w++) row_data[i][32*w+:32] = 32'(below(32'hffff_ffff));
      row_fmt[i] = fmt_e'(i % 2);
      row_bad[i] = 1'b0;
      lzf_ref_encode(row_data[i], 8'h00, row_fmt[i], levels);
      u_macro.load_row(int'(rows[i]), levels);
    end
    repeat (40) @(posedge clk);

    for (int n = 0; n < JOBS; n++) begin
      int index;
      index = below(ROWS_USED);
      if (n == 8) u_budget.set_policy(2);
      if (n == 10) begin
        u_budget.set_budget(4);
        u_budget.set_policy(1);
      end
      if (n == 12) begin
        u_budget.set_budget(BUDGET);
        u_macro.set_overshoot(0.2);
      end
      // A row left uncorrectable by a failed write gets full lines only, so its fill read cannot fail
      run_job($sformatf("job %0d", n), index, (n % 3 != 0) && !row_bad[index], fmt_e'(below(2)),
              (n % 4 == 3) ? 1 + below(4) : 0);
    end

    // Fill reads of aged rows. Every cell drifts with the mean coefficient, so after 1,000 s the
    // level-10 cells sit at about 32 kOhm, above r1 until step 2 raises it from 22 to 27.
    u_budget.set_budget(BUDGET);
    u_budget.set_policy(0);
    u_macro.set_overshoot(0.001);
    u_macro.set_drift(0.11, 0.0, 1.0);
    cfg.ladder_steps = 4'd2;
    cfg.ladder[0] = '{d2: 6'sd0, d1: 6'sd1, d0: 6'sd0};
    cfg.ladder[1] = '{d2: 6'sd0, d1: 6'sd5, d0: 6'sd0};
    for (int n = 0; n < 3; n++) begin
      age_row(n, 1000.0);
      fill_reads_expected = 3;
      run_job($sformatf("aged %0d", n), n, 1'b1, row_fmt[n], 0);
    end

    // With one step the same rows stay uncorrectable, so the write fails and the row is kept
    cfg.ladder_steps = 4'd1;
    age_row(3, 1000.0);
    fill_reads_expected = 2;
    fill_fail_expected  = 1'b1;
    run_job("aged, ladder too short", 3, 1'b1, row_fmt[3], 0);
    fill_reads_expected = -1;
    fill_fail_expected = 1'b0;
    cfg.ladder_steps = 4'd0;
    u_macro.set_drift(0.11, 0.4, 1.0);

    if (u_macro.errors() != 0) fail($sformatf("macro model reported %0d errors", u_macro.errors()));
    if (u_budget.errors() != 0)
      fail($sformatf("budget model reported %0d errors", u_budget.errors()));
    $display("real: %0d jobs and 4 fill-ladder jobs, peak units %0d of budget", JOBS,
             u_budget.peak_in_flight());
    done_o = 1'b1;
  end

endmodule
