// Sequencer and scheduler with two banks, on a two-bank port and array stand-in
module tb_pv_dual
  import lzf_pkg::*;
  import lzf_ref_codec_pkg::*;
#(
    parameter int unsigned SEED = 1
) (
    input  logic clk,
    input  logic rst_n,
    input  cfg_t cfg_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned JOB_TIMEOUT = 200000;
  localparam int unsigned BANK_SPARE_BASE = bank_lines(BANKS) + 1;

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
    $error("dual: %s", text);
  endfunction

  // Units under test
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
  dec_res_t dec_res;
  region_t pv_ref_region;
  region_event_t pv_ref_prog;
  pulse_cmd_t pv_cs_phase;
  logic cs_pv_phase_done;
  cs_pause_t cs_pv_pause;
  job_pause_t pv_arb_pause;
  logic pv_fill_fail;
  logic pv_write_fail;
  logic pv_idle;
  logic [BANKS-1:0][SPARE_W:0] spare_ptr;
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

  lzf_pv_seq #(
      .BANKS(BANKS)
  ) u_pv_seq (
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
      .ref_pv_codes_i     ('{r2: 6'd40, r1: 6'd22, r0: 6'd17}),
      .pv_ref_prog_o      (pv_ref_prog),
      .pv_cs_phase_o      (pv_cs_phase),
      .cs_pv_phase_done_i (cs_pv_phase_done),
      .cs_pv_pause_i      (cs_pv_pause),
      .pv_arb_pause_o     (pv_arb_pause),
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

  tb_pv_budget #(
      .SEED(SEED + 40)
  ) u_budget (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_units  (cur_req_units),
      .req_min    (cur_req_min),
      .grant_units(cur_grant_units)
  );

  // Array of both banks, keyed by bank and row. A row reads random levels until it is first
  // pulsed, and a stuck cell keeps its level whatever the pulse.
  typedef logic [BANK_W+ROW_W-1:0] place_t;

  levels_t array_levels[place_t];
  int stuck_level[place_t][int];
  line_t stored_line[place_t];

  function automatic place_t place(bank_t bank, row_t row);
    return {bank, row};
  endfunction

  function automatic levels_t read_place(place_t key);
    if (!array_levels.exists(key)) begin
      levels_t levels;
      for (int c = 0; c < CELLS; c++) levels[2*c+:2] = 2'(below(4));
      array_levels[key] = levels;
    end
    return array_levels[key];
  endfunction

  function automatic void pulse_place(place_t key, pulse_kind_e kind, cell_mask_t mask);
    levels_t levels;
    levels = read_place(key);
    for (int c = 0; c < CELLS; c++) begin
      if (!mask[c]) continue;
      if (stuck_level.exists(key) && stuck_level[key].exists(c)) begin
        levels[2*c+:2] = 2'(stuck_level[key][c]);
        continue;
      end
      unique case (kind)
        PK_RESET: levels[2*c+:2] = LVL_RESET;
        PK_SET:   levels[2*c+:2] = LVL_SET;
        default:  if (levels[2*c+:2] != LVL_SET) levels[2*c+:2] = levels[2*c+:2] + 2'd1;
      endcase
    end
    array_levels[key] = levels;
  endfunction

  function automatic void stick_cell(place_t key, int index, logic [1:0] level);
    levels_t levels;
    levels = read_place(key);
    levels[2*index+:2] = level;
    array_levels[key] = levels;
    stuck_level[key][index] = int'(level);
  endfunction

  // Reads of the free bank: while one is in flight the stream takes no source sense of the job,
  // and its capture lands on mp_sense, sometimes in the cycle of a verify capture
  int stream_pct = 0;
  int stream_left;
  logic stream_host;
  int stream_reads;
  logic stream_busy;

  assign stream_busy = (stream_left != 0);

  // The job's bank port: one command at a time, a sense returns tSENSE cycles after it is taken
  typedef enum int {
    PORT_IDLE,
    PORT_SENSE,
    PORT_PULSE,
    PORT_GAP
  } port_state_e;

  port_state_e state;
  int counter;
  sense_cmd_t sense_cmd;
  levels_t sense_levels;
  pulse_cmd_t pulse_cmd;
  logic stall;
  logic pulse_en;
  int ready_stall_pct = 20;

  assign mp_pv_sense_ready = rst_n && (state == PORT_IDLE) && !stall && pv_mp_sense.valid
      && ((pv_mp_sense.tag.src != SRC_JOB) || !stream_busy);
  assign mp_cs_pulse_ready = rst_n && (state == PORT_IDLE) && !stall && !pv_mp_sense.valid;

  function automatic int unsigned width_of(pulse_kind_e kind);
    unique case (kind)
      PK_RESET: return int'(cfg.timing.t_reset);
      PK_SET:   return int'(cfg.timing.t_set);
      default:  return int'(cfg.timing.t_pset);
    endcase
  endfunction

  // Commands seen, per bank, and the job's bank to check them against
  bank_t job_bank;
  int bank_commands[BANKS];
  int stray_commands;
  int stream_cycles;
  int both_captures;
  row_t rows_sensed[$];
  row_t rows_pulsed[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= PORT_IDLE;
      counter <= 0;
      mp_sense <= '0;
      mp_verify <= '0;
      mp_cs_pulse_done <= 1'b0;
      pulse_en <= 1'b0;
      pulse_cmd <= '0;
      stall <= 1'b0;
      stream_left <= 0;
    end else begin
      logic stream_capture;
      logic source_taken;
      mp_sense <= '0;
      mp_verify <= '0;
      mp_cs_pulse_done <= 1'b0;
      stall <= (int'(below(100)) < ready_stall_pct);
      stream_capture = 1'b0;
      source_taken = pv_mp_sense.valid && mp_pv_sense_ready && (pv_mp_sense.tag.src == SRC_JOB);

      // Free-bank stream
      if (stream_left > 1) begin
        stream_left <= stream_left - 1;
      end else if (stream_left == 1) begin
        stream_left <= 0;
        stream_capture = stream_host;
      end else if (!source_taken && int'(below(100)) < stream_pct) begin
        stream_left <= int'(cfg.timing.t_sense) + 1;
        stream_host <= 1'b1;
        stream_reads++;
      end
      if (stream_capture) begin
        mp_sense <= '{
            valid: 1'b1,
            tag: '{src: SRC_HOST, slot: 3'(below(8)), fmt: FMT_T2, step: '0},
            levels: {19{32'(below(32'hffff_ffff))}}
        };
      end

      if (pv_arb_pause.stream) stream_cycles++;

      unique case (state)
        PORT_IDLE: begin
          if (pv_mp_sense.valid && mp_pv_sense_ready) begin
            sense_cmd <= pv_mp_sense;
            sense_levels <= read_place(place(pv_mp_sense.bank, pv_mp_sense.row));
            counter <= int'(cfg.timing.t_sense);
            state <= PORT_SENSE;
            bank_commands[pv_mp_sense.bank]++;
            if (pv_mp_sense.bank != job_bank) stray_commands++;
            rows_sensed.push_back(pv_mp_sense.row);
            // A source sense is a stream sense and holds the stream for its own spacing
            if (source_taken) begin
              stream_left <= int'(cfg.timing.t_sense) + 1;
              stream_host <= 1'b0;
            end
          end else if (cs_mp_pulse.valid && mp_cs_pulse_ready) begin
            pulse_cmd <= cs_mp_pulse;
            counter <= width_of(cs_mp_pulse.kind);
            pulse_en <= 1'b1;
            state <= PORT_PULSE;
            bank_commands[cs_mp_pulse.bank]++;
            if (cs_mp_pulse.bank != job_bank) stray_commands++;
            rows_pulsed.push_back(cs_mp_pulse.row);
          end
        end
        PORT_SENSE: begin
          counter <= counter - 1;
          if (counter == 1) begin
            if (sense_cmd.tag.src == SRC_VERIFY) begin
              mp_verify <= '{valid: 1'b1, tag: sense_cmd.tag, levels: sense_levels};
              if (stream_capture) both_captures++;
            end else if (!stream_capture) begin
              mp_sense <= '{valid: 1'b1, tag: sense_cmd.tag, levels: sense_levels};
            end else begin
              fail("source sense captured with a free-bank read");
            end
            state <= PORT_IDLE;
          end
        end
        PORT_PULSE: begin
          counter <= counter - 1;
          if (counter == 1) begin
            pulse_en <= 1'b0;
            pulse_place(place(pulse_cmd.bank, pulse_cmd.row), pulse_cmd.kind, pulse_cmd.mask);
            state <= PORT_GAP;
          end
        end
        default: begin
          mp_cs_pulse_done <= 1'b1;
          pulse_cmd.valid <= 1'b0;
          state <= PORT_IDLE;
        end
      endcase
    end
  end

  // Decoder stand-in for source senses: the row's stored line, uncorrectable below bad_steps
  int bad_steps = 0;
  logic dec_pending;
  int dec_left;
  sense_tag_t dec_tag;
  place_t dec_place;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_res <= '0;
      dec_pending <= 1'b0;
    end else begin
      dec_res <= '0;
      if (pv_mp_sense.valid && mp_pv_sense_ready && pv_mp_sense.tag.src == SRC_JOB) begin
        dec_pending <= 1'b1;
        dec_left <= int'(cfg.timing.t_sense) + 3;
        dec_tag <= pv_mp_sense.tag;
        dec_place <= place(pv_mp_sense.bank, pv_mp_sense.row);
      end else if (dec_pending) begin
        dec_left <= dec_left - 1;
        if (dec_left == 1) begin
          bit bad;
          bad = int'(dec_tag.step) < bad_steps;
          dec_pending <= 1'b0;
          dec_res.valid <= 1'b1;
          dec_res.tag <= dec_tag;
          dec_res.fmt <= dec_tag.fmt;
          dec_res.data <= bad ? ~stored_line[dec_place] : stored_line[dec_place];
          dec_res.odd_status <= bad ? HALF_UNCORR : HALF_CLEAN;
          dec_res.even_status <= HALF_CLEAN;
        end
      end
    end
  end

  // Line buffer stand-in
  lb_line_t lb_entry[LB_ENTRIES];

  assign lb_pv_line = lb_entry[pv_lb_rd_entry];

  always @(posedge clk) begin
    if (pv_lb_fill.valid) begin
      lb_entry[pv_lb_fill.entry].data <= pv_lb_fill.data;
      lb_entry[pv_lb_fill.entry].mask <= '1;
    end
  end

  // Job outcome
  job_result_t result_seen;
  int results;

  always @(posedge clk) begin
    if (rst_n && pv_job_result.valid) begin
      result_seen = pv_job_result;
      results++;
    end
  end

  function automatic line_t random_line();
    line_t data;
    for (int w = 0; w < LINE_BITS / 32; w++) data[32*w+:32] = 32'(below(32'hffff_ffff));
    return data;
  endfunction

  function automatic levels_t encoded(line_t data, fmt_e fmt);
    bit [583:0] levels;
    lzf_ref_encode(data, 8'h00, fmt, levels);
    return levels_t'(levels);
  endfunction

  task automatic run_job(job_kind_e kind, bank_t bank, lb_idx_t entry, row_t src_row,
                         row_t dst_row, fmt_e fmt);
    int guard;
    job_bank = bank;
    bank_commands = '{0, 0};
    stray_commands = 0;
    rows_sensed.delete();
    rows_pulsed.delete();
    results = 0;
    @(negedge clk);
    arb_pv_job = '{
        valid: 1'b1,
        kind: kind,
        entry: entry,
        la: {bank, 14'(dst_row)},
        xl: '{
            bank: bank,
            slot: slot_t'(dst_row),
            row: dst_row,
            region: region_t'({bank, 4'(dst_row >> REGION_SHIFT)}),
            fmt: fmt,
            retired: 1'b0
        },
        src: '{
            bank: bank,
            slot: slot_t'(src_row),
            row: src_row,
            region: region_t'({bank, 4'(src_row >> REGION_SHIFT)}),
            fmt: fmt,
            retired: 1'b0
        },
        rewrite_all: 1'b0,
        migrating: 1'b0
    };
    @(negedge clk);
    arb_pv_job = '0;
    guard = 0;
    while (results == 0 && guard < JOB_TIMEOUT) begin
      @(posedge clk);
      guard++;
    end
    if (results == 0) begin
      fail($sformatf("job of bank %0d row %0d never completed", bank, dst_row));
      return;
    end
    while ((!pv_idle || !cs_idle) && guard < JOB_TIMEOUT) begin
      @(posedge clk);
      guard++;
    end
    if (stray_commands != 0) fail($sformatf("%0d commands outside bank %0d", stray_commands, bank));
    if (bank_commands[bank] == 0) fail("job sent no command");
    if (result_seen.bank != bank) fail($sformatf("result in bank %0d", result_seen.bank));
    if (result_seen.la != {bank, 14'(dst_row)}) fail("result with another line");
  endtask

  // Rows a job must not change: the same rows in the other bank
  levels_t other_before[2];

  task automatic snapshot_other(bank_t bank, row_t row_a, row_t row_b);
    other_before[0] = read_place(place(~bank, row_a));
    other_before[1] = read_place(place(~bank, row_b));
  endtask

  task automatic check_other(bank_t bank, row_t row_a, row_t row_b);
    if (read_place(place(~bank, row_a)) != other_before[0]
        || read_place(place(~bank, row_b)) != other_before[1]) begin
      fail($sformatf("job of bank %0d changed rows of bank %0d", bank, ~bank));
    end
  endtask

  task automatic check_levels(string name, place_t key, levels_t expected);
    if (read_place(key) != expected) fail($sformatf("%s: row %0d of bank %0d not at its target",
                                                    name, key[ROW_W-1:0], key[ROW_W]));
    else $display("ok  : dual %s, bank %0d row %0d", name, key[ROW_W], key[ROW_W-1:0]);
  endtask

  task automatic test_jobs();
    line_t data;
    line_t merged;
    row_t dst;
    int odd_cell;
    levels_t target;

    // Host program of a full entry in bank 1
    data = random_line();
    lb_entry[0] = '{mask: '1, data: data};
    snapshot_other(1'b1, 16'd100, 16'd100);
    run_job(JOB_HOST, 1'b1, 2'd0, 16'd100, 16'd100, FMT_T2);
    check_levels("host full", place(1'b1, 16'd100), encoded(data, FMT_T2));
    check_other(1'b1, 16'd100, 16'd100);
    if (!result_seen.programmed || result_seen.spares != '0) fail("host full: outcome");

    // Partial entry in bank 1, filled through one ladder step
    data = random_line();
    stored_line[place(1'b1, 16'd200)] = random_line();
    lb_entry[1] = '{mask: 64'h0000_0000_ffff_00f0, data: data};
    for (int k = 0; k < LINE_BYTES; k++) begin
      merged[8*k+:8] = lb_entry[1].mask[k] ? data[8*k+:8]
          : stored_line[place(1'b1, 16'd200)][8*k+:8];
    end
    bad_steps = 1;
    snapshot_other(1'b1, 16'd200, 16'd200);
    run_job(JOB_HOST, 1'b1, 2'd1, 16'd200, 16'd200, FMT_T4);
    bad_steps = 0;
    check_levels("host partial", place(1'b1, 16'd200), encoded(merged, FMT_T4));
    check_other(1'b1, 16'd200, 16'd200);
    if (lb_entry[1].data != merged) fail("host partial: fill write");

    // Gap move in bank 0 and in bank 1, the second from an uncorrectable source
    stored_line[place(1'b0, 16'd300)] = random_line();
    snapshot_other(1'b0, 16'd300, 16'd301);
    run_job(JOB_MOVE, 1'b0, 2'd2, 16'd300, 16'd301, FMT_T2);
    check_levels("move", place(1'b0, 16'd301), encoded(stored_line[place(1'b0, 16'd300)], FMT_T2));
    check_other(1'b0, 16'd300, 16'd301);
    stored_line[place(1'b1, 16'd16384)] = random_line();
    bad_steps = int'(cfg.ladder_steps) + 1;
    snapshot_other(1'b1, 16'd16384, 16'd0);
    run_job(JOB_MOVE, 1'b1, 2'd2, 16'd16384, 16'd0, FMT_T2);
    bad_steps = 0;
    check_levels("move of sensed levels", place(1'b1, 16'd0), read_place(place(1'b1, 16'd16384)));
    check_other(1'b1, 16'd16384, 16'd0);
    if (!result_seen.src_uncorr) fail("move of sensed levels: outcome");

    // Stuck cell over the retirement limit: the rerun takes the bank's own spare
    data = random_line();
    target = encoded(data, FMT_T2);
    odd_cell = 3;
    stick_cell(place(1'b1, 16'd400), odd_cell, target[2*odd_cell+:2] ^ 2'b10);
    lb_entry[2] = '{mask: '1, data: data};
    spare_ptr[0] = 7'd3;
    spare_ptr[1] = 7'd7;
    dst = row_t'(BANK_SPARE_BASE + 7);
    snapshot_other(1'b1, 16'd400, dst);
    run_job(JOB_HOST, 1'b1, 2'd2, 16'd400, 16'd400, FMT_T2);
    check_levels("rerun on a spare", place(1'b1, dst), target);
    check_other(1'b1, 16'd400, dst);
    if (result_seen.spares != 2'd1 || !result_seen.programmed) begin
      fail($sformatf("rerun on a spare: %0d spares claimed, expected 1", result_seen.spares));
    end

    // The same fault with bank 1 out of spares and bank 0 with spares left: no rerun
    stick_cell(place(1'b1, 16'd500), odd_cell, target[2*odd_cell+:2] ^ 2'b10);
    lb_entry[3] = '{mask: '1, data: data};
    spare_ptr[1] = 7'(bank_spares(BANKS));
    run_job(JOB_HOST, 1'b1, 2'd3, 16'd500, 16'd500, FMT_T2);
    foreach (rows_pulsed[k]) begin
      if (rows_pulsed[k] != 16'd500) fail("no spare left: a row other than the destination pulsed");
    end
    if (result_seen.spares != '0 || !result_seen.write_fail) fail("no spare left: outcome");
    else $display("ok  : dual no spare left in bank 1, write failure with bank 0 spares left");
  endtask

  int run_seed;

  initial begin
    done_o = 1'b0;
    spare_ptr = '0;
    for (int e = 0; e < LB_ENTRIES; e++) lb_entry[e] = '0;
    wait (start_i);
    if (!$value$plusargs("seed=%d", run_seed)) run_seed = 1;
    rng = (SEED + 32'(run_seed)) * 32'd2654435761 + 32'd12345;
    stream_pct = 20;
    cfg = cfg_i;
    cfg.timing.t_sense = 4'd8;
    cfg.timing.t_reset = 8'd4;
    cfg.timing.t_set = 8'd12;
    cfg.timing.t_pset = 8'd6;
    cfg.pv = '{set_max: 4'd4, reset_max: 4'd4, pset_max: 4'd8, retire_odd: 3'd0, retire_even: 3'd1};
    cfg.current = '{reset_weight: 8'd4, set_weight: 8'd2, pset_weight: 8'd1, max_request: 8'd128};
    cfg.ladder_steps = 3'd2;
    cfg.ladder[0] = '{d2: 6'sd1, d1: -6'sd1, d0: 6'sd2};
    cfg.ladder[1] = '{d2: -6'sd2, d1: 6'sd1, d0: 6'sd3};
    @(negedge clk);
    test_jobs();
    $display("dual: %0d free-bank reads beside the jobs, %0d cycles with a source sense waiting",
             stream_reads, stream_cycles);
    $display("dual: %0d verify captures in the cycle of a free-bank capture", both_captures);
    if (stream_cycles == 0) fail("no source sense ever waited for the stream");
    done_o = 1'b1;
  end

endmodule
