// Checker bound to lzf_fifo
module lzf_fifo_chk #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned PTR_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic push_ready,
    input logic pop_valid,
    input logic pop_ready,
    input logic [PTR_W:0] count
);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else $error("fifo count over depth");

  a_full_no_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (count == DEPTH) |-> !push_ready)
  else $error("fifo ready while full");

  a_empty_no_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (count == 0) |-> !pop_valid)
  else $error("fifo valid while empty");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> count == $past(count) + ($past(push_valid && push_ready) ? 1 : 0)
                            - ($past(pop_valid && pop_ready) ? 1 : 0))
  else $error("fifo count lost a push or pop");

  a_handshake_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_valid, pop_ready}))
  else $error("fifo handshake unknown");

endmodule
