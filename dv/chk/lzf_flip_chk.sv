// Checker bound to lzf_flip_eng: start-to-result handshake and the flip rule
module lzf_flip_chk
  import lzf_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    pv_flip_start_i,
    input levels_t pv_flip_target_i,
    input levels_t pv_flip_verify_lo_i,
    input levels_t pv_flip_verify_hi_i,
    input logic    flip_pv_valid_o,
    input flags_t  flip_pv_flags_o
);

  localparam int unsigned LATENCY = 3;

  // Flags by the rule, from the inputs at the start
  function automatic flags_t rule_flags(levels_t target, levels_t lo, levels_t hi);
    flags_t flags;
    for (int j = 0; j < FLAGS; j++) begin
      int now;
      int after;
      now   = 0;
      after = 0;
      for (int c = SUBBLOCK_CELLS * j; c < SUBBLOCK_CELLS * (j + 1); c++) begin
        logic [1:0] t, l, h, seen;
        t = target[2*c+:2];
        l = lo[2*c+:2];
        h = hi[2*c+:2];
        if (l == t && h == t) continue;
        seen = (l != t) ? l : h;
        if ((seen[1] ^ seen[0]) != (t[1] ^ t[0])) now++;
        else after++;
      end
      flags[j] = now > after;
    end
    return flags;
  endfunction

  flags_t expected_q;

  always @(posedge clk) begin
    if (pv_flip_start_i)
      expected_q <= rule_flags(pv_flip_target_i, pv_flip_verify_lo_i, pv_flip_verify_hi_i);
  end

  a_flip_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_flip_start_i |-> ##LATENCY flip_pv_valid_o)
  else report("flip: no result three cycles after the start");

  a_flip_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_flip_start_i |=> !pv_flip_start_i [* LATENCY])
  else report("flip: start while a choice is in flight");

  a_flip_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flip_pv_valid_o |=> !flip_pv_valid_o)
  else report("flip: result valid for more than one cycle");

  a_flip_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      flip_pv_valid_o |-> flip_pv_flags_o == expected_q)
  else report("flip: flags differ from the subblock rule");

  a_flip_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(flip_pv_valid_o))
  else report("flip: unknown result valid");

  int unsigned failures = 0;

  function automatic void report(string text);
    failures++;
    $error("%s", text);
  endfunction

endmodule
