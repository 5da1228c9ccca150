// Cover points of the subblock flags that the flip engine picks, bound to lzf_flip_eng
module lzf_flip_cov
  import lzf_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   flip_pv_valid_o,
    input flags_t flip_pv_flags_o
);

  covergroup flip_cg with function sample (int unsigned flips);
    cp_flips: coverpoint flips {
      bins none = {0};
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
      bins five_to_seven = {[5 : FLAGS - 1]};
      bins all = {FLAGS};
    }
  endgroup

  flip_cg flip_cov = new();

  always @(posedge clk) begin
    if (rst_n && flip_pv_valid_o) flip_cov.sample($countones(flip_pv_flags_o));
  end

endmodule
