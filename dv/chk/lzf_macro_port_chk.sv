// Checker bound to lzf_macro_port: macro pin timing and the promises to its sources
module lzf_macro_port_chk
  import lzf_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input cfg_t        cfg_i,
    input logic        pwr_mp_usable_i,
    input sense_cmd_t  arb_mp_sense_i,
    input logic        mp_arb_issue_ok_o,
    input sense_cmd_t  pv_mp_sense_i,
    input logic        mp_pv_sense_ready_o,
    input pulse_cmd_t  cs_mp_pulse_i,
    input logic        mp_cs_pulse_ready_o,
    input logic        mp_cs_pulse_done_o,
    input sense_res_t  mp_sense_o,
    input logic        mac_cmd_valid,
    input macro_op_e   mac_cmd_op,
    input row_t        mac_cmd_row,
    input ref_set_t    mac_cmd_refs,
    input pulse_kind_e mac_cmd_kind,
    input cell_mask_t  mac_cmd_mask,
    input logic        mac_pulse_en,
    input logic        mac_ready,
    input logic        mp_rd_stall_o,
    input rd_slot_t    mp_rd_stall_slot_o
);

  // The first sampled edge can precede any reset edge in a run from a random start
  bit first_edge_seen_q = 1'b0;

  always @(posedge clk) first_edge_seen_q <= 1'b1;


  localparam int unsigned COUNT_W = 16;

  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t kind_width(pulse_kind_e kind);
    case (kind)
      PK_SET:  return count_t'(cfg_i.timing.t_set);
      PK_PSET: return count_t'(cfg_i.timing.t_pset);
      default: return count_t'(cfg_i.timing.t_reset);
    endcase
  endfunction

  // A command is taken in a cycle with valid and ready both high
  logic issue;

  assign issue = mac_cmd_valid && mac_ready;

  // Shadow timing of the macro
  count_t quiet_q;
  count_t width_q;
  count_t pulse_run_q;
  count_t sense_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
      width_q <= '0;
      pulse_run_q <= '0;
      sense_due_q <= '0;
    end else begin
      if (issue && (mac_cmd_op == MOP_SENSE)) begin
        quiet_q <= count_t'(cfg_i.timing.t_sense);
        sense_due_q <= count_t'(cfg_i.timing.t_sense) + 1'b1;
      end else if (issue) begin
        quiet_q <= kind_width(mac_cmd_kind) + 1'b1;
        width_q <= kind_width(mac_cmd_kind);
      end else if (quiet_q != '0) begin
        quiet_q <= quiet_q - 1'b1;
      end
      if (!(issue && (mac_cmd_op == MOP_SENSE)) && (sense_due_q != '0)) begin
        sense_due_q <= sense_due_q - 1'b1;
      end
      pulse_run_q <= mac_pulse_en ? pulse_run_q + 1'b1 : '0;
    end
  end

  // Command taken from a source and not yet issued on the pins
  logic source_taken;
  logic held_q;
  macro_op_e held_op_q;
  row_t held_row_q;

  assign source_taken = arb_mp_sense_i.valid || (pv_mp_sense_i.valid && mp_pv_sense_ready_o)
      || (cs_mp_pulse_i.valid && mp_cs_pulse_ready_o);

  logic held_host_q;
  rd_slot_t held_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_host_q <= 1'b0;
      held_slot_q <= '0;
    end else if (source_taken) begin
      held_host_q <= (arb_mp_sense_i.valid && (arb_mp_sense_i.tag.src == SRC_HOST))
          || (!arb_mp_sense_i.valid && pv_mp_sense_i.valid && mp_pv_sense_ready_o
          && (pv_mp_sense_i.tag.src == SRC_HOST));
      held_slot_q <= arb_mp_sense_i.valid ? arb_mp_sense_i.tag.slot : pv_mp_sense_i.tag.slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      held_op_q <= MOP_SENSE;
      held_row_q <= '0;
    end else begin
      held_q <= source_taken || (held_q && !issue);
      if (source_taken) begin
        held_op_q <= (cs_mp_pulse_i.valid && mp_cs_pulse_ready_o) ? MOP_PULSE : MOP_SENSE;
        if (arb_mp_sense_i.valid) begin
          held_row_q <= arb_mp_sense_i.row;
        end else if (pv_mp_sense_i.valid && mp_pv_sense_ready_o) begin
          held_row_q <= pv_mp_sense_i.row;
        end else begin
          held_row_q <= cs_mp_pulse_i.row;
        end
      end
    end
  end

  // Pins
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (mac_cmd_valid && !mac_ready) |=> mac_cmd_valid
      && $stable(
      {mac_cmd_op, mac_cmd_row, mac_cmd_refs, mac_cmd_kind, mac_cmd_mask}
  ))
  else $error("macro command valid or fields changed before mac_ready");

  a_cmd_from_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_cmd_valid |-> held_q && (mac_cmd_op == held_op_q) && (mac_cmd_row == held_row_q))
  else $error("macro command that no source gave, or not the one it gave");

  a_held_valid :
  assert property (@(posedge clk) disable iff (!rst_n) held_q |-> mac_cmd_valid)
  else $error("command taken from a source but not valid on the pins");

  a_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (held_q && !mac_ready) |=> $stable(
      {mac_cmd_op, mac_cmd_row, mac_cmd_refs, mac_cmd_kind, mac_cmd_mask}
  ))
  else $error("command pins changed while the command waited for mac_ready");

  a_no_stacking :
  assert property (@(posedge clk) disable iff (!rst_n) source_taken |-> !held_q)
  else $error("command taken while another waits for mac_ready");

  a_issue_ok_low_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_q |-> !mp_arb_issue_ok_o)
  else $error("issue-ok high while a command waits for mac_ready");

  a_cmd_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (quiet_q == '0))
  else $error("macro command before the previous operation released the port");

  // Macro not usable: powered down, or inside its power-up wait even when it
  // already shows mac_ready
  a_closed_unusable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pwr_mp_usable_i |-> !mp_arb_issue_ok_o && !mp_pv_sense_ready_o && !mp_cs_pulse_ready_o)
  else $error("macro port open to a source while the macro is not usable");

  a_no_cmd_unusable :
  assert property (@(posedge clk) disable iff (!rst_n) !pwr_mp_usable_i |-> !mac_cmd_valid)
  else $error("macro command while the macro is not usable");

  a_no_load_unusable :
  assert property (@(posedge clk) disable iff (!rst_n) !pwr_mp_usable_i |-> !source_taken)
  else $error("command taken from a source while the macro is not usable");

  a_pulse_after_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mac_pulse_en && (pulse_run_q == '0)) |-> $past(
      issue && (mac_cmd_op == MOP_PULSE)
  ))
  else $error("pulse enable without a pulse command before it");

  a_pulse_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!mac_pulse_en && (pulse_run_q != '0)) |-> (pulse_run_q == width_q))
  else $error("pulse enable width differs from the kind's width");

  a_pulse_not_over :
  assert property (@(posedge clk) disable iff (!rst_n) mac_pulse_en |-> (pulse_run_q < width_q))
  else $error("pulse enable held past the kind's width");

  a_pulse_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      mp_cs_pulse_done_o == (!mac_pulse_en && (pulse_run_q != '0)))
  else $error("pulse done not in the first cycle after pulse enable");

  // Capture
  a_sense_result_time :
  assert property (@(posedge clk) disable iff (!rst_n) mp_sense_o.valid == (sense_due_q == 1))
  else $error("sense result not exactly tSENSE+1 cycles after its command");

  // Sources
  // A sense the arbiter grants is on the pins the next cycle, issued unless the
  // macro holds mac_ready low then
  a_arb_sense_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_mp_sense_i.valid |=> mac_cmd_valid && (mac_cmd_op == MOP_SENSE)
                             && (mac_cmd_row == $past(
      arb_mp_sense_i.row
  )))
  else $error("arbiter sense not on the pins in the next cycle");

  a_issue_ok_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      mp_arb_issue_ok_o ##1 arb_mp_sense_i.valid |=> mac_cmd_valid)
  else $error("issue-ok promise broken");

  a_pv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pv_mp_sense_i.valid && !mp_pv_sense_ready_o) |=> pv_mp_sense_i.valid)
  else $error("sequencer sense dropped before it was taken");

  a_cs_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cs_mp_pulse_i.valid && !mp_cs_pulse_ready_o) |=> cs_mp_pulse_i.valid)
  else $error("pulse request dropped before it was taken");

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        arb_mp_sense_i.valid,
        pv_mp_sense_i.valid && mp_pv_sense_ready_o,
        cs_mp_pulse_i.valid && mp_cs_pulse_ready_o
      }
  ))
  else $error("two command sources taken in one cycle");

  // Stall report toward the read front end
  a_stall_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mac_cmd_valid && !mac_ready && (mac_cmd_op == MOP_SENSE) && held_host_q)
      |=> mp_rd_stall_o && (mp_rd_stall_slot_o == $past(
      held_slot_q
  )))
  else $error("host sense held by mac_ready low not reported");

  // Readies are low in reset
  always @(posedge clk) begin
    if (first_edge_seen_q && !rst_n) begin
      a_ready_in_reset :
      assert (!mp_arb_issue_ok_o && !mp_pv_sense_ready_o && !mp_cs_pulse_ready_o && !mac_cmd_valid
              && !mac_pulse_en)
      else $error("macro port ready or command in reset");
    end
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        mac_cmd_valid,
        mac_pulse_en,
        pwr_mp_usable_i,
        mp_arb_issue_ok_o,
        mp_pv_sense_ready_o,
        mp_cs_pulse_ready_o,
        mp_cs_pulse_done_o,
        mp_sense_o.valid
      }
  ))
  else $error("macro port control output unknown");

endmodule
