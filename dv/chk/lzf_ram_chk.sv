// Checker bound to lzf_ram
module lzf_ram_chk #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned ADDR_W = 3,
    parameter int unsigned LANES = 1
) (
    input logic clk,
    input logic [LANES-1:0] wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  a_wr_en_known :
  assert property (@(posedge clk) !$isunknown(wr_en))
  else $error("ram write enable unknown");

  a_wr_addr_range :
  assert property (@(posedge clk) (|wr_en) |-> (!$isunknown(wr_addr) && wr_addr < DEPTH))
  else $error("ram write address out of range");

endmodule
