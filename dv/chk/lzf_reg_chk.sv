// Checker bound to lzf_reg: known enable out of reset, and the activity count
module lzf_reg_chk #(
    parameter int unsigned BITS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic en
);

  a_en_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(en))
  else $error("lzf_reg enable unknown");

  always @(posedge clk) begin
    if (lzf_act_pkg::counting && rst_n) begin
      lzf_act_pkg::add(BITS, en);
    end
  end

endmodule
