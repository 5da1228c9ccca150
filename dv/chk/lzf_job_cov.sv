// Cover points of the line jobs, the gap move and the spare pointer, bound to lzf_wear_lvl
//
// The gap, START and spare pointer come from the bank of the job, so with two banks the places
// are those of one bank: slot 16,384 is the top and 32 the last spare.
module lzf_job_cov
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input job_result_t          pv_job_result_i,
    input slot_t                gap_q,
    input la_t                  start_q,
    input logic [SPARE_W:0]     spare_ptr_q
);

  localparam int unsigned BANK_LINES = LINES / BANKS;
  localparam int unsigned BANK_SPARES = SPARES / BANKS;

  typedef enum logic [2:0] {
    OUT_NOT_PROGRAMMED = 3'd0,
    OUT_PROGRAMMED     = 3'd1,
    OUT_SRC_UNCORR     = 3'd2,
    OUT_RETIRED        = 3'd3,
    OUT_WRITE_FAIL     = 3'd4
  } outcome_e;

  typedef enum logic [1:0] {
    GAP_OTHER = 2'd0,
    GAP_WRAP  = 2'd1,
    GAP_TOP   = 2'd2
  } gap_move_e;

  // One outcome per job: a write fail also retires, and a copy of an uncorrectable source is
  // also programmed, so the rarer result names the job
  outcome_e outcome;
  always_comb begin
    if (pv_job_result_i.write_fail) outcome = OUT_WRITE_FAIL;
    else if (pv_job_result_i.spares != '0) outcome = OUT_RETIRED;
    else if (pv_job_result_i.src_uncorr) outcome = OUT_SRC_UNCORR;
    else if (pv_job_result_i.programmed) outcome = OUT_PROGRAMMED;
    else outcome = OUT_NOT_PROGRAMMED;
  end

  // Job kind and outcome, and the bank of each kind
  covergroup job_cg with function sample (job_kind_e kind, outcome_e result, bank_t bank);
    cp_kind: coverpoint kind {
      bins host = {JOB_HOST};
      bins move = {JOB_MOVE};
      bins patrol = {JOB_PATROL};
      bins restore = {JOB_RESTORE};
    }
    cp_outcome: coverpoint result {
      bins not_programmed = {OUT_NOT_PROGRAMMED};
      bins programmed = {OUT_PROGRAMMED};
      bins src_uncorr = {OUT_SRC_UNCORR};
      bins retired = {OUT_RETIRED};
      bins write_fail = {OUT_WRITE_FAIL};
    }
    cp_bank: coverpoint bank {
      bins bank0 = {1'b0};
      bins bank1 = {1'b1};
    }
    kind_x_outcome: cross cp_kind, cp_outcome;
    kind_x_bank: cross cp_kind, cp_bank;
  endgroup

  // Spares claimed by one job and the spare pointer they leave
  covergroup retire_cg with function sample (logic [RERUN_W-1:0] spares, int unsigned ptr_end,
                                             bank_t bank);
    cp_spares: coverpoint spares {
      bins one = {1};
      bins two = {2};
    }
    cp_ptr_end: coverpoint ptr_end {
      bins first = {1};
      bins middle = {[2 : BANK_SPARES - 1]};
      bins last = {BANK_SPARES};
      bins exhausted = {[BANK_SPARES + 1 : BANK_SPARES + RERUNS_MAX]};
    }
    cp_bank: coverpoint bank {
      bins bank0 = {1'b0};
      bins bank1 = {1'b1};
    }
    ptr_end_x_bank: cross cp_ptr_end, cp_bank;
  endgroup

  // Gap moves: the move from slot 0, which wraps the gap and steps START, and the move after it
  covergroup gap_cg with function sample (gap_move_e place, logic start_wraps, bank_t bank);
    cp_place: coverpoint place {
      bins other = {GAP_OTHER};
      bins wrap = {GAP_WRAP};
      bins top = {GAP_TOP};
    }
    cp_start_wrap: coverpoint start_wraps {bins start_wrap = {1'b1};}
    cp_bank: coverpoint bank {
      bins bank0 = {1'b0};
      bins bank1 = {1'b1};
    }
    place_x_bank: cross cp_place, cp_bank;
  endgroup

  job_cg job_cov = new();
  retire_cg retire_cov = new();
  gap_cg gap_cov = new();

  gap_move_e gap_place;
  bank_t job_bank;
  assign gap_place = (gap_q == '0) ? GAP_WRAP
      : ((gap_q == slot_t'(BANK_LINES)) ? GAP_TOP : GAP_OTHER);
  assign job_bank = (BANKS > 1) ? pv_job_result_i.bank : '0;

  always @(posedge clk) begin
    if (rst_n && pv_job_result_i.valid) begin
      job_cov.sample(pv_job_result_i.kind, outcome, job_bank);
      if (pv_job_result_i.spares != '0) begin
        retire_cov.sample(pv_job_result_i.spares,
                          int'(spare_ptr_q) + int'(pv_job_result_i.spares), job_bank);
      end
      if (pv_job_result_i.kind == JOB_MOVE) begin
        gap_cov.sample(gap_place, (gap_q == '0) && (start_q == la_t'(BANK_LINES - 1)), job_bank);
      end
    end
  end

endmodule
