// Checker bound to lzf_cur_sched: current port, pulse handshake and exact cover of each phase
module lzf_cur_chk
  import lzf_pkg::*;
#(
    parameter int unsigned CHUNK = 16,
    parameter int unsigned CHUNK_COUNT_W = $clog2(CHUNK + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input cfg_t                           cfg_i,
    input pulse_cmd_t                     pv_cs_phase_i,
    input logic                           cs_pv_phase_done_o,
    input pulse_cmd_t                     cs_mp_pulse_o,
    input logic                           mp_cs_pulse_ready_i,
    input logic                           mp_cs_pulse_done_i,
    input units_t                         cur_req_units,
    input units_t                         cur_req_min,
    input units_t                         cur_grant_units,
    input logic                           cs_idle_o,
    input logic                           pulse_state,
    input logic       [        CHUNK-1:0] window_q,
    input logic       [CHUNK_COUNT_W-1:0] window_count_q,
    input logic                           split_q,
    input logic       [        CHUNK-1:0] split_take_q,
    input logic                           group_ready,
    input units_t                         group_capacity,
    input cell_mask_t                     group_mask,
    input units_t                         group_cells_q,
    input units_t                         weight_q
);

  // The first sampled edge can precede any reset edge in a run from a random start
  bit first_edge_seen_q = 1'b0;

  always @(posedge clk) first_edge_seen_q <= 1'b1;


  // Phase and pulse tracking
  logic phase_active;
  pulse_cmd_t phase;
  cell_mask_t pulsed;
  logic in_flight;
  int unsigned flight_cells;
  logic accept;

  assign accept = cs_mp_pulse_o.valid && mp_cs_pulse_ready_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_active <= 1'b0;
      phase <= '0;
      pulsed <= '0;
      in_flight <= 1'b0;
      flight_cells <= 0;
    end else begin
      if (pv_cs_phase_i.valid) begin
        phase_active <= 1'b1;
        phase <= pv_cs_phase_i;
        pulsed <= '0;
      end
      if (cs_pv_phase_done_o) begin
        phase_active <= 1'b0;
      end
      if (accept) begin
        pulsed <= pulsed | cs_mp_pulse_o.mask;
        in_flight <= 1'b1;
        flight_cells <= $countones(cs_mp_pulse_o.mask);
      end else if (mp_cs_pulse_done_i) begin
        in_flight <= 1'b0;
        flight_cells <= 0;
      end
    end
  end

  // Units of the pulse in flight, counted from the accepting cycle to the done cycle
  int unsigned flight_units;
  assign flight_units = accept ? $countones(
      cs_mp_pulse_o.mask
  ) * int'(cur_req_min) : (in_flight ? flight_cells * int'(cur_req_min) : 0);

  a_units_within_grant :
  assert property (@(posedge clk) disable iff (!rst_n) flight_units <= int'(cur_grant_units))
  else report($sformatf("cur: %0d units in flight over grant %0d", flight_units, cur_grant_units));

  a_pulse_needs_grant :
  assert property (@(posedge clk) disable iff (!rst_n) cs_mp_pulse_o.valid |-> cur_grant_units != '0)
  else report("cur: pulse offered without a grant");

  a_pulse_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_mp_pulse_o.valid && !mp_cs_pulse_ready_i |=> cs_mp_pulse_o.valid && $stable(
      cs_mp_pulse_o
  ))
  else report("cur: pulse command dropped or changed before ready");

  a_one_pulse_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight |-> !cs_mp_pulse_o.valid)
  else report("cur: next pulse offered before the previous one ended");

  a_pulse_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) cs_mp_pulse_o.valid |-> phase_active
      && cs_mp_pulse_o.bank == phase.bank && cs_mp_pulse_o.row == phase.row
      && cs_mp_pulse_o.kind == phase.kind)
  else report("cur: pulse outside its phase or with the wrong bank, row or kind");

  a_pulse_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) cs_mp_pulse_o.valid |-> cs_mp_pulse_o.mask != '0)
  else report("cur: empty pulse");

  a_pulse_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> (cs_mp_pulse_o.mask & pulsed) == '0 && (cs_mp_pulse_o.mask & ~phase.mask) == '0)
  else report("cur: cell pulsed twice or outside the phase mask");

  a_phase_covered :
  assert property (@(posedge clk) disable iff (!rst_n) cs_pv_phase_done_o |-> pulsed == phase.mask)
  else report("cur: phase done with cells not pulsed");

  a_phase_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) cs_pv_phase_done_o |-> cur_req_units == '0
      && cur_grant_units == '0 && !cs_mp_pulse_o.valid && !in_flight && phase_active)
  else report("cur: phase done while units are held or current flows");

  a_phase_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pv_cs_phase_i.valid |-> cs_idle_o && !phase_active)
  else report("cur: phase offered while the scheduler is busy");

  // Current port
  a_request_drop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      cur_req_units
  ) != '0 && cur_req_units == '0 |-> !in_flight && !cs_mp_pulse_o.valid && pulsed == phase.mask)
  else report("cur: request lowered before the last pulse ended");

  a_request_change_rule :
  assert property (@(posedge clk) disable iff (!rst_n) cur_req_units != $past(
      cur_req_units
  ) |-> cur_req_units == '0 || $past(
      cur_grant_units
  ) == '0)
  else report("cur: request changed while units are granted");

  a_request_min :
  assert property (@(posedge clk) disable iff (!rst_n) cur_req_units != '0 |-> cur_req_min != '0
      && cur_req_min <= cur_req_units && cur_req_min == weight_of(
      phase.kind
  ))
  else report("cur: request minimum is not the weight of the phase kind");

  a_request_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_req_units <= cfg_i.current.max_request || cur_req_units == cur_req_min)
  else report("cur: request over MAX_REQUEST");

  a_request_only_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) cur_req_units != '0 |-> phase_active)
  else report("cur: request outside a phase");

  // The budget arbiter side, so a broken environment is not mistaken for a scheduler fault
  a_grant_range :
  assert property (@(posedge clk) disable iff (!rst_n) cur_grant_units == '0
      || (cur_grant_units >= cur_req_min && cur_grant_units <= $past(
      cur_req_units
  )))
  else report($sformatf("cur: grant %0d outside [min, previous request]", cur_grant_units));

  a_grant_steady :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      cur_grant_units
  ) != '0 && $past(
      cur_req_units
  ) != '0 |-> cur_grant_units == $past(
      cur_grant_units
  ))
  else report("cur: grant changed while the request stands");

  // Scan window and group accounting
  a_window_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(window_count_q) == $countones(window_q))
  else report("cur: window count does not match the window");

  a_split_partial :
  assert property (@(posedge clk) disable iff (!rst_n) split_q |-> !group_ready
      && (split_take_q & ~window_q) == '0 && $countones(
      split_take_q
  ) == int'(group_capacity) && int'(window_count_q) > int'(group_capacity))
  else report("cur: split take is not the part of the window that fits the group");

  a_group_cells :
  assert property (@(posedge clk) disable iff (!rst_n) pulse_state |-> $countones(
      group_mask
  ) + int'(group_capacity) == int'(group_cells_q))
  else report("cur: group cells and room left do not add up to the group size");

  a_group_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      pulse_state |-> int'(group_cells_q) * int'(weight_q) <= int'(cur_grant_units))
  else report("cur: group size over the grant");

  // Reset clears the request and the pulse command at once
  a_reset_clear :
  assert property (@(posedge clk) first_edge_seen_q && !rst_n |-> cur_req_units == '0 && cur_req_min == '0
      && !cs_mp_pulse_o.valid && !cs_pv_phase_done_o)
  else report("cur: request or pulse held in reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cur_req_units, cur_req_min, cs_mp_pulse_o.valid, cs_pv_phase_done_o, cs_idle_o}
  ))
  else report("cur: unknown output");

  function automatic units_t weight_of(pulse_kind_e kind);
    units_t weight;
    unique case (kind)
      PK_RESET: weight = cfg_i.current.reset_weight;
      PK_SET:   weight = cfg_i.current.set_weight;
      default:  weight = cfg_i.current.pset_weight;
    endcase
    return (weight == '0) ? units_t'(1) : weight;
  endfunction

  c_split_phase :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && ((cs_mp_pulse_o.mask & ~pulsed) != phase.mask));

  // Failures, counted so a testbench can print its verdict
  int unsigned failures = 0;

  function automatic void report(string text);
    failures++;
    $error("%s", text);
  endfunction

endmodule
