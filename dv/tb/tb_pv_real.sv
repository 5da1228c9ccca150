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
  sense_res_t mp_verify;
  logic mp_arb_stream_ok;
  dec_res_t dec_res;
  logic dec_arb_ready;
  logic dec_idle;
  region_t pv_ref_region;
  region_event_t pv_ref_prog;
  pulse_cmd_t pv_cs_phase;
  logic cs_pv_phase_done;
  cs_pause_t cs_pv_pause;
  job_pause_t pv_arb_pause_unused;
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
      .mp_verify_i        (mp_verify),
      .dec_pv_res_i       (dec_res),
      .pv_ref_region_o    (pv_ref_region),
      .ref_pv_codes_i     (READ_REFS),
      .pv_ref_prog_o      (pv_ref_prog),
      .pv_cs_phase_o      (pv_cs_phase),
      .cs_pv_phase_done_i (cs_pv_phase_done),
      .cs_pv_pause_i      (cs_pv_pause),
      .pv_arb_pause_o     (pv_arb_pause_unused),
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
      .cs_pv_pause_o      (cs_pv_pause),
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

  // Power manager's wait after reset
  logic mp_usable;

  lzf_tb_pwrup_wait u_pwrup_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .t_pwrup  (cfg.timing.t_pwrup),
      .mac_ready(mac_ready),
      .usable   (mp_usable)
  );

  assign mac_power_down = 1'b0;

  lzf_macro_port u_macro_port (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_i              (cfg),
      .pwr_mp_usable_i    (mp_usable),
      .arb_mp_sense_i     ('0),
      .mp_arb_issue_ok_o  (mp_arb_issue_ok),
      .mp_arb_stream_ok_o (mp_arb_stream_ok),
      .arb_mp_hold_i      (1'b0),
      .pv_mp_sense_i      (pv_mp_sense),
      .mp_pv_sense_ready_o(mp_pv_sense_ready),
      .cs_mp_pulse_i      (cs_mp_pulse),
      .mp_cs_pulse_ready_o(mp_cs_pulse_ready),
      .mp_cs_pulse_done_o (mp_cs_pulse_done),
      .mp_sense_o         (mp_sense),
      .mp_verify_o        (mp_verify),
      .mac_cmd_valid      (mac_cmd_valid),
      .mac_cmd_op         (mac_cmd_op),
      .mac_cmd_row        (mac_cmd_row),
      .mac_cmd_refs       (mac_cmd_refs),
      .mac_cmd_kind       (mac_cmd_kind),
      .mac_cmd_mask       (mac_cmd_mask),
      .mac_pulse_en       (mac_pulse_en),
      .mac_levels         (mac_levels),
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
  int jobs_flipped = 0;

  // Directed faults of the next host job: cells stuck at their target (invisible to the first
  // write), cells stuck with only the even bit wrong, random cells with the odd bit wrong, and
  // odd-wrong cells on the next two spare rows
  int invisible_cells[$];
  int visible_cells[$];
  int odd_stuck_cells = 0;
  int spare_odd_stuck[RERUNS_MAX] = '{0, 0};
  flags_t last_flags;
  int last_odd;
  int last_even;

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

  // Second-write encodes of the running job, each with the verify levels that the array gives at
  // that moment, and the outputs of the done cycle
  typedef struct {
    row_t    row;
    flags_t  flags;
    levels_t lo;
    levels_t hi;
  } flip_seen_t;

  flip_seen_t flips_seen[$];
  row_t verify_row;
  int result_count;
  job_result_t result_seen;
  int resid_count;
  resid_event_t resid_seen;
  int line_count;
  int prog_count;
  int source_region_bad;
  region_t source_region_expected;

  always @(posedge clk) begin
    if (rst_n) begin
      if (pv_mp_sense.valid && mp_pv_sense_ready && pv_mp_sense.tag.src == SRC_VERIFY) begin
        verify_row = pv_mp_sense.row;
      end
      if (pv_mp_sense.valid && mp_pv_sense_ready && pv_mp_sense.tag.src == SRC_JOB
          && pv_ref_region != source_region_expected) begin
        source_region_bad++;
      end
      if (pv_enc_req.valid && pv_enc_req.flags != '0) begin
        flips_seen.push_back('{verify_row, pv_enc_req.flags, u_macro.peek_row(verify_row, cfg.verify_lo),
                               u_macro.peek_row(verify_row, cfg.verify_hi)});
      end
      if (pv_job_result.valid) begin
        result_count++;
        result_seen = pv_job_result;
      end
      if (pv_resid_event.valid) begin
        resid_count++;
        resid_seen = pv_resid_event;
      end
      if (pv_line_event.valid) line_count++;
      if (pv_ref_prog.valid) prog_count++;
    end
  end

  function automatic void clear_job_monitors();
    flips_seen.delete();
    result_count = 0;
    resid_count = 0;
    line_count = 0;
    prog_count = 0;
    source_region_bad = 0;
  endfunction

  // Flip flags by the rule of the specification, from the target and the two verify readings
  function automatic flags_t flip_rule(levels_t target, levels_t lo, levels_t hi);
    flags_t flags;
    for (int j = 0; j < FLAGS; j++) begin
      int wrong_now;
      int wrong_flipped;
      wrong_now = 0;
      wrong_flipped = 0;
      for (int c = 32 * j; c < 32 * j + 32; c++) begin
        logic [1:0] t, l, h, seen;
        t = target[2*c+:2];
        l = lo[2*c+:2];
        h = hi[2*c+:2];
        if (l == t && h == t) continue;
        seen = (l != t) ? l : h;
        if ((seen[1] ^ seen[0]) != (t[1] ^ t[0])) wrong_now++;
        else wrong_flipped++;
      end
      flags[j] = wrong_now > wrong_flipped;
    end
    return flags;
  endfunction

  // The programs of a job, the destination row and then spares past the pointer: each one's flip
  // choice, its residual, and whether it had to go on to the next spare. raw is set for a program
  // of sensed levels, which never flips.
  function automatic void check_programs(string name, row_t first_row, levels_t target0, line_t line,
                                         bit raw, fmt_e fmt, int ptr, output row_t final_row,
                                         output levels_t final_target, output flags_t final_flags,
                                         output int odd, output int even);
    int programs;
    programs = 0;
    for (int i = 0; i <= int'(RERUNS_MAX); i++) begin
      row_t program_row;
      flags_t flags;
      levels_t target;
      levels_t end_lo;
      levels_t end_hi;
      int off;
      bit over;
      program_row = (i == 0) ? first_row : row_t'(SPARE_BASE + ptr + i - 1);
      flags = '0;
      foreach (flips_seen[k]) begin
        if (flips_seen[k].row != program_row) continue;
        if (raw) fail($sformatf("%s: program of sensed levels flipped", name));
        if (flips_seen[k].flags != flip_rule(target0, flips_seen[k].lo, flips_seen[k].hi)) begin
          fail($sformatf("%s: row %0d flipped %h, rule gives %h", name, program_row,
                         flips_seen[k].flags, flip_rule(target0, flips_seen[k].lo, flips_seen[k].hi)));
        end
        flags = flips_seen[k].flags;
      end
      end_lo = u_macro.peek_row(program_row, cfg.verify_lo);
      end_hi = u_macro.peek_row(program_row, cfg.verify_hi);
      target = target0;
      if (flags != '0) begin
        lzf_ref_encode(line, flags, fmt, target);
      end else if (!raw && flip_rule(target0, end_lo, end_hi) != '0) begin
        fail($sformatf("%s: row %0d not flipped although the rule flips %h", name, program_row,
                       flip_rule(target0, end_lo, end_hi)));
      end
      residual(target, end_lo, end_hi, fmt, odd, even, off);
      final_row = program_row;
      final_target = target;
      final_flags = flags;
      programs++;
      over = (odd > int'(cfg.pv.retire_odd)) || (even > int'(cfg.pv.retire_even));
      if (!(over && i < int'(RERUNS_MAX) && ptr + i < SPARES)) break;
    end
    if (result_count != 1 || int'(result_seen.spares) != programs - 1) begin
      fail($sformatf("%s: %0d results, spares %0d, expected %0d", name, result_count,
                     result_seen.spares, programs - 1));
    end
    if ((odd != 0 || even != 0) != (resid_count == 1) || resid_count > 1
        || (resid_count == 1 && (int'(resid_seen.odd_count) != odd
        || int'(resid_seen.even_count) != even || resid_seen.flips != final_flags))) begin
      fail($sformatf("%s: %0d residual events (%0d/%0d flips %h), expected %0d/%0d flips %h", name,
                     resid_count, resid_seen.odd_count, resid_seen.even_count, resid_seen.flips,
                     odd, even, final_flags));
    end
  endfunction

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
    row_t final_row;
    levels_t final_target;
    flags_t final_flags;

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
    foreach (invisible_cells[n]) u_macro.set_stuck(row, invisible_cells[n], int'(target[2*invisible_cells[n]+:2]));
    foreach (visible_cells[n]) begin
      u_macro.set_stuck(row, visible_cells[n], int'(target[2*visible_cells[n]+:2] ^ 2'b01));
    end
    for (int n = 0; n < odd_stuck_cells; n++) begin
      int c;
      c = below(DATA_CELLS);
      u_macro.set_stuck(row, c, int'(target[2*c+:2] ^ 2'b11));
    end
    for (int k = 0; k < RERUNS_MAX; k++) begin
      for (int n = 0; n < spare_odd_stuck[k]; n++) begin
        int c;
        c = below(DATA_CELLS);
        if (int'(spare_ptr) + k < SPARES) begin
          u_macro.set_stuck(SPARE_BASE + int'(spare_ptr) + k, c, int'(target[2*c+:2] ^ 2'b11));
        end
      end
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
    clear_job_monitors();
    source_region_expected = region_t'(row >> REGION_SHIFT);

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
            bank: '0,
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
      if (result_count != 1 || result_seen.programmed || line_count != 0 || resid_count != 0)
        fail($sformatf("%s: result or events of a job whose fill failed", name));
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
      if (flips_seen.size() == 0 && start_lo[2*c+:2] == target[2*c+:2]
          && start_hi[2*c+:2] == target[2*c+:2] && pulses != 0) begin
        fail($sformatf(
             "%s: cell %0d pulsed %0d times although it read at its target", name, c, pulses));
      end
      if (pulses > 2 * (int'(cfg.pv.set_max + cfg.pv.reset_max + cfg.pv.pset_max) + 1)) begin
        fail($sformatf("%s: cell %0d pulsed %0d times", name, c, pulses));
      end
    end

    // Programs of the job, residual against the completion
    check_programs(name, row, target, merged, 1'b0, fmt, int'(spare_ptr), final_row, final_target,
                   final_flags, odd, even);
    expect_fail = (odd > 1) || (even > ((fmt == FMT_T4) ? 4 : 2));
    expect_write_fail = (odd > int'(cfg.pv.retire_odd)) || (even > int'(cfg.pv.retire_even));
    if (done_seen.slverr != expect_fail || write_fail_count != int'(expect_write_fail)
        || result_seen.write_fail != expect_write_fail || !result_seen.programmed
        || line_count != 1 || prog_count != 1
        || done_seen.map_hold != (cfg.map_sync && result_seen.spares != '0)) begin
      fail($sformatf(
           "%s: residual odd %0d even %0d, write fail %0d slverr %0d map hold %0d",
           name,
           odd,
           even,
           write_fail_count,
           done_seen.slverr,
           done_seen.map_hold
           ));
    end
    jobs_flipped += (final_flags != '0);
    last_flags = final_flags;
    last_odd = odd;
    last_even = even;

    // Read back through the reference decoder with the read references
    readback = u_macro.peek_row(final_row, READ_REFS);
    lzf_ref_decode(readback, fmt, decoded, odd_status, even_status, even_bits, decoded_fmt,
                   decoded_flags);
    if (!expect_fail && (odd_status == REF_UNCORR || even_status == REF_UNCORR || decoded != merged)) begin
      fail($sformatf("%s: line does not read back (status %0d/%0d)", name, odd_status, even_status
           ));
    end
    row_data[index] = merged;
    row_fmt[index]  = fmt;
    row_bad[index]  = expect_fail || (final_row != row);
    $display(
        "%s: real %s row %0d fmt %0d fill reads %0d phases %0d flips %h spares %0d residual %0d/%0d slverr %0d",
        (errors == errors_before) ? "ok  " : "FAIL", name, row, fmt, fill_steps.size(),
        phase_count, final_flags, result_seen.spares, odd, even, done_seen.slverr);
  endtask

  function automatic void expect_spares(string name, int spares, bit write_fail);
    if (int'(result_seen.spares) != spares || result_seen.write_fail != write_fail)
      fail($sformatf("%s: spares %0d write fail %0d, expected %0d and %0d", name, result_seen.spares,
                     result_seen.write_fail, spares, write_fail));
  endfunction

  // Maintenance job: sense src_row with the source region's references, then program dst_row
  // in dst_fmt, or program nothing. A bad source holds two wrong odd bits, which SEC-DED detects
  // and cannot correct. A source with corrections holds one wrong odd and one wrong even bit.
  task automatic run_maint(string name, job_kind_e kind, row_t src_row, row_t dst_row, fmt_e src_fmt,
                           fmt_e dst_fmt, bit bad, bit corrected, bit rewrite_all, bit migrating,
                           bit expect_program);
    line_t data;
    levels_t source;
    levels_t sensed;
    levels_t target;
    levels_t dst_before;
    line_t decoded;
    int odd_status;
    int even_status;
    int even_bits;
    bit decoded_fmt;
    bit [7:0] decoded_flags;
    row_t final_row;
    levels_t final_target;
    flags_t final_flags;
    int odd;
    int even;
    int guard;
    int errors_before;
    region_t src_region;
    region_t dst_region;

    errors_before = errors;
    src_region = region_t'(below(REGIONS));
    dst_region = region_t'(below(REGIONS));
    for (int w = 0; w < LINE_BITS / 32; w++) data[32*w+:32] = 32'(below(32'hffff_ffff));
    for (int c = 0; c < CELLS; c++) u_macro.set_stuck(src_row, c, -1);
    lzf_ref_encode(data, 8'h00, src_fmt, source);
    if (bad) begin
      source[2*3+:2] ^= 2'b11;
      source[2*77+:2] ^= 2'b11;
    end
    if (corrected) begin
      source[2*20+:2] ^= 2'b11;
      source[2*140+:2] ^= 2'b01;
    end
    u_macro.load_row(src_row, source);
    sensed = u_macro.peek_row(src_row, READ_REFS);
    dst_before = u_macro.peek_row(dst_row, READ_REFS);
    if (bad) begin
      target = sensed;
    end else begin
      lzf_ref_encode(data, 8'h00, dst_fmt, target);
    end
    done_count = 0;
    write_fail_count = 0;
    phase_count = 0;
    fill_steps.delete();
    clear_job_monitors();
    source_region_expected = src_region;

    guard = 0;
    while (!pv_idle || !cs_idle) begin
      @(posedge clk);
      if (++guard > JOB_TIMEOUT) break;
    end
    @(negedge clk);
    arb_pv_job = '{
        valid: 1'b1,
        kind: kind,
        entry: lb_idx_t'(below(LB_ENTRIES)),
        la: la_t'(below(LINES)),
        xl: '{
            bank: '0,
            slot: slot_t'(dst_row),
            row: dst_row,
            region: dst_region,
            fmt: dst_fmt,
            retired: 1'b0
        },
        src: '{
            bank: '0,
            slot: slot_t'(src_row),
            row: src_row,
            region: src_region,
            fmt: src_fmt,
            retired: 1'b0
        },
        rewrite_all: rewrite_all,
        migrating: migrating
    };
    @(negedge clk);
    arb_pv_job = '0;
    guard = 0;
    while (result_count == 0 && guard < JOB_TIMEOUT) begin
      @(posedge clk);
      guard++;
    end
    if (result_count == 0) begin
      fail($sformatf("%s: job did not complete", name));
      return;
    end
    repeat (2) @(posedge clk);

    if (fill_steps.size() != 1 || source_region_bad != 0)
      fail($sformatf("%s: %0d source reads, %0d with another region's references", name,
                     fill_steps.size(), source_region_bad));
    if (done_count != 0) fail($sformatf("%s: line-buffer completion of a maintenance job", name));
    if (result_seen.kind != kind || result_seen.programmed != expect_program
        || result_seen.src_uncorr != bad || result_seen.saved != (expect_program && kind == JOB_PATROL)
        || result_seen.slot != slot_t'(dst_row)) begin
      fail($sformatf("%s: result kind %0d programmed %0d src_uncorr %0d saved %0d", name,
                     result_seen.kind, result_seen.programmed, result_seen.src_uncorr, result_seen.saved));
    end
    if (line_count != int'(expect_program && kind != JOB_PATROL) || prog_count != int'(expect_program))
      fail($sformatf("%s: %0d line events, %0d program counts", name, line_count, prog_count));

    if (!expect_program) begin
      if (phase_count != 0 || u_macro.peek_row(dst_row, READ_REFS) != dst_before || resid_count != 0)
        fail($sformatf("%s: destination touched by a job that programs nothing", name));
      $display("%s: real %s, nothing programmed", (errors == errors_before) ? "ok  " : "FAIL", name);
      return;
    end

    check_programs(name, dst_row, target, data, bad, dst_fmt, int'(spare_ptr), final_row,
                   final_target, final_flags, odd, even);
    if (bad) begin
      if (odd == 0 && even == 0 && u_macro.peek_row(final_row, READ_REFS) != sensed)
        fail($sformatf("%s: sensed levels not copied as they are", name));
    end else begin
      lzf_ref_decode(u_macro.peek_row(final_row, READ_REFS), dst_fmt, decoded, odd_status,
                     even_status, even_bits, decoded_fmt, decoded_flags);
      if (odd <= 1 && even <= ((dst_fmt == FMT_T4) ? 4 : 2)
          && (odd_status == REF_UNCORR || even_status == REF_UNCORR || decoded != data
          || decoded_fmt != dst_fmt)) begin
        fail($sformatf("%s: destination does not decode to the source line in its format", name));
      end
    end
    $display("%s: real %s src %0d dst %0d fmt %0d->%0d flips %h spares %0d residual %0d/%0d",
             (errors == errors_before) ? "ok  " : "FAIL", name, src_row, dst_row, src_fmt, dst_fmt,
             final_flags, result_seen.spares, odd, even);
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

    // One visible and one invisible stuck cell in subblock 3: the visible one has a wrong even
    // bit, so the subblock flips, and the invisible one becomes a residual even bit
    u_budget.set_budget(BUDGET);
    u_macro.set_overshoot(0.001);
    for (int c = 0; c < CELLS; c++) u_macro.set_stuck(int'(rows[0]), c, -1);
    invisible_cells = '{32 * 3 + 5};
    visible_cells = '{32 * 3 + 9};
    run_job("visible and invisible", 0, 1'b0, FMT_T2, 0);
    if (last_flags != 8'h08 || last_odd != 0 || last_even != 1)
      fail($sformatf("visible and invisible: flips %h residual %0d/%0d, expected 08 and 0/1",
                     last_flags, last_odd, last_even));
    invisible_cells.delete();
    visible_cells.delete();

    // Random stuck maps with no spare left
    for (int n = 0; n < 6; n++) begin
      int index;
      index = below(ROWS_USED);
      run_job($sformatf("stuck map %0d", n), index, 1'b0, fmt_e'(below(2)), 3 + below(10));
    end

    // Reruns on spares: one spare enough, two spares, reruns used up, spares exhausted. The
    // testbench advances the pointer as the wear leveler would.
    cfg.map_sync = 1'b1;
    spare_ptr = 7'd5;
    odd_stuck_cells = 2;
    run_job("rerun on a spare", 1, 1'b0, FMT_T2, 0);
    expect_spares("rerun on a spare", 1, 1'b0);
    spare_ptr += 7'(result_seen.spares);
    spare_odd_stuck = '{2, 0};
    run_job("two reruns", 2, 1'b0, FMT_T4, 0);
    expect_spares("two reruns", 2, 1'b0);
    spare_ptr += 7'(result_seen.spares);
    spare_odd_stuck = '{2, 2};
    run_job("reruns used up", 3, 1'b0, FMT_T2, 0);
    expect_spares("reruns used up", 2, 1'b1);
    spare_ptr += 7'(result_seen.spares);
    spare_ptr = 7'd63;
    spare_odd_stuck = '{2, 0};
    run_job("last spare", 4, 1'b0, FMT_T4, 0);
    expect_spares("last spare", 1, 1'b1);
    spare_ptr = 7'd64;
    run_job("spares exhausted", 5, 1'b0, FMT_T2, 0);
    expect_spares("spares exhausted", 0, 1'b1);
    cfg.map_sync = 1'b0;
    odd_stuck_cells = 0;
    spare_odd_stuck = '{0, 0};

    // Maintenance kinds
    run_maint("move", JOB_MOVE, 16'd3000, 16'd3001, FMT_T2, FMT_T4, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    run_maint("move corrected", JOB_MOVE, 16'd3002, 16'd3003, FMT_T4, FMT_T4, 1'b0, 1'b1, 1'b0, 1'b0,
              1'b1);
    run_maint("move uncorrectable", JOB_MOVE, 16'd3004, 16'd3005, FMT_T2, FMT_T2, 1'b1, 1'b0, 1'b0,
              1'b0, 1'b1);
    run_maint("patrol clean", JOB_PATROL, 16'd3006, 16'd32768, FMT_T2, FMT_T2, 1'b0, 1'b0, 1'b0, 1'b0,
              1'b0);
    run_maint("patrol rewrite", JOB_PATROL, 16'd3006, 16'd32768, FMT_T2, FMT_T2, 1'b0, 1'b0, 1'b1,
              1'b0, 1'b1);
    run_maint("patrol migrate", JOB_PATROL, 16'd3007, 16'd32768, FMT_T2, FMT_T4, 1'b0, 1'b0, 1'b0,
              1'b1, 1'b1);
    run_maint("patrol migrate done", JOB_PATROL, 16'd3007, 16'd32768, FMT_T4, FMT_T4, 1'b0, 1'b0,
              1'b0, 1'b1, 1'b0);
    cfg.refresh_bits = 3'd2;
    run_maint("patrol refresh", JOB_PATROL, 16'd3008, 16'd32768, FMT_T4, FMT_T4, 1'b0, 1'b1, 1'b0,
              1'b0, 1'b1);
    cfg.refresh_bits = 3'd3;
    run_maint("patrol below refresh", JOB_PATROL, 16'd3008, 16'd32768, FMT_T4, FMT_T4, 1'b0, 1'b1,
              1'b0, 1'b0, 1'b0);
    cfg.refresh_bits = 3'd0;
    run_maint("patrol uncorrectable", JOB_PATROL, 16'd3009, 16'd32768, FMT_T2, FMT_T2, 1'b1, 1'b0,
              1'b1, 1'b0, 1'b0);
    run_maint("restore", JOB_RESTORE, 16'd32768, 16'd3006, FMT_T2, FMT_T2, 1'b0, 1'b0, 1'b0, 1'b0,
              1'b1);
    run_maint("restore uncorrectable", JOB_RESTORE, 16'd3010, 16'd3011, FMT_T4, FMT_T4, 1'b1, 1'b0,
              1'b0, 1'b0, 1'b1);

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
    $display("real: %0d jobs, 4 fill-ladder jobs, %0d with a second write, peak units %0d of budget",
             JOBS, jobs_flipped, u_budget.peak_in_flight());
    done_o = 1'b1;
  end

endmodule
