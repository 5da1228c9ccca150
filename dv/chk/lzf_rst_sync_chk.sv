// Checker bound to lzf_rst_sync: the synchronized reset follows the input down at once
module lzf_rst_sync_chk (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  a_assert_async :
  assert property (@(posedge clk) !rst_n |-> !rst_sync_n)
  else $error("synchronized reset released while reset input low");

  a_release_sync :
  assert property (@(posedge clk) $rose(rst_sync_n) |-> $past(rst_n))
  else $error("synchronized reset released without a synchronizing edge");

endmodule
