// Checker bound to lzf_scrub: patrol request handshake, visits in flight and event pulses
module lzf_scrub_chk
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input cfg_t                    cfg_i,
    input slot_t       [BANKS-1:0] wl_scrub_gap_i,
    input patrol_req_t             scrub_arb_patrol_o,
    input logic                    arb_scrub_patrol_ack_i,
    input job_result_t             pv_job_result_i,
    input region_cmd_t             scrub_wl_region_o,
    input age_set_t                scrub_ref_age_o,
    input line_event_t             scrub_tel_uncorr_o,
    input logic                    scrub_tel_migrate_done_o,
    input logic                    scrub_pwr_due_o,
    input logic                    scrub_pwr_idle_o
);

  // The first sampled edge can precede any reset edge in a run from a random start
  bit first_edge_seen_q = 1'b0;

  always @(posedge clk) first_edge_seen_q <= 1'b1;

  localparam int unsigned BANK_LINES = bank_lines(BANKS);

  logic  patrol_enabled;
  logic  patrol_result;
  slot_t req_gap;

  // Gap of the requested slot's bank
  assign req_gap = wl_scrub_gap_i[(BANKS>1)?int'(scrub_arb_patrol_o.bank) : 0];
  logic running_q;
  logic offered_q;
  logic offered_before_q;

  assign patrol_enabled = cfg_i.host_en && !cfg_i.scrub_pause;
  assign patrol_result  = pv_job_result_i.valid && (pv_job_result_i.kind == JOB_PATROL);

  // Visit in flight, from the ack to its result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      offered_q <= 1'b0;
      offered_before_q <= 1'b0;
    end else begin
      if (arb_scrub_patrol_ack_i) begin
        running_q <= 1'b1;
      end else if (patrol_result) begin
        running_q <= 1'b0;
      end
      offered_q <= scrub_arb_patrol_o.valid;
      offered_before_q <= offered_q;
    end
  end

  // Request held until the ack, with its fields stable. It is withdrawn only
  // when the patrol is turned off or its slot has become the gap.
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    (scrub_arb_patrol_o.valid && !arb_scrub_patrol_ack_i)
    |=> (scrub_arb_patrol_o.valid || !patrol_enabled
         || (scrub_arb_patrol_o.slot == req_gap)))
  else $error("patrol request dropped before its ack");

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    (scrub_arb_patrol_o.valid && !arb_scrub_patrol_ack_i)
    |=> (!scrub_arb_patrol_o.valid || $stable(
      scrub_arb_patrol_o
  )))
  else $error("patrol request fields changed before its ack");

  a_req_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    scrub_arb_patrol_o.valid |-> (scrub_arb_patrol_o.slot <= slot_t'(BANK_LINES))
                                 && ((BANKS > 1) || (scrub_arb_patrol_o.bank == '0)))
  else $error("patrol slot beyond the bank's last slot, or in a bank that does not exist");

  a_req_not_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    scrub_arb_patrol_o.valid |-> (scrub_arb_patrol_o.slot != req_gap))
  else $error("patrol request names the gap slot");

  // Walk order: bank 0's slots, then bank 1's. A request after another names a
  // later place, or starts a new lap at bank 0 after the last bank.
  logic walked_q;
  int unsigned last_place_q;
  int unsigned last_bank_q;
  int unsigned place;

  assign place = int'(scrub_arb_patrol_o.bank) * (BANK_LINES + 1) + int'(scrub_arb_patrol_o.slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_q <= 1'b0;
      last_place_q <= 0;
      last_bank_q <= 0;
    end else if (scrub_arb_patrol_o.valid) begin
      walked_q <= 1'b1;
      last_place_q <= place;
      last_bank_q <= int'(scrub_arb_patrol_o.bank);
    end
  end

  a_walk_order :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    (scrub_arb_patrol_o.valid && walked_q && (place != last_place_q))
    |-> ((place > last_place_q)
         || ((last_bank_q == BANKS - 1) && (scrub_arb_patrol_o.bank == '0))))
  else $error("patrol walked from place %0d back to %0d", last_place_q, place);

  a_req_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    scrub_arb_patrol_o.valid |-> patrol_enabled)
  else $error("patrol request while the patrol is off");

  // One visit at a time
  a_no_req_running :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    running_q |-> !scrub_arb_patrol_o.valid)
  else $error("patrol request while a visit runs");

  a_ack_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    arb_scrub_patrol_ack_i |-> (!running_q
        && (scrub_arb_patrol_o.valid || offered_q || offered_before_q)))
  else $error("patrol ack without a request");

  a_result_running :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    patrol_result |-> running_q)
  else $error("patrol result without a visit");

  // Event pulses
  a_region_cmd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    scrub_wl_region_o.valid |=> !scrub_wl_region_o.valid)
  else $error("region command longer than one cycle");

  a_migrate_done_cmd :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    scrub_tel_migrate_done_o == (scrub_wl_region_o.valid
        && (scrub_wl_region_o.op == REGION_MIGRATE_DONE)))
  else $error("MIGRATE_DONE cause without its region command");

  a_region_start_host_en :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    (scrub_wl_region_o.valid && (scrub_wl_region_o.op == REGION_MIGRATE_START))
    |-> $past(
      cfg_i.host_en
  ))
  else $error("migration started while host access was off");

  a_region_start_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    (scrub_wl_region_o.valid && (scrub_wl_region_o.op == REGION_MIGRATE_START))
    |-> $past(
      !cfg_i.migrate_off
  ))
  else $error("migration started while MIGRATE_WEAR turned it off");

  a_age_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    scrub_ref_age_o.valid |=> !scrub_ref_age_o.valid)
  else $error("age write longer than one cycle");

  a_uncorr_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    scrub_tel_uncorr_o.valid |=> !scrub_tel_uncorr_o.valid)
  else $error("uncorrectable patrol event longer than one cycle");

  // Power hints
  a_idle_no_visit :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    scrub_pwr_idle_o |-> !scrub_arb_patrol_o.valid && !running_q)
  else $error("patrol reported between lines with a visit open");

  a_due_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !first_edge_seen_q)
    scrub_pwr_due_o |-> patrol_enabled)
  else $error("patrol due while it is off");

endmodule
