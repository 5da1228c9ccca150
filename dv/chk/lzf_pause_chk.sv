// Checker bound to lzf_pcmc: a line job and the reads it lends share the macro port safely
module lzf_pause_chk
  import lzf_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input cfg_t        cfg_i,
    input job_grant_t  arb_pv_job,
    input logic        pv_arb_done,
    input job_pause_t  pv_arb_pause,
    input logic        arb_paused,
    input sense_cmd_t  arb_mp_sense,
    input sense_cmd_t  pv_mp_sense,
    input logic        mp_pv_sense_ready,
    input pulse_cmd_t  cs_mp_pulse,
    input logic        mp_cs_pulse_ready,
    input sense_res_t  mp_sense,
    input units_t      cur_req_units,
    input units_t      cur_grant_units,
    input logic        mac_cmd_valid,
    input macro_op_e   mac_cmd_op,
    input pulse_kind_e mac_cmd_kind,
    input cell_mask_t  mac_cmd_mask,
    input logic        mac_pulse_en,
    input logic        mac_ready,
    input logic        pwr_job_clk_en,
    input logic        pwr_host_open,
    input logic        pwr_mp_usable
);

  // Job ownership and the lent senses
  logic held_q;
  logic lent_q;
  logic sense_out_q;
  logic pair_open_q;
  logic pv_load;
  logic pulse_load;
  logic sense_issue;

  assign pv_load = pv_mp_sense.valid && mp_pv_sense_ready;
  assign pulse_load = cs_mp_pulse.valid && mp_cs_pulse_ready;
  assign sense_issue = mac_cmd_valid && mac_ready && (mac_cmd_op == MOP_SENSE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      lent_q <= 1'b0;
      sense_out_q <= 1'b0;
      pair_open_q <= 1'b0;
    end else begin
      if (arb_pv_job.valid) begin
        held_q <= 1'b1;
      end else if (pv_arb_done) begin
        held_q <= 1'b0;
      end
      if (held_q && arb_mp_sense.valid) begin
        lent_q <= 1'b1;
      end else if (mp_sense.valid && (mp_sense.tag.src == SRC_HOST)) begin
        lent_q <= 1'b0;
      end
      if (sense_issue) begin
        sense_out_q <= 1'b1;
      end else if (mp_sense.valid) begin
        sense_out_q <= 1'b0;
      end
      if (pv_load && (pv_mp_sense.tag.src == SRC_VERIFY)) begin
        pair_open_q <= (pv_mp_sense.tag.slot == rd_slot_t'(0));
      end
    end
  end

  a_lent_sense_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (held_q && arb_mp_sense.valid) |=> mac_cmd_valid && (mac_cmd_op == MOP_SENSE))
  else $error("lent sense not taken by the port in its grant cycle");

  // The port takes the next command in the capture cycle of a sense, a cycle
  // before its levels are broadcast, so a job command loaded while the macro is
  // lent must be followed by the lent read's levels
  logic lent_result;

  assign lent_result = mp_sense.valid && (mp_sense.tag.src == SRC_HOST);

  a_no_job_command_while_lent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lent_q && !lent_result && (pv_load || pulse_load)) |=> lent_result)
  else $error("job command while a lent read's sense is on the port");

  a_no_issue_under_sense :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sense_out_q && !mp_sense.valid) |-> !(mac_cmd_valid && mac_ready) && !mac_pulse_en)
  else $error("command or pulse while a sense is on the port");

  a_no_sense_under_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mac_cmd_valid && mac_ready && (mac_cmd_op == MOP_SENSE)) |-> !mac_pulse_en)
  else $error("sense issued while a pulse is in flight");

  a_no_lend_inside_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      (held_q && pair_open_q) |-> !arb_mp_sense.valid)
  else $error("read lent between the two senses of a verify pair");

  // A read lent at the end of a pulse is granted after the pulse enable has fallen
  a_lent_after_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (held_q && arb_mp_sense.valid) |-> !mac_pulse_en)
  else $error("read lent while a pulse of the job is in flight");

  a_paused_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) arb_paused |-> held_q)
  else $error("paused status without a running job");

  // A paused job is work in progress: the block stays awake with the job's clocks on
  a_paused_awake :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_paused |-> pwr_job_clk_en && pwr_host_open && pwr_mp_usable)
  else $error("paused job with its clocks gated, the host port closed or the macro down");

  // Current in flight stays within the grant, through pauses too, and the
  // request holds while units are granted across a pause
  function automatic int unsigned kind_weight(pulse_kind_e kind);
    units_t weight;
    unique case (kind)
      PK_RESET: weight = cfg_i.current.reset_weight;
      PK_SET:   weight = cfg_i.current.set_weight;
      default:  weight = cfg_i.current.pset_weight;
    endcase
    return (weight == '0) ? 1 : int'(weight);
  endfunction

  a_units_in_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_pulse_en |-> $countones(mac_cmd_mask) * kind_weight(mac_cmd_kind)
      <= int'(cur_grant_units))
  else $error("units in flight over the grant");

  // The request may still fall to zero after the last pulse of a phase
  a_request_kept_in_pause :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_paused && $past(arb_paused) && $past(cur_grant_units != '0))
      |-> $stable(cur_req_units) || (cur_req_units == '0))
  else $error("current request changed in a pause while units were granted");

endmodule
