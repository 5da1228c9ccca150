// Checker bound to lzf_pv_seq: job handshakes, sense and phase order, and no pulse at target
module lzf_pv_chk
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic          clk,
    input logic          rst_n,
    input cfg_t          cfg_i,
    input job_grant_t    arb_pv_job_i,
    input logic          pv_arb_done_o,
    input lb_line_t      lb_pv_line_i,
    input lb_fill_t      pv_lb_fill_o,
    input job_done_t     pv_job_done_o,
    input enc_req_t      pv_enc_req_o,
    input enc_res_t      enc_pv_res_i,
    input sense_cmd_t    pv_mp_sense_o,
    input logic          mp_pv_sense_ready_i,
    input sense_res_t    mp_sense_i,
    input sense_res_t    mp_verify_i,
    input dec_res_t      dec_pv_res_i,
    input region_event_t pv_ref_prog_o,
    input pulse_cmd_t    pv_cs_phase_o,
    input logic          cs_pv_phase_done_i,
    input logic          pv_fill_fail_o,
    input logic          pv_write_fail_o,
    input logic          pv_idle_o,
    input logic [BANKS-1:0][SPARE_W:0] wl_pv_spare_ptr_i,
    input job_result_t   pv_job_result_o,
    input line_event_t   pv_line_event_o,
    input resid_event_t  pv_resid_event_o,
    input row_t          row_q,
    input logic          target_ready,
    input logic          second_q,
    input flags_t        flags_q,
    input cs_pause_t     cs_pv_pause_i,
    input job_pause_t    pv_arb_pause_o
);

  // Spares of one bank sit above its lines and its gap row
  localparam int BANK_SPARES = int'(bank_spares(BANKS));
  localparam int SPARE_ROW_BASE = int'(bank_lines(BANKS)) + 1;

  // The first sampled edge can precede any reset edge in a run from a random start
  bit first_edge_seen_q = 1'b0;

  always @(posedge clk) first_edge_seen_q <= 1'b1;


  // Job, target and verify tracking
  logic job_active;
  job_grant_t job;
  logic job_partial;
  logic job_loaded;
  levels_t target;
  logic target_valid;
  levels_t verify_lo;
  levels_t verify_hi;
  logic [1:0] verify_fresh;
  logic phase_active;
  int unsigned set_phases;
  int unsigned pset_phases;
  logic fill_seen;
  ladder_step_t fill_step;
  logic fill_uncorr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      job <= '0;
      job_partial <= 1'b0;
      job_loaded <= 1'b0;
      target <= '0;
      target_valid <= 1'b0;
      verify_lo <= '0;
      verify_hi <= '0;
      verify_fresh <= '0;
      phase_active <= 1'b0;
      set_phases <= 0;
      pset_phases <= 0;
      fill_seen <= 1'b0;
      fill_step <= '0;
      fill_uncorr <= 1'b0;
    end else begin
      if (arb_pv_job_i.valid) begin
        job_active <= 1'b1;
        job <= arb_pv_job_i;
        job_loaded <= 1'b0;
        target_valid <= 1'b0;
        verify_fresh <= '0;
        set_phases <= 0;
        pset_phases <= 0;
        fill_seen <= 1'b0;
      end
      if (dec_pv_res_i.valid && dec_pv_res_i.tag.src == SRC_JOB) begin
        fill_seen <= 1'b1;
        fill_step <= dec_pv_res_i.tag.step;
        fill_uncorr <= dec_pv_res_i.odd_status == HALF_UNCORR
            || dec_pv_res_i.even_status == HALF_UNCORR;
      end
      if (job_active && !job_loaded) begin
        job_loaded  <= 1'b1;
        job_partial <= (lb_pv_line_i.mask != '1);
      end
      if (pv_arb_done_o) begin
        job_active <= 1'b0;
      end
      if (target_ready) begin
        set_phases  <= 0;
        pset_phases <= 0;
      end
      if (enc_pv_res_i.valid) begin
        target <= enc_pv_res_i.levels;
        target_valid <= 1'b1;
      end
      if (mp_verify_i.valid && mp_verify_i.tag.src == SRC_VERIFY) begin
        if (mp_verify_i.tag.slot == '0) begin
          verify_lo <= mp_verify_i.levels;
          verify_fresh[0] <= 1'b1;
        end else begin
          verify_hi <= mp_verify_i.levels;
          verify_fresh[1] <= 1'b1;
        end
      end
      if (pv_cs_phase_o.valid) begin
        phase_active <= 1'b1;
        verify_fresh <= '0;
        if (pv_cs_phase_o.kind == PK_SET) set_phases <= set_phases + 1;
        if (pv_cs_phase_o.kind == PK_PSET) pset_phases <= pset_phases + 1;
      end
      // A move or restore of an uncorrectable source programs its last sensed levels
      if (mp_sense_i.valid && mp_sense_i.tag.src == SRC_JOB && !target_valid) begin
        target <= mp_sense_i.levels;
      end
      if (pv_mp_sense_o.valid && pv_mp_sense_o.tag.src == SRC_VERIFY) begin
        target_valid <= 1'b1;
      end
      if (cs_pv_phase_done_i) begin
        phase_active <= 1'b0;
      end
    end
  end

  // Bank and spare pointer of the running job
  bank_t job_bank;
  logic [SPARE_W:0] spare_ptr;

  assign job_bank  = (BANKS > 1) ? job.xl.bank : '0;
  assign spare_ptr = wl_pv_spare_ptr_i[(BANKS>1)?int'(job.xl.bank) : 0];

  // Cells that read at their target, or at RESET, on both verify senses
  cell_mask_t at_target;
  cell_mask_t at_reset;
  cell_mask_t target_mid;

  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      at_target[i] = (verify_lo[2*i+:2] == target[2*i+:2]) && (verify_hi[2*i+:2] == target[2*i+:2]);
      at_reset[i] = (verify_lo[2*i+:2] == LVL_RESET) && (verify_hi[2*i+:2] == LVL_RESET);
      target_mid[i] = (target[2*i+:2] == LVL_01) || (target[2*i+:2] == LVL_10);
    end
  end

  // Phases
  a_no_pulse_at_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_cs_phase_o.valid |-> (pv_cs_phase_o.mask & at_target) == '0)
  else report("pv: phase pulses a cell that reads at its target");

  a_reset_not_at_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_cs_phase_o.valid && pv_cs_phase_o.kind == PK_RESET |-> (pv_cs_phase_o.mask & at_reset) == '0)
  else report("pv: RESET phase on a cell already at RESET");

  a_pset_mid_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_cs_phase_o.valid && pv_cs_phase_o.kind == PK_PSET |-> (pv_cs_phase_o.mask & ~target_mid) == '0)
  else report("pv: partial-SET step on a cell without an intermediate target");

  a_phase_after_verify :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_cs_phase_o.valid |-> verify_fresh == 2'b11 && target_valid && !phase_active && job_active)
  else report("pv: phase without a complete verify before it");

  a_phase_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_cs_phase_o.valid |-> pv_cs_phase_o.mask != '0 && pv_cs_phase_o.row == row_q
      && pv_cs_phase_o.kind inside {PK_RESET, PK_SET, PK_PSET})
  else report("pv: empty phase, wrong row or unknown kind");

  a_phase_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pv_cs_phase_o.valid |=> !pv_cs_phase_o.valid)
  else report("pv: phase valid for more than one cycle");

  a_set_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_cs_phase_o.valid && pv_cs_phase_o.kind == PK_SET |-> set_phases < int'(cfg_i.pv.set_max))
  else report("pv: more SET phases than SET_MAX");

  a_pset_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_cs_phase_o.valid && pv_cs_phase_o.kind == PK_PSET |-> pset_phases < int'(cfg_i.pv.pset_max))
  else report("pv: more partial-SET steps than PSET_MAX");

  // Senses
  a_sense_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_mp_sense_o.valid && !mp_pv_sense_ready_i |=> pv_mp_sense_o.valid && $stable(
      pv_mp_sense_o
  ))
  else report("pv: sense command dropped or changed before ready");

  a_sense_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_mp_sense_o.valid |-> job_active && !phase_active && pv_mp_sense_o.row == (
      (pv_mp_sense_o.tag.src == SRC_VERIFY) ? row_q : ((job.kind == JOB_HOST) ? job.xl.row : job.src.row)))
  else report("pv: sense outside a job, during a phase or on the wrong row");

  a_verify_refs :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_mp_sense_o.valid && pv_mp_sense_o.tag.src == SRC_VERIFY
      |-> pv_mp_sense_o.refs == ((pv_mp_sense_o.tag.slot == '0) ? cfg_i.verify_lo : cfg_i.verify_hi))
  else report("pv: verify sense with references other than VERIFY_LO or VERIFY_HI");

  a_fill_sense_partial :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_mp_sense_o.valid && pv_mp_sense_o.tag.src == SRC_JOB |-> !target_valid && ((job.kind == JOB_HOST)
      ? (job_partial && pv_mp_sense_o.tag.fmt == job.xl.fmt) : (pv_mp_sense_o.tag.fmt == job.src.fmt)))
  else report("pv: fill read for a full entry or with the wrong tag");

  // A fill read starts at step 0 and goes one step up only after an uncorrectable decode
  a_fill_sense_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_mp_sense_o.valid && pv_mp_sense_o.tag.src == SRC_JOB |-> pv_mp_sense_o.tag.step <= cfg_i.ladder_steps
      && (fill_seen ? (fill_uncorr && pv_mp_sense_o.tag.step == fill_step + 1'b1) : pv_mp_sense_o.tag.step == '0))
  else report("pv: fill read step out of the ladder's order or past LADDER_STEPS");

  a_fill_fail_after_ladder :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_fill_fail_o |-> fill_seen && fill_uncorr && fill_step == cfg_i.ladder_steps)
  else report("pv: fill failure before the last step of the ladder");

  a_fill_write_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_lb_fill_o.valid |-> fill_seen && !fill_uncorr)
  else report("pv: fill write without a correctable fill decode");

  a_sense_src :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_mp_sense_o.valid |-> pv_mp_sense_o.tag.src inside {SRC_JOB, SRC_VERIFY})
  else report("pv: sense with a host tag");

  // Line buffer and encoder
  a_fill_partial :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_lb_fill_o.valid |-> job_active && job_partial && pv_lb_fill_o.entry == job.entry)
  else report("pv: fill write for a full entry or another entry");

  a_fill_keeps_entry_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) pv_lb_fill_o.valid |-> merge_keeps(
      lb_pv_line_i, pv_lb_fill_o.data
  ))
  else report("pv: fill write changed bytes that the entry holds");

  a_enc_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_enc_req_o.valid |-> job_active && pv_enc_req_o.fmt == job.xl.fmt
      && ((pv_enc_req_o.flags == '0) != second_q))
  else report("pv: encode request outside a job, with the wrong format, or flags that do not match the write");

  a_enc_result_next :
  assert property (@(posedge clk) disable iff (!rst_n) pv_enc_req_o.valid |=> enc_pv_res_i.valid)
  else report("pv: encoder result not one cycle after the request");

  // Jobs
  a_job_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) arb_pv_job_i.valid |-> pv_idle_o && !job_active)
  else report("pv: job granted while the sequencer is busy");

  a_done_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_arb_done_o |-> job_active && !phase_active && !pv_mp_sense_o.valid
      && (!pv_job_done_o.valid || pv_job_done_o.entry == job.entry))
  else report("pv: job done outside a job or with work in flight");

  a_arb_done_with_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_job_done_o.valid == (pv_arb_done_o && job.kind == JOB_HOST))
  else report("pv: line-buffer completion apart from the done of a host job");

  // One result per grant, in the done cycle
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_job_result_o.valid == pv_arb_done_o && (!pv_job_result_o.valid || (pv_job_result_o.kind == job.kind
      && pv_job_result_o.la == job.la && pv_job_result_o.slot == job.xl.slot)))
  else report("pv: job result missing, doubled or not of the granted job");

  a_result_spares :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_job_result_o.valid |-> int'(pv_job_result_o.spares) <= RERUNS_MAX
      && (pv_job_result_o.spares == '0 || int'(spare_ptr) + int'(pv_job_result_o.spares) <= BANK_SPARES)
      && pv_job_done_o.map_hold == (pv_job_done_o.valid && cfg_i.map_sync && pv_job_result_o.spares != '0))
  else report("pv: spares claimed past the table or the map hold wrong");

  a_result_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_job_result_o.valid |-> (!pv_job_result_o.saved || (pv_job_result_o.programmed && job.kind == JOB_PATROL))
      && (!pv_job_result_o.src_uncorr || job.kind != JOB_HOST)
      && (pv_job_result_o.programmed == pv_ref_prog_o.valid)
      && (pv_job_result_o.write_fail == pv_write_fail_o))
  else report("pv: job result fields disagree with the job");

  a_line_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_line_event_o.valid == (pv_job_result_o.valid && pv_job_result_o.programmed && job.kind != JOB_PATROL)
      && (!pv_line_event_o.valid || pv_line_event_o.la == job.la))
  else report("pv: line event without a program of a host, move or restore job, or missing");

  a_resid_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_resid_event_o.valid |-> pv_job_result_o.valid && pv_job_result_o.programmed
      && pv_resid_event_o.la == job.la
      && (pv_resid_event_o.odd_count != '0 || pv_resid_event_o.even_count != '0))
  else report("pv: residual event outside the done cycle of a program, or without residuals");

  // Rows: the destination, then spares past the spare pointer of the job's bank
  a_program_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      target_ready |-> row_q == job.xl.row || (int'(row_q) >= SPARE_ROW_BASE + int'(spare_ptr)
      && int'(row_q) < SPARE_ROW_BASE + BANK_SPARES))
  else report("pv: program on a row other than the destination or a free spare of its bank");

  // Banks: a job reads and writes in the bank of its destination, and so does each command
  a_grant_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_pv_job_i.valid && arb_pv_job_i.kind != JOB_HOST |-> arb_pv_job_i.src.bank == arb_pv_job_i.xl.bank)
  else report("pv: maintenance job granted with its source in another bank");

  a_sense_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_mp_sense_o.valid |-> pv_mp_sense_o.bank == job_bank)
  else report("pv: sense in a bank other than the job's");

  a_phase_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_cs_phase_o.valid |-> pv_cs_phase_o.bank == job_bank)
  else report("pv: phase in a bank other than the job's");

  a_result_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_job_result_o.valid |-> pv_job_result_o.bank == job_bank)
  else report("pv: job result with a bank other than the job's");

  // A source sense waiting for the port is shown as a stream sense, with two banks only
  a_stream_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_arb_pause_o.stream == ((BANKS > 1) && pv_mp_sense_o.valid && (pv_mp_sense_o.tag.src == SRC_JOB)))
  else report("pv: stream flag differs from the job's waiting source sense");

  a_fill_fail_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_fill_fail_o |-> pv_job_done_o.valid && pv_job_done_o.slverr && !pv_ref_prog_o.valid
      && job_partial && !target_valid)
  else report("pv: fill failure without an SLVERR completion, or after programming");

  // Over the retirement limit is a write failure, with SLVERR only past what the code corrects
  a_write_fail_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_write_fail_o |-> pv_arb_done_o && pv_ref_prog_o.valid)
  else report("pv: write failure without a program completion");

  // Residual of the last program past the code: more than one odd bit, or more than t even bits
  // for the job's format. The residual event comes in the done cycle, with the result and the
  // completion. A write failure is no cause of its own, because a program over the retirement
  // limits whose residual the code corrects completes with OKAY.
  logic resid_beyond;

  assign resid_beyond = pv_resid_event_o.valid && (int'(pv_resid_event_o.odd_count) > 1
      || int'(pv_resid_event_o.even_count) > ((job.xl.fmt == FMT_T4) ? 4 : 2));

  a_slverr_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_job_done_o.valid && pv_job_done_o.slverr |-> pv_fill_fail_o || resid_beyond)
  else report("pv: SLVERR completion without a cause");

  a_slverr_beyond_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_job_done_o.valid && resid_beyond |-> pv_job_done_o.slverr)
  else report("pv: OKAY completion of a program with a residual beyond the code");

  a_fill_fail_host :
  assert property (@(posedge clk) disable iff (!rst_n) pv_fill_fail_o |-> job.kind == JOB_HOST)
  else report("pv: fill failure of a maintenance job");

  a_prog_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_ref_prog_o.valid |-> pv_arb_done_o && target_valid && pv_ref_prog_o.region == job.xl.region)
  else report("pv: program count without a programmed line");

  a_reset_clear :
  assert property (@(posedge clk) first_edge_seen_q && !rst_n |-> !pv_mp_sense_o.valid && !pv_cs_phase_o.valid
      && !pv_job_done_o.valid && !pv_arb_done_o && !pv_lb_fill_o.valid && !pv_enc_req_o.valid)
  else report("pv: command or completion held in reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        pv_mp_sense_o.valid,
        pv_cs_phase_o.valid,
        pv_job_done_o.valid,
        pv_arb_done_o,
        pv_lb_fill_o.valid,
        pv_enc_req_o.valid,
        pv_ref_prog_o.valid,
        pv_fill_fail_o,
        pv_write_fail_o,
        pv_idle_o
      }
  ))
  else report("pv: unknown output");

  function automatic logic merge_keeps(lb_line_t entry, line_t data);
    for (int k = 0; k < LINE_BYTES; k++) begin
      if (entry.mask[k] && entry.data[8*k+:8] != data[8*k+:8]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  c_overshoot_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      pv_cs_phase_o.valid && pv_cs_phase_o.kind == PK_RESET && pset_phases != 0);

  c_write_fail :
  cover property (@(posedge clk) disable iff (!rst_n) pv_write_fail_o);

  c_fill_fail :
  cover property (@(posedge clk) disable iff (!rst_n) pv_fill_fail_o);

  c_second_write :
  cover property (@(posedge clk) disable iff (!rst_n) pv_enc_req_o.valid && pv_enc_req_o.flags != '0);

  c_rerun_on_spare :
  cover property (@(posedge clk) disable iff (!rst_n) target_ready && row_q != job.xl.row);

  c_residual_event :
  cover property (@(posedge clk) disable iff (!rst_n) pv_resid_event_o.valid);

  c_beyond_code_within_limits :
  cover property (@(posedge clk) disable iff (!rst_n)
      pv_job_done_o.valid && resid_beyond && !pv_write_fail_o);

  c_sensed_levels_programmed :
  cover property (@(posedge clk) disable iff (!rst_n)
      pv_job_result_o.valid && pv_job_result_o.src_uncorr && pv_job_result_o.programmed);

  c_fill_retry :
  cover property (@(posedge clk) disable iff (!rst_n) pv_lb_fill_o.valid && fill_step != '0);

  // Two banks: jobs of bank 1, a rerun on a bank-1 spare and a source sense waiting for the stream
  if (BANKS > 1) begin : g_banks_cover
    c_bank1_job :
    cover property (@(posedge clk) disable iff (!rst_n) pv_job_result_o.valid && pv_job_result_o.bank == 1'b1);

    c_bank1_rerun :
    cover property (@(posedge clk) disable iff (!rst_n)
        pv_job_result_o.valid && pv_job_result_o.bank == 1'b1 && pv_job_result_o.spares != '0);

    c_stream_wait :
    cover property (@(posedge clk) disable iff (!rst_n) pv_arb_pause_o.stream && !mp_pv_sense_ready_i);
  end

  // Failures, counted so a testbench can print its verdict
  int unsigned failures = 0;

  function automatic void report(string text);
    failures++;
    $error("%s", text);
  endfunction


  // Pause points: only in the program part of a job (from its pre-read on), and
  // never while one of its senses is owed (a verify pair counts as one)
  logic sense_owed_q;
  logic program_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_owed_q <= 1'b0;
      program_seen_q <= 1'b0;
    end else begin
      if (pv_mp_sense_o.valid && mp_pv_sense_ready_i) begin
        sense_owed_q <= 1'b1;
      end else if ((mp_sense_i.valid && (mp_sense_i.tag.src == SRC_JOB)) || (mp_verify_i.valid
          && (mp_verify_i.tag.src == SRC_VERIFY) && (mp_verify_i.tag.slot != '0))) begin
        sense_owed_q <= 1'b0;
      end
      if (arb_pv_job_i.valid) begin
        program_seen_q <= 1'b0;
      end else if (pv_mp_sense_o.valid && mp_pv_sense_ready_i
          && (pv_mp_sense_o.tag.src == SRC_VERIFY)) begin
        program_seen_q <= 1'b1;
      end
    end
  end

  a_pause_in_program :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_arb_pause_o.point |-> job_active && program_seen_q && !pv_arb_done_o)
  else report("pv: pause point outside the program part of a job");

  a_pause_nothing_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_arb_pause_o.point |-> !sense_owed_q)
  else report("pv: pause point while a sense of the job is owed");

  a_pause_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_arb_pause_o.command == (pv_mp_sense_o.valid || cs_pv_pause_i.command))
  else report("pv: waiting-command flag differs from the job's commands");

  a_current_wait_is_point :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_arb_pause_o.current_wait |-> pv_arb_pause_o.point)
  else report("pv: current wait shown outside a pause point");

endmodule
