// Checker bound to lzf_clk_gate
module lzf_clk_gate_chk (
    input logic clk,
    input logic en,
    input logic test_en
);

  a_en_known :
  assert property (@(negedge clk) !$isunknown(en | test_en))
  else $error("clock gate enable unknown");

endmodule
