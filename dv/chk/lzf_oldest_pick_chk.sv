// Checker bound to lzf_oldest_pick
module lzf_oldest_pick_chk #(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned ID_W = 4,
    parameter int unsigned IDX_W = 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [ENTRIES-1:0]              valid_i,
    input logic [ENTRIES-1:0]              take_i,
    input logic [ENTRIES-1:0]              take_next,
    input logic [ENTRIES-1:0][   ID_W-1:0] id_i,
    input logic [ENTRIES-1:0]              ready_i,
    input logic [ENTRIES-1:0][ENTRIES-1:0] older_o,
    input logic [ENTRIES-1:0]              blocked_o,
    input logic                            late_valid_i,
    input logic [  IDX_W-1:0]              late_idx_i,
    input logic                            enable_i,
    input logic                            fire_i,
    input logic                            last_i,
    input logic                            valid_o,
    input logic [  IDX_W-1:0]              idx_o,
    input logic [  IDX_W-1:0]              early_idx_o,
    input logic                            late_pick_o,
    input logic                            hold_active,
    input logic [  IDX_W-1:0]              hold_idx
);

  typedef logic [ENTRIES-1:0] entry_vec_t;

  entry_vec_t late_vec;
  entry_vec_t candidates;
  logic new_pick;

  assign late_vec   = late_valid_i ? (entry_vec_t'(1) << late_idx_i) : '0;
  assign candidates = (ready_i | late_vec) & ~blocked_o;
  assign new_pick   = valid_o && !hold_active;

  // An older open slot of the same ID
  function automatic logic id_blocked(input int unsigned idx);
    for (int j = 0; j < ENTRIES; j++) begin
      if (valid_i[j] && older_o[idx][j] && (id_i[j] == id_i[idx])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Inputs
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {valid_i, ready_i, late_valid_i, enable_i, fire_i, valid_o}
  ))
  else $error("pick control unknown");

  // The age rows are written for the lowest free slot, so only that slot may be taken
  a_take_lowest_free :
  assert property (@(posedge clk) disable iff (!rst_n) (take_i == '0) || (take_i == take_next))
  else $error("pick: slot taken is not the lowest free slot");

  a_ready_open :
  assert property (@(posedge clk) disable iff (!rst_n) (ready_i & ~valid_i) == '0)
  else $error("pick: ready slot not open");

  a_late_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_valid_i |-> (valid_i[late_idx_i] && !ready_i[late_idx_i]))
  else $error("pick: late candidate on a free slot or one already ready");

  a_fire_offered :
  assert property (@(posedge clk) disable iff (!rst_n) fire_i |-> valid_o)
  else $error("pick: transfer fired with nothing offered");

  // Choice
  a_pick_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) new_pick |-> candidates[idx_o])
  else $error("pick: chosen slot is not ready or is blocked");

  a_pick_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_pick |-> ((candidates & older_o[idx_o]) == '0))
  else $error("pick: an older slot was ready");

  a_pick_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) new_pick |-> !id_blocked(idx_o))
  else $error("pick: chosen slot passes an older open slot of its ID");

  a_no_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (enable_i && (candidates != '0)) |-> valid_o)
  else $error("pick: nothing offered with a slot ready");

  a_offer_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) valid_o |-> enable_i)
  else $error("pick: offer while disabled");

  // The late candidate only selects at the end
  a_late_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_pick_o ? (late_valid_i && (idx_o == late_idx_i)) : (idx_o == early_idx_o))
  else $error("pick: final select does not follow the late pick");

  // Hold
  a_hold_until_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_o && !(fire_i && last_i)) |=> (valid_o && hold_active && (idx_o == $past(
      idx_o
  ))))
  else $error("pick: offer moved or dropped before its last transfer");

  a_hold_open :
  assert property (@(posedge clk) disable iff (!rst_n) hold_active |-> valid_i[hold_idx])
  else $error("pick: held slot is not open");

  a_hold_idx :
  assert property (@(posedge clk) disable iff (!rst_n) hold_active |-> (idx_o == hold_idx))
  else $error("pick: held slot not selected");

  // Choices worth seeing
  c_late_passes_early :
  cover property (@(posedge clk) disable iff (!rst_n)
      late_pick_o && ((ready_i & ~blocked_o) != '0));

  c_blocked_ready :
  cover property (@(posedge clk) disable iff (!rst_n) new_pick && ((ready_i & blocked_o) != '0));

endmodule
