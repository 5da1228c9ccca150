// Unit testbench for the arbiter, translation, read references and macro port
`ifndef LZF_BANKS
`define LZF_BANKS 1
`endif
module tb_arb #(
    parameter int unsigned BANKS = `LZF_BANKS
);
  import lzf_pkg::*;

  localparam time CLK_PERIOD = 10ns;

  int unsigned seed = 1;
  localparam int unsigned TIMEOUT = 20000;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  logic banks_start = 1'b0;
  logic banks_done = 1'b0;

  always #(CLK_PERIOD / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Cycle watchdog: a run that has not finished by now is hung
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL tb_arb: cycle watchdog at %0d cycles", cycle);
      $fatal(1, "cycle watchdog");
    end
  end

  // DUT connections
  cfg_t cfg;
  rd_sense_req_t rd_sense;
  logic sense_ok;
  rd_sense_req_t rd_retry;
  logic retry_ack;
  lb_job_t lb_job;
  logic lb_full;
  logic lb_start_valid;
  lb_idx_t lb_start_entry;
  logic [MAP_SEQ_W-1:0] map_seq;
  logic map_change;
  logic pre_valid;
  logic pre_load;
  la_t wl_start;
  la_t lb_job_sum;
  logic pre_host;
  logic pre_retry;
  slot_pick_t slot_pick;
  logic stream_ok;
  logic mp_hold;
  sense_res_t mp_verify;
  xlate_t xlate;
  region_t ref_region;
  ladder_step_t ref_step;
  ref_set_t ref_codes;
  logic dec_ready;
  sense_cmd_t arb_sense;
  logic issue_ok;
  job_grant_t pv_job;
  logic pv_done;
  job_pause_t job_pause;
  logic arb_lend;
  logic arb_paused;
  logic arb_idle;
  sense_cmd_t pv_sense;
  logic pv_sense_ready;
  pulse_cmd_t cs_pulse;
  logic cs_pulse_ready;
  logic cs_pulse_done;
  sense_res_t mp_sense;
  logic mp_idle;
  region_t pv_region;
  ref_set_t pv_codes;
  region_event_t pv_prog;
  map_wr_t reg_wr;
  logic [APB_ADDR_W-1:2] reg_addr;
  logic [APB_DATA_W-1:0] wl_rdata;
  logic wl_hit;
  logic wl_wr_err;
  logic [APB_DATA_W-1:0] ref_rdata;
  logic ref_hit;
  logic ref_wr_err;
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
  job_result_t job_result;
  region_cmd_t region_cmd;
  patrol_req_t patrol;
  logic patrol_ack;
  job_grant_t maint;
  logic maint_first;
  logic rewrite_valid;
  la_t rewrite_la;
  logic maint_start;
  logic [SPARE_W:0] spare_ptr;
  logic [REGIONS-1:0] scrub_format;
  logic [REGIONS-1:0] scrub_migrate;
  slot_t scrub_gap;

  lzf_op_arb u_op_arb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_i               (cfg),
      .rd_arb_sense_i      (rd_sense),
      .arb_rd_sense_ok_o   (sense_ok),
      .arb_rd_park_ok_o    (),
      .rd_arb_retry_i      (rd_retry),
      .rd_arb_retry_older_i(1'b0),
      .arb_rd_retry_ack_o  (retry_ack),
      .rd_arb_park_i       ('0),
      .rd_arb_park_wait_i  ('0),
      .rd_arb_park_older_i (1'b0),
      .arb_rd_park_ack_o   (),
      .arb_rd_hold_o       (),
      .lb_arb_job_i        (lb_job),
      .lb_arb_full_i       (lb_full),
      .arb_lb_start_valid_o(lb_start_valid),
      .arb_lb_start_entry_o(lb_start_entry),
      .wl_map_seq_i        (map_seq),
      .arb_wl_pre_valid_o  (pre_valid),
      .arb_wl_pre_load_o   (pre_load),
      .arb_wl_pre_host_o   (pre_host),
      .arb_wl_pre_retry_o  (pre_retry),
      .arb_wl_slot_pick_o  (slot_pick),
      .wl_xlate_i          (xlate),
      .arb_ref_region_o    (ref_region),
      .arb_ref_step_o      (ref_step),
      .ref_arb_codes_i     (ref_codes),
      .dec_arb_ready_i     (dec_ready),
      .arb_mp_sense_o      (arb_sense),
      .mp_arb_issue_ok_i   (issue_ok),
      .mp_arb_stream_ok_i  (stream_ok),
      .arb_mp_hold_o       (mp_hold),
      .mp_arb_job_load_ok_i(pv_sense_ready),
      .arb_pv_job_o        (pv_job),
      .pv_arb_done_i       (pv_done),
      .pv_arb_pause_i      (job_pause),
      .arb_tel_lend_o      (arb_lend),
      .arb_paused_o        (arb_paused),
      .wl_arb_maint_i      (maint),
      .wl_arb_maint_first_i(maint_first),
      .wl_arb_rewrite_valid_i(rewrite_valid),
      .wl_arb_rewrite_la_i (rewrite_la),
      .arb_wl_maint_start_o(maint_start),
      .arb_scrub_patrol_ack_o(patrol_ack),
      .arb_idle_o          (arb_idle)
  );

  // The line buffer adds START to the offered job's line
  assign lb_job_sum = lb_job.la + wl_start;

  lzf_wear_lvl u_wear_lvl (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_i             (cfg),
      .arb_wl_pre_valid_i(pre_valid),
      .arb_wl_pre_load_i (pre_load),
      .arb_wl_pre_host_i (pre_host),
      .arb_wl_pre_retry_i(pre_retry),
      .rd_wl_host_la_i   (rd_sense.la),
      .rd_wl_retry_la_i  (rd_retry.la),
      .rd_wl_park_la_i   ('0),
      .arb_wl_slot_pick_i(slot_pick),
      .lb_wl_job_sum_i   (lb_job_sum),
      .wl_lb_start_o     (wl_start),
      .wl_xlate_o        (xlate),
      .reg_unit_wr_i     (reg_wr),
      .reg_unit_addr_i   (reg_addr),
      .wl_reg_rdata_o    (wl_rdata),
      .wl_reg_hit_o      (wl_hit),
      .wl_reg_wr_err_o   (wl_wr_err),
      .wl_map_seq_o      (map_seq),
      .wl_map_change_o   (map_change),
      .pv_job_result_i   (job_result),
      .scrub_wl_region_i (region_cmd),
      .scrub_arb_patrol_i(patrol),
      .arb_wl_maint_start_i(maint_start),
      .wl_arb_maint_o    (maint),
      .wl_arb_maint_first_o(maint_first),
      .wl_arb_rewrite_valid_o(rewrite_valid),
      .wl_arb_rewrite_la_o(rewrite_la),
      .wl_pv_spare_ptr_o (spare_ptr),
      .wl_scrub_format_o (scrub_format),
      .wl_scrub_migrate_o(scrub_migrate),
      .wl_scrub_gap_o    (scrub_gap)
  );

  lzf_read_ref u_read_ref (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_i           (cfg),
      .arb_ref_region_i(ref_region),
      .arb_ref_step_i  (ref_step),
      .ref_arb_codes_o (ref_codes),
      .pv_ref_region_i (pv_region),
      .ref_pv_codes_o  (pv_codes),
      .pv_ref_prog_i   (pv_prog),
      .reg_unit_wr_i   (reg_wr),
      .reg_unit_addr_i (reg_addr),
      .ref_reg_rdata_o (ref_rdata),
      .ref_reg_hit_o   (ref_hit),
      .ref_reg_wr_err_o(ref_wr_err)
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
      .arb_mp_sense_i     (arb_sense),
      .mp_arb_issue_ok_o  (issue_ok),
      .mp_arb_stream_ok_o (stream_ok),
      .arb_mp_hold_i      (mp_hold),
      .pv_mp_sense_i      (pv_sense),
      .mp_pv_sense_ready_o(pv_sense_ready),
      .cs_mp_pulse_i      (cs_pulse),
      .mp_cs_pulse_ready_o(cs_pulse_ready),
      .mp_cs_pulse_done_o (cs_pulse_done),
      .mp_sense_o         (mp_sense),
      .mp_verify_o        (mp_verify),
      .mp_rd_stall_o      (),
      .mp_rd_stall_slot_o (),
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

  function automatic void fail(string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endfunction

  // Configuration at its register reset values
  function automatic cfg_t default_cfg();
    cfg_t c;
    c = '0;
    c.scrub_pause = 1'b1;
    c.timing = '{t_sense: 4'd8, t_reset: 8'd4, t_set: 8'd24, t_pset: 8'd8, t_pwrup: 8'd16};
    c.read_run_limit = 8'd8;
    c.gap_interval = 16'd100;
    c.epoch_shift = 5'd20;
    c.age_thresh[0] = 16'h0010;
    c.age_thresh[1] = 16'h0100;
    c.age_thresh[2] = 16'h1000;
    c.wear_thresh[0] = 24'h000400;
    c.wear_thresh[1] = 24'h004000;
    c.wear_thresh[2] = 24'h040000;
    for (int i = 0; i < REF_TABLE_ENTRIES; i++) begin
      c.ref_table[i] = '{r2: 6'd40, r1: 6'd22, r0: 6'd17};
    end
    c.verify_lo = '{r2: 6'd38, r1: 6'd21, r0: 6'd16};
    c.verify_hi = '{r2: 6'd42, r1: 6'd23, r0: 6'd18};
    return c;
  endfunction

  // Macro stand-in
  int unsigned mac_pwrup_cycles = 5;
  int unsigned mac_pwrup_count;
  logic mac_powered;
  logic mac_sensing;
  int unsigned mac_sense_left;
  row_t mac_sense_row;
  ref_set_t mac_sense_refs;
  logic mac_pulsing;
  int unsigned mac_pulse_count;
  int unsigned mac_pulse_width;
  int unsigned mac_first_cmd;
  int unsigned pulses_seen;

  // Ready drops of the macro's own, at random and right when the port frees
  logic mac_drop_on;
  int unsigned mac_drop_left;
  int unsigned take_cycle;
  int unsigned held_senses;
  int unsigned held_pulses;

  function automatic levels_t level_pattern(row_t row, ref_set_t refs);
    levels_t levels;
    levels = '0;
    for (int i = 0; i < LEVELS_W / 32; i++) begin
      levels[i*32+:32] = {row ^ 16'(i), 16'(refs)};
    end
    levels[LEVELS_W-1-:8] = 8'(refs >> 10);
    return levels;
  endfunction

  assign mac_ready = mac_powered && !mac_sensing && !mac_pulsing && !mac_power_down
      && (mac_drop_left == 0);
  assign mac_levels = (mac_sensing && (mac_sense_left == 0)) ? level_pattern(
      mac_sense_row, mac_sense_refs
  ) : {LEVELS_W / 2{2'b01}};

  function automatic int unsigned width_of(pulse_kind_e kind);
    case (kind)
      PK_SET:  return cfg.timing.t_set;
      PK_PSET: return cfg.timing.t_pset;
      default: return cfg.timing.t_reset;
    endcase
  endfunction

  logic mac_cmd_wait_q;
  logic [$bits({mac_cmd_op, mac_cmd_row, mac_cmd_refs, mac_cmd_kind, mac_cmd_mask})-1:0] mac_cmd_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_pwrup_count <= 0;
      mac_powered <= 1'b0;
      mac_sensing <= 1'b0;
      mac_sense_left <= 0;
      mac_pulsing <= 1'b0;
      mac_pulse_count <= 0;
      mac_pulse_width <= 0;
      mac_first_cmd <= 0;
      mac_drop_left <= 0;
      take_cycle <= 0;
      mac_cmd_wait_q <= 1'b0;
    end else begin
      if (mac_drop_left != 0) begin
        mac_drop_left <= mac_drop_left - 1;
      end else if (mac_drop_on) begin
        // a third of the frees, and now and then an idle cycle
        if ((mac_sensing && (mac_sense_left == 0))
            || (mac_pulsing && !mac_pulse_en && (mac_pulse_count != 0))) begin
          if ($urandom_range(2, 0) == 0) mac_drop_left <= $urandom_range(5, 1);
        end else if (mac_ready && ($urandom_range(15, 0) == 0)) begin
          mac_drop_left <= $urandom_range(5, 1);
        end
      end
      if (arb_sense.valid || (pv_sense.valid && pv_sense_ready)
          || (cs_pulse.valid && cs_pulse_ready)) begin
        take_cycle <= cycle;
      end
      if (mac_cmd_valid && mac_ready && (cycle > take_cycle + 1)) begin
        if (mac_cmd_op == MOP_SENSE) held_senses <= held_senses + 1;
        else held_pulses <= held_pulses + 1;
      end
      if (!mac_powered) begin
        mac_pwrup_count <= mac_pwrup_count + 1;
        if (mac_pwrup_count + 1 >= mac_pwrup_cycles) begin
          mac_powered <= 1'b1;
        end
      end
      // A command is taken with valid and ready; one waiting for ready holds its fields
      if (mac_cmd_wait_q && !mac_cmd_valid) begin
        fail("macro: command valid fell before ready");
      end
      if (mac_cmd_wait_q && mac_cmd_valid
          && ({mac_cmd_op, mac_cmd_row, mac_cmd_refs, mac_cmd_kind, mac_cmd_mask} != mac_cmd_held_q)) begin
        fail("macro: command fields changed while waiting for ready");
      end
      mac_cmd_wait_q <= mac_cmd_valid && !mac_ready;
      mac_cmd_held_q <= {mac_cmd_op, mac_cmd_row, mac_cmd_refs, mac_cmd_kind, mac_cmd_mask};
      if (mac_cmd_valid && mac_ready) begin
        if (mac_first_cmd == 0) begin
          mac_first_cmd <= cycle;
        end
        if (mac_cmd_op == MOP_SENSE) begin
          mac_sensing <= 1'b1;
          mac_sense_left <= cfg.timing.t_sense - 1;
          mac_sense_row <= mac_cmd_row;
          mac_sense_refs <= mac_cmd_refs;
        end else begin
          mac_pulsing <= 1'b1;
          mac_pulse_count <= 0;
          mac_pulse_width <= width_of(mac_cmd_kind);
        end
      end
      if (mac_sensing) begin
        if (mac_sense_left == 0) begin
          mac_sensing <= 1'b0;
        end else begin
          mac_sense_left <= mac_sense_left - 1;
        end
      end
      if (mac_pulse_en && !mac_pulsing) begin
        fail("macro: pulse enable without a pulse command");
      end
      if (mac_pulsing) begin
        if (mac_pulse_en) begin
          mac_pulse_count <= mac_pulse_count + 1;
          if (mac_pulse_count + 1 > mac_pulse_width) begin
            fail("macro: pulse enable longer than the kind's width");
          end
        end else if (mac_pulse_count != 0) begin
          if (mac_pulse_count != mac_pulse_width) begin
            fail($sformatf("macro: pulse width %0d, expected %0d", mac_pulse_count, mac_pulse_width
                 ));
          end
          mac_pulsing <= 1'b0;
          pulses_seen <= pulses_seen + 1;
        end else begin
          fail("macro: pulse command without pulse enable");
        end
      end
    end
  end

  // Shadow map and reference model
  la_t model_start;
  slot_t model_gap;
  logic model_retire_valid[SPARES];
  slot_t model_retire_slot[SPARES];
  logic [SPARE_W-1:0] model_retire_spare[SPARES];
  fmt_e model_fmt[REGIONS];
  int unsigned model_age[REGIONS];
  int unsigned model_pcount[REGIONS];
  int unsigned model_spare_ptr;
  logic model_rewrite_valid;
  slot_t model_rewrite_slot;
  int unsigned model_seq;

  function automatic void model_reset();
    model_start = '0;
    model_gap   = slot_t'(GAP_RESET);
    model_spare_ptr = 0;
    model_rewrite_valid = 1'b0;
    model_rewrite_slot = '0;
    model_seq = 0;
    for (int i = 0; i < SPARES; i++) begin
      model_retire_valid[i] = 1'b0;
      model_retire_slot[i]  = '0;
      model_retire_spare[i] = '0;
    end
    for (int r = 0; r < REGIONS; r++) begin
      model_fmt[r] = FMT_T2;
      model_age[r] = 0;
      model_pcount[r] = 0;
    end
  endfunction

  function automatic slot_t model_slot(la_t la);
    int unsigned sum;
    sum = (int'(la) + int'(model_start)) % LINES;
    return slot_t'(sum + ((sum >= model_gap) ? 1 : 0));
  endfunction

  function automatic region_t model_region(la_t la);
    slot_t slot;
    slot = model_slot(la);
    return (slot >= slot_t'(LINES)) ? region_t'(REGIONS - 1) : region_t'(slot >> REGION_SHIFT);
  endfunction

  function automatic row_t model_row(la_t la);
    slot_t slot;
    slot = model_slot(la);
    for (int i = 0; i < SPARES; i++) begin
      if (model_retire_valid[i] && (model_retire_slot[i] == slot)) begin
        return row_t'(SPARE_BASE + model_retire_spare[i]);
      end
    end
    return slot;
  endfunction

  function automatic row_t model_slot_row(slot_t slot);
    for (int i = 0; i < SPARES; i++) begin
      if (model_retire_valid[i] && (model_retire_slot[i] == slot)) begin
        return row_t'(SPARE_BASE + model_retire_spare[i]);
      end
    end
    return slot;
  endfunction

  function automatic region_t model_slot_region(slot_t slot);
    return (slot >= slot_t'(LINES)) ? region_t'(REGIONS - 1) : region_t'(slot >> REGION_SHIFT);
  endfunction

  function automatic la_t model_slot_la(slot_t slot);
    return la_t'((int'(slot) - ((slot > model_gap) ? 1 : 0) - int'(model_start) + 2 * LINES)
                 % LINES);
  endfunction

  // Map changes of a job completion, as the specification gives them
  always @(posedge clk) begin
    if (rst_n && job_result.valid) begin
      logic changed;
      changed = 1'b0;
      if (job_result.spares != 0) begin
        int entry;
        entry = -1;
        for (int i = 0; i < SPARES; i++) begin
          if (model_retire_valid[i] && (model_retire_slot[i] == job_result.slot)) entry = i;
        end
        if (entry < 0) begin
          for (int i = 0; i < SPARES; i++) begin
            if (!model_retire_valid[i]) begin
              entry = i;
              break;
            end
          end
        end
        model_retire_valid[entry] = 1'b1;
        model_retire_slot[entry] = job_result.slot;
        model_retire_spare[entry] = SPARE_W'(model_spare_ptr + job_result.spares - 1);
        model_spare_ptr += job_result.spares;
        changed = 1'b1;
      end
      if (job_result.kind == JOB_MOVE) begin
        if (model_gap == 0) begin
          model_gap = slot_t'(LINES);
          model_start = la_t'(model_start + 1);
        end else begin
          model_gap = model_gap - 1;
        end
        changed = 1'b1;
      end
      if ((job_result.kind == JOB_PATROL) && job_result.saved) begin
        model_rewrite_valid = 1'b1;
        model_rewrite_slot = job_now.src.slot;
        changed = 1'b1;
      end
      if (job_result.kind == JOB_RESTORE) begin
        model_rewrite_valid = 1'b0;
        changed = 1'b1;
      end
      if (changed) model_seq++;
    end
    if (rst_n && region_cmd.valid) begin
      if (region_cmd.op == REGION_MIGRATE_START) model_fmt[region_cmd.region] = FMT_T4;
      model_seq++;
    end
  end

  function automatic int unsigned bucket_of(longint unsigned value, longint unsigned t0,
                                            longint unsigned t1, longint unsigned t2);
    return int'(t0 <= value) + int'(t1 <= value) + int'(t2 <= value);
  endfunction

  function automatic int clamp_code(int value);
    return (value < 0) ? 0 : ((value > 63) ? 63 : value);
  endfunction

  function automatic ref_set_t model_refs(region_t region, ladder_step_t step);
    int unsigned age_b;
    int unsigned wear_b;
    ref_set_t base;
    ref_offset_t offset;
    age_b = bucket_of(model_age[region], cfg.age_thresh[0], cfg.age_thresh[1], cfg.age_thresh[2]);
    wear_b =
        bucket_of(model_pcount[region], cfg.wear_thresh[0], cfg.wear_thresh[1], cfg.wear_thresh[2]);
    base = cfg.ref_table[age_b*4+wear_b];
    offset = (step == 0) ? '0 : cfg.ladder[step-1];
    return
    '{
        r2: 6'(clamp_code(int'(base.r2) + int'(offset.d2))),
        r1: 6'(clamp_code(int'(base.r1) + int'(offset.d1))),
        r0: 6'(clamp_code(int'(base.r0) + int'(offset.d0)))
    }
    ;
  endfunction

  // Read and retry drivers
  int unsigned reads_left;
  int unsigned reads_accepted;
  int unsigned retries_acked;
  la_t read_la_fixed;
  logic read_la_use_fixed;
  rd_sense_req_t retry_pending[$];

  typedef struct {
    int unsigned cycle;
    la_t la;
    rd_slot_t slot;
    ladder_step_t step;
    row_t row;
    region_t region;
    fmt_e fmt;
  } expect_t;

  expect_t expect_cmd[$];
  expect_t expect_res[$];
  int unsigned senses_checked;
  int unsigned results_checked;
  int unsigned last_sense_cycle;
  int unsigned max_sense_gap;
  int unsigned min_sense_gap;
  int unsigned bubble_count;
  logic pace_check;

  function automatic rd_sense_req_t new_read(rd_slot_t slot);
    rd_sense_req_t req;
    req.valid = 1'b1;
    req.slot = slot;
    req.la = read_la_use_fixed ? read_la_fixed : la_t'($urandom);
    req.step = '0;
    return req;
  endfunction

  function automatic void push_expect(rd_sense_req_t req);
    expect_t e;
    e.cycle = cycle;
    e.la = req.la;
    e.slot = req.slot;
    e.step = req.step;
    e.row = model_row(req.la);
    e.region = model_region(req.la);
    e.fmt = model_fmt[e.region];
    expect_cmd.push_back(e);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_sense <= '0;
      rd_retry <= '0;
    end else begin
      if (rd_retry.valid && retry_ack) begin
        push_expect(rd_retry);
        retries_acked <= retries_acked + 1;
        rd_retry <= '0;
      end else if (!rd_retry.valid && (retry_pending.size() != 0)) begin
        rd_retry <= retry_pending.pop_front();
      end
      if (rd_sense.valid && sense_ok) begin
        push_expect(rd_sense);
        reads_accepted <= reads_accepted + 1;
        if (reads_left > 1) begin
          rd_sense <= new_read(rd_slot_t'(rd_sense.slot + 1'b1));
        end else begin
          rd_sense <= '0;
        end
        if (reads_left != 0) begin
          reads_left <= reads_left - 1;
        end
      end else if (!rd_sense.valid && (reads_left != 0)) begin
        rd_sense <= new_read(rd_slot_t'($urandom));
      end
    end
  end

  // Sense commands and results against the accepted reads
  always @(posedge clk) begin
    if (rst_n && mac_cmd_valid && mac_ready && (mac_cmd_op == MOP_SENSE) && (expect_cmd.size() != 0)
        && (expect_cmd[0].cycle + 2 <= cycle)) begin
      expect_t  e;
      ref_set_t refs;
      e = expect_cmd.pop_front();
      refs = model_refs(e.region, e.step);
      if (mac_cmd_row != e.row) begin
        fail($sformatf("line %0d sensed row %0d, expected %0d", e.la, mac_cmd_row, e.row));
      end
      if (mac_cmd_refs != refs) begin
        fail($sformatf("line %0d step %0d refs %h, expected %h", e.la, e.step, mac_cmd_refs, refs));
      end
      e.cycle = cycle;
      expect_res.push_back(e);
      senses_checked <= senses_checked + 1;
    end else if (rst_n && (expect_cmd.size() != 0) && (expect_cmd[0].cycle + 2 <= cycle)
                 && mac_ready) begin
      fail($sformatf(
           "read of line %0d accepted in %0d not on the pins two cycles later or at ready",
           expect_cmd[0].la,
           expect_cmd[0].cycle
           ));
      void'(expect_cmd.pop_front());
    end
    if (rst_n && mac_cmd_valid && mac_ready && (mac_cmd_op == MOP_SENSE)) begin
      if (pace_check && (last_sense_cycle != 0)) begin
        int unsigned gap;
        gap = cycle - last_sense_cycle;
        if (gap > max_sense_gap) max_sense_gap = gap;
        if ((min_sense_gap == 0) || (gap < min_sense_gap)) min_sense_gap = gap;
      end
      last_sense_cycle <= cycle;
    end
  end

  always @(posedge clk) begin
    if (rst_n && mp_sense.valid && (mp_sense.tag.src == SRC_HOST)) begin
      if (expect_res.size() == 0) begin
        fail("host sense result without a command");
      end else begin
        expect_t e;
        e = expect_res.pop_front();
        if (cycle != e.cycle + cfg.timing.t_sense + 1) begin
          fail($sformatf("sense result in %0d for command in %0d", cycle, e.cycle));
        end
        if ((mp_sense.tag.slot != e.slot) || (mp_sense.tag.step != e.step)
            || (mp_sense.tag.fmt != e.fmt)) begin
          fail($sformatf(
               "line %0d region %0d: sense tag %p, expected slot %0d step %0d fmt %0d",
               e.la,
               e.region,
               mp_sense.tag,
               e.slot,
               e.step,
               e.fmt
               ));
        end
        if (mp_sense.levels != level_pattern(e.row, model_refs(e.region, e.step))) begin
          fail("sense levels differ from the macro's");
        end
        results_checked <= results_checked + 1;
      end
    end
  end

  // Line buffer and sequencer stand-ins
  int unsigned jobs_started;
  int unsigned job_start_cycle;
  int unsigned reads_at_job_start;
  int unsigned job_senses;
  int unsigned job_pulses;
  int unsigned job_hold_cycles;
  int unsigned pulse_done_seen;
  la_t last_job_la;
  xlate_t last_job_xl;
  event job_go;

  // Maintenance side of the stand-in: the grants in order, the outcome the
  // next job reports, and the patrol request with its acknowledge
  job_grant_t job_log[$];
  job_grant_t job_now;
  int unsigned maint_started;
  int unsigned reads_at_done;
  int unsigned job_spares;
  logic job_saved;
  logic job_programmed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pv_done <= 1'b0;
    end else if (pv_job.valid) begin
      if (pv_job.kind == JOB_HOST) begin
        if (!lb_job.valid || (pv_job.entry != lb_job.entry)) begin
          fail("job started on an entry that is not the ready one");
        end
        jobs_started <= jobs_started + 1;
        lb_job.valid <= 1'b0;
      end else begin
        maint_started <= maint_started + 1;
      end
      if ((pv_job.kind == JOB_PATROL) != patrol_ack) begin
        fail("patrol acknowledge does not match the patrol grant");
      end
      if (patrol_ack) begin
        patrol <= '0;
      end
      job_start_cycle <= cycle;
      reads_at_job_start <= reads_accepted + retries_acked;
      last_job_la <= pv_job.la;
      last_job_xl <= pv_job.xl;
      job_now <= pv_job;
      job_log.push_back(pv_job);
      ->job_go;
    end else if (patrol_ack) begin
      fail("patrol acknowledged without a grant");
    end
  end

  always @(posedge clk) begin
    if (rst_n && cs_pulse_done) begin
      pulse_done_seen <= pulse_done_seen + 1;
    end
  end

  // Pause points of the stand-in: between its commands, once a command's
  // result or pulse is back, and through its grant wait
  logic job_active;
  logic job_cmd_out;
  logic job_grant_wait;
  logic pause_on;
  int unsigned job_grant_wait_cycles;
  int unsigned job_gap_cycles;
  int unsigned job_cmds_left;

  assign job_pause = '{
          point: pause_on && job_active && !job_cmd_out && (job_cmds_left != 0),
          current_wait: pause_on && job_active && job_grant_wait,
          command: pv_sense.valid || cs_pulse.valid,
          stream: 1'b0
      };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active <= 1'b0;
    end else if (pv_job.valid) begin
      job_active <= 1'b1;
    end else if (pv_done) begin
      job_active <= 1'b0;
    end
  end

  // A reset ends the job where it stands, as it does in the sequencer
  task automatic run_job();
    job_cmd_out <= 1'b0;
    job_grant_wait <= 1'b0;
    job_cmds_left = job_senses + job_pulses;
    for (int i = 0; i < job_senses; i++) begin
      repeat (job_gap_cycles) @(posedge clk);
      pv_sense <= '{
          valid: 1'b1,
          bank: '0,
          row: row_t'(100 + i),
          refs: cfg.verify_lo,
          tag: '{src: SRC_VERIFY, slot: '0, fmt: FMT_T2, step: '0}
      };
      do @(posedge clk); while (rst_n && !(pv_sense_ready && pv_sense.valid));
      pv_sense.valid <= 1'b0;
      job_cmd_out <= 1'b1;
      job_cmds_left = job_cmds_left - 1;
      if (!rst_n) return;
      do @(posedge clk); while (rst_n && !(mp_sense.valid && (mp_sense.tag.src == SRC_VERIFY)));
      job_cmd_out <= 1'b0;
      if (!rst_n) return;
      if (mp_sense.levels != level_pattern(row_t'(100 + i), cfg.verify_lo)) begin
        fail("verify sense levels differ");
      end
    end
    if (job_grant_wait_cycles != 0) begin
      job_grant_wait <= 1'b1;
      repeat (job_grant_wait_cycles) @(posedge clk);
      job_grant_wait <= 1'b0;
      if (!rst_n) return;
    end
    for (int i = 0; i < job_pulses; i++) begin
      repeat (job_gap_cycles) @(posedge clk);
      cs_pulse <= '{
          valid: 1'b1,
          bank: '0,
          row: row_t'(200 + i),
          kind: pulse_kind_e'(i % 3),
          mask: {CELLS / 4{4'b1001}}
      };
      do @(posedge clk); while (rst_n && !(cs_pulse_ready && cs_pulse.valid));
      cs_pulse.valid <= 1'b0;
      job_cmd_out <= 1'b1;
      job_cmds_left = job_cmds_left - 1;
      if (!rst_n) return;
      do @(posedge clk); while (rst_n && !cs_pulse_done);
      job_cmd_out <= 1'b0;
      if (!rst_n) return;
    end
    repeat (job_hold_cycles) @(posedge clk);
    if (!rst_n) return;
    pv_done <= 1'b1;
    reads_at_done = reads_accepted + retries_acked;
    job_result <= '{
        valid: 1'b1,
        kind: job_now.kind,
        bank: job_now.xl.bank,
        la: job_now.la,
        slot: job_now.xl.slot,
        programmed: job_programmed,
        spares: RERUN_W'(job_spares),
        src_uncorr: 1'b0,
        saved: job_saved,
        write_fail: 1'b0
    };
    @(posedge clk);
    pv_done <= 1'b0;
    job_result <= '0;
    job_spares <= 0;
    job_saved <= 1'b0;
  endtask

  initial begin
    forever begin
      @(job_go);
      run_job();
    end
  end

  // Grants of one watched row while REWRITE is valid, and the wait from each
  // job's done to the decision of the next read
  row_t watch_row;
  int unsigned watch_grants;
  int unsigned done_cycle;
  int unsigned read_wait;
  logic read_after_done;

  always @(posedge clk) begin
    if (rst_n && arb_sense.valid && rewrite_valid && (arb_sense.row == watch_row)) begin
      watch_grants <= watch_grants + 1;
    end
    if (rst_n && pv_done) begin
      done_cycle <= cycle;
      read_after_done <= 1'b1;
    end else if (rst_n && read_after_done && rd_sense.valid && sense_ok) begin
      read_wait <= cycle - done_cycle;
      read_after_done <= 1'b0;
    end
  end

  // Reads lent by the running job, counted between two of its commands. Every
  // lent read outside a grant wait must find the count below PAUSE_READS as
  // the register is in its decision cycle.
  int unsigned lent_total;
  int unsigned lent_in_wait;
  int unsigned lent_run;
  logic lend_seen;

  assign lend_seen = job_active && ((rd_sense.valid && sense_ok) || retry_ack);

  always @(posedge clk) begin
    if (!rst_n) begin
      lent_run <= 0;
    end else begin
      if (arb_lend != lend_seen) begin
        fail("lent-read event differs from the reads granted during the job");
      end
      if (lend_seen && !job_pause.point) begin
        fail("read granted during the job outside a pause point");
      end
      if (lend_seen && !job_pause.current_wait && (lent_run >= cfg.pause_reads)) begin
        fail($sformatf("read lent with %0d already lent, PAUSE_READS %0d", lent_run,
                       cfg.pause_reads));
      end
      if ((pv_sense.valid && pv_sense_ready) || (cs_pulse.valid && cs_pulse_ready) || pv_job.valid) begin
        lent_run <= 0;
      end else if (lend_seen) begin
        lent_run <= lent_run + 1;
      end
      if (lend_seen) begin
        if (job_pause.current_wait) lent_in_wait <= lent_in_wait + 1;
        else lent_total <= lent_total + 1;
      end
      if (arb_paused && !job_active) begin
        fail("paused status without a running job");
      end
    end
  end

  // Register access through the side door
  // Stimulus changes at the falling edge, so the access phase spans one rising edge
  task automatic reg_write(logic [APB_ADDR_W-1:2] addr, logic [31:0] data, output logic err);
    @(negedge clk);
    reg_wr   = '{write: 1'b1, addr: addr, wdata: data};
    reg_addr = addr;
    @(posedge clk);
    err = wl_wr_err | ref_wr_err;
    @(negedge clk);
    reg_wr = '0;
  endtask

  task automatic reg_read(logic [APB_ADDR_W-1:2] addr, output logic [31:0] data, output logic hit);
    @(negedge clk);
    reg_addr = addr;
    #1;
    data = wl_hit ? wl_rdata : ref_rdata;
    hit  = wl_hit | ref_hit;
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    reads_left <= 0;
    retry_pending.delete();
    expect_cmd.delete();
    expect_res.delete();
    lb_job <= '0;
    lb_full <= 1'b0;
    dec_ready <= 1'b1;
    pv_sense <= '0;
    cs_pulse <= '0;
    pause_on <= 1'b1;
    job_cmd_out <= 1'b0;
    job_grant_wait <= 1'b0;
    job_grant_wait_cycles = 0;
    job_gap_cycles = 0;
    job_cmds_left = 0;
    job_result <= '0;
    region_cmd <= '0;
    patrol <= '0;
    job_spares <= 0;
    job_saved <= 1'b0;
    job_programmed <= 1'b1;
    job_log.delete();
    pv_prog = '0;
    pv_region <= '0;
    reg_wr   = '0;
    reg_addr = '0;
    read_la_use_fixed <= 1'b0;
    pace_check <= 1'b0;
    mac_drop_on <= 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    reads_accepted <= 0;
    retries_acked <= 0;
    senses_checked <= 0;
    results_checked <= 0;
    jobs_started <= 0;
    maint_started <= 0;
    pulses_seen <= 0;
    pulse_done_seen <= 0;
    held_senses <= 0;
    held_pulses <= 0;
    job_senses <= 1;
    job_pulses <= 0;
    job_hold_cycles <= 4;
    last_sense_cycle <= 0;
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_idle();
    int unsigned limit;
    limit = cycle + TIMEOUT;
    do
      @(posedge clk);
    while (((reads_left != 0) || rd_sense.valid || rd_retry.valid || (expect_cmd.size() != 0) ||
            (expect_res.size() != 0) || !arb_idle || !mp_idle) && (cycle < limit));
    if (cycle >= limit) begin
      $display("DEBUG reads_left %0d rd %b retry %b cmd %0d res %0d arb_idle %b mp_idle %b sense_ok %b maint %b first %b job %b busy %b",
        reads_left, rd_sense.valid, rd_retry.valid, expect_cmd.size(), expect_res.size(), arb_idle, mp_idle, sense_ok, maint.valid, maint_first, lb_job.valid, u_op_arb.job_busy_q);
      fail("timeout waiting for idle");
    end
  endtask

  task automatic wait_up();
    do @(posedge clk); while (!issue_ok);
  endtask

  // Tests
  task automatic test_pwrup(int unsigned t_pwrup, int unsigned macro_cycles);
    int unsigned release_cycle;
    cfg = default_cfg();
    cfg.timing.t_pwrup = 8'(t_pwrup);
    mac_pwrup_cycles = macro_cycles;
    apply_reset();
    release_cycle = cycle;
    reads_left <= 1;
    wait_idle();
    if (mac_first_cmd <= release_cycle + t_pwrup) begin
      fail($sformatf(
           "first command %0d cycles after reset, power-up wait %0d",
           mac_first_cmd - release_cycle,
           t_pwrup
           ));
    end
    if (mac_first_cmd <= release_cycle + macro_cycles) begin
      fail("first command before the macro was ready");
    end
    $display("pwrup t_pwrup=%0d macro=%0d: first command %0d cycles after reset", t_pwrup,
             macro_cycles, mac_first_cmd - release_cycle);
    mac_pwrup_cycles = 5;
  endtask

  task automatic test_pacing(int unsigned t_sense, int unsigned count);
    int unsigned first;
    cfg = default_cfg();
    cfg.timing.t_sense = 4'(t_sense);
    apply_reset();
    wait_up();
    first = cycle;
    pace_check <= 1'b1;
    min_sense_gap = 0;
    max_sense_gap = 0;
    reads_left <= count;
    wait_idle();
    pace_check <= 1'b0;
    if ((min_sense_gap != t_sense + 1) || (max_sense_gap != t_sense + 1)) begin
      fail($sformatf(
           "tSENSE %0d: sense spacing %0d..%0d, expected %0d",
           t_sense,
           min_sense_gap,
           max_sense_gap,
           t_sense + 1
           ));
    end
    if (senses_checked != count || results_checked != count) begin
      fail($sformatf(
           "pacing: %0d senses and %0d results of %0d", senses_checked, results_checked, count));
    end
    $display("pacing tSENSE=%0d: %0d reads, spacing %0d..%0d cycles", t_sense, count,
             min_sense_gap, max_sense_gap);
  endtask

  // ARREADY must not wait on ARVALID: toggle the read valid inside a cycle and
  // compare the acceptance, with a job ready, a retry waiting and neither
  task automatic test_sense_ok_path();
    int unsigned compared;
    compared = 0;
    cfg = default_cfg();
    apply_reset();
    wait_up();
    for (int n = 0; n < 60; n++) begin
      logic ok_with;
      logic ok_without;
      @(negedge clk);
      lb_job   = (n % 3 == 1) ? '{valid: 1'b1, entry: 2'd0, la: la_t'(n), partial: 1'b0} : '0;
      rd_retry = (n % 5 == 2) ? '{valid: 1'b1, slot: '0, la: la_t'(n), step: 4'd1} : '0;
      rd_sense = '{valid: 1'b1, slot: '0, la: la_t'(n), step: '0};
      #1;
      ok_with = sense_ok;
      rd_sense.valid = 1'b0;
      #1;
      ok_without = sense_ok;
      if (ok_with != ok_without) begin
        fail("read acceptance depends on the read valid");
      end
      compared++;
      rd_retry = '0;
      lb_job   = '0;
    end
    $display("sense-ok path: acceptance equal with and without the read valid in %0d cycles",
             compared);
  endtask

  // The macro drops mac_ready on its own between commands and right when a sense
  // or a pulse is due: commands wait for it, and capture and pulse timing start
  // from the real issue
  task automatic test_ready_drops(int unsigned reads, int unsigned jobs);
    cfg = default_cfg();
    apply_reset();
    wait_up();
    mac_drop_on <= 1'b1;
    job_senses <= 2;
    job_pulses <= 6;
    job_hold_cycles <= 0;
    reads_left <= reads;
    for (int j = 0; j < jobs; j++) begin
      repeat ($urandom_range(200, 20)) @(posedge clk);
      lb_job <= '{valid: 1'b1, entry: lb_idx_t'(j), la: la_t'(60 + j), partial: 1'b0};
      do @(posedge clk); while (jobs_started != j + 1);
    end
    wait_idle();
    mac_drop_on <= 1'b0;
    if (senses_checked != reads || results_checked != reads) begin
      fail($sformatf(
           "ready drops: %0d senses and %0d results of %0d", senses_checked, results_checked, reads
           ));
    end
    if (pulses_seen != 6 * jobs || pulse_done_seen != 6 * jobs) begin
      fail($sformatf(
           "ready drops: %0d pulses, %0d done pulses of %0d", pulses_seen, pulse_done_seen, 6 * jobs
           ));
    end
    if (held_senses == 0 || held_pulses == 0) begin
      fail($sformatf(
           "ready drops held %0d senses and %0d pulses, both must be seen", held_senses, held_pulses
           ));
    end
    $display("ready drops: %0d reads, %0d pulses, %0d senses and %0d pulses held for ready", reads,
             pulses_seen, held_senses, held_pulses);
  endtask

  // Reset in the middle of a SET pulse with reads queued behind the job
  task automatic test_reset_mid_pulse();
    int unsigned release_cycle;
    cfg = default_cfg();
    cfg.timing.t_set = 8'd200;
    apply_reset();
    wait_up();
    job_senses <= 0;
    job_pulses <= 2;
    lb_job <= '{valid: 1'b1, entry: 2'd1, la: la_t'(40), partial: 1'b0};
    reads_left <= 50;
    do @(posedge clk); while (!(mac_pulse_en && (mac_cmd_kind == PK_SET)));
    repeat (17) @(posedge clk);
    #3;
    rst_n = 1'b0;
    #1;
    if (mac_pulse_en || mac_cmd_valid || issue_ok || sense_ok || pv_sense_ready || cs_pulse_ready)
    begin
      fail("pulse enable, command or a ready still high after reset asserted");
    end
    apply_reset();
    release_cycle = cycle;
    reads_left <= 20;
    wait_idle();
    if (mac_first_cmd <= release_cycle + cfg.timing.t_pwrup) begin
      fail("command inside the power-up wait after a reset in mid-pulse");
    end
    if (senses_checked != 20) begin
      fail($sformatf("%0d of 20 reads after the reset", senses_checked));
    end
    $display("reset in mid-pulse: enable cleared at once, %0d reads after the power-up wait",
             senses_checked);
  endtask

  // A write merges into the chosen entry between decision and grant: the job
  // must not start on it, and must start once the entry is ready again
  task automatic test_job_cancel();
    cfg = default_cfg();
    apply_reset();
    wait_up();
    lb_job <= '{valid: 1'b1, entry: 2'd2, la: la_t'(321), partial: 1'b0};
    do @(posedge clk); while (!pre_valid);
    lb_job.valid <= 1'b0;
    @(posedge clk);
    if (pv_job.valid || lb_start_valid) begin
      fail("job started on an entry that stopped being ready");
    end
    repeat (10) @(posedge clk);
    if (jobs_started != 0) begin
      fail("job started while its entry was not ready");
    end
    lb_job.valid <= 1'b1;
    repeat (10) @(posedge clk);
    if (jobs_started != 1) begin
      fail("job did not start once its entry was ready again");
    end
    wait_idle();
    $display("job cancel: grant dropped when the entry stopped being ready, started later");
  endtask

  task automatic test_retry();
    cfg = default_cfg();
    cfg.ladder_steps = 4'd3;
    cfg.ladder[0] = '{d2: 6'sd3, d1: -6'sd2, d0: 6'sd1};
    cfg.ladder[1] = '{d2: 6'sd31, d1: -6'sd32, d0: 6'sd5};
    cfg.ladder[2] = '{d2: -6'sd7, d1: 6'sd7, d0: -6'sd17};
    apply_reset();
    wait_up();
    reads_left <= 30;
    repeat (20) @(posedge clk);
    for (int s = 1; s <= 3; s++) begin
      retry_pending.push_back('{valid: 1'b1, slot: rd_slot_t'(s), la: la_t'(1000 * s),
                              step: ladder_step_t'(s)});
    end
    wait_idle();
    if (retries_acked != 3) begin
      fail($sformatf("%0d retries acknowledged of 3", retries_acked));
    end
    $display("retry: %0d retries and %0d reads sensed with ladder references", retries_acked,
             reads_accepted);
  endtask

  task automatic test_run_limit(int unsigned limit);
    int unsigned reads_before;
    cfg = default_cfg();
    cfg.read_run_limit = 8'(limit);
    apply_reset();
    wait_up();
    reads_left <= 100000;
    repeat (30) @(posedge clk);
    reads_before = reads_accepted + retries_acked;
    lb_job <= '{valid: 1'b1, entry: 2'd1, la: la_t'(77), partial: 1'b0};
    job_pulses <= 3;
    repeat ((limit + 3) * 10 + 40) @(posedge clk);
    if (limit == 0) begin
      if (jobs_started != 0) begin
        fail("job started in a saturating read stream with READ_RUN_LIMIT 0");
      end
      reads_left <= 0;
      repeat (30) @(posedge clk);
      if (jobs_started != 1) begin
        fail("job did not start once reads stopped");
      end
    end else begin
      if (jobs_started != 1) begin
        fail("job did not start after READ_RUN_LIMIT reads");
      end else if (reads_at_job_start - reads_before != limit) begin
        fail($sformatf(
             "job passed over by %0d reads, limit %0d", reads_at_job_start - reads_before, limit));
      end
      if (last_job_la != 77 || last_job_xl.row != model_row(77)) begin
        fail("job carries the wrong line or translation");
      end
      reads_left <= 0;
    end
    wait_idle();
    if (limit == 0) begin
      $display("run limit 0: no job in a saturating stream, job once reads stopped");
    end else begin
      $display("run limit %0d: job after %0d reads, %0d pulses in the job", limit,
               reads_at_job_start - reads_before, pulses_seen);
    end
  endtask

  // Reset with lending at the given PAUSE_READS, and the job shape of the
  // pause tests: three senses and four pulses, no hold, a three-cycle gap
  task automatic start_pause_config(input logic [7:0] pause_reads);
    cfg = default_cfg();
    cfg.pause_reads = pause_reads;
    apply_reset();
    wait_up();
    job_senses <= 3;
    job_pulses <= 4;
    job_hold_cycles <= 0;
    job_gap_cycles = 3;
  endtask

  // A job with idle cycles before each command lends exactly PAUSE_READS reads
  // in each gap of a saturating stream, and more while it waits for a grant
  task automatic test_pause(int unsigned limit, int unsigned wait_cycles);
    int unsigned commands;
    int unsigned limit_cycle;
    start_pause_config(8'(limit));
    job_grant_wait_cycles = wait_cycles;
    commands = 7;
    reads_left <= 100000;
    repeat (20) @(posedge clk);
    lent_total = 0;
    lent_in_wait = 0;
    lb_job <= '{valid: 1'b1, entry: 2'd2, la: la_t'(91), partial: 1'b0};
    limit_cycle = cycle + TIMEOUT;
    do @(posedge clk); while ((jobs_started == 0) && (cycle < limit_cycle));
    do @(posedge clk); while (!pv_done && (cycle < limit_cycle));
    if (!pv_done) fail("job did not complete in a saturating read stream");
    stop_reads();
    wait_idle();
    if (limit == 0) begin
      if (lent_total + lent_in_wait != 0) begin
        fail($sformatf("%0d reads lent with PAUSE_READS 0", lent_total + lent_in_wait));
      end
    end else begin
      if (wait_cycles == 0 && lent_total != limit * commands) begin
        fail($sformatf("%0d reads lent over %0d commands, PAUSE_READS %0d", lent_total, commands,
                       limit));
      end
      if (lent_in_wait + 1 < wait_cycles / (int'(cfg.timing.t_sense) + 1)) begin
        fail($sformatf("%0d reads lent in a grant wait of %0d cycles", lent_in_wait,
                       wait_cycles));
      end
    end
    $display("pause reads %0d, grant wait %0d: %0d reads lent between commands, %0d in the wait",
             limit, wait_cycles, lent_total, lent_in_wait);
  endtask

  // PAUSE_READS lowered and then cleared while the job lends: the count is
  // compared with the register as it is, so neither change stalls the job
  task automatic test_pause_write();
    int unsigned limit_cycle;
    int unsigned lent_before;
    start_pause_config(8'd4);
    reads_left <= 100000;
    repeat (20) @(posedge clk);
    lent_total = 0;
    lent_in_wait = 0;
    lb_job <= '{valid: 1'b1, entry: 2'd3, la: la_t'(92), partial: 1'b0};
    limit_cycle = cycle + TIMEOUT;
    do @(posedge clk); while ((lent_total < 2) && (cycle < limit_cycle));
    @(negedge clk);
    cfg.pause_reads = 8'd1;
    do @(posedge clk); while ((lent_total < 6) && (cycle < limit_cycle));
    @(negedge clk);
    cfg.pause_reads = 8'd0;
    lent_before = lent_total;
    do @(posedge clk); while (!pv_done && (cycle < limit_cycle));
    if (!pv_done) fail("job did not complete after PAUSE_READS was lowered and cleared");
    if (lent_total != lent_before) begin
      fail($sformatf("%0d reads lent after PAUSE_READS was cleared", lent_total - lent_before));
    end
    stop_reads();
    wait_idle();
    $display("pause reads written in the job: lowered to 1 and cleared, %0d reads lent",
             lent_total);
  endtask

  // A patrol save of slot 300 with reads waiting behind it, up to the start of
  // its restore
  task automatic start_pause_restore(output slot_t visit, output la_t restore_la,
                                     output int unsigned limit_cycle);
    cfg = default_cfg();
    cfg.gap_interval = '0;
    cfg.pause_reads = 8'd2;
    apply_reset();
    wait_up();
    map_setup(la_t'(40), slot_t'(7000));
    cfg.host_en = 1'b1;
    visit = slot_t'(300);
    restore_la = model_slot_la(visit);
    watch_row <= model_slot_row(visit);
    job_senses <= 3;
    job_pulses <= 3;
    job_hold_cycles <= 0;
    job_gap_cycles = 3;
    job_saved <= 1'b1;
    patrol <= '{valid: 1'b1, bank: '0, slot: visit, rewrite_all: 1'b0, migrating: 1'b0};
    wait_jobs(1);
    job_saved <= 1'b0;
    reads_left <= 100000;
    limit_cycle = cycle + TIMEOUT;
    do @(posedge clk); while ((maint_started != 2) && (cycle < limit_cycle));
    if (job_now.kind != JOB_RESTORE) fail($sformatf("%s after a save", job_now.kind.name()));
  endtask

  // A restore lends to other reads, but a retry and an AR of its own line wait
  // for it, and the AR holds the channel behind it
  task automatic test_pause_restore();
    slot_t visit;
    la_t restore_la;
    int unsigned limit_cycle;
    int unsigned retries_before;
    int unsigned lent_before;
    start_pause_restore(visit, restore_la, limit_cycle);
    watch_grants <= 0;
    lent_total = 0;
    retries_before = retries_acked;
    retry_pending.push_back('{valid: 1'b1, slot: rd_slot_t'(5), la: restore_la, step: 3'd1});
    do @(posedge clk); while ((lent_total < 3) && !pv_done && (cycle < limit_cycle));
    if (retries_acked != retries_before) fail("retry of the line under restore lent by the restore");
    if (lent_total < 3) fail("held retry stopped the restore from lending to other reads");
    @(negedge clk);
    read_la_fixed = restore_la;
    read_la_use_fixed <= 1'b1;
    do @(posedge clk); while (!rd_sense.valid || (rd_sense.la != restore_la));
    lent_before = lent_total;
    do @(posedge clk); while (!pv_done && (cycle < limit_cycle));
    if (!pv_done) fail("restore did not complete");
    if (lent_total != lent_before) fail("read lent past an AR held for the restore's line");
    if (watch_grants != 0) fail("line under restore sensed during the restore");
    if (retries_acked != retries_before) fail("retry of the line under restore before its end");
    stop_reads();
    read_la_use_fixed <= 1'b0;
    wait_idle();
    if (retries_acked != retries_before + 1) fail("held retry not granted after the restore");
    $display("pause in a restore: %0d reads lent, its line's retry and AR held to its end",
             lent_before);
  endtask

  task automatic test_full_buffer();
    int unsigned reads_before;
    cfg = default_cfg();
    cfg.read_run_limit = 8'd0;
    apply_reset();
    wait_up();
    lb_full <= 1'b1;
    reads_left <= 100000;
    repeat (100) @(posedge clk);
    if (reads_accepted < 9) begin
      fail("full line buffer without a ready job stopped reads");
    end
    reads_before = reads_accepted;
    lb_job <= '{valid: 1'b1, entry: 2'd3, la: la_t'(5), partial: 1'b1};
    repeat (20) @(posedge clk);
    if (jobs_started != 1) begin
      fail("full line buffer with a ready job did not start it");
    end else if (reads_at_job_start - reads_before > 1) begin
      fail($sformatf(
           "%0d reads passed a job with the buffer full", reads_at_job_start - reads_before));
    end
    lb_full <= 1'b0;
    reads_left <= 0;
    wait_idle();
    $display("full buffer: reads continue without a job, job next when ready (%0d reads passed)",
             reads_at_job_start - reads_before);
  endtask

  task automatic test_map_sync();
    int unsigned reads_before;
    cfg = default_cfg();
    cfg.read_run_limit = 8'd1;
    cfg.map_sync = 1'b1;
    cfg.map_ack = 16'd1;
    apply_reset();
    wait_up();
    lb_full <= 1'b1;
    lb_job <= '{valid: 1'b1, entry: 2'd0, la: la_t'(9), partial: 1'b0};
    reads_left <= 100000;
    repeat (300) @(posedge clk);
    if (jobs_started != 0) begin
      fail("job started while MAP_SYNC holds it");
    end
    if (reads_accepted < 25) begin
      fail($sformatf("reads stalled behind a held job (%0d)", reads_accepted));
    end
    reads_before = reads_accepted;
    cfg.map_ack  = 16'd0;
    repeat (20) @(posedge clk);
    if (jobs_started != 1) begin
      fail("job did not start after MAP_ACK");
    end else if (reads_at_job_start - reads_before > 1) begin
      fail("reads passed the released job");
    end
    lb_full <= 1'b0;
    reads_left <= 0;
    wait_idle();
    $display("map sync: %0d reads while held, job after MAP_ACK", reads_before);
  endtask

  task automatic test_credit();
    cfg = default_cfg();
    apply_reset();
    wait_up();
    dec_ready <= 1'b0;
    reads_left <= 5;
    lb_job <= '{valid: 1'b1, entry: 2'd2, la: la_t'(3), partial: 1'b1};
    repeat (50) @(posedge clk);
    if ((reads_accepted != 0) || (jobs_started != 0)) begin
      fail("grant without decoder credit");
    end
    dec_ready <= 1'b1;
    wait_idle();
    if (jobs_started != 1 || reads_accepted != 5) begin
      fail("grants missing after credit returned");
    end
    dec_ready <= 1'b0;
    lb_job <= '{valid: 1'b1, entry: 2'd1, la: la_t'(4), partial: 1'b0};
    repeat (20) @(posedge clk);
    if (jobs_started != 2) begin
      fail("full-line job waited for decoder credit");
    end
    dec_ready <= 1'b1;
    wait_idle();
    $display("credit: no grant without decoder room, full-line job without it");
  endtask

  task automatic test_translation(int unsigned maps, int unsigned reads_per_map);
    logic err;
    logic [31:0] data;
    logic hit;
    int unsigned retired_checked;
    retired_checked = 0;
    cfg = default_cfg();
    apply_reset();
    wait_up();
    for (int m = 0; m < maps; m++) begin
      int unsigned gap;
      int unsigned entries;
      cfg.host_en = 1'b0;
      @(posedge clk);
      // start and gap, with the ends of the gap range now and then
      case (m % 4)
        0: gap = $urandom_range(LINES, 0);
        1: gap = 0;
        2: gap = LINES;
        default: gap = $urandom_range(LINES, 0);
      endcase
      model_start = la_t'($urandom);
      model_gap   = slot_t'(gap);
      reg_write(RA_START, 32'(model_start), err);
      if (err) fail("START write refused");
      reg_write(RA_GAP, 32'(gap), err);
      if (err) fail("GAP write refused");
      for (int r = 0; r < REGIONS; r++) begin
        model_fmt[r] = fmt_e'($urandom_range(1, 0));
        reg_write(RA_REGION0 + 10'(r), 32'(model_fmt[r]), err);
        if (err) fail("REGION write refused");
      end
      // retirement table: clear, then fill some entries with distinct slots and spares
      for (int i = 0; i < SPARES; i++) begin
        model_retire_valid[i] = 1'b0;
        reg_write(RA_RETIRE0 + 10'(i), 32'(0), err);
      end
      if (m == 0) begin
        reg_write(RA_SPARE_PTR, 32'd100, err);
        reg_read(RA_SPARE_PTR, data, hit);
        if (!hit || data != 32'(SPARES)) fail($sformatf("SPARE_PTR 100 stored as %0d", data));
        reg_write(RA_SPARE_PTR, 32'd17, err);
        reg_read(RA_SPARE_PTR, data, hit);
        if (!hit || data != 32'd17) fail("SPARE_PTR readback");
      end
      // every spare claimed, so any of them may take an entry
      reg_write(RA_SPARE_PTR, 32'(SPARES), err);
      if (err) fail("SPARE_PTR write refused");
      entries = $urandom_range(SPARES, 0);
      for (int i = 0; i < entries; i++) begin
        slot_t slot;
        logic [SPARE_W-1:0] spare;
        logic clash;
        do begin
          slot  = slot_t'($urandom_range(LINES, 0));
          clash = (slot == model_gap);
          for (int k = 0; k < i; k++) begin
            clash |= (model_retire_slot[k] == slot);
          end
        end while (clash);
        spare = SPARE_W'((i * 37 + m) % SPARES);
        model_retire_valid[i] = 1'b1;
        model_retire_slot[i] = slot;
        model_retire_spare[i] = spare;
        reg_write(RA_RETIRE0 + 10'(i), {1'b1, 9'b0, spare, slot}, err);
        if (err) fail("retirement write refused");
      end
      // out-of-range values are stored as the nearest legal one
      if (m == 0) begin
        reg_write(RA_GAP, 32'h0000_ffff, err);
        reg_read(RA_GAP, data, hit);
        if (!hit || data != 32'(LINES)) fail($sformatf("GAP 0xffff stored as %0d", data));
        reg_write(RA_REWRITE, 32'h8000_1234, err);
        reg_read(RA_REWRITE, data, hit);
        if (err || !hit || data != 32'h8000_1234) fail("REWRITE readback");
        reg_write(RA_REWRITE, 32'h0000_1234, err);
        reg_write(RA_GAP, 32'(model_gap), err);
      end
      // readback
      reg_read(RA_START, data, hit);
      if (!hit || data != 32'(model_start)) fail("START readback");
      reg_read(RA_GAP, data, hit);
      if (!hit || data != 32'(model_gap)) fail("GAP readback");
      for (int r = 0; r < REGIONS; r++) begin
        reg_read(RA_REGION0 + 10'(r), data, hit);
        if (!hit || data != 32'(model_fmt[r])) begin
          fail($sformatf("REGION%0d readback %h, expected %0d", r, data, model_fmt[r]));
        end
      end
      if (entries != 0) begin
        reg_read(RA_RETIRE0, data, hit);
        if (!hit || data != {1'b1, 9'b0, model_retire_spare[0], model_retire_slot[0]}) begin
          fail("RETIRE0 readback");
        end
      end
      cfg.host_en = 1'b1;
      reg_write(RA_START, 32'(0), err);
      if (!err) fail("map write with host access on was not refused");
      // reads: random lines and lines that land on retired slots
      read_la_use_fixed <= 1'b1;
      for (int n = 0; n < reads_per_map; n++) begin
        la_t la;
        if (n < 2) begin
          // the lines whose rotated slot sits just below and exactly at GAP
          la = la_t'((int'(model_gap) - n - int'(model_start) + 2 * LINES) % LINES);
        end else if ((n < 4) && (model_gap < slot_t'(LINES - 1024))) begin
          // the last line of a region at or past GAP, which the gap shifts into the first slot
          // of the next region
          int unsigned last;
          last = $urandom_range(REGIONS - 1, (int'(model_gap) + 1024) / 1024) * 1024 - 1;
          la = la_t'((int'(last) - int'(model_start) + 2 * LINES) % LINES);
          if (model_region(la) != region_t'((last + 1) / 1024)) begin
            fail($sformatf("model puts line %0d in region %0d", la, model_region(la)));
          end
        end else if ((n % 2 == 1) && (entries != 0)) begin
          int unsigned k;
          slot_t slot;
          k = $urandom_range(entries - 1, 0);
          slot = model_retire_slot[k];
          la = la_t'((int'(slot) - ((slot > model_gap) ? 1 : 0) - int'(model_start) + 2 * LINES)
                     % LINES);
          retired_checked++;
        end else begin
          la = la_t'($urandom);
        end
        read_la_fixed <= la;
        reads_left <= 1;
        do @(posedge clk); while (reads_left != 0);
      end
      read_la_use_fixed <= 1'b0;
      wait_idle();
    end
    $display("translation: %0d maps, %0d reads checked against the model (%0d on retired slots)",
             maps, maps * reads_per_map, retired_checked);
  endtask

  task automatic test_pulses();
    cfg = default_cfg();
    cfg.timing.t_reset = 8'd1;
    cfg.timing.t_set = 8'd255;
    cfg.timing.t_pset = 8'd7;
    apply_reset();
    wait_up();
    job_senses <= 2;
    job_pulses <= 6;
    job_hold_cycles <= 0;
    lb_job <= '{valid: 1'b1, entry: 2'd0, la: la_t'(12), partial: 1'b0};
    reads_left <= 200;
    wait_idle();
    if (pulses_seen != 6 || pulse_done_seen != 6) begin
      fail($sformatf("pulses %0d, done pulses %0d, expected 6", pulses_seen, pulse_done_seen));
    end
    $display("pulses: %0d pulses of widths 1, 255, 7 with exact enables", pulses_seen);
  endtask

  task automatic test_references();
    logic [31:0] data;
    logic hit;
    int unsigned run;
    cfg = default_cfg();
    cfg.age_thresh[0] = 16'd4;
    cfg.age_thresh[1] = 16'd9;
    cfg.age_thresh[2] = 16'd30;
    cfg.wear_thresh[0] = 24'd1;
    cfg.wear_thresh[1] = 24'd3;
    cfg.wear_thresh[2] = 24'd6;
    for (int i = 0; i < REF_TABLE_ENTRIES; i++) begin
      cfg.ref_table[i] = '{r2: 6'(40 + i), r1: 6'(20 + i), r0: 6'(2 * i)};
    end
    cfg.ref_table[15] = '{r2: 6'd63, r1: 6'd1, r0: 6'd0};
    cfg.ladder[0] = '{d2: 6'sd5, d1: -6'sd5, d0: 6'sd3};
    cfg.ladder[3] = '{d2: 6'sd31, d1: -6'sd32, d0: -6'sd1};
    cfg.ladder[7] = '{d2: -6'sd32, d1: 6'sd31, d0: 6'sd31};
    cfg.epoch_shift = 5'd31;
    apply_reset();
    wait_up();
    // program counts: region r gets r % 8 programs
    for (int r = 0; r < REGIONS; r++) begin
      for (int k = 0; k < r % 8; k++) begin
        @(negedge clk);
        pv_prog = '{valid: 1'b1, region: region_t'(r)};
        model_pcount[r]++;
      end
    end
    @(negedge clk);
    pv_prog = '0;
    // ages: run the epoch fast for a while, then freeze it
    run = 100 + $urandom_range(200, 0);
    cfg.epoch_shift = 5'd3;
    repeat (run) @(posedge clk);
    cfg.epoch_shift = 5'd31;
    repeat (2) @(posedge clk);
    for (int r = 0; r < REGIONS; r++) begin
      reg_read(RA_AGE0 + 10'(r), data, hit);
      model_age[r] = data;
      if (!hit) fail("AGE not mapped");
      if ((data + 1 < run / 8) || (data > run / 8 + 1)) begin
        fail($sformatf("region %0d age %0d after %0d cycles at 8 cycles an epoch", r, data, run));
      end
      reg_read(RA_PCOUNT0 + 10'(r), data, hit);
      if (!hit || data != model_pcount[r]) begin
        fail($sformatf("region %0d program count %0d, expected %0d", r, data, model_pcount[r]));
      end
    end
    // put one age threshold exactly on the age, so the compare at equality is seen
    cfg.age_thresh[0] = 16'(model_age[0] - 5);
    cfg.age_thresh[1] = 16'(model_age[0]);
    cfg.age_thresh[2] = 16'(model_age[0] + 1);
    repeat (2 * REGIONS + 4) @(posedge clk);
    // step 0 reads of every region, then ladder steps through retries
    read_la_use_fixed <= 1'b1;
    for (int r = 0; r < REGIONS; r++) begin
      read_la_fixed <= la_t'(r * 1024 + 5);
      reads_left <= 1;
      do @(posedge clk); while (reads_left != 0);
      pv_region <= region_t'(r);
      @(negedge clk);
      if (pv_codes != model_refs(region_t'(r), '0)) begin
        fail($sformatf("sequencer codes of region %0d", r));
      end
    end
    read_la_use_fixed <= 1'b0;
    wait_idle();
    for (int r = 0; r < REGIONS; r++) begin
      for (int s = 1; s <= 8; s++) begin
        retry_pending.push_back('{valid: 1'b1, slot: rd_slot_t'(s - 1), la: la_t'(r * 1024 + 9),
                                step: ladder_step_t'(s)});
      end
      wait_idle();
    end
    // age saturation
    cfg.epoch_shift = 5'd0;
    repeat (70000) @(posedge clk);
    reg_read(RA_AGE0 + 10'd7, data, hit);
    if (data != 32'hffff) begin
      fail($sformatf("age did not saturate (%h)", data));
    end
    $display("references: %0d regions at step 0 and 8 ladder steps, ages saturate at %h", REGIONS,
             data);
  endtask


  // Maintenance jobs

  // Stops the read stream away from the clock edge, where the driver counts it down
  task automatic stop_reads();
    @(negedge clk);
    reads_left <= 0;
  endtask

  task automatic map_setup(la_t start, slot_t gap);
    logic err;
    cfg.host_en = 1'b0;
    @(posedge clk);
    model_start = start;
    model_gap = gap;
    reg_write(RA_START, 32'(start), err);
    if (err) fail("START write refused");
    reg_write(RA_GAP, 32'(gap), err);
    if (err) fail("GAP write refused");
  endtask

  task automatic retire_setup(int entry, slot_t slot, int spare);
    logic err;
    model_retire_valid[entry] = 1'b1;
    model_retire_slot[entry] = slot;
    model_retire_spare[entry] = SPARE_W'(spare);
    reg_write(RA_RETIRE0 + 10'(entry), {1'b1, 9'b0, SPARE_W'(spare), slot}, err);
    if (err) fail("retirement write refused");
  endtask

  task automatic host_job(lb_idx_t entry, la_t la);
    int unsigned jobs_before;
    jobs_before = jobs_started;
    lb_job <= '{valid: 1'b1, entry: entry, la: la, partial: 1'b0};
    do @(posedge clk); while (jobs_started == jobs_before);
    do @(posedge clk); while (!pv_done);
    @(posedge clk);
  endtask

  task automatic wait_jobs(int unsigned count);
    int unsigned limit;
    limit = cycle + TIMEOUT;
    while ((job_log.size() < count) && (cycle < limit)) @(posedge clk);
    if (job_log.size() < count) fail($sformatf("%0d jobs granted, %0d expected", job_log.size(),
                                               count));
    do @(posedge clk); while (!arb_idle && (cycle < limit));
  endtask

  function automatic void check_xlate(string what, xlate_t xl, slot_t slot, fmt_e fmt);
    if ((xl.slot != slot) || (xl.row != model_slot_row(slot))
        || (xl.region != model_slot_region(slot)) || (xl.fmt != fmt)) begin
      fail($sformatf("%s: %p, expected slot %0d row %0d region %0d fmt %0d", what, xl, slot,
                     model_slot_row(slot), model_slot_region(slot), fmt));
    end
  endfunction

  function automatic void check_move(job_grant_t job);
    slot_t src;
    src = (model_gap == 0) ? slot_t'(LINES) : model_gap - 1'b1;
    if (job.kind != JOB_MOVE) begin
      fail($sformatf("job %s granted where a gap move is due", job.kind.name()));
      return;
    end
    check_xlate("move source", job.src, src, model_fmt[model_slot_region(src)]);
    check_xlate("move destination", job.xl, model_gap, model_fmt[model_slot_region(model_gap)]);
    if (job.la != model_slot_la(src)) begin
      fail($sformatf("move of line %0d, expected %0d", job.la, model_slot_la(src)));
    end
  endfunction

  // Gap moves every GAP_INTERVAL host programs, through the wrap of GAP at 0,
  // after READ_RUN_LIMIT reads of a saturating stream, with retired source and destination
  // slots and reads checked against the moved map throughout
  task automatic test_gap_moves(int unsigned moves);
    int unsigned interval;
    logic [31:0] data;
    logic hit;
    logic err;
    int unsigned programs;
    interval = 2;
    cfg = default_cfg();
    cfg.gap_interval = 16'(interval);
    apply_reset();
    wait_up();
    map_setup(la_t'($urandom), slot_t'(moves / 2));
    reg_write(RA_SPARE_PTR, 32'd10, err);
    model_spare_ptr = 10;
    retire_setup(0, slot_t'(0), 3);
    retire_setup(1, slot_t'(LINES), 7);
    retire_setup(2, slot_t'(moves / 2 - 1), 9);
    reg_write(RA_REGION0 + 10'(REGIONS - 1), 32'd1, err);
    model_fmt[REGIONS-1] = FMT_T4;
    cfg.host_en = 1'b1;
    reads_left <= 100000;
    programs = 0;
    for (int m = 0; m < moves; m++) begin
      int unsigned seq_before;
      int unsigned reads_before;
      for (int k = 0; k < interval; k++) begin
        host_job(lb_idx_t'(programs), la_t'($urandom));
        programs++;
      end
      reads_before = reads_at_done;
      seq_before = model_seq;
      do @(posedge clk); while (maint_started != m + 1);
      check_move(job_now);
      if (reads_at_job_start - reads_before != cfg.read_run_limit) begin
        fail($sformatf("%0d reads passed a due gap move, READ_RUN_LIMIT %0d",
                       reads_at_job_start - reads_before, cfg.read_run_limit));
      end
      do @(posedge clk); while (!pv_done);
      repeat (2) @(posedge clk);
      if (map_seq != 16'(model_seq) || model_seq != seq_before + 1) begin
        fail($sformatf("MAP_SEQ %0d after a move, expected %0d", map_seq, model_seq));
      end
    end
    repeat (100) @(posedge clk);
    stop_reads();
    wait_idle();
    reg_read(RA_GAP, data, hit);
    if (data != 32'(model_gap)) fail($sformatf("GAP %0d, expected %0d", data, model_gap));
    reg_read(RA_START, data, hit);
    if (data != 32'(model_start)) fail($sformatf("START %0d, expected %0d", data, model_start));
    if (maint_started != moves) fail($sformatf("%0d moves for %0d due", maint_started, moves));

    // GAP_INTERVAL 0 holds the count: no move however many programs complete
    cfg.gap_interval = '0;
    stop_reads();
    for (int k = 0; k < 5; k++) host_job(lb_idx_t'(k), la_t'($urandom));
    repeat (20) @(posedge clk);
    if (maint_started != moves) fail("gap move with GAP_INTERVAL 0");
    $display("gap moves: %0d moves after %0d programs, GAP %0d START %0d, none at interval 0",
             maint_started, programs, model_gap, model_start);
  endtask

  // Retirements of completed programs: a new slot takes the lowest free entry,
  // a slot retired again keeps its entry and gets the last spare claimed
  task automatic test_retire_jobs();
    logic [31:0] data;
    logic hit;
    logic err;
    slot_t slot;
    la_t la;
    cfg = default_cfg();
    cfg.gap_interval = '0;
    apply_reset();
    wait_up();
    map_setup(la_t'(1000), slot_t'(5000));
    reg_write(RA_SPARE_PTR, 32'd4, err);
    model_spare_ptr = 4;
    retire_setup(0, slot_t'(77), 0);
    retire_setup(2, slot_t'(78), 3);
    cfg.host_en = 1'b1;
    la = la_t'(4321);
    slot = model_slot(la);
    job_spares <= 1;
    host_job(2'd0, la);
    reg_read(RA_RETIRE0 + 10'd1, data, hit);
    if (data != {1'b1, 9'b0, 6'd4, slot}) fail($sformatf("first retirement in RETIRE1: %h", data));
    reg_read(RA_SPARE_PTR, data, hit);
    if (data != 32'd5) fail($sformatf("SPARE_PTR %0d after one spare", data));
    job_spares <= 2;
    host_job(2'd1, la);
    reg_read(RA_RETIRE0 + 10'd1, data, hit);
    if (data != {1'b1, 9'b0, 6'd6, slot}) fail($sformatf("second retirement in RETIRE1: %h", data));
    reg_read(RA_RETIRE0 + 10'd3, data, hit);
    if (data != '0) fail("second retirement of a slot took a new entry");
    reg_read(RA_SPARE_PTR, data, hit);
    if (data != 32'd7) fail($sformatf("SPARE_PTR %0d after three spares", data));
    host_job(2'd2, la);
    if (map_seq != 16'd2 || model_seq != 2) fail($sformatf("MAP_SEQ %0d after two retirements",
                                                           map_seq));
    if (spare_ptr != 7) fail("spare pointer toward the sequencer");
    read_la_use_fixed <= 1'b1;
    read_la_fixed <= la;
    reads_left <= 3;
    wait_idle();
    read_la_use_fixed <= 1'b0;
    $display("retire jobs: slot %0d in entry 1 at spare 4, then 6, SPARE_PTR 7, MAP_SEQ %0d",
             slot, map_seq);
  endtask

  // A patrol visit takes the macro only when nothing else wants it, saves into
  // the gap row, and its restore then goes first
  task automatic test_patrol_restore();
    slot_t visit;
    la_t visit_la;
    logic [31:0] data;
    logic hit;
    logic err;
    int unsigned reads_before;
    cfg = default_cfg();
    cfg.gap_interval = '0;
    apply_reset();
    wait_up();
    map_setup(la_t'(321), slot_t'(9000));
    visit = slot_t'(2050);
    reg_write(RA_SPARE_PTR, 32'd12, err);
    model_spare_ptr = 12;
    retire_setup(5, visit, 11);
    retire_setup(6, slot_t'(9000), 2);
    reg_write(RA_REGION0 + 10'd2, 32'd1, err);
    model_fmt[2] = FMT_T4;
    visit_la = model_slot_la(visit);
    cfg.host_en = 1'b1;

    // held back by reads and a ready host job
    reads_left <= 200;
    patrol <= '{valid: 1'b1, bank: '0, slot: visit, rewrite_all: 1'b1, migrating: 1'b0};
    repeat (300) @(posedge clk);
    if (maint_started != 0) fail("patrol job granted ahead of reads");
    lb_job <= '{valid: 1'b1, entry: 2'd1, la: la_t'(17), partial: 1'b0};
    do @(posedge clk); while (reads_left != 0);
    wait_jobs(2);
    if (job_log[0].kind != JOB_HOST || job_log[1].kind != JOB_PATROL) begin
      fail("patrol job not after the reads and the host job");
    end
    check_xlate("patrol source", job_log[1].src, visit, FMT_T4);
    check_xlate("patrol destination", job_log[1].xl, model_gap, FMT_T4);
    if (job_log[1].la != visit_la || !job_log[1].rewrite_all || job_log[1].migrating) begin
      fail("patrol grant line or flags");
    end
    if (patrol.valid) fail("patrol request not acknowledged");

    // a visit that saves: the restore follows ahead of a host job
    job_saved <= 1'b1;
    reads_left <= 100000;
    repeat (50) @(posedge clk);
    patrol <= '{valid: 1'b1, bank: '0, slot: slot_t'(100), rewrite_all: 1'b0, migrating: 1'b1};
    stop_reads();
    wait_jobs(3);
    lb_job <= '{valid: 1'b1, entry: 2'd2, la: la_t'(18), partial: 1'b0};
    reads_left <= 100000;
    do @(posedge clk); while (maint_started != 3);
    reads_before = reads_at_done;
    if (job_now.kind != JOB_RESTORE) fail($sformatf("%s after a save", job_now.kind.name()));
    if (reads_at_job_start - reads_before > cfg.read_run_limit) begin
      fail($sformatf("%0d reads passed a ready restore", reads_at_job_start - reads_before));
    end
    check_xlate("restore source", job_now.src, model_gap, model_fmt[model_slot_region(model_gap)]);
    check_xlate("restore destination", job_now.xl, slot_t'(100), FMT_T2);
    if (job_now.la != model_slot_la(slot_t'(100))) fail("restore line");
    reg_read(RA_REWRITE, data, hit);
    if (data != {1'b1, 15'b0, 16'd100}) fail($sformatf("REWRITE %h after the save", data));
    do @(posedge clk); while (!pv_done);
    repeat (2) @(posedge clk);
    reg_read(RA_REWRITE, data, hit);
    if (data != 32'd100) fail($sformatf("REWRITE %h after the restore", data));
    if (map_seq != 16'd2) fail($sformatf("MAP_SEQ %0d after save and restore", map_seq));
    stop_reads();
    wait_idle();
    $display("patrol and restore: patrol last, restore first, MAP_SEQ %0d", map_seq);
  endtask

  // A restored REWRITE record holds host programs of its line; HOST_EN then
  // makes the restore the first job. With MAP_SYNC the restore of a save waits
  // for MAP_ACK while reads go on.
  task automatic test_rewrite_hold();
    la_t held_la;
    logic err;
    int unsigned reads_before;
    cfg = default_cfg();
    cfg.gap_interval = '0;
    apply_reset();
    wait_up();
    map_setup(la_t'(50), slot_t'(300));
    reg_write(RA_REWRITE, {1'b1, 15'b0, 16'd700}, err);
    model_rewrite_valid = 1'b1;
    model_rewrite_slot = slot_t'(700);
    held_la = model_slot_la(slot_t'(700));
    repeat (2) @(posedge clk);
    lb_job <= '{valid: 1'b1, entry: 2'd0, la: held_la, partial: 1'b0};
    repeat (50) @(posedge clk);
    if (jobs_started != 0) fail("host program of the REWRITE line started");
    lb_job <= '{valid: 1'b1, entry: 2'd1, la: la_t'(held_la + 1), partial: 1'b0};
    repeat (50) @(posedge clk);
    if (jobs_started != 1 || maint_started != 0) fail("other host program or a restore");
    lb_job <= '{valid: 1'b1, entry: 2'd0, la: held_la, partial: 1'b0};
    cfg.host_en = 1'b1;
    wait_jobs(3);
    if (job_log[1].kind != JOB_RESTORE || job_log[2].kind != JOB_HOST) begin
      fail("restore not first after HOST_EN");
    end

    // save with MAP_SYNC: the restore waits for MAP_ACK, reads do not
    cfg.map_sync = 1'b1;
    cfg.map_ack = 16'(map_seq);
    patrol <= '{valid: 1'b1, bank: '0, slot: slot_t'(800), rewrite_all: 1'b0, migrating: 1'b0};
    job_saved <= 1'b1;
    wait_jobs(4);
    reads_left <= 100000;
    repeat (200) @(posedge clk);
    if (maint_started != 2) fail("restore before MAP_ACK covered its save");
    reads_before = reads_accepted;
    if (reads_before < 10) fail("reads stopped behind a held restore");
    cfg.map_ack = 16'(map_seq);
    repeat (30 + 10 * cfg.read_run_limit) begin
      @(posedge clk);
      if (maint_started == 3) break;
    end
    if (maint_started != 3 || job_now.kind != JOB_RESTORE) fail("restore after MAP_ACK");
    stop_reads();
    wait_idle();
    $display("rewrite hold: line %0d held, restore first after HOST_EN, and after MAP_ACK",
             held_la);
  endtask

  // Moves and patrols wait while REWRITE is valid; a due move stops patrols;
  // with MAP_SYNC a due move waits for MAP_ACK
  task automatic test_maint_blocking();
    logic err;
    cfg = default_cfg();
    cfg.gap_interval = 16'd1;
    apply_reset();
    wait_up();
    map_setup(la_t'(9), slot_t'(40));
    reg_write(RA_REWRITE, {1'b1, 15'b0, 16'd20}, err);
    repeat (2) @(posedge clk);
    cfg.map_sync = 1'b1;
    cfg.map_ack = 16'd0;
    host_job(2'd0, la_t'(3));
    patrol <= '{valid: 1'b1, bank: '0, slot: slot_t'(5), rewrite_all: 1'b0, migrating: 1'b0};
    repeat (40) @(posedge clk);
    if (maint_started != 0) fail("maintenance job with HOST_EN clear");
    cfg.host_en = 1'b1;
    wait_jobs(2);
    if (job_log[1].kind != JOB_RESTORE) fail("restore not first");
    // the restore made MAP_SEQ 1: the due move waits for MAP_ACK and stops the patrol
    reads_left <= 100000;
    repeat (60) @(posedge clk);
    if (maint_started != 1) fail("move or patrol while MAP_SYNC holds a due move");
    if (reads_accepted < 4) fail("reads stopped behind a held move");
    stop_reads();
    cfg.map_ack = 16'(map_seq);
    wait_jobs(3);
    if (job_log[2].kind != JOB_MOVE) fail("move not after MAP_ACK");
    // the move made MAP_SEQ 2: the patrol, whose save would program the gap row, waits for MAP_ACK
    wait_idle();
    repeat (60) @(posedge clk);
    if (maint_started != 2) fail("patrol while MAP_SYNC holds the move's change");
    cfg.map_ack = 16'(map_seq);
    wait_jobs(4);
    if (job_log[3].kind != JOB_PATROL) fail("patrol not after the move's MAP_ACK");
    wait_idle();
    $display("maintenance blocking: restore, move, patrol in order, each on its condition");
  endtask

  // Region commands of the scrub unit
  task automatic test_region_cmds();
    logic [31:0] data;
    logic hit;
    cfg = default_cfg();
    apply_reset();
    wait_up();
    @(negedge clk);
    region_cmd = '{valid: 1'b1, region: region_t'(5), op: REGION_MIGRATE_START};
    @(negedge clk);
    region_cmd = '0;
    repeat (2) @(posedge clk);
    reg_read(RA_REGION0 + 10'd5, data, hit);
    if (data != 32'd3 || !scrub_format[5] || !scrub_migrate[5] || map_seq != 16'd1) begin
      fail($sformatf("migration start: REGION5 %h, MAP_SEQ %0d", data, map_seq));
    end
    @(negedge clk);
    region_cmd = '{valid: 1'b1, region: region_t'(5), op: REGION_MIGRATE_DONE};
    @(negedge clk);
    region_cmd = '0;
    repeat (2) @(posedge clk);
    reg_read(RA_REGION0 + 10'd5, data, hit);
    if (data != 32'd1 || !scrub_format[5] || scrub_migrate[5] || map_seq != 16'd2) begin
      fail($sformatf("migration done: REGION5 %h, MAP_SEQ %0d", data, map_seq));
    end
    if (scrub_gap != slot_t'(GAP_RESET)) fail("GAP toward the scrub unit");
    $display("region commands: t=4 and MIGRATE set, MIGRATE cleared, MAP_SEQ %0d", map_seq);
  endtask

  // A read that arrives while a patrol job runs goes next, before another patrol
  task automatic test_patrol_read_wait();
    int unsigned reads_before;
    cfg = default_cfg();
    apply_reset();
    wait_up();
    cfg.host_en = 1'b1;
    job_senses <= 3;
    patrol <= '{valid: 1'b1, bank: '0, slot: slot_t'(10), rewrite_all: 1'b0, migrating: 1'b0};
    do @(posedge clk); while (maint_started != 1);
    reads_left <= 1;
    repeat (3) @(posedge clk);
    patrol <= '{valid: 1'b1, bank: '0, slot: slot_t'(11), rewrite_all: 1'b0, migrating: 1'b0};
    do @(posedge clk); while (maint_started != 2);
    if (reads_at_job_start != 1) fail("read waited for more than the patrol job");
    wait_idle();
    $display("patrol read wait: read granted between two patrol jobs");
  endtask

  // Reads that wait when a save or a host program ends go before the restore
  // or gap move that follows, READ_RUN_LIMIT of them at most, and none at 0.
  // Between save and restore a read of the rewritten line is granted with the
  // row of its own slot, and a host program of that line still waits.
  task automatic test_read_before_restore();
    slot_t visit;
    la_t visit_la;
    logic err;
    int unsigned passed;
    int unsigned maint_before;
    int unsigned reads_before;
    cfg = default_cfg();
    cfg.gap_interval = '0;
    apply_reset();
    wait_up();
    map_setup(la_t'(77), slot_t'(6000));
    visit = slot_t'(3000);
    reg_write(RA_SPARE_PTR, 32'd5, err);
    model_spare_ptr = 5;
    retire_setup(0, visit, 4);
    visit_la = model_slot_la(visit);
    watch_row <= model_slot_row(visit);
    watch_grants <= 0;
    cfg.host_en = 1'b1;

    // three reads of the visited line and a write of it wait behind the save
    job_saved <= 1'b1;
    job_hold_cycles <= 60;
    patrol <= '{valid: 1'b1, bank: '0, slot: visit, rewrite_all: 1'b0, migrating: 1'b0};
    do @(posedge clk); while (maint_started != 1);
    read_la_use_fixed <= 1'b1;
    read_la_fixed <= visit_la;
    reads_left <= 3;
    lb_job <= '{valid: 1'b1, entry: 2'd0, la: visit_la, partial: 1'b0};
    do @(posedge clk); while (maint_started != 2);
    passed = reads_at_job_start - reads_at_done;
    if (job_now.kind != JOB_RESTORE) fail($sformatf("%s after a save", job_now.kind.name()));
    if (passed != 3) fail($sformatf("%0d of 3 waiting reads went before the restore", passed));
    if (read_wait > 2) fail($sformatf("first read decided %0d cycles after the save", read_wait));
    if (watch_grants != 3) begin
      fail($sformatf("%0d of 3 reads granted row %0d of slot %0d between save and restore",
                     watch_grants, watch_row, visit));
    end
    wait_jobs(3);
    if (job_log[2].kind != JOB_HOST || job_log[2].la != visit_la) begin
      fail("host program of the rewritten line not after the restore");
    end
    read_la_use_fixed <= 1'b0;
    $display("read before restore: 3 reads of line %0d at row %0d, first %0d cycles after the save",
             visit_la, watch_row, read_wait);

    // a saturating stream passes exactly READ_RUN_LIMIT times, and not at all at 0
    for (int limit = 3; limit >= 0; limit -= 3) begin
      cfg.read_run_limit = 8'(limit);
      maint_before = maint_started;
      job_saved <= 1'b1;
      patrol <= '{valid: 1'b1, bank: '0, slot: slot_t'(visit + 1 + limit), rewrite_all: 1'b0,
                  migrating: 1'b0};
      do @(posedge clk); while (maint_started != maint_before + 1);
      reads_left <= 100000;
      do @(posedge clk); while (maint_started != maint_before + 2);
      if (job_now.kind != JOB_RESTORE) fail($sformatf("%s after a save", job_now.kind.name()));
      passed = reads_at_job_start - reads_at_done;
      if (passed != limit) begin
        fail($sformatf("%0d reads passed a restore, READ_RUN_LIMIT %0d", passed, limit));
      end
      stop_reads();
      wait_idle();
      $display("read before restore: %0d reads passed it in a saturating stream, limit %0d",
               passed, limit);
    end

    // the gap move that a host program makes due
    cfg.read_run_limit = 8'd8;
    cfg.gap_interval = 16'd1;
    lb_job <= '{valid: 1'b1, entry: 2'd1, la: la_t'(12), partial: 1'b0};
    do @(posedge clk); while (jobs_started != 2);
    reads_left <= 2;
    do @(posedge clk); while (job_now.kind != JOB_MOVE);
    passed = reads_at_job_start - reads_at_done;
    if (passed != 2) fail($sformatf("%0d of 2 waiting reads went before the gap move", passed));
    if (read_wait > 2) fail($sformatf("first read decided %0d cycles after the program", read_wait));
    wait_idle();
    $display("read before move: 2 reads, first %0d cycles after the program", read_wait);

    // a record written back over APB may stand for a restore cut short by a
    // reset, so its restore goes before the reads that wait for HOST_EN
    cfg.gap_interval = '0;
    map_setup(model_start, model_gap);
    reg_write(RA_REWRITE, {1'b1, 15'b0, 16'(visit)}, err);
    if (err) fail("REWRITE write refused");
    model_rewrite_valid = 1'b1;
    model_rewrite_slot = visit;
    maint_before = maint_started;
    reads_left <= 100000;
    repeat (20) @(posedge clk);
    @(negedge clk);
    reads_before = reads_accepted + retries_acked;
    cfg.host_en = 1'b1;
    do @(posedge clk); while (maint_started != maint_before + 1);
    passed = reads_at_job_start - reads_before;
    if (job_now.kind != JOB_RESTORE || passed != 0) begin
      fail($sformatf("%s after HOST_EN with a written REWRITE record, %0d reads before it",
                     job_now.kind.name(), passed));
    end
    stop_reads();
    wait_idle();
    $display("restore of a written record: first after HOST_EN, no read before it");

    // HOST_EN cleared after a save has set the record: its restore goes first
    // once HOST_EN is back, because software may have written the record meanwhile
    maint_before = maint_started;
    job_saved <= 1'b1;
    patrol <= '{valid: 1'b1, bank: '0, slot: slot_t'(visit + 9), rewrite_all: 1'b0, migrating: 1'b0};
    do @(posedge clk); while (!rewrite_valid);
    @(negedge clk);
    cfg.host_en = 1'b0;
    if (maint_started != maint_before + 1) fail("restore started before HOST_EN was cleared");
    reads_left <= 100000;
    repeat (20) @(posedge clk);
    @(negedge clk);
    reads_before = reads_accepted + retries_acked;
    cfg.host_en = 1'b1;
    do @(posedge clk); while (maint_started != maint_before + 2);
    passed = reads_at_job_start - reads_before;
    if (job_now.kind != JOB_RESTORE || passed != 0) begin
      fail($sformatf("%s after HOST_EN cleared and set between save and restore, %0d reads before it",
                     job_now.kind.name(), passed));
    end
    stop_reads();
    wait_idle();
    $display("restore after HOST_EN cleared and set: first, no read before it");
  endtask

  // A retry of another line is lent by a restore like by any job, and it goes
  // ahead of the new reads that wait with it
  task automatic test_pause_restore_retry();
    slot_t visit;
    la_t restore_la;
    int unsigned limit_cycle;
    int unsigned retries_before;
    int unsigned overtaken;
    bit done_seen;
    start_pause_restore(visit, restore_la, limit_cycle);
    lent_total = 0;
    do @(posedge clk); while ((lent_total < 1) && !pv_done && (cycle < limit_cycle));
    if (pv_done) fail("restore ended before it lent a read");
    retries_before = retries_acked;
    retry_pending.push_back('{valid: 1'b1, slot: rd_slot_t'(5), la: la_t'(restore_la + 1'b1),
                              step: 3'd1});
    overtaken = 0;
    done_seen = 1'b0;
    do begin
      @(posedge clk);
      if (rd_retry.valid && rd_sense.valid && sense_ok) overtaken++;
      if (pv_done) done_seen = 1'b1;
    end while ((retries_acked == retries_before) && !done_seen && (cycle < limit_cycle));
    if (retries_acked == retries_before) fail("retry of another line not lent by the restore");
    if (overtaken != 0) begin
      fail($sformatf("%0d new reads lent ahead of a waiting retry in a restore", overtaken));
    end
    while (!done_seen && (cycle < limit_cycle)) begin
      @(posedge clk);
      if (pv_done) done_seen = 1'b1;
    end
    if (!done_seen) fail("restore did not complete");
    stop_reads();
    wait_idle();
    if (retries_acked != retries_before + 1) fail("retry in a restore not acknowledged once");
    $display("retry in a restore: lent with %0d new reads lent ahead of it", overtaken);
  endtask

  // Retries waiting while a host job runs are lent at its pause points ahead of
  // the AR stream
  task automatic test_pause_retry();
    int unsigned limit_cycle;
    int unsigned retries_before;
    int unsigned retries_lent;
    start_pause_config(8'd2);
    reads_left <= 100000;
    repeat (20) @(posedge clk);
    lb_job <= '{valid: 1'b1, entry: 2'd1, la: la_t'(93), partial: 1'b0};
    limit_cycle = cycle + TIMEOUT;
    do @(posedge clk); while ((jobs_started == 0) && (cycle < limit_cycle));
    retries_before = retries_acked;
    for (int s = 0; s < 6; s++) begin
      retry_pending.push_back('{valid: 1'b1, slot: rd_slot_t'(s), la: la_t'(2000 + s),
                              step: ladder_step_t'(1 + s % 3)});
    end
    do @(posedge clk); while (!pv_done && (cycle < limit_cycle));
    if (!pv_done) fail("job did not complete with retries waiting");
    retries_lent = retries_acked - retries_before;
    if (retries_lent == 0) fail("no retry lent at a pause point");
    stop_reads();
    wait_idle();
    if (retries_acked != retries_before + 6) begin
      fail($sformatf("%0d retries acknowledged of 6", retries_acked - retries_before));
    end
    $display("pause with retries waiting: %0d of 6 retries lent during the job", retries_lent);
  endtask

  // A current wait long enough for the lent-read count to saturate: the count
  // stays at its top, and after the wait no more than PAUSE_READS are lent
  task automatic test_pause_count_top();
    int unsigned limit_cycle;
    logic count_top_seen;
    cfg = default_cfg();
    cfg.pause_reads = 8'd2;
    apply_reset();
    wait_up();
    job_senses <= 1;
    job_pulses <= 2;
    job_hold_cycles <= 0;
    job_gap_cycles = 3;
    job_grant_wait_cycles = 256 * (int'(cfg.timing.t_sense) + 1) + 400;
    reads_left <= 100000;
    repeat (20) @(posedge clk);
    lent_total = 0;
    lent_in_wait = 0;
    count_top_seen = 1'b0;
    lb_job <= '{valid: 1'b1, entry: 2'd0, la: la_t'(94), partial: 1'b0};
    limit_cycle = cycle + TIMEOUT;
    do @(posedge clk); while ((jobs_started == 0) && (cycle < limit_cycle));
    do begin
      @(posedge clk);
      if (u_op_arb.lend_count_q == '1) count_top_seen = 1'b1;
    end while (!pv_done && (cycle < limit_cycle));
    if (!pv_done) fail("job did not complete after a long current wait");
    if (!count_top_seen) fail("lent-read count never reached its top");
    if (lent_in_wait < 256) fail($sformatf("%0d reads lent in the current wait", lent_in_wait));
    stop_reads();
    wait_idle();
    $display("pause count at its top: %0d reads lent in the current wait, %0d between commands",
             lent_in_wait, lent_total);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_arb seed %0d", seed);
    cfg = default_cfg();
    if (BANKS > 1) begin
      apply_reset();
      banks_start = 1'b1;
      wait (banks_done);
      if (errors == 0) begin
        $display("PASS tb_arb two banks: %0d cycles", cycle);
        $finish;
      end else begin
        $display("FAIL tb_arb two banks: %0d errors", errors);
        $fatal(1, "tb_arb failed");
      end
    end
    test_pwrup(16, 5);
    test_pwrup(3, 30);
    test_pacing(8, 60);
    test_pacing(2, 60);
    test_pacing(15, 30);
    test_sense_ok_path();
    test_retry();
    test_run_limit(3);
    test_run_limit(8);
    test_run_limit(0);
    test_full_buffer();
    test_map_sync();
    test_credit();
    test_job_cancel();
    test_pulses();
    test_reset_mid_pulse();
    test_ready_drops(400, 3);
    test_translation(24, 40);
    test_references();
    test_region_cmds();
    test_retire_jobs();
    test_gap_moves(6);
    test_patrol_restore();
    test_rewrite_hold();
    test_maint_blocking();
    test_patrol_read_wait();
    test_read_before_restore();
    test_pause(4, 0);
    test_pause(1, 0);
    test_pause(0, 0);
    test_pause(2, 60);
    test_pause_write();
    test_pause_restore();
    test_pause_restore_retry();
    test_pause_retry();
    test_pause_count_top();
    if (errors == 0) begin
      $display("PASS tb_arb: %0d cycles", cycle);
      $finish;
    end else begin
      $display("FAIL tb_arb: %0d errors", errors);
      $fatal(1, "tb_arb failed");
    end
  end


  // Two banks: arbiter and macro port against stand-ins for the read front end, the translation,
  // the macro banks and the job. The bound checkers watch the stream, the pause points and the
  // banks, and this block checks every read and job sense for its bank, row and levels.
  if (BANKS > 1) begin : g_banks
    localparam int unsigned NB = 2;
    localparam int unsigned SLOTS = 8;
    localparam int unsigned PARK_MAX = 4;

    typedef enum logic [2:0] {
      RD_FREE    = 3'd0,
      RD_PARKED  = 3'd1,
      RD_RETRY   = 3'd2,
      RD_GRANTED = 3'd3,
      RD_SENSING = 3'd4
    } rd_state_e;

    logic rst2_n;
    rd_sense_req_t ar;
    rd_sense_req_t ar_offer;
    logic [NB-1:0] b_sense_ok;
    logic [NB-1:0] b_park_ok;
    logic [NB-1:0] b_retry_ack;
    logic [NB-1:0] b_park_ack;
    rd_sense_req_t [NB-1:0] b_retry;
    rd_sense_req_t [NB-1:0] b_park;
    logic [NB-1:0] b_park_wait;
    logic b_retry_older;
    logic b_park_older;
    line_event_t b_rd_hold;
    lb_job_t b_lb_job;
    logic b_lb_start_valid;
    lb_idx_t b_lb_start_entry;
    logic b_pre_valid;
    logic b_pre_load;
    logic b_pre_host;
    logic b_pre_retry;
    slot_pick_t b_slot_pick;
    la_t b_slot_la;
    xlate_t b_xlate;
    region_t b_ref_region;
    ladder_step_t b_ref_step;
    ref_set_t b_ref_codes;
    logic b_dec_ready;
    sense_cmd_t b_arb_sense;
    logic [NB-1:0] b_issue_ok;
    logic b_stream_ok;
    logic b_hold;
    job_grant_t b_pv_job;
    logic b_pv_done;
    job_pause_t b_pause;
    logic b_lend;
    logic b_paused;
    job_grant_t b_maint;
    logic b_maint_first;
    logic b_maint_start;
    logic b_patrol_ack;
    logic b_arb_idle;
    sense_cmd_t b_pv_sense;
    logic b_pv_sense_ready;
    pulse_cmd_t b_cs_pulse;
    logic b_cs_pulse_ready;
    logic b_cs_pulse_done;
    sense_res_t b_mp_sense;
    sense_res_t b_mp_verify;
    logic b_mp_idle;
    logic b_usable;
    logic [NB-1:0] b_cmd_valid;
    macro_op_e [NB-1:0] b_cmd_op;
    row_t [NB-1:0] b_cmd_row;
    ref_set_t [NB-1:0] b_cmd_refs;
    pulse_kind_e [NB-1:0] b_cmd_kind;
    cell_mask_t [NB-1:0] b_cmd_mask;
    logic [NB-1:0] b_pulse_en;
    levels_t [NB-1:0] b_levels;
    logic [NB-1:0] b_ready;

    lzf_op_arb #(
        .BANKS(NB)
    ) u_op_arb (
        .clk                   (clk),
        .rst_n                 (rst2_n),
        .cfg_i                 (cfg),
        .rd_arb_sense_i        (ar_offer),
        .arb_rd_sense_ok_o     (b_sense_ok),
        .arb_rd_park_ok_o      (b_park_ok),
        .rd_arb_retry_i        (b_retry),
        .rd_arb_retry_older_i  (b_retry_older),
        .arb_rd_retry_ack_o    (b_retry_ack),
        .rd_arb_park_i         (b_park),
        .rd_arb_park_wait_i    (b_park_wait),
        .rd_arb_park_older_i   (b_park_older),
        .arb_rd_park_ack_o     (b_park_ack),
        .arb_rd_hold_o         (b_rd_hold),
        .lb_arb_job_i          (b_lb_job),
        .lb_arb_full_i         (1'b0),
        .arb_lb_start_valid_o  (b_lb_start_valid),
        .arb_lb_start_entry_o  (b_lb_start_entry),
        .wl_map_seq_i          ('0),
        .arb_wl_pre_valid_o    (b_pre_valid),
        .arb_wl_pre_load_o     (b_pre_load),
        .arb_wl_pre_host_o     (b_pre_host),
        .arb_wl_pre_retry_o    (b_pre_retry),
        .arb_wl_slot_pick_o    (b_slot_pick),
        .wl_xlate_i            (b_xlate),
        .arb_ref_region_o      (b_ref_region),
        .arb_ref_step_o        (b_ref_step),
        .ref_arb_codes_i       (b_ref_codes),
        .dec_arb_ready_i       (b_dec_ready),
        .arb_mp_sense_o        (b_arb_sense),
        .mp_arb_issue_ok_i     (b_issue_ok),
        .mp_arb_stream_ok_i    (b_stream_ok),
        .arb_mp_hold_o         (b_hold),
        .mp_arb_job_load_ok_i  (b_pv_sense_ready),
        .arb_pv_job_o          (b_pv_job),
        .pv_arb_done_i         (b_pv_done),
        .pv_arb_pause_i        (b_pause),
        .arb_tel_lend_o        (b_lend),
        .arb_paused_o          (b_paused),
        .wl_arb_maint_i        (b_maint),
        .wl_arb_maint_first_i  (b_maint_first),
        .wl_arb_rewrite_valid_i(1'b0),
        .wl_arb_rewrite_la_i   ('0),
        .arb_wl_maint_start_o  (b_maint_start),
        .arb_scrub_patrol_ack_o(b_patrol_ack),
        .arb_idle_o            (b_arb_idle)
    );

    lzf_macro_port #(
        .BANKS(NB)
    ) u_macro_port (
        .clk                (clk),
        .rst_n              (rst2_n),
        .cfg_i              (cfg),
        .pwr_mp_usable_i    (b_usable),
        .arb_mp_sense_i     (b_arb_sense),
        .mp_arb_issue_ok_o  (b_issue_ok),
        .mp_arb_stream_ok_o (b_stream_ok),
        .arb_mp_hold_i      (b_hold),
        .pv_mp_sense_i      (b_pv_sense),
        .mp_pv_sense_ready_o(b_pv_sense_ready),
        .cs_mp_pulse_i      (b_cs_pulse),
        .mp_cs_pulse_ready_o(b_cs_pulse_ready),
        .mp_cs_pulse_done_o (b_cs_pulse_done),
        .mp_sense_o         (b_mp_sense),
        .mp_verify_o        (b_mp_verify),
        .mp_rd_stall_o      (),
        .mp_rd_stall_slot_o (),
        .mac_cmd_valid      (b_cmd_valid),
        .mac_cmd_op         (b_cmd_op),
        .mac_cmd_row        (b_cmd_row),
        .mac_cmd_refs       (b_cmd_refs),
        .mac_cmd_kind       (b_cmd_kind),
        .mac_cmd_mask       (b_cmd_mask),
        .mac_pulse_en       (b_pulse_en),
        .mac_levels         (b_levels),
        .mac_ready          (b_ready),
        .mp_idle_o          (b_mp_idle)
    );

    // Translation stand-in: the line's bank is LA bit 14 and its row the rest
    la_t pick_la_q;

    assign b_slot_la = b_slot_pick.park ? b_park[b_slot_pick.bank].la
        : b_retry[b_slot_pick.bank].la;

    always @(posedge clk) begin
      if (b_pre_valid) begin
        pick_la_q <= b_pre_host ? ar.la : (b_pre_retry ? b_slot_la : b_lb_job.la);
      end
    end

    assign b_xlate = '{
            bank: bank_t'(pick_la_q[BANK_LA_BIT]),
            slot: slot_t'(pick_la_q[BANK_LA_BIT-1:0]),
            row: row_t'(pick_la_q[BANK_LA_BIT-1:0]),
            region: region_t'({pick_la_q[BANK_LA_BIT], pick_la_q[BANK_LA_BIT-1-:4]}),
            fmt: FMT_T2,
            retired: 1'b0
        };
    assign b_ref_codes = '{r2: 6'd40, r1: 6'(b_ref_region), r0: 6'(b_ref_step)};

    // Two-bank translation beside the stand-in
    // It sees the arbiter's choice and every retry and parked offer, and its bound checker
    // compares each translation with the start-gap model. We keep the stand-in for the arbiter,
    // because the map's own jobs would move lines under this block's row checks.
    lzf_wear_lvl #(
        .BANKS(NB)
    ) u_wear_lvl_banks (
        .clk                   (clk),
        .rst_n                 (rst2_n),
        .cfg_i                 (cfg),
        .arb_wl_pre_valid_i    (b_pre_valid),
        .arb_wl_pre_load_i     (b_pre_load),
        .arb_wl_pre_host_i     (b_pre_host),
        .arb_wl_pre_retry_i    (b_pre_retry),
        .rd_wl_host_la_i       (ar_offer.la),
        .rd_wl_retry_la_i      ({b_retry[1].la, b_retry[0].la}),
        .rd_wl_park_la_i       ({b_park[1].la, b_park[0].la}),
        .arb_wl_slot_pick_i    (b_slot_pick),
        .lb_wl_job_sum_i       (b_lb_job.la),
        .wl_lb_start_o         (),
        .wl_xlate_o            (),
        .reg_unit_wr_i         ('0),
        .reg_unit_addr_i       ('0),
        .wl_reg_rdata_o        (),
        .wl_reg_hit_o          (),
        .wl_reg_wr_err_o       (),
        .wl_map_seq_o          (),
        .wl_map_change_o       (),
        .pv_job_result_i       ('0),
        .scrub_wl_region_i     ('0),
        .scrub_arb_patrol_i    ('0),
        .arb_wl_maint_start_i  (1'b0),
        .wl_arb_maint_o        (),
        .wl_arb_maint_first_o  (),
        .wl_arb_rewrite_valid_o(),
        .wl_arb_rewrite_la_o   (),
        .wl_pv_spare_ptr_o     (),
        .wl_scrub_format_o     (),
        .wl_scrub_migrate_o    (),
        .wl_scrub_gap_o        ()
    );

    // Macro banks, each busy for its own sense or pulse, with ready drops when asked
    int unsigned drop_rate;
    int unsigned mac_senses[NB];
    int unsigned mac_pulses[NB];

    for (genvar b = 0; b < NB; b++) begin : g_mac
      logic sensing;
      int unsigned sense_left;
      row_t sense_row;
      ref_set_t sense_refs;
      logic pulsing;
      int unsigned pulse_count;
      int unsigned drop_left;

      assign b_ready[b] = !sensing && !pulsing && (drop_left == 0);
      assign b_levels[b] = (sensing && (sense_left == 0)) ? level_pattern(sense_row, sense_refs)
          : {LEVELS_W / 2{2'b10}};

      always @(posedge clk or negedge rst2_n) begin
        if (!rst2_n) begin
          sensing <= 1'b0;
          sense_left <= 0;
          pulsing <= 1'b0;
          pulse_count <= 0;
          drop_left <= 0;
          mac_senses[b] <= 0;
          mac_pulses[b] <= 0;
        end else begin
          if (drop_left != 0) begin
            drop_left <= drop_left - 1;
          end else if ((drop_rate != 0) && ($urandom_range(drop_rate - 1, 0) == 0)) begin
            drop_left <= $urandom_range(4, 1);
          end
          if (b_cmd_valid[b] && b_ready[b]) begin
            if (b_cmd_op[b] == MOP_SENSE) begin
              sensing <= 1'b1;
              sense_left <= cfg.timing.t_sense - 1;
              sense_row <= b_cmd_row[b];
              sense_refs <= b_cmd_refs[b];
              mac_senses[b] <= mac_senses[b] + 1;
            end else begin
              pulsing <= 1'b1;
              pulse_count <= 0;
              mac_pulses[b] <= mac_pulses[b] + 1;
            end
          end
          if (sensing) begin
            if (sense_left == 0) sensing <= 1'b0;
            else sense_left <= sense_left - 1;
          end
          if (pulsing) begin
            if (b_pulse_en[b]) begin
              pulse_count <= pulse_count + 1;
            end else if (pulse_count != 0) begin
              pulsing <= 1'b0;
            end
          end
        end
      end
    end

    // R room: with r_model set, every AR granted and every parked read granted books R for eight
    // cycles, as a line of eight beats does in the read front end. The AR at the handshake and the
    // parked offers wait for the room, and a parked read that waits for it shows in park_wait.
    logic r_model;
    logic r_room;
    int unsigned r_left;

    assign r_room = !r_model || (r_left == 0);

    always_comb begin
      ar_offer = ar;
      ar_offer.valid = ar.valid && r_room;
    end

    always @(posedge clk or negedge rst2_n) begin
      if (!rst2_n) begin
        r_left <= 0;
      end else if ((ar_offer.valid && b_sense_ok[ar.la[BANK_LA_BIT]]) || (|(b_park_ack & b_park_wait))) begin
        r_left <= 7;
      end else if (r_left != 0) begin
        r_left <= r_left - 1;
      end
    end

    // Read front end stand-in: eight slots, ARs in order, parking in a held bank, retries and
    // parked reads offered per bank oldest first
    rd_state_e rd_state[SLOTS];
    la_t rd_la[SLOTS];
    ladder_step_t rd_step[SLOTS];
    int unsigned rd_age[SLOTS];
    int unsigned rd_accept_cycle[SLOTS];
    row_t rd_row[SLOTS];
    ref_set_t rd_refs[SLOTS];
    logic rd_lent[SLOTS];
    int unsigned age_next;
    int unsigned ar_left;
    int unsigned ar_rate;
    int unsigned bank1_share;
    int unsigned retry_rate;
    int unsigned dec_drop_rate;
    int unsigned reads_done;
    int unsigned reads_parked;
    int unsigned reads_lent;
    int unsigned retries_done;
    int unsigned free_latency_max;
    int unsigned rd_park_cycle[SLOTS];
    logic rd_park_alone[SLOTS];
    int unsigned park_wait_max;
    int unsigned park_wait_count;
    int unsigned parked_now;
    la_t ar_la_fixed;
    logic ar_fixed;

    function automatic int oldest(rd_state_e state, int unsigned bank);
      int best;
      best = -1;
      for (int s = 0; s < SLOTS; s++) begin
        if ((rd_state[s] == state) && (rd_la[s][BANK_LA_BIT] == bank[0])
            && ((best < 0) || (rd_age[s] < rd_age[best]))) begin
          best = s;
        end
      end
      return best;
    endfunction

    always_comb begin
      int pick[NB];
      int ppick[NB];
      parked_now = 0;
      for (int s = 0; s < SLOTS; s++) if (rd_state[s] == RD_PARKED) parked_now++;
      for (int b = 0; b < NB; b++) begin
        pick[b] = oldest(RD_RETRY, b);
        ppick[b] = oldest(RD_PARKED, b);
        b_retry[b] = '0;
        b_park[b] = '0;
        if (pick[b] >= 0) begin
          b_retry[b] = '{valid: 1'b1, slot: rd_slot_t'(pick[b]), la: rd_la[pick[b]],
                         step: rd_step[pick[b]]};
        end
        if (ppick[b] >= 0) begin
          b_park[b] = '{valid: r_room, slot: rd_slot_t'(ppick[b]), la: rd_la[ppick[b]],
                        step: rd_step[ppick[b]]};
        end
        b_park_wait[b] = (ppick[b] >= 0);
      end
      b_retry_older = (pick[0] >= 0) && (pick[1] >= 0) && (rd_age[pick[1]] < rd_age[pick[0]]);
      b_park_older = (ppick[0] >= 0) && (ppick[1] >= 0) && (rd_age[ppick[1]] < rd_age[ppick[0]]);
    end

    // Grants, senses and results of the reads
    int  grant_slot_q;
    logic grant_lent_q;

    always @(posedge clk or negedge rst2_n) begin
      if (!rst2_n) begin
        for (int s = 0; s < SLOTS; s++) rd_state[s] <= RD_FREE;
        grant_slot_q <= -1;
        reads_done <= 0;
        reads_parked <= 0;
        reads_lent <= 0;
        retries_done <= 0;
        free_latency_max <= 0;
        park_wait_max <= 0;
        park_wait_count <= 0;
      end else begin
        grant_slot_q <= -1;
        grant_lent_q <= b_lend;
        if (ar_offer.valid && b_sense_ok[ar.la[BANK_LA_BIT]]) begin
          rd_state[ar.slot] <= RD_GRANTED;
          grant_slot_q <= ar.slot;
        end else if (ar.valid && b_park_ok[ar.la[BANK_LA_BIT]] && (parked_now < PARK_MAX)) begin
          rd_state[ar.slot] <= RD_PARKED;
          reads_parked <= reads_parked + 1;
          rd_park_cycle[ar.slot] <= cycle;
          rd_park_alone[ar.slot] <= (oldest(RD_PARKED, ar.la[BANK_LA_BIT]) < 0)
              && (oldest(RD_RETRY, ar.la[BANK_LA_BIT]) < 0) && job_running;
        end
        for (int b = 0; b < NB; b++) begin
          if (b_retry_ack[b]) begin
            if (!b_retry[b].valid) fail("retry acknowledged without an offer");
            rd_state[b_retry[b].slot] <= RD_GRANTED;
            grant_slot_q <= b_retry[b].slot;
          end
          if (b_park_ack[b]) begin
            if (!b_park[b].valid) fail("parked read acknowledged without an offer");
            rd_state[b_park[b].slot] <= RD_GRANTED;
            grant_slot_q <= b_park[b].slot;
            if (rd_park_alone[b_park[b].slot]) begin
              park_wait_count <= park_wait_count + 1;
              if (cycle - rd_park_cycle[b_park[b].slot] > park_wait_max) begin
                park_wait_max <= cycle - rd_park_cycle[b_park[b].slot];
              end
            end
          end
        end
        if (b_lend) reads_lent <= reads_lent + 1;
        if (b_arb_sense.valid) begin
          if ((grant_slot_q < 0) || (b_arb_sense.tag.slot != rd_slot_t'(grant_slot_q))) begin
            fail("read sense without its decision");
          end else if ((b_arb_sense.bank != bank_t'(rd_la[grant_slot_q][BANK_LA_BIT]))
                       || (b_arb_sense.row != row_t'(rd_la[grant_slot_q][BANK_LA_BIT-1:0]))
                       || (b_arb_sense.tag.step != rd_step[grant_slot_q])) begin
            fail($sformatf("read sense of slot %0d in bank %0d row %0d, line %05h",
                           grant_slot_q, b_arb_sense.bank, b_arb_sense.row,
                           rd_la[grant_slot_q]));
          end
          rd_state[grant_slot_q] <= RD_SENSING;
          rd_row[grant_slot_q] <= b_arb_sense.row;
          rd_refs[grant_slot_q] <= b_arb_sense.refs;
        end
        if (b_mp_sense.valid && (b_mp_sense.tag.src == SRC_HOST)) begin
          int s;
          s = b_mp_sense.tag.slot;
          if (rd_state[s] != RD_SENSING) begin
            fail($sformatf("read result for slot %0d that senses nothing", s));
          end else if (b_mp_sense.levels != level_pattern(rd_row[s], rd_refs[s])) begin
            fail($sformatf("read levels of slot %0d differ from its row's", s));
          end
          if ((retry_rate != 0) && (rd_step[s] < 3) && ($urandom_range(retry_rate - 1, 0) == 0))
          begin
            rd_state[s] <= RD_RETRY;
            rd_step[s] <= rd_step[s] + 1'b1;
            retries_done <= retries_done + 1;
          end else begin
            rd_state[s] <= RD_FREE;
            reads_done <= reads_done + 1;
          end
        end
      end
    end

    // AR source: one AR at a time, held until it is granted or parked
    always @(negedge clk) begin
      if (!rst2_n) begin
        ar <= '0;
        ar_left <= 0;
      end else if (ar.valid && (rd_state[ar.slot] != RD_FREE)) begin
        ar <= '0;
      end else if (!ar.valid && (ar_left != 0) && ($urandom_range(ar_rate, 1) == 1)) begin
        int free_slot;
        free_slot = -1;
        for (int s = SLOTS - 1; s >= 0; s--) if (rd_state[s] == RD_FREE) free_slot = s;
        if (free_slot >= 0) begin
          la_t la;
          la = la_t'($urandom);
          la[BANK_LA_BIT] = ($urandom_range(99, 0) < bank1_share);
          if (ar_fixed) la = ar_la_fixed;
          ar <= '{valid: 1'b1, slot: rd_slot_t'(free_slot), la: la, step: '0};
          rd_la[free_slot] <= la;
          rd_step[free_slot] <= '0;
          rd_age[free_slot] <= age_next;
          age_next <= age_next + 1;
          ar_left <= ar_left - 1;
        end
      end
      b_dec_ready <= (dec_drop_rate == 0) || ($urandom_range(dec_drop_rate - 1, 0) != 0);
    end

    // Job stand-in: a source sense when the job has one, offered two cycles after the grant as the
    // sequencer does, then verify pairs and pulses in its own bank with pause points between them
    // and current waits now and then
    typedef struct packed {
      logic  maint;
      logic  partial;
      la_t   la;
    } job_req_t;

    job_req_t job_queue[$];
    int unsigned job_ops;
    int unsigned job_wait_rate;
    int unsigned jobs_done;
    int unsigned job_cycles;
    int unsigned source_wait_max;
    logic job_running;
    logic job_offered;
    bank_t job_bank;
    logic job_partial_q;
    event job_go;
    job_grant_t job_now;
    int unsigned job_grant_cycle;

    task automatic job_sense(row_t row, sense_src_e src, rd_slot_t slot, logic point_after);
      int unsigned t0;
      b_pv_sense <= '{
          valid: 1'b1,
          bank: job_bank,
          row: row,
          refs: '{r2: 6'd1, r1: 6'd2, r0: 6'(slot)},
          tag: '{src: src, slot: slot, fmt: FMT_T2, step: '0}
      };
      b_pause.command <= 1'b1;
      b_pause.stream <= (src == SRC_JOB);
      t0 = cycle;
      do @(posedge clk); while (!b_pv_sense_ready);
      if ((src == SRC_JOB) && (cycle - t0 > source_wait_max)) source_wait_max = cycle - t0;
      @(negedge clk);
      b_pv_sense <= '0;
      b_pause.command <= 1'b0;
      b_pause.stream <= 1'b0;
      b_pause.point <= point_after;
    endtask

    task automatic wait_result(logic verify, rd_slot_t slot, row_t row, ref_set_t refs);
      sense_res_t res;
      do begin
        @(posedge clk);
        res = verify ? b_mp_verify : b_mp_sense;
      end while (!(res.valid && (res.tag.src == (verify ? SRC_VERIFY : SRC_JOB))
                   && (res.tag.slot == slot)));
      if (res.levels != level_pattern(row, refs)) begin
        fail($sformatf("job sense levels differ from row %0d of bank %0d", row, job_bank));
      end
    endtask

    task automatic run_job(job_grant_t job, logic partial);
      int unsigned t0;
      row_t row;
      t0 = job_grant_cycle;
      job_bank = job.xl.bank;
      row = job.xl.row;
      @(negedge clk);
      if ((job.kind != JOB_HOST) || partial) begin
        @(negedge clk);
        job_sense(job.kind == JOB_HOST ? row : job.src.row, SRC_JOB, '0, 1'b0);
        wait_result(1'b0, '0, job.kind == JOB_HOST ? row : job.src.row,
                    '{r2: 6'd1, r1: 6'd2, r0: 6'd0});
        @(negedge clk);
      end
      for (int op = 0; op < job_ops; op++) begin
        b_pause.point <= 1'b1;
        if ((job_wait_rate != 0) && ($urandom_range(job_wait_rate - 1, 0) == 0)) begin
          b_pause.current_wait <= 1'b1;
          repeat ($urandom_range(30, 4)) @(negedge clk);
          b_pause.current_wait <= 1'b0;
        end
        if ((op % 3) == 0) begin
          job_sense(row, SRC_VERIFY, rd_slot_t'(0), 1'b0);
          job_sense(row, SRC_VERIFY, rd_slot_t'(1), 1'b0);
          wait_result(1'b1, rd_slot_t'(1), row, '{r2: 6'd1, r1: 6'd2, r0: 6'd1});
          @(negedge clk);
        end else begin
          b_cs_pulse <= '{
              valid: 1'b1,
              bank: job_bank,
              row: row,
              kind: pulse_kind_e'(op % 3),
              mask: cell_mask_t'({$urandom, $urandom})
          };
          b_pause.command <= 1'b1;
          do @(posedge clk); while (!b_cs_pulse_ready);
          @(negedge clk);
          b_cs_pulse <= '0;
          b_pause.command <= 1'b0;
          do @(posedge clk); while (!b_cs_pulse_done);
          @(negedge clk);
        end
      end
      b_pause.point <= 1'b0;
      repeat (2) @(negedge clk);
      b_pv_done <= 1'b1;
      @(negedge clk);
      b_pv_done <= 1'b0;
      job_cycles = cycle - t0;
      jobs_done++;
      job_running = 1'b0;
    endtask

    initial begin
      forever begin
        @(job_go);
        run_job(job_now, job_partial_q);
      end
    end

    // Job offers: host jobs through the line buffer's offer, moves through the map's, which
    // comes two cycles after the move becomes ready
    int unsigned maint_delay;
    logic job_taken;

    always @(posedge clk) begin
      if (rst2_n && (b_pv_job.valid)) begin
        if (job_running) fail("job granted while another runs");
        job_running = 1'b1;
        job_now = b_pv_job;
        job_grant_cycle = cycle;
        job_taken <= 1'b1;
        job_partial_q = b_lb_job.partial;
        job_offered <= 1'b0;
        ->job_go;
      end
    end

    always @(negedge clk) begin
      if (!rst2_n) begin
        b_lb_job <= '0;
        b_maint <= '0;
        b_maint_first <= 1'b0;
        job_offered <= 1'b0;
        job_taken <= 1'b0;
        maint_delay <= 0;
      end else begin
        if (job_taken) begin
          job_taken <= 1'b0;
          b_lb_job <= '0;
          b_maint <= '0;
          b_maint_first <= 1'b0;
          void'(job_queue.pop_front());
        end else if (!job_offered && !job_running && (job_queue.size() != 0)) begin
          job_req_t req;
          req = job_queue[0];
          job_offered <= 1'b1;
          if (req.maint) begin
            b_maint_first <= 1'b1;
            maint_delay <= 2;
          end else begin
            b_lb_job <= '{valid: 1'b1, entry: '0, la: req.la, partial: req.partial};
          end
        end else if (maint_delay != 0) begin
          maint_delay <= maint_delay - 1;
          if (maint_delay == 1) begin
            job_req_t req;
            xlate_t xl;
            req = job_queue[0];
            xl = '{
                bank: bank_t'(req.la[BANK_LA_BIT]),
                slot: slot_t'(req.la[BANK_LA_BIT-1:0]),
                row: row_t'(req.la[BANK_LA_BIT-1:0]),
                region: '0,
                fmt: FMT_T2,
                retired: 1'b0
            };
            b_maint <= '{
                valid: 1'b1,
                kind: JOB_MOVE,
                entry: '0,
                la: req.la,
                xl: xl,
                src: xl,
                rewrite_all: 1'b0,
                migrating: 1'b0
            };
          end
        end
      end
    end

    // A read decided in one cycle is on the port in the next
    always @(posedge clk) begin
      if (rst2_n && (grant_slot_q >= 0) && !b_arb_sense.valid) begin
        fail("decided read not granted in the next cycle");
      end
    end

    // Reset, configuration and waits
    task automatic banks_reset(int unsigned t_sense);
      rst2_n <= 1'b0;
      b_usable <= 1'b0;
      b_pv_sense <= '0;
      b_cs_pulse <= '0;
      b_pause <= '0;
      b_pv_done <= 1'b0;
      job_queue.delete();
      job_running = 1'b0;
      ar_left = 0;
      ar_rate = 1;
      bank1_share = 50;
      retry_rate = 0;
      dec_drop_rate = 0;
      drop_rate = 0;
      job_ops = 12;
      job_wait_rate = 0;
      jobs_done = 0;
      source_wait_max = 0;
      age_next = 0;
      ar_fixed = 1'b0;
      r_model = 1'b0;
      spacing_on = 1'b0;
      cfg = default_cfg();
      cfg.timing.t_sense = 4'(t_sense);
      cfg.pause_reads = 8'd2;
      repeat (3) @(posedge clk);
      @(negedge clk);
      rst2_n <= 1'b1;
      repeat (4) @(negedge clk);
      b_usable <= 1'b1;
      @(negedge clk);
    endtask

    task automatic banks_wait_idle(string what);
      int unsigned limit;
      logic busy;
      limit = cycle + 200000;
      do begin
        @(posedge clk);
        busy = (ar_left != 0) || ar.valid || job_running || (job_queue.size() != 0)
            || !b_arb_idle || !b_mp_idle;
        for (int s = 0; s < SLOTS; s++) if (rd_state[s] != RD_FREE) busy = 1'b1;
      end while (busy && (cycle < limit));
      if (busy) fail($sformatf("%s: no progress, %0d reads and %0d jobs done", what, reads_done,
                               jobs_done));
    endtask

    function automatic job_req_t host_req(int unsigned bank, logic partial);
      la_t la;
      la = la_t'($urandom);
      la[BANK_LA_BIT] = bank[0];
      return '{maint: 1'b0, partial: partial, la: la};
    endfunction

    // The job's time beside a saturating stream of reads of the other bank equals its time alone
    task automatic test_banks_progress(int unsigned t_sense, logic partial);
      int unsigned alone;
      int unsigned beside;
      int unsigned reads;
      banks_reset(t_sense);
      job_queue.push_back(host_req(1, partial));
      banks_wait_idle("progress alone");
      alone = job_cycles;
      banks_reset(t_sense);
      bank1_share = 0;
      ar_left = 1000;
      repeat (30) @(negedge clk);
      job_queue.push_back(host_req(1, partial));
      do @(posedge clk); while (job_queue.size() != 0 || job_running);
      reads = reads_done;
      beside = job_cycles;
      ar_left = 0;
      banks_wait_idle("progress beside reads");
      if (!partial && (beside != alone)) begin
        fail($sformatf("job took %0d cycles beside free-bank reads, %0d alone", beside, alone));
      end
      if (partial && (source_wait_max > t_sense + 1)) begin
        fail($sformatf("source sense waited %0d cycles for the stream", source_wait_max));
      end
      $display("banks progress tSENSE=%0d %s: %0d cycles alone, %0d beside %0d %s, source wait %0d",
               t_sense, partial ? "partial" : "full", alone, beside, reads, "free-bank reads",
               source_wait_max);
    endtask

    // Reads of both banks beside jobs of both banks, parked and lent in the job's bank
    task automatic test_banks_mixed(int unsigned t_sense, int unsigned jobs, int unsigned reads,
                                    int unsigned retries, int unsigned drops);
      banks_reset(t_sense);
      ar_left = reads;
      ar_rate = 2;
      retry_rate = retries;
      dec_drop_rate = drops;
      drop_rate = drops;
      job_wait_rate = 4;
      cfg.read_run_limit = 8'd3;
      for (int j = 0; j < jobs; j++) begin
        job_req_t req;
        req = host_req($urandom_range(1, 0), $urandom_range(1, 0));
        if ((j % 4) == 3) req.maint = 1'b1;
        job_queue.push_back(req);
      end
      banks_wait_idle("mixed");
      if (reads_done != reads) fail($sformatf("%0d of %0d reads done", reads_done, reads));
      if (jobs_done != jobs) fail($sformatf("%0d of %0d jobs done", jobs_done, jobs));
      $display("banks mixed tSENSE=%0d: %0d reads (%0d parked, %0d lent, %0d retries), %0d jobs",
               t_sense, reads_done, reads_parked, reads_lent, retries_done, jobs_done);
    endtask

    // Spacing of the free bank's stream senses: two of them are at most tSENSE + 1 cycles apart,
    // plus tSENSE + 1 for every stream sense of the job's bank between them. Senses are counted
    // where they load, one cycle before the pins.
    logic spacing_on;
    int unsigned spacing_prev;
    int unsigned spacing_between;
    int unsigned spacing_worst;
    logic spacing_have;

    always @(posedge clk) begin
      if (!rst2_n) spacing_worst <= 0;
      if (!rst2_n || !spacing_on) begin
        spacing_have <= 1'b0;
        spacing_between <= 0;
      end else begin
        int unsigned between;
        between = spacing_between;
        if (b_pv_sense.valid && b_pv_sense_ready && (b_pv_sense.tag.src == SRC_JOB)) between++;
        if (b_arb_sense.valid && job_running && (b_arb_sense.bank == job_bank)) between++;
        if (b_arb_sense.valid && !(job_running && (b_arb_sense.bank == job_bank))) begin
          if (spacing_have) begin
            if (cycle - spacing_prev > (between + 1) * (cfg.timing.t_sense + 1)) begin
              fail($sformatf("free-bank senses loaded %0d cycles apart with %0d job-bank senses between",
                             cycle - spacing_prev, between));
            end
            if ((between == 1) && (cycle - spacing_prev > spacing_worst)) begin
              spacing_worst <= cycle - spacing_prev;
            end
          end
          spacing_prev <= cycle;
          spacing_have <= 1'b1;
          between = 0;
        end
        spacing_between <= between;
      end
    end

    // A stream of free-bank reads beside jobs of the other bank that begin with a source sense.
    // The job's sense takes one opening and the stream loses no other cycle.
    task automatic test_banks_spacing(int unsigned t_sense, int unsigned jobs);
      banks_reset(t_sense);
      bank1_share = 0;
      ar_left = 100000;
      repeat (30) @(negedge clk);
      spacing_on = 1'b1;
      for (int j = 0; j < jobs; j++) begin
        job_req_t req;
        req = host_req(1, 1'b1);
        if ((j % 2) == 1) req.maint = 1'b1;
        repeat ($urandom_range(2 * t_sense + 2, 0)) @(negedge clk);
        job_queue.push_back(req);
        do @(negedge clk); while ((job_queue.size() != 0) || job_running);
      end
      spacing_on = 1'b0;
      ar_left = 0;
      banks_wait_idle("spacing");
      if (jobs_done != jobs) fail($sformatf("%0d of %0d jobs done", jobs_done, jobs));
      if (source_wait_max > t_sense) begin
        fail($sformatf("source sense waited %0d cycles for the stream", source_wait_max));
      end
      $display("banks spacing tSENSE=%0d: %0d jobs with a source sense, free-bank senses at most %0d cycles apart around one (limit %0d), source wait %0d",
               t_sense, jobs_done, spacing_worst, 2 * (t_sense + 1), source_wait_max);
    endtask

    // Parked reads of the job's bank beside a stream of the free bank that books every R window.
    // Each read parked while no other read of its bank waits is granted within the one-bank wait
    // for a pause point and the hold, max(tSENSE + W + 2, 3 tSENSE + 16) + max(tSENSE, 7) cycles
    // of its parking, whatever the stream does. The checker sees every pause point passed without
    // a hold, every free-bank read booked during one and every hold over its limit.
    task automatic test_banks_r_room(int unsigned t_sense, int unsigned width, int unsigned jobs,
                                     int unsigned reads);
      int unsigned bound;
      banks_reset(t_sense);
      r_model = 1'b1;
      cfg.timing.t_reset = 8'(width);
      cfg.timing.t_set = 8'(width);
      cfg.timing.t_pset = 8'(width);
      cfg.pause_reads = 8'd1;
      bound = ((t_sense + width + 2 > 3 * t_sense + 16) ? t_sense + width + 2 : 3 * t_sense + 16)
          + ((t_sense > 7) ? t_sense : 7);
      ar_left = reads;
      ar_rate = 1;
      bank1_share = 12;
      for (int j = 0; j < jobs; j++) job_queue.push_back(host_req(1, j % 2));
      banks_wait_idle("R room");
      if (reads_done != reads) fail($sformatf("%0d of %0d reads done", reads_done, reads));
      if (jobs_done != jobs) fail($sformatf("%0d of %0d jobs done", jobs_done, jobs));
      if (park_wait_count == 0) fail("no parked read of the job's bank granted in R room test");
      if (park_wait_max > bound) begin
        fail($sformatf("parked read granted %0d cycles after its parking, bound %0d", park_wait_max,
                       bound));
      end
      $display("banks R room tSENSE=%0d W=%0d: %0d reads (%0d parked, %0d lent), worst wait of a parked read %0d of %0d (bound %0d)",
               t_sense, width, reads_done, reads_parked, reads_lent, park_wait_max, park_wait_count,
               bound);
    endtask

    // Reads decided while a host job is offered and not yet granted, per bank, and the cycles
    // from the offer to the grant
    logic offer_wait_q;
    int unsigned offer_reads[NB];
    int unsigned offer_latency;

    always @(posedge clk) begin
      if (!rst2_n) begin
        offer_wait_q <= 1'b0;
        for (int b = 0; b < NB; b++) offer_reads[b] <= 0;
      end else begin
        offer_wait_q <= b_lb_job.valid && !job_running && !b_pv_job.valid;
        if (offer_wait_q && b_arb_sense.valid) begin
          offer_reads[b_arb_sense.bank] <= offer_reads[b_arb_sense.bank] + 1;
        end
      end
    end

    // Offer one full-line host job of the given bank and wait for its grant or for the reads to end
    task automatic offer_job(int unsigned bank, output logic granted);
      int unsigned offered;
      for (int b = 0; b < NB; b++) offer_reads[b] <= 0;
      job_grant_cycle = 0;
      @(negedge clk);
      job_queue.push_back(host_req(bank, 1'b0));
      do @(posedge clk); while (!b_lb_job.valid);
      offered = cycle;
      do @(posedge clk);
      while ((job_grant_cycle < offered) && ((ar_left != 0) || (cycle < offered + 200)));
      @(negedge clk);
      granted = (job_grant_cycle >= offered) && (ar_left != 0);
      offer_latency = job_grant_cycle - offered;
      @(negedge clk);
    endtask

    // A ready job holds only the reads of its own bank. Against a stream of the other bank it is
    // decided at most one cycle later than alone, after at most the one read decided in its first
    // ready cycle, whatever READ_RUN_LIMIT is (0 included). Against a stream of its own bank at
    // most READ_RUN_LIMIT reads pass it.
    task automatic test_banks_job_hold(int unsigned t_sense, int unsigned limit);
      int unsigned alone;
      logic granted;
      banks_reset(t_sense);
      cfg.read_run_limit = 8'(limit);
      offer_job(1, granted);
      alone = offer_latency;
      if (job_grant_cycle == 0) fail("job of bank 1 not granted without reads");
      banks_wait_idle("job hold alone");
      for (int bank = 0; bank < NB; bank++) begin
        banks_reset(t_sense);
        cfg.read_run_limit = 8'(limit);
        bank1_share = (bank == 0) ? 0 : 100;
        ar_left = 400;
        repeat (30) @(negedge clk);
        spacing_on = 1'b1;
        offer_job(1, granted);
        if (bank == 0) begin
          if (!granted) begin
            fail($sformatf("job of bank 1 held while reads of bank 0 ran (limit %0d)", limit));
          end else if (offer_latency > alone + 1) begin
            fail($sformatf("job of bank 1 decided %0d cycles after its offer beside reads of bank 0, %0d alone",
                           offer_latency, alone));
          end
          if (offer_reads[0] > 1) begin
            fail($sformatf("%0d reads of bank 0 passed a ready job of bank 1", offer_reads[0]));
          end
        end else if ((limit != 0) && (offer_reads[1] > limit)) begin
          fail($sformatf("%0d reads of the job's bank passed it, READ_RUN_LIMIT %0d",
                         offer_reads[1], limit));
        end
        do @(posedge clk); while (job_running);
        spacing_on = 1'b0;
        ar_left = 0;
        banks_wait_idle("job hold");
        $display("banks job hold tSENSE=%0d limit %0d, reads of bank %0d: granted %0d, %0d cycles (%0d alone), %0d reads of bank 0 and %0d of bank 1 passed",
                 t_sense, limit, bank, granted, offer_latency, alone, offer_reads[0],
                 offer_reads[1]);
      end
    endtask

    initial begin
      rst2_n = 1'b0;
      b_usable = 1'b0;
      b_pv_sense = '0;
      b_cs_pulse = '0;
      b_pause = '0;
      b_pv_done = 1'b0;
      b_dec_ready = 1'b1;
      r_model = 1'b0;
      spacing_on = 1'b0;
      wait (banks_start);
      test_banks_progress(8, 1'b0);
      test_banks_progress(2, 1'b0);
      test_banks_progress(15, 1'b0);
      test_banks_progress(8, 1'b1);
      test_banks_progress(2, 1'b1);
      test_banks_mixed(8, 20, 400, 0, 0);
      test_banks_mixed(2, 20, 400, 5, 0);
      test_banks_mixed(15, 16, 300, 5, 6);
      test_banks_mixed(8, 30, 600, 4, 5);
      test_banks_r_room(2, 1, 12, 500);
      test_banks_r_room(2, 24, 12, 500);
      test_banks_r_room(8, 24, 12, 400);
      test_banks_spacing(8, 40);
      test_banks_spacing(2, 30);
      test_banks_spacing(15, 30);
      test_banks_job_hold(8, 0);
      test_banks_job_hold(8, 3);
      test_banks_job_hold(2, 8);
      test_banks_job_hold(15, 1);
      banks_done = 1'b1;
    end
  end

endmodule
