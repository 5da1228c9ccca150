// Program-and-verify sequencer: runs one line job at a time on the macro.
//
// A host job takes its line from the line buffer, filling a partial entry from the array first
// (through the retry ladder), and encodes it. We then pre-read the row with both verify references
// and program it differentially in SET, RESET and partial-SET phases, each followed by a verify, so
// no cell that already reads at its target is pulsed. Cells still off target at the end are stuck;
// their wrong bits are counted per half to decide whether the code can still correct the line.
module lzf_pv_seq
  import lzf_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  cfg_t          cfg_i,
    input  job_grant_t    arb_pv_job_i,
    output logic          pv_arb_done_o,
    output lb_idx_t       pv_lb_rd_entry_o,
    input  lb_line_t      lb_pv_line_i,
    output lb_fill_t      pv_lb_fill_o,
    output job_done_t     pv_job_done_o,
    output enc_req_t      pv_enc_req_o,
    input  enc_res_t      enc_pv_res_i,
    output sense_cmd_t    pv_mp_sense_o,
    input  logic          mp_pv_sense_ready_i,
    input  sense_res_t    mp_sense_i,
    input  dec_res_t      dec_pv_res_i,
    output region_t       pv_ref_region_o,
    input  ref_set_t      ref_pv_codes_i,
    output region_event_t pv_ref_prog_o,
    output pulse_cmd_t    pv_cs_phase_o,
    input  logic          cs_pv_phase_done_i,
    output logic          pv_fill_fail_o,
    output logic          pv_write_fail_o,
    output logic          pv_idle_o
);

  localparam int unsigned COUNT_W = $clog2(CELLS + 1);
  localparam int unsigned ROUND_W = 4;
  localparam int unsigned ODD_LIMIT = 1;
  localparam int unsigned EVEN_LIMIT_T2 = 2;
  localparam int unsigned EVEN_LIMIT_T4 = 4;

  // Verify senses are told apart by the slot field of their tag
  localparam rd_slot_t VERIFY_SLOT_LO = rd_slot_t'(0);
  localparam rd_slot_t VERIFY_SLOT_HI = rd_slot_t'(1);

  typedef logic [COUNT_W-1:0] cell_count_t;
  typedef logic [ROUND_W-1:0] round_t;

  typedef enum logic [3:0] {
    PV_IDLE,
    PV_LOAD,
    PV_FILL,
    PV_FILL_WRITE,
    PV_ENCODE,
    PV_VERIFY_LO,
    PV_VERIFY_HI,
    PV_VERIFY_WAIT,
    PV_DECIDE,
    PV_PHASE,
    PV_CLASSIFY,
    PV_COUNT
  } pv_state_e;

  typedef enum logic [1:0] {
    STAGE_SET,
    STAGE_RESET,
    STAGE_PSET
  } pv_stage_e;

  pv_state_e state_q;
  pv_state_e state_d;
  pv_stage_e stage_q;
  pv_stage_e stage_d;
  round_t round_q;
  round_t round_d;
  lb_idx_t entry_q;
  row_t row_q;
  region_t region_q;
  fmt_e fmt_q;
  line_t line_q;
  levels_t target_q;
  levels_t verify_lo_q;
  levels_t verify_hi_q;
  logic [1:0] verify_got_q;
  cell_mask_t overshoot_used_q;
  sense_cmd_t sense_q;
  pulse_cmd_t phase_q;
  logic enc_valid_q;
  logic fill_valid_q;

  // Events of the current state
  logic job_start;
  logic load_partial;
  logic fill_start;
  logic fill_result;
  logic fill_uncorr;
  logic sense_taken;
  logic verify_start;
  logic verify_lo_result;
  logic verify_hi_result;
  logic verify_done;
  logic phase_issue;
  pulse_kind_e phase_kind;
  cell_mask_t phase_mask;
  logic overshoot_load;
  logic overshoot_mark;
  logic classify_start;
  logic count_valid;
  logic finish;
  logic finish_fill_fail;
  logic finish_write_fail;

  assign job_start = (state_q == PV_IDLE) && arb_pv_job_i.valid;
  assign load_partial = (lb_pv_line_i.mask != '1);
  assign sense_taken = sense_q.valid && mp_pv_sense_ready_i;
  assign verify_lo_result = mp_sense_i.valid && (mp_sense_i.tag.src == SRC_VERIFY)
      && (mp_sense_i.tag.slot == VERIFY_SLOT_LO);
  assign verify_hi_result = mp_sense_i.valid && (mp_sense_i.tag.src == SRC_VERIFY)
      && (mp_sense_i.tag.slot == VERIFY_SLOT_HI);
  assign verify_done = (state_q == PV_VERIFY_WAIT) && (verify_got_q == 2'b11);

  // Job registers
  lzf_reg #(
      .T(lb_idx_t)
  ) u_entry (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_start),
      .d    (arb_pv_job_i.entry),
      .q    (entry_q)
  );

  lzf_reg #(
      .T(row_t)
  ) u_row (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_start),
      .d    (arb_pv_job_i.xl.row),
      .q    (row_q)
  );

  lzf_reg #(
      .T(region_t)
  ) u_region (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_start),
      .d    (arb_pv_job_i.xl.region),
      .q    (region_q)
  );

  lzf_reg #(
      .T(fmt_e),
      .RESET_VALUE(FMT_T2)
  ) u_fmt (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_start),
      .d    (arb_pv_job_i.xl.fmt),
      .q    (fmt_q)
  );

  assign pv_lb_rd_entry_o = entry_q;
  assign pv_ref_region_o  = region_q;

  // Fill read, up the retry ladder
  sense_cmd_t fill_sense;

  assign fill_start = (state_q == PV_LOAD) && load_partial;

  lzf_pv_ladder u_fill (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_i                  (cfg_i),
      .pv_ladder_start_i      (fill_start),
      .pv_ladder_row_i        (row_q),
      .pv_ladder_fmt_i        (fmt_q),
      .ref_ladder_codes_i     (ref_pv_codes_i),
      .ladder_mp_sense_o      (fill_sense),
      .mp_ladder_sense_ready_i(mp_pv_sense_ready_i),
      .dec_ladder_res_i       (dec_pv_res_i),
      .ladder_pv_done_o       (fill_result),
      .ladder_pv_uncorr_o     (fill_uncorr)
  );

  // Source line, merged with the fill read where the entry has no bytes
  line_t fill_merged;

  always_comb begin
    for (int k = 0; k < LINE_BYTES; k++) begin
      fill_merged[8*k+:8] = lb_pv_line_i.mask[k] ? lb_pv_line_i.data[8*k+:8]
          : dec_pv_res_i.data[8*k+:8];
    end
  end

  lzf_reg #(
      .T(line_t)
  ) u_line (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((state_q == PV_LOAD) | (fill_result & ~fill_uncorr)),
      .d    ((state_q == PV_LOAD) ? lb_pv_line_i.data : fill_merged),
      .q    (line_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_fill_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((fill_result & ~fill_uncorr) | fill_valid_q),
      .d    (fill_result & ~fill_uncorr),
      .q    (fill_valid_q)
  );

  assign pv_lb_fill_o = '{valid: fill_valid_q, entry: entry_q, data: line_q};

  // Encode request
  logic enc_start;

  assign enc_start = ((state_q == PV_LOAD) && !load_partial) || (state_q == PV_FILL_WRITE);

  lzf_reg #(
      .T(logic)
  ) u_enc_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (enc_start | enc_valid_q),
      .d    (enc_start),
      .q    (enc_valid_q)
  );

  assign pv_enc_req_o = '{valid: enc_valid_q, fmt: fmt_q, flags: '0, data: line_q};

  lzf_reg #(
      .T(levels_t)
  ) u_target (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((state_q == PV_ENCODE) && enc_pv_res_i.valid),
      .d    (enc_pv_res_i.levels),
      .q    (target_q)
  );

  // Verify senses, two per verify
  logic sense_hi_load;
  sense_cmd_t sense_d;

  assign verify_start = ((state_q == PV_ENCODE) && enc_pv_res_i.valid)
      || ((state_q == PV_PHASE) && cs_pv_phase_done_i);
  assign sense_hi_load = (state_q == PV_VERIFY_LO) && sense_taken;

  always_comb begin
    sense_d = sense_q;
    if (verify_start) begin
      sense_d = '{
          valid: 1'b1,
          row: row_q,
          refs: cfg_i.verify_lo,
          tag: '{src: SRC_VERIFY, slot: VERIFY_SLOT_LO, fmt: fmt_q, step: '0}
      };
    end else if (sense_hi_load) begin
      sense_d = '{
          valid: 1'b1,
          row: row_q,
          refs: cfg_i.verify_hi,
          tag: '{src: SRC_VERIFY, slot: VERIFY_SLOT_HI, fmt: fmt_q, step: '0}
      };
    end else if (sense_taken) begin
      sense_d.valid = 1'b0;
    end
  end

  lzf_reg #(
      .T(sense_cmd_t)
  ) u_sense (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (verify_start | sense_hi_load | sense_taken),
      .d    (sense_d),
      .q    (sense_q)
  );

  // The fill read is over before the first verify, so the two never drive the port together
  assign pv_mp_sense_o = fill_sense.valid ? fill_sense : sense_q;

  // Verify levels
  lzf_reg #(
      .T(levels_t)
  ) u_verify_lo (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (verify_lo_result),
      .d    (mp_sense_i.levels),
      .q    (verify_lo_q)
  );

  lzf_reg #(
      .T(levels_t)
  ) u_verify_hi (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (verify_hi_result),
      .d    (mp_sense_i.levels),
      .q    (verify_hi_q)
  );

  lzf_reg #(
      .T(logic [1:0])
  ) u_verify_got (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (verify_start | verify_lo_result | verify_hi_result),
      .d    (verify_start ? 2'b00 : (verify_got_q | {verify_hi_result, verify_lo_result})),
      .q    (verify_got_q)
  );

  // Cell classes from the target and the last verify
  cell_mask_t at_target;
  cell_mask_t need_set;
  cell_mask_t need_reset;
  cell_mask_t overshoot;
  cell_mask_t need_step;
  cell_mask_t odd_wrong;
  cell_mask_t even_wrong;

  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      logic [LEVEL_W-1:0] target;
      logic [LEVEL_W-1:0] level_lo;
      logic [LEVEL_W-1:0] level_hi;
      logic [LEVEL_W-1:0] level_seen;
      logic target_mid;

      target = target_q[LEVEL_W*i+:LEVEL_W];
      level_lo = verify_lo_q[LEVEL_W*i+:LEVEL_W];
      level_hi = verify_hi_q[LEVEL_W*i+:LEVEL_W];
      target_mid = (target == LVL_01) || (target == LVL_10);

      at_target[i] = (level_lo == target) && (level_hi == target);
      need_set[i] = !at_target[i] && ((target == LVL_SET) || (level_lo == LVL_01)
          || (level_lo == LVL_10) || (level_hi == LVL_01) || (level_hi == LVL_10));
      need_reset[i] = !at_target[i] && (target != LVL_SET)
          && !((level_lo == LVL_RESET) && (level_hi == LVL_RESET));
      overshoot[i] = target_mid && !at_target[i] && ((level_lo > target) || (level_hi > target));
      need_step[i] = target_mid && !at_target[i] && !overshoot[i];

      // A stuck cell is judged by the sense that disagrees with its target
      level_seen = (level_lo != target) ? level_lo : level_hi;
      odd_wrong[i] = !at_target[i] && (level_seen[1] != target[1]);
      even_wrong[i] = !at_target[i] && ((level_seen[1] ^ level_seen[0]) != (target[1] ^ target[0]));
    end
  end

  // Phase choice after each verify
  cell_mask_t overshoot_reset;
  logic set_go;
  logic reset_go;
  logic overshoot_go;
  logic step_go;

  assign overshoot_reset = overshoot & ~overshoot_used_q;
  // Each decision takes two cycles: the first registers which classes hold any cell, the second
  // acts on them. This keeps the 292-cell reductions off the paths into the phase and mask flops.
  typedef struct packed {
    logic set;
    logic reset;
    logic overshoot;
    logic step;
  } class_any_t;

  logic decide_act_q;
  logic decide_eval;
  logic decide_act;
  class_any_t any_q;

  assign decide_eval = (state_q == PV_DECIDE) && !decide_act_q;
  assign decide_act  = (state_q == PV_DECIDE) && decide_act_q;

  lzf_reg #(
      .T(logic)
  ) u_decide_act (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((state_q == PV_DECIDE) | decide_act_q),
      .d    ((state_q == PV_DECIDE) & ~decide_act_q),
      .q    (decide_act_q)
  );

  lzf_reg #(
      .T(class_any_t)
  ) u_any (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (decide_eval),
      .d    ('{set: |need_set, reset: |need_reset, overshoot: |overshoot_reset, step: |need_step}),
      .q    (any_q)
  );

  assign set_go = any_q.set && (round_q < cfg_i.pv.set_max);
  assign reset_go = any_q.reset && (round_q < cfg_i.pv.reset_max);
  assign overshoot_go = any_q.overshoot && (round_q < cfg_i.pv.pset_max);
  assign step_go = any_q.step && (round_q < cfg_i.pv.pset_max);

  always_comb begin
    stage_d = stage_q;
    round_d = round_q;
    phase_issue = 1'b0;
    phase_kind = PK_SET;
    phase_mask = need_set;
    overshoot_load = 1'b0;
    overshoot_mark = 1'b0;
    classify_start = 1'b0;
    if (verify_start && (state_q == PV_ENCODE)) begin
      stage_d = STAGE_SET;
      round_d = '0;
    end else if (decide_act) begin
      unique case (stage_q)
        STAGE_SET: begin
          if (set_go) begin
            phase_issue = 1'b1;
            round_d = round_q + 1'b1;
          end else begin
            stage_d = STAGE_RESET;
            round_d = '0;
          end
        end
        STAGE_RESET: begin
          phase_kind = PK_RESET;
          phase_mask = need_reset;
          if (reset_go) begin
            phase_issue = 1'b1;
            round_d = round_q + 1'b1;
          end else begin
            stage_d = STAGE_PSET;
            round_d = '0;
            overshoot_load = 1'b1;
          end
        end
        default: begin
          // An overshoot goes back through RESET once and does not use up a step
          if (overshoot_go) begin
            phase_kind = PK_RESET;
            phase_mask = overshoot_reset;
            phase_issue = 1'b1;
            overshoot_mark = 1'b1;
          end else if (step_go) begin
            phase_kind = PK_PSET;
            phase_mask = need_step;
            phase_issue = 1'b1;
            round_d = round_q + 1'b1;
          end else begin
            classify_start = 1'b1;
          end
        end
      endcase
    end
  end

  lzf_reg #(
      .T(pv_stage_e),
      .RESET_VALUE(STAGE_SET)
  ) u_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (stage_d != stage_q),
      .d    (stage_d),
      .q    (stage_q)
  );

  lzf_reg #(
      .T(round_t)
  ) u_round (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (round_d != round_q),
      .d    (round_d),
      .q    (round_q)
  );

  // Cells that overshot before the steps began have failed RESET already, so they get no second one
  lzf_reg #(
      .T(cell_mask_t)
  ) u_overshoot_used (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (overshoot_load | overshoot_mark),
      .d    (overshoot_load ? overshoot : (overshoot_used_q | overshoot_reset)),
      .q    (overshoot_used_q)
  );

  pulse_cmd_t phase_d;

  always_comb begin
    phase_d = phase_q;
    if (phase_issue) begin
      phase_d = '{valid: 1'b1, row: row_q, kind: phase_kind, mask: phase_mask};
    end else begin
      phase_d.valid = 1'b0;
    end
  end

  lzf_reg #(
      .T(pulse_cmd_t)
  ) u_phase (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (phase_issue | phase_q.valid),
      .d    (phase_d),
      .q    (phase_q)
  );

  assign pv_cs_phase_o = phase_q;

  // Residual wrong bits per half: odd over cells 0..274, even over the code length of the format.
  // They are counted after every verify, in the evaluation cycle, and used once the last phase
  // has been decided.
  cell_mask_t odd_span;
  cell_mask_t even_span;
  cell_count_t odd_residual;
  cell_count_t even_residual;
  logic odd_count_valid;
  logic even_count_valid;
  logic beyond_code;
  logic over_limit;

  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      odd_span[i]  = (i < ODD_N);
      even_span[i] = (i < BCH_N_T2) || (fmt_q == FMT_T4);
    end
  end

  lzf_pv_popcount #(
      .WIDTH(CELLS)
  ) u_odd_count (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(decide_eval),
      .bits_i (odd_wrong & odd_span),
      .valid_o(odd_count_valid),
      .count_o(odd_residual)
  );

  lzf_pv_popcount #(
      .WIDTH(CELLS)
  ) u_even_count (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(decide_eval),
      .bits_i (even_wrong & even_span),
      .valid_o(even_count_valid),
      .count_o(even_residual)
  );

  assign count_valid = (state_q == PV_COUNT) && odd_count_valid && even_count_valid;
  assign beyond_code = (odd_residual > cell_count_t'(ODD_LIMIT))
      || (even_residual > cell_count_t'((fmt_q == FMT_T4) ? EVEN_LIMIT_T4 : EVEN_LIMIT_T2));

  // No spare is ever claimed yet, so a job over the retirement limit always completes failed
  assign over_limit = (odd_residual > cell_count_t'(cfg_i.pv.retire_odd))
      || (even_residual > cell_count_t'(cfg_i.pv.retire_even));

  // Completion
  assign finish = (fill_result && fill_uncorr) || count_valid;
  assign finish_fill_fail = fill_result && fill_uncorr;
  assign finish_write_fail = count_valid && over_limit;

  logic done_q;
  logic slverr_q;
  logic prog_q;
  logic fill_fail_q;
  logic write_fail_q;

  lzf_reg #(
      .T(logic)
  ) u_done (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (finish | done_q),
      .d    (finish),
      .q    (done_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_slverr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (finish),
      .d    (finish_fill_fail | (count_valid && beyond_code)),
      .q    (slverr_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_prog (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (finish | prog_q),
      .d    (count_valid),
      .q    (prog_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_fill_fail (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (finish | fill_fail_q),
      .d    (finish_fill_fail),
      .q    (fill_fail_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_write_fail (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (finish | write_fail_q),
      .d    (finish_write_fail),
      .q    (write_fail_q)
  );

  assign pv_job_done_o = '{valid: done_q, entry: entry_q, slverr: slverr_q, map_hold: 1'b0};
  assign pv_arb_done_o = done_q;
  assign pv_ref_prog_o = '{valid: prog_q, region: region_q};
  assign pv_fill_fail_o = fill_fail_q;
  assign pv_write_fail_o = write_fail_q;
  assign pv_idle_o = (state_q == PV_IDLE) && !done_q;

  // Job steps
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      PV_IDLE: begin
        if (job_start) begin
          state_d = PV_LOAD;
        end
      end
      PV_LOAD: begin
        state_d = load_partial ? PV_FILL : PV_ENCODE;
      end
      PV_FILL: begin
        if (fill_result) begin
          state_d = fill_uncorr ? PV_IDLE : PV_FILL_WRITE;
        end
      end
      PV_FILL_WRITE: begin
        state_d = PV_ENCODE;
      end
      PV_ENCODE: begin
        if (verify_start) begin
          state_d = PV_VERIFY_LO;
        end
      end
      PV_VERIFY_LO: begin
        if (sense_taken) begin
          state_d = PV_VERIFY_HI;
        end
      end
      PV_VERIFY_HI: begin
        if (sense_taken) begin
          state_d = PV_VERIFY_WAIT;
        end
      end
      PV_VERIFY_WAIT: begin
        if (verify_done) begin
          state_d = PV_DECIDE;
        end
      end
      PV_DECIDE: begin
        if (phase_issue) begin
          state_d = PV_PHASE;
        end else if (classify_start) begin
          state_d = PV_CLASSIFY;
        end
      end
      PV_PHASE: begin
        if (verify_start) begin
          state_d = PV_VERIFY_LO;
        end
      end
      PV_CLASSIFY: begin
        state_d = PV_COUNT;
      end
      PV_COUNT: begin
        if (count_valid) begin
          state_d = PV_IDLE;
        end
      end
      default: state_d = PV_IDLE;
    endcase
  end

  lzf_reg #(
      .T(pv_state_e),
      .RESET_VALUE(PV_IDLE)
  ) u_state (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (state_d != state_q),
      .d    (state_d),
      .q    (state_q)
  );

  // Fields used by later job kinds and by other units
  logic unused_inputs;
  assign unused_inputs = ^{
      cfg_i,
      arb_pv_job_i.kind,
      arb_pv_job_i.la,
      arb_pv_job_i.xl.slot,
      arb_pv_job_i.xl.retired,
      arb_pv_job_i.src,
      arb_pv_job_i.rewrite_all,
      arb_pv_job_i.migrating,
      mp_sense_i.tag.fmt,
      mp_sense_i.tag.step
  };

endmodule
