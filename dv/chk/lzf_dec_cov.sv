// Cover points of the line decoder's results, bound to lzf_line_dec
module lzf_dec_cov
  import lzf_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input dec_res_t dec_res_o
);

  typedef enum logic [1:0] {
    RESULT_CLEAN  = 2'd0,
    RESULT_CORR   = 2'd1,
    RESULT_UNCORR = 2'd2
  } result_e;

  // Format and corrected count of each half. The code is {format, status, count}, so a bin
  // names exactly one pair and no cross with excluded pairs is needed.
  covergroup half_cg with function sample (logic [5:0] odd_code, logic [5:0] even_code);
    cp_odd: coverpoint odd_code {
      bins t2_clean = {{FMT_T2, HALF_CLEAN, 3'd0}};
      bins t2_corr1 = {{FMT_T2, HALF_CORR, 3'd1}};
      bins t2_uncorr = {{FMT_T2, HALF_UNCORR, 3'd0}};
      bins t4_clean = {{FMT_T4, HALF_CLEAN, 3'd0}};
      bins t4_corr1 = {{FMT_T4, HALF_CORR, 3'd1}};
      bins t4_uncorr = {{FMT_T4, HALF_UNCORR, 3'd0}};
    }
    cp_even: coverpoint even_code {
      bins t2_clean = {{FMT_T2, HALF_CLEAN, 3'd0}};
      bins t2_corr1 = {{FMT_T2, HALF_CORR, 3'd1}};
      bins t2_corr2 = {{FMT_T2, HALF_CORR, 3'd2}};
      bins t2_uncorr = {{FMT_T2, HALF_UNCORR, 3'd0}};
      bins t4_clean = {{FMT_T4, HALF_CLEAN, 3'd0}};
      bins t4_corr1 = {{FMT_T4, HALF_CORR, 3'd1}};
      bins t4_corr2 = {{FMT_T4, HALF_CORR, 3'd2}};
      bins t4_corr3 = {{FMT_T4, HALF_CORR, 3'd3}};
      bins t4_corr4 = {{FMT_T4, HALF_CORR, 3'd4}};
      bins t4_uncorr = {{FMT_T4, HALF_UNCORR, 3'd0}};
    }
  endgroup

  // Ladder step of a host or job read and the result of its line
  covergroup ladder_cg with function sample (ladder_step_t step, result_e result);
    cp_step: coverpoint step {bins step[] = {[0 : LADDER_STEPS_MAX]};}
    cp_result: coverpoint result {
      bins clean = {RESULT_CLEAN};
      bins corrected = {RESULT_CORR};
      bins uncorrectable = {RESULT_UNCORR};
    }
    step_x_result: cross cp_step, cp_result;
  endgroup

  half_cg half_cov = new();
  ladder_cg ladder_cov = new();

  // The odd half reports no count, and an uncorrectable half none either
  logic [2:0] odd_count;
  logic [2:0] even_count;
  result_e line_result;

  assign odd_count = (dec_res_o.odd_status == HALF_CORR) ? 3'd1 : 3'd0;
  assign even_count = (dec_res_o.even_status == HALF_CORR) ? dec_res_o.even_bits : 3'd0;

  always_comb begin
    if ((dec_res_o.odd_status == HALF_UNCORR) || (dec_res_o.even_status == HALF_UNCORR)) begin
      line_result = RESULT_UNCORR;
    end else if ((dec_res_o.odd_status == HALF_CORR) || (dec_res_o.even_status == HALF_CORR)) begin
      line_result = RESULT_CORR;
    end else begin
      line_result = RESULT_CLEAN;
    end
  end

  always @(posedge clk) begin
    if (rst_n && dec_res_o.valid) begin
      half_cov.sample({dec_res_o.fmt, dec_res_o.odd_status, odd_count},
                      {dec_res_o.fmt, dec_res_o.even_status, even_count});
      if (dec_res_o.tag.src != SRC_VERIFY) begin
        ladder_cov.sample(dec_res_o.tag.step, line_result);
      end
    end
  end

endmodule
