// Program-and-verify sequencer: runs one line job at a time on the macro.
//
// A host job takes its line from the line buffer, filling a partial entry from the array first,
// and a maintenance job reads its source row, both through the retry ladder. We encode the line,
// pre-read the row with both verify references and program it differentially in SET, RESET and
// partial-SET phases, each followed by a verify, so no cell that already reads at its target is
// pulsed. The flip engine then picks subblocks to invert, and if it picks any we encode again and
// run a second write from the last verify. lzf_pv_job decides where the job reads and programs,
// whether a program over the retirement limit runs again on a spare, and reports the outcome.
// From the pre-read on, the job shows the arbiter its pause points, where the macro may be lent
// to reads. Our commands then simply wait at the port, which takes the arbiter's sense first.
// With two banks every command goes to the bank of the job's destination. The source senses then
// join the sense stream beside reads of the other bank, and verify levels come back on a capture
// of their own.
module lzf_pv_seq
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  cfg_t                                 cfg_i,
    input  job_grant_t                           arb_pv_job_i,
    input  logic          [BANKS-1:0][SPARE_W:0] wl_pv_spare_ptr_i,
    output logic                                 pv_arb_done_o,
    output lb_idx_t                              pv_lb_rd_entry_o,
    input  lb_line_t                             lb_pv_line_i,
    output lb_fill_t                             pv_lb_fill_o,
    output job_done_t                            pv_job_done_o,
    output enc_req_t                             pv_enc_req_o,
    input  enc_res_t                             enc_pv_res_i,
    output sense_cmd_t                           pv_mp_sense_o,
    input  logic                                 mp_pv_sense_ready_i,
    input  sense_res_t                           mp_sense_i,
    input  sense_res_t                           mp_verify_i,
    input  dec_res_t                             dec_pv_res_i,
    output region_t                              pv_ref_region_o,
    input  ref_set_t                             ref_pv_codes_i,
    output region_event_t                        pv_ref_prog_o,
    output pulse_cmd_t                           pv_cs_phase_o,
    input  logic                                 cs_pv_phase_done_i,
    input  cs_pause_t                            cs_pv_pause_i,
    output job_pause_t                           pv_arb_pause_o,
    output logic                                 pv_fill_fail_o,
    output logic                                 pv_write_fail_o,
    output job_result_t                          pv_job_result_o,
    output line_event_t                          pv_line_event_o,
    output resid_event_t                         pv_resid_event_o,
    output logic                                 pv_idle_o
);

  localparam int unsigned COUNT_W = $clog2(CELLS + 1);
  localparam int unsigned ROUND_W = 4;

  // Verify senses are told apart by the slot field of their tag
  localparam rd_slot_t VERIFY_SLOT_LO = rd_slot_t'(0);
  localparam rd_slot_t VERIFY_SLOT_HI = rd_slot_t'(1);

  typedef logic [COUNT_W-1:0] cell_count_t;
  typedef logic [ROUND_W-1:0] round_t;

  typedef enum logic [3:0] {
    PV_IDLE,
    PV_LOAD,
    PV_FILL,
    PV_PROGRAM,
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
  logic raw_q;
  logic second_q;
  flags_t flags_q;

  // Events of the current state
  logic job_start;
  logic host;
  logic need_source;
  logic fill_start;
  logic fill_result;
  logic fill_uncorr;
  logic sense_taken;
  logic target_ready;
  logic verify_start;
  logic second_start;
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
  logic flip_valid;
  flags_t flip_flags;
  logic flip_wait;
  logic program_end;

  // Job-kind control
  bank_t bank;
  lb_idx_t entry;
  row_t source_row;
  fmt_e source_fmt;
  row_t row_q;
  fmt_e fmt_q;
  logic source_program;
  logic source_raw;
  logic rerun;
  logic job_done;
  cell_count_t odd_residual;
  cell_count_t even_residual;

  lzf_pv_job #(
      .BANKS(BANKS)
  ) u_job (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_i                  (cfg_i),
      .arb_pv_job_i           (arb_pv_job_i),
      .wl_pv_spare_ptr_i      (wl_pv_spare_ptr_i),
      .job_seq_host_o         (host),
      .job_seq_bank_o         (bank),
      .job_seq_entry_o        (entry),
      .job_seq_fmt_o          (fmt_q),
      .job_seq_source_row_o   (source_row),
      .job_seq_source_fmt_o   (source_fmt),
      .job_seq_row_o          (row_q),
      .pv_ref_region_o        (pv_ref_region_o),
      .seq_job_source_done_i  (fill_result),
      .seq_job_source_uncorr_i(fill_uncorr),
      .dec_pv_res_i           (dec_pv_res_i),
      .job_seq_program_o      (source_program),
      .job_seq_raw_o          (source_raw),
      .seq_job_program_end_i  (program_end),
      .seq_job_odd_count_i    (odd_residual),
      .seq_job_even_count_i   (even_residual),
      .seq_job_flags_i        (flags_q),
      .job_seq_rerun_o        (rerun),
      .job_seq_done_o         (job_done),
      .pv_arb_done_o          (pv_arb_done_o),
      .pv_job_done_o          (pv_job_done_o),
      .pv_job_result_o        (pv_job_result_o),
      .pv_line_event_o        (pv_line_event_o),
      .pv_resid_event_o       (pv_resid_event_o),
      .pv_ref_prog_o          (pv_ref_prog_o),
      .pv_fill_fail_o         (pv_fill_fail_o),
      .pv_write_fail_o        (pv_write_fail_o)
  );

  assign job_start = (state_q == PV_IDLE) && arb_pv_job_i.valid;
  assign need_source = !host || (lb_pv_line_i.mask != '1);
  assign sense_taken = sense_q.valid && mp_pv_sense_ready_i;
  assign verify_lo_result = mp_verify_i.valid && (mp_verify_i.tag.src == SRC_VERIFY)
      && (mp_verify_i.tag.slot == VERIFY_SLOT_LO);
  assign verify_hi_result = mp_verify_i.valid && (mp_verify_i.tag.src == SRC_VERIFY)
      && (mp_verify_i.tag.slot == VERIFY_SLOT_HI);
  assign verify_done = (state_q == PV_VERIFY_WAIT) && (verify_got_q == 2'b11);

  assign pv_lb_rd_entry_o = entry;

  // Source read, up the retry ladder
  sense_cmd_t fill_sense;

  assign fill_start = (state_q == PV_LOAD) && need_source;

  lzf_pv_ladder u_fill (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_i                  (cfg_i),
      .pv_ladder_start_i      (fill_start),
      .pv_ladder_bank_i       (bank),
      .pv_ladder_row_i        (source_row),
      .pv_ladder_fmt_i        (source_fmt),
      .ref_ladder_codes_i     (ref_pv_codes_i),
      .ladder_mp_sense_o      (fill_sense),
      .mp_ladder_sense_ready_i(mp_pv_sense_ready_i),
      .dec_ladder_res_i       (dec_pv_res_i),
      .ladder_pv_done_o       (fill_result),
      .ladder_pv_uncorr_o     (fill_uncorr)
  );

  // Source line: a host entry merged with its fill read, or the decoded source of a maintenance job
  line_t fill_merged;
  logic  line_load;

  always_comb begin
    for (int k = 0; k < LINE_BYTES; k++) begin
      fill_merged[8*k+:8] = (host && lb_pv_line_i.mask[k]) ? lb_pv_line_i.data[8*k+:8]
          : dec_pv_res_i.data[8*k+:8];
    end
  end

  assign line_load = (state_q == PV_LOAD) || (fill_result && source_program && !source_raw);

  lzf_reg #(
      .T(line_t)
  ) u_line (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (line_load),
      .d    ((state_q == PV_LOAD) ? lb_pv_line_i.data : fill_merged),
      .q    (line_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_fill_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((fill_result & host) | fill_valid_q),
      .d    (fill_result & host & ~fill_uncorr),
      .q    (fill_valid_q)
  );

  assign pv_lb_fill_o = '{valid: fill_valid_q, entry: entry, data: line_q};

  // A move or restore whose source stays uncorrectable programs the levels of its last sense
  lzf_reg #(
      .T(logic)
  ) u_raw (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_start | fill_result),
      .d    (!job_start && source_raw),
      .q    (raw_q)
  );

  // Encode requests: flags clear for the first write, the flip flags for the second
  logic enc_first;
  logic enc_start;

  assign enc_first = ((state_q == PV_LOAD) && !need_source) || ((state_q == PV_PROGRAM) && !raw_q);
  assign flip_wait = (state_q == PV_COUNT) && !second_q && !raw_q;
  assign second_start = flip_wait && flip_valid && (flip_flags != '0);
  assign enc_start = enc_first || second_start;

  lzf_reg #(
      .T(logic)
  ) u_enc_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (enc_start | enc_valid_q),
      .d    (enc_start),
      .q    (enc_valid_q)
  );

  lzf_reg #(
      .T(flags_t)
  ) u_flags (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_start | (state_q == PV_PROGRAM) | second_start),
      .d    (second_start ? flip_flags : '0),
      .q    (flags_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_second (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_start | (state_q == PV_PROGRAM) | second_start),
      .d    (second_start),
      .q    (second_q)
  );

  assign pv_enc_req_o = '{valid: enc_valid_q, fmt: fmt_q, flags: flags_q, data: line_q};

  // Target levels: the encoder's, or the sensed levels of an uncorrectable source
  logic raw_capture;

  assign raw_capture = (state_q == PV_FILL) && mp_sense_i.valid && (mp_sense_i.tag.src == SRC_JOB);

  lzf_reg #(
      .T(levels_t)
  ) u_target (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (((state_q == PV_ENCODE) && enc_pv_res_i.valid) | raw_capture),
      .d    (raw_capture ? mp_sense_i.levels : enc_pv_res_i.levels),
      .q    (target_q)
  );

  // Verify senses, two per verify. A second write starts from the last verify of the first.
  logic sense_hi_load;
  sense_cmd_t sense_d;

  assign target_ready = (state_q == PV_ENCODE) && (enc_pv_res_i.valid || raw_q);
  assign verify_start = (target_ready && !second_q) || ((state_q == PV_PHASE) && cs_pv_phase_done_i);
  assign sense_hi_load = (state_q == PV_VERIFY_LO) && sense_taken;

  always_comb begin
    sense_d = sense_q;
    if (verify_start) begin
      sense_d = '{
          valid: 1'b1,
          bank: bank,
          row: row_q,
          refs: cfg_i.verify_lo,
          tag: '{src: SRC_VERIFY, slot: VERIFY_SLOT_LO, fmt: fmt_q, step: '0}
      };
    end else if (sense_hi_load) begin
      sense_d = '{
          valid: 1'b1,
          bank: bank,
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

  // The source read is over before the first verify, so the two never drive the port together
  assign pv_mp_sense_o = fill_sense.valid ? fill_sense : sense_q;

  // Verify levels
  lzf_reg #(
      .T(levels_t)
  ) u_verify_lo (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (verify_lo_result),
      .d    (mp_verify_i.levels),
      .q    (verify_lo_q)
  );

  lzf_reg #(
      .T(levels_t)
  ) u_verify_hi (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (verify_hi_result),
      .d    (mp_verify_i.levels),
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
    if (target_ready) begin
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
      phase_d = '{valid: 1'b1, bank: bank, row: row_q, kind: phase_kind, mask: phase_mask};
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
  logic odd_count_valid;
  logic even_count_valid;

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

  // Flip choice after the first write. It lands one cycle after the counts, which hold.
  lzf_flip_eng u_flip_eng (
      .clk                (clk),
      .rst_n              (rst_n),
      .pv_flip_start_i    (classify_start & ~second_q & ~raw_q),
      .pv_flip_target_i   (target_q),
      .pv_flip_verify_lo_i(verify_lo_q),
      .pv_flip_verify_hi_i(verify_hi_q),
      .flip_pv_valid_o    (flip_valid),
      .flip_pv_flags_o    (flip_flags)
  );

  // A program ends with the counts of its last verify: after the second write, after a first
  // write that flips nothing, or after a write of sensed levels, which is never flipped
  assign program_end = flip_wait ? (flip_valid && (flip_flags == '0)) : count_valid;

  assign pv_idle_o   = (state_q == PV_IDLE) && !job_done;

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
        state_d = need_source ? PV_FILL : PV_ENCODE;
      end
      PV_FILL: begin
        if (fill_result) begin
          state_d = source_program ? PV_PROGRAM : PV_IDLE;
        end
      end
      PV_PROGRAM: begin
        state_d = PV_ENCODE;
      end
      PV_ENCODE: begin
        if (target_ready) begin
          state_d = second_q ? PV_DECIDE : PV_VERIFY_LO;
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
        if (second_start) begin
          state_d = PV_ENCODE;
        end else if (program_end) begin
          state_d = rerun ? PV_PROGRAM : PV_IDLE;
        end
      end
      default: state_d = PV_IDLE;
    endcase
  end

  // Pause points, from the pre-read to the last verify. The flag is set from the next state, so
  // it is valid in the cycle it describes. It leaves out both halves of a verify pair once its
  // first sense is taken, the evaluation after each verify and the end of the job. A pulse of the
  // phase needs no term here: the port's issue-ok rises only in the last cycle of the pulse, and
  // a read decided then reaches the pins after the pulse has ended.
  logic program_part_q;
  logic pause_state_d;
  logic pause_state_q;

  lzf_reg #(
      .T(logic)
  ) u_program_part (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_start | ((state_q == PV_VERIFY_LO) & sense_taken & ~program_part_q)),
      .d    (!job_start),
      .q    (program_part_q)
  );

  assign pause_state_d = program_part_q && ((state_d == PV_PROGRAM) || (state_d == PV_ENCODE)
      || (state_d == PV_VERIFY_LO) || (state_d == PV_PHASE));

  lzf_reg #(
      .T(logic)
  ) u_pause_state (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pause_state_d != pause_state_q),
      .d    (pause_state_d),
      .q    (pause_state_q)
  );

  // A source sense waiting for the port is a stream sense, which only the other bank's reads can
  // pass with two banks. With one bank the job owns the port and nothing needs the flag.
  logic stream_wait;

  assign stream_wait = (BANKS > 1) && fill_sense.valid;

  assign pv_arb_pause_o = '{
          point: pause_state_q,
          current_wait: pause_state_q && cs_pv_pause_i.current_wait,
          command: pv_mp_sense_o.valid || cs_pv_pause_i.command,
          stream: stream_wait
      };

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

  // Tag fields that only the decoder reads
  logic unused_tag;
  assign unused_tag = ^{
      mp_sense_i.tag.fmt, mp_sense_i.tag.step, mp_verify_i.tag.fmt, mp_verify_i.tag.step
  };

endmodule
