// Checker bound to lzf_regs_cfg: the address decode that selects the read-back word
module lzf_regs_cfg_chk
  import lzf_pkg::*;
#(
    parameter int unsigned HITS = 18
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [APB_ADDR_W-1:2] access_addr_i,
    input logic [      HITS-1:0] hits,
    input logic                  hit_o
);

  // The read mux ORs the selected words, so two hits would merge two registers
  a_hits_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hits))
  else $error("register decode hits %b for word address %h", hits, access_addr_i);

  a_hit_is_any :
  assert property (@(posedge clk) disable iff (!rst_n) hit_o == (|hits))
  else $error("register hit %b disagrees with the decode hits %b", hit_o, hits);

endmodule
