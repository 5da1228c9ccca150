// Job-kind control of the sequencer: what a line job reads, whether and where it programs, and
// what it reports when it completes.
//
// The grant is held for the whole job. After the source read we tell the sequencer whether to
// program and whether to program the sensed levels as they are (an uncorrectable move or restore
// source). After each program we judge its residual stuck cells against the retirement limit and
// either send the sequencer to the next spare row or complete the job. Every outcome of the job
// is registered in its done cycle.
module lzf_pv_job
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  cfg_t                                   cfg_i,
    input  job_grant_t                             arb_pv_job_i,
    input  logic          [  BANKS-1:0][SPARE_W:0] wl_pv_spare_ptr_i,
    output logic                                   job_seq_host_o,
    output bank_t                                  job_seq_bank_o,
    output lb_idx_t                                job_seq_entry_o,
    output fmt_e                                   job_seq_fmt_o,
    output row_t                                   job_seq_source_row_o,
    output fmt_e                                   job_seq_source_fmt_o,
    output row_t                                   job_seq_row_o,
    output region_t                                pv_ref_region_o,
    input  logic                                   seq_job_source_done_i,
    input  logic                                   seq_job_source_uncorr_i,
    input  dec_res_t                               dec_pv_res_i,
    output logic                                   job_seq_program_o,
    output logic                                   job_seq_raw_o,
    input  logic                                   seq_job_program_end_i,
    input  logic          [RESID_W-1:0]            seq_job_odd_count_i,
    input  logic          [RESID_W-1:0]            seq_job_even_count_i,
    input  flags_t                                 seq_job_flags_i,
    output logic                                   job_seq_rerun_o,
    output logic                                   job_seq_done_o,
    output logic                                   pv_arb_done_o,
    output job_done_t                              pv_job_done_o,
    output job_result_t                            pv_job_result_o,
    output line_event_t                            pv_line_event_o,
    output resid_event_t                           pv_resid_event_o,
    output region_event_t                          pv_ref_prog_o,
    output logic                                   pv_fill_fail_o,
    output logic                                   pv_write_fail_o
);

  localparam int unsigned ODD_LIMIT = 1;
  localparam int unsigned EVEN_LIMIT_T2 = 2;
  localparam int unsigned EVEN_LIMIT_T4 = 4;
  localparam int unsigned CORR_BITS_W = 4;

  // Spares of one bank sit above its lines and its gap row
  localparam int unsigned BANK_SPARES = bank_spares(BANKS);
  localparam int unsigned SPARE_ROW_BASE = bank_lines(BANKS) + 1;

  typedef logic [RESID_W-1:0] resid_t;
  typedef logic [RERUN_W-1:0] rerun_t;
  typedef logic [SPARE_W+1:0] spare_sum_t;

  // Job held from its grant
  job_grant_t job_q;
  logic host;

  lzf_reg #(
      .T(job_grant_t)
  ) u_job (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (arb_pv_job_i.valid),
      .d    (arb_pv_job_i),
      .q    (job_q)
  );

  assign host = (job_q.kind == JOB_HOST);
  assign job_seq_host_o = host;

  // Job's bank, the destination's: a move, save or restore reads and writes rows of one bank
  bank_t bank;
  logic [SPARE_W:0] spare_ptr;

  if (BANKS > 1) begin : g_banks
    assign bank = job_q.xl.bank;
    assign spare_ptr = wl_pv_spare_ptr_i[bank];
  end else begin : g_one_bank
    logic unused_bank;

    assign bank = '0;
    assign spare_ptr = wl_pv_spare_ptr_i[0];
    assign unused_bank = ^job_q.xl.bank;
  end

  assign job_seq_bank_o = bank;
  assign job_seq_entry_o = job_q.entry;
  assign job_seq_fmt_o = job_q.xl.fmt;

  // A host job fills from its own row, a maintenance job reads src with that region's references
  assign job_seq_source_row_o = host ? job_q.xl.row : job_q.src.row;
  assign job_seq_source_fmt_o = host ? job_q.xl.fmt : job_q.src.fmt;
  assign pv_ref_region_o = host ? job_q.xl.region : job_q.src.region;

  // Source verdict
  logic [CORR_BITS_W-1:0] corrected_bits;
  logic refresh_due;
  logic patrol_rewrite;

  assign corrected_bits = CORR_BITS_W'(dec_pv_res_i.odd_status == HALF_CORR)
      + ((dec_pv_res_i.even_status == HALF_CORR) ? CORR_BITS_W'(dec_pv_res_i.even_bits) : '0);
  assign refresh_due = (cfg_i.refresh_bits != '0)
      && (corrected_bits >= CORR_BITS_W'(cfg_i.refresh_bits));
  assign patrol_rewrite = job_q.rewrite_all || refresh_due
      || (job_q.migrating && (dec_pv_res_i.fmt == FMT_T2));

  always_comb begin
    job_seq_raw_o = 1'b0;
    unique case (job_q.kind)
      JOB_HOST:   job_seq_program_o = !seq_job_source_uncorr_i;
      JOB_PATROL: job_seq_program_o = !seq_job_source_uncorr_i && patrol_rewrite;
      default: begin
        job_seq_program_o = 1'b1;
        job_seq_raw_o = seq_job_source_uncorr_i;
      end
    endcase
  end

  logic src_uncorr_q;

  lzf_reg #(
      .T(logic)
  ) u_src_uncorr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (arb_pv_job_i.valid | seq_job_source_done_i),
      .d    (!arb_pv_job_i.valid && !host && seq_job_source_uncorr_i),
      .q    (src_uncorr_q)
  );

  // Residual judgement of one program
  logic   beyond_code;
  logic   over_limit;
  logic   spare_left;
  rerun_t reruns_q;

  assign beyond_code = (seq_job_odd_count_i > resid_t'(ODD_LIMIT))
      || (seq_job_even_count_i > resid_t'((job_q.xl.fmt == FMT_T4) ? EVEN_LIMIT_T4 : EVEN_LIMIT_T2));
  assign over_limit = (seq_job_odd_count_i > resid_t'(cfg_i.pv.retire_odd))
      || (seq_job_even_count_i > resid_t'(cfg_i.pv.retire_even));
  assign spare_left = (spare_sum_t'(spare_ptr) + spare_sum_t'(reruns_q)) < spare_sum_t'(BANK_SPARES);
  assign job_seq_rerun_o = seq_job_program_end_i && over_limit && spare_left
      && (reruns_q < rerun_t'(RERUNS_MAX));

  lzf_reg #(
      .T(rerun_t)
  ) u_reruns (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (arb_pv_job_i.valid | job_seq_rerun_o),
      .d    (arb_pv_job_i.valid ? '0 : reruns_q + 1'b1),
      .q    (reruns_q)
  );

  // Program row: the destination, then the k-th spare past the bank's spare pointer
  row_t row_q;
  row_t spare_row;

  assign spare_row = row_t'(SPARE_ROW_BASE) + row_t'(spare_ptr) + row_t'(reruns_q);

  lzf_reg #(
      .T(row_t)
  ) u_row (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (arb_pv_job_i.valid | job_seq_rerun_o),
      .d    (arb_pv_job_i.valid ? arb_pv_job_i.xl.row : spare_row),
      .q    (row_q)
  );

  assign job_seq_row_o = row_q;

  // Completion
  logic finish_source;
  logic finish_program;
  logic finish;

  assign finish_source = seq_job_source_done_i && !job_seq_program_o;
  assign finish_program = seq_job_program_end_i && !job_seq_rerun_o;
  assign finish = finish_source || finish_program;

  typedef struct packed {
    logic done;
    logic programmed;
    logic slverr;
    logic fill_fail;
    logic write_fail;
  } outcome_t;

  outcome_t outcome_d;
  outcome_t outcome_q;

  always_comb begin
    outcome_d = '0;
    if (finish) begin
      outcome_d.done = 1'b1;
      outcome_d.programmed = finish_program;
      outcome_d.fill_fail = finish_source && host;
      outcome_d.write_fail = finish_program && over_limit;
      outcome_d.slverr = outcome_d.fill_fail || (finish_program && beyond_code);
    end
  end

  lzf_reg #(
      .T(outcome_t)
  ) u_outcome (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (finish | outcome_q.done),
      .d    (outcome_d),
      .q    (outcome_q)
  );

  resid_event_t resid_d;
  resid_event_t resid_q;

  assign resid_d = '{
          valid: finish_program && ((seq_job_odd_count_i != '0) || (seq_job_even_count_i != '0)),
          la: job_q.la,
          odd_count: seq_job_odd_count_i,
          even_count: seq_job_even_count_i,
          flips: seq_job_flags_i
      };

  lzf_reg #(
      .T(resid_event_t)
  ) u_resid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (finish_program | resid_q.valid),
      .d    (finish_program ? resid_d : '0),
      .q    (resid_q)
  );

  // Outputs of the done cycle
  assign job_seq_done_o = outcome_q.done;
  assign pv_arb_done_o = outcome_q.done;
  assign pv_job_done_o = '{
          valid: outcome_q.done && host,
          entry: job_q.entry,
          slverr: outcome_q.slverr,
          map_hold: outcome_q.done && host && cfg_i.map_sync && (reruns_q != '0)
      };
  assign pv_job_result_o = '{
          valid: outcome_q.done,
          kind: job_q.kind,
          bank: bank,
          la: job_q.la,
          slot: job_q.xl.slot,
          programmed: outcome_q.programmed,
          spares: reruns_q,
          src_uncorr: src_uncorr_q,
          saved: outcome_q.programmed && (job_q.kind == JOB_PATROL),
          write_fail: outcome_q.write_fail
      };
  assign pv_line_event_o = '{
          valid: outcome_q.done && outcome_q.programmed && (job_q.kind != JOB_PATROL),
          la: job_q.la
      };
  assign pv_resid_event_o = resid_q;
  assign pv_ref_prog_o = '{
          valid: outcome_q.done && outcome_q.programmed,
          region: job_q.xl.region
      };
  assign pv_fill_fail_o = outcome_q.done && outcome_q.fill_fail;
  assign pv_write_fail_o = outcome_q.done && outcome_q.write_fail;

  // Fields of the grant and the decode that other units use
  logic unused_fields;
  assign unused_fields = ^{
      job_q.valid,
      job_q.xl.retired,
      job_q.src.bank,
      job_q.src.slot,
      job_q.src.retired,
      dec_pv_res_i.valid,
      dec_pv_res_i.tag,
      dec_pv_res_i.flags,
      dec_pv_res_i.solved,
      dec_pv_res_i.data
  };

endmodule
