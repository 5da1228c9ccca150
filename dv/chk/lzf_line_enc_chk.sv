// Checker bound to lzf_line_enc
module lzf_line_enc_chk
  import lzf_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input enc_req_t enc_req_i,
    input enc_res_t enc_res_o
);

  a_valid_next :
  assert property (@(posedge clk) disable iff (!rst_n) enc_res_o.valid == $past(enc_req_i.valid))
  else $error("encoder result not in the cycle after the request");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) enc_req_i.valid |-> !$isunknown(
      {enc_req_i.fmt, enc_req_i.flags, enc_req_i.data}
  ))
  else $error("encoder request unknown");

  a_levels_known :
  assert property (@(posedge clk) disable iff (!rst_n) enc_res_o.valid |-> !$isunknown(
      enc_res_o.levels
  ))
  else $error("encoder levels unknown");

endmodule
