// Checker bound to lzf_macro_port: macro pin timing per bank, the sense stream and the promises to
// its sources
module lzf_macro_port_chk
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input cfg_t                    cfg_i,
    input logic                    pwr_mp_usable_i,
    input sense_cmd_t              arb_mp_sense_i,
    input logic        [BANKS-1:0] mp_arb_issue_ok_o,
    input logic                    mp_arb_stream_ok_o,
    input logic                    arb_mp_hold_i,
    input sense_cmd_t              pv_mp_sense_i,
    input logic                    mp_pv_sense_ready_o,
    input pulse_cmd_t              cs_mp_pulse_i,
    input logic                    mp_cs_pulse_ready_o,
    input logic                    mp_cs_pulse_done_o,
    input sense_res_t              mp_sense_o,
    input sense_res_t              mp_verify_o,
    input logic        [BANKS-1:0] mac_cmd_valid,
    input macro_op_e   [BANKS-1:0] mac_cmd_op,
    input row_t        [BANKS-1:0] mac_cmd_row,
    input ref_set_t    [BANKS-1:0] mac_cmd_refs,
    input pulse_kind_e [BANKS-1:0] mac_cmd_kind,
    input cell_mask_t  [BANKS-1:0] mac_cmd_mask,
    input logic        [BANKS-1:0] mac_pulse_en,
    input logic        [BANKS-1:0] mac_ready,
    input logic                    mp_rd_stall_o,
    input rd_slot_t                mp_rd_stall_slot_o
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

  // Bank of each source
  bank_t arb_bank;
  bank_t pv_bank;
  bank_t cs_bank;
  logic  pv_take;
  logic  cs_take;

  assign arb_bank = (BANKS > 1) ? arb_mp_sense_i.bank : '0;
  assign pv_bank  = (BANKS > 1) ? pv_mp_sense_i.bank : '0;
  assign cs_bank  = (BANKS > 1) ? cs_mp_pulse_i.bank : '0;
  assign pv_take  = pv_mp_sense_i.valid && mp_pv_sense_ready_o;
  assign cs_take  = cs_mp_pulse_i.valid && mp_cs_pulse_ready_o;

  logic [BANKS-1:0] stream_issue;
  logic [BANKS-1:0] stream_due_now;
  logic [BANKS-1:0] verify_due_now;
  logic [BANKS-1:0] any_due_now;
  logic [BANKS-1:0] stall_now;
  rd_slot_t [BANKS-1:0] stall_slot;
  logic [BANKS-1:0] busy;
  logic [BANKS-1:0] pulse_done_now;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    // A command is taken in a cycle with valid and ready both high
    logic issue;

    assign issue = mac_cmd_valid[b] && mac_ready[b];

    // Shadow timing of the bank
    count_t     quiet_q;
    count_t     width_q;
    count_t     pulse_run_q;
    count_t     sense_due_q;
    sense_src_e due_src_q;

    // Command taken from a source and not yet issued on the pins
    logic       arb_here;
    logic       pv_here;
    logic       cs_here;
    logic       source_taken;
    logic       held_q;
    macro_op_e  held_op_q;
    row_t       held_row_q;
    sense_src_e held_src_q;
    rd_slot_t   held_slot_q;

    assign arb_here = arb_mp_sense_i.valid && (arb_bank == bank_t'(b));
    assign pv_here = pv_take && (pv_bank == bank_t'(b));
    assign cs_here = cs_take && (cs_bank == bank_t'(b));
    assign source_taken = arb_here || pv_here || cs_here;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quiet_q <= '0;
        width_q <= '0;
        pulse_run_q <= '0;
        sense_due_q <= '0;
        due_src_q <= SRC_HOST;
      end else begin
        if (issue && (mac_cmd_op[b] == MOP_SENSE)) begin
          quiet_q <= count_t'(cfg_i.timing.t_sense);
          sense_due_q <= count_t'(cfg_i.timing.t_sense) + 1'b1;
          due_src_q <= held_src_q;
        end else if (issue) begin
          quiet_q <= kind_width(mac_cmd_kind[b]) + 1'b1;
          width_q <= kind_width(mac_cmd_kind[b]);
        end else if (quiet_q != '0) begin
          quiet_q <= quiet_q - 1'b1;
        end
        if (!(issue && (mac_cmd_op[b] == MOP_SENSE)) && (sense_due_q != '0)) begin
          sense_due_q <= sense_due_q - 1'b1;
        end
        pulse_run_q <= mac_pulse_en[b] ? pulse_run_q + 1'b1 : '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= 1'b0;
        held_op_q <= MOP_SENSE;
        held_row_q <= '0;
        held_src_q <= SRC_HOST;
        held_slot_q <= '0;
      end else begin
        held_q <= source_taken || (held_q && !issue);
        if (source_taken) begin
          held_op_q <= cs_here ? MOP_PULSE : MOP_SENSE;
          if (arb_here) begin
            held_row_q  <= arb_mp_sense_i.row;
            held_src_q  <= arb_mp_sense_i.tag.src;
            held_slot_q <= arb_mp_sense_i.tag.slot;
          end else if (pv_here) begin
            held_row_q  <= pv_mp_sense_i.row;
            held_src_q  <= pv_mp_sense_i.tag.src;
            held_slot_q <= pv_mp_sense_i.tag.slot;
          end else begin
            held_row_q <= cs_mp_pulse_i.row;
          end
        end
      end
    end

    // Last cycle's values of the nets of this bank. Verilator shares the hidden register of a
    // $past or |=> between the iterations of a generate loop when its operand is a net declared
    // in the loop, so bank 1 would be checked against bank 0's history. We keep that history in
    // flops of our own and write the properties below with |-> only.
    typedef struct packed {
      macro_op_e   op;
      row_t        row;
      ref_set_t    refs;
      pulse_kind_e kind;
      cell_mask_t  mask;
    } pins_t;

    logic  arb_here_q;
    row_t  arb_row_q;
    logic  issue_ok_q;
    logic  issue_ok_before_q;
    logic  pulse_issue_q;
    logic  held_wait_q;
    pins_t pins;
    pins_t pins_q;

    assign pins = '{
            op: mac_cmd_op[b],
            row: mac_cmd_row[b],
            refs: mac_cmd_refs[b],
            kind: mac_cmd_kind[b],
            mask: mac_cmd_mask[b]
        };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arb_here_q <= 1'b0;
        arb_row_q <= '0;
        issue_ok_q <= 1'b0;
        issue_ok_before_q <= 1'b0;
        pulse_issue_q <= 1'b0;
        held_wait_q <= 1'b0;
        pins_q <= '0;
      end else begin
        arb_here_q <= arb_here;
        arb_row_q <= arb_mp_sense_i.row;
        issue_ok_q <= mp_arb_issue_ok_o[b];
        issue_ok_before_q <= issue_ok_q;
        pulse_issue_q <= issue && (mac_cmd_op[b] == MOP_PULSE);
        held_wait_q <= held_q && !mac_ready[b];
        pins_q <= pins;
      end
    end

    assign stream_issue[b] = issue && (mac_cmd_op[b] == MOP_SENSE) && (held_src_q != SRC_VERIFY);
    assign any_due_now[b] = (sense_due_q == 1);
    assign stream_due_now[b] = (sense_due_q == 1) && (due_src_q != SRC_VERIFY);
    assign verify_due_now[b] = (sense_due_q == 1) && (due_src_q == SRC_VERIFY);
    assign stall_now[b] = mac_cmd_valid[b] && !mac_ready[b] && (mac_cmd_op[b] == MOP_SENSE)
        && held_q && (held_src_q == SRC_HOST);
    assign stall_slot[b] = held_slot_q;
    assign pulse_done_now[b] = !mac_pulse_en[b] && (pulse_run_q != '0);
    assign busy[b] = held_q || (quiet_q != '0) || (sense_due_q != '0) || mac_pulse_en[b];

    // Pins
    a_cmd_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mac_cmd_valid[b] && !mac_ready[b]) |=> mac_cmd_valid[b] && $stable(
        {mac_cmd_op[b], mac_cmd_row[b], mac_cmd_refs[b], mac_cmd_kind[b], mac_cmd_mask[b]}
    ))
    else $error("macro command valid or fields changed before mac_ready");

    a_cmd_from_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        mac_cmd_valid[b] |-> held_q && (mac_cmd_op[b] == held_op_q) && (mac_cmd_row[b] == held_row_q))
    else $error("macro command that no source gave, or not the one it gave");

    a_held_valid :
    assert property (@(posedge clk) disable iff (!rst_n) held_q |-> mac_cmd_valid[b])
    else $error("command taken from a source but not valid on the pins");

    a_held_stable :
    assert property (@(posedge clk) disable iff (!rst_n) held_wait_q |-> (pins == pins_q))
    else $error("command pins changed while the command waited for mac_ready");

    a_no_stacking :
    assert property (@(posedge clk) disable iff (!rst_n) source_taken |-> !held_q)
    else $error("command taken while another waits for mac_ready");

    a_one_source :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0({arb_here, pv_here, cs_here}))
    else $error("two command sources taken for one bank in one cycle");

    a_issue_ok_low_held :
    assert property (@(posedge clk) disable iff (!rst_n) held_q |-> !mp_arb_issue_ok_o[b])
    else $error("issue-ok high while a command waits for mac_ready");

    // One operation at a time in each bank
    a_cmd_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) issue |-> (quiet_q == '0))
    else $error("macro command before the previous operation of its bank released the port");

    a_no_cmd_unusable :
    assert property (@(posedge clk) disable iff (!rst_n) !pwr_mp_usable_i |-> !mac_cmd_valid[b])
    else $error("macro command while the macro is not usable");

    a_pulse_after_cmd :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mac_pulse_en[b] && (pulse_run_q == '0)) |-> pulse_issue_q)
    else $error("pulse enable without a pulse command before it");

    a_pulse_width :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!mac_pulse_en[b] && (pulse_run_q != '0)) |-> (pulse_run_q == width_q))
    else $error("pulse enable width differs from the kind's width");

    a_pulse_not_over :
    assert property (@(posedge clk) disable iff (!rst_n) mac_pulse_en[b] |-> (pulse_run_q < width_q))
    else $error("pulse enable held past the kind's width");

    // A sense the arbiter grants is on its bank's pins the next cycle, issued unless the bank
    // holds mac_ready low then
    a_arb_sense_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_here_q |-> mac_cmd_valid[b] && (mac_cmd_op[b] == MOP_SENSE)
                       && (mac_cmd_row[b] == arb_row_q))
    else $error("arbiter sense not on the pins in the next cycle");

    a_issue_ok_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        (issue_ok_before_q && arb_here_q) |-> mac_cmd_valid[b])
    else $error("issue-ok promise broken");

    // Readies are low in reset
    always @(posedge clk) begin
      if (first_edge_seen_q && !rst_n) begin
        a_ready_in_reset :
        assert (!mp_arb_issue_ok_o[b] && !mac_cmd_valid[b] && !mac_pulse_en[b])
        else $error("macro port ready or command in reset");
      end
    end
  end

  // Port as a whole
  a_closed_unusable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pwr_mp_usable_i |-> !(|mp_arb_issue_ok_o) && !mp_pv_sense_ready_o && !mp_cs_pulse_ready_o)
  else $error("macro port open to a source while the macro is not usable");

  a_no_load_unusable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pwr_mp_usable_i |-> !arb_mp_sense_i.valid && !pv_take && !cs_take)
  else $error("command taken from a source while the macro is not usable");

  a_pulse_done :
  assert property (@(posedge clk) disable iff (!rst_n) mp_cs_pulse_done_o == (|pulse_done_now))
  else $error("pulse done not in the first cycle after pulse enable");

  a_pv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pv_mp_sense_i.valid && !mp_pv_sense_ready_o) |=> pv_mp_sense_i.valid)
  else $error("sequencer sense dropped before it was taken");

  // The arbiter takes the sense ready as its view of a job command loading, pulses included
  a_job_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pv_mp_sense_i.valid |-> (mp_pv_sense_ready_o == mp_cs_pulse_ready_o))
  else $error("job's sense ready differs from its pulse ready with no sense offered");

  a_cs_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cs_mp_pulse_i.valid && !mp_cs_pulse_ready_o) |=> cs_mp_pulse_i.valid)
  else $error("pulse request dropped before it was taken");

  if (BANKS == 1) begin : g_one_bank
    a_sense_result_time :
    assert property (@(posedge clk) disable iff (!rst_n) mp_sense_o.valid == any_due_now[0])
    else $error("sense result not exactly tSENSE+1 cycles after its command");

    a_verify_same :
    assert property (@(posedge clk) disable iff (!rst_n) mp_verify_o == mp_sense_o)
    else $error("verify capture differs from the sense capture with one bank");

    a_stream_ok_one :
    assert property (@(posedge clk) disable iff (!rst_n) mp_arb_stream_ok_o)
    else $error("stream-ok low with one bank");

    a_one_source_port :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {arb_mp_sense_i.valid, pv_take, cs_take}
    ))
    else $error("two command sources taken in one cycle");
  end else begin : g_stream
    // Stream senses across the banks: at most one every tSENSE+1 cycles
    count_t stream_quiet_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stream_quiet_q <= '0;
      end else if (|stream_issue) begin
        stream_quiet_q <= count_t'(cfg_i.timing.t_sense);
      end else if (stream_quiet_q != '0) begin
        stream_quiet_q <= stream_quiet_q - 1'b1;
      end
    end

    a_stream_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stream_issue))
    else $error("two stream senses taken in one cycle");

    a_stream_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) (|stream_issue) |-> (stream_quiet_q == '0))
    else $error("stream sense less than tSENSE+1 cycles after the previous one");

    a_stream_ok_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        (arb_mp_sense_i.valid && (arb_mp_sense_i.tag.src != SRC_VERIFY)) |-> $past(
        mp_arb_stream_ok_o
    ))
    else $error("read granted without the stream's spacing");

    a_stream_one_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(arb_mp_sense_i.valid && pv_take && (pv_mp_sense_i.tag.src != SRC_VERIFY)))
    else $error("read and the job's stream sense loaded in one cycle");

    a_hold_blocks_job :
    assert property (@(posedge clk) disable iff (!rst_n) arb_mp_hold_i |-> !pv_take && !cs_take)
    else $error("job command loaded while the arbiter holds the job");

    a_one_pulse_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mac_pulse_en))
    else $error("pulse enable high in both banks");

    a_stream_result_time :
    assert property (@(posedge clk) disable iff (!rst_n) mp_sense_o.valid == (|stream_due_now))
    else $error("stream capture not exactly tSENSE+1 cycles after its command");

    a_verify_result_time :
    assert property (@(posedge clk) disable iff (!rst_n) mp_verify_o.valid == (|verify_due_now))
    else $error("verify capture not exactly tSENSE+1 cycles after its command");

    a_stream_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        mp_sense_o.valid |-> (mp_sense_o.tag.src != SRC_VERIFY))
    else $error("verify result on the stream capture");

    a_verify_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        mp_verify_o.valid |-> (mp_verify_o.tag.src == SRC_VERIFY))
    else $error("stream result on the verify capture");

  end

  // Stall report toward the read front end
  a_stall_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|stall_now) |=> mp_rd_stall_o && (mp_rd_stall_slot_o == $past(
      stall_slot[(BANKS>1)&&stall_now[BANKS-1]?BANKS-1 : 0]
  )))
  else $error("host sense held by mac_ready low not reported");

  always @(posedge clk) begin
    if (first_edge_seen_q && !rst_n) begin
      a_ready_port_in_reset :
      assert (!mp_pv_sense_ready_o && !mp_cs_pulse_ready_o)
      else $error("macro port ready in reset");
    end
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        mac_cmd_valid,
        mac_pulse_en,
        pwr_mp_usable_i,
        mp_arb_issue_ok_o,
        mp_arb_stream_ok_o,
        mp_pv_sense_ready_o,
        mp_cs_pulse_ready_o,
        mp_cs_pulse_done_o,
        mp_sense_o.valid,
        mp_verify_o.valid
      }
  ))
  else $error("macro port control output unknown");

endmodule
