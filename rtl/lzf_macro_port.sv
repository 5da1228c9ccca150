// Command timing on the macro pins and capture of sensed levels.
//
// Senses come from the arbiter (first) and the sequencer, pulses from the
// current scheduler. A command flop drives the pins, valid included, and holds
// the command until a cycle with mac_ready high, in which the macro takes it. A
// wait counter started by that handshake keeps the next command out of the flop
// until the macro will be ready again by the tSENSE and pulse-width rules, so
// back-to-back senses run every tSENSE+1 cycles. Levels are captured at the end
// of cycle c+tSENSE and broadcast the cycle after. Every source waits while the
// power manager reports the macro unusable.
module lzf_macro_port
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  cfg_t                    cfg_i,
    input  logic                    pwr_mp_usable_i,
    input  sense_cmd_t              arb_mp_sense_i,
    output logic        [BANKS-1:0] mp_arb_issue_ok_o,
    output logic                    mp_arb_stream_ok_o,
    input  logic                    arb_mp_hold_i,
    input  sense_cmd_t              pv_mp_sense_i,
    output logic                    mp_pv_sense_ready_o,
    input  pulse_cmd_t              cs_mp_pulse_i,
    output logic                    mp_cs_pulse_ready_o,
    output logic                    mp_cs_pulse_done_o,
    output sense_res_t              mp_sense_o,
    output sense_res_t              mp_verify_o,
    output logic                    mp_rd_stall_o,
    output rd_slot_t                mp_rd_stall_slot_o,
    output logic        [BANKS-1:0] mac_cmd_valid,
    output macro_op_e   [BANKS-1:0] mac_cmd_op,
    output row_t        [BANKS-1:0] mac_cmd_row,
    output ref_set_t    [BANKS-1:0] mac_cmd_refs,
    output pulse_kind_e [BANKS-1:0] mac_cmd_kind,
    output cell_mask_t  [BANKS-1:0] mac_cmd_mask,
    output logic        [BANKS-1:0] mac_pulse_en,
    input  levels_t     [BANKS-1:0] mac_levels,
    input  logic        [BANKS-1:0] mac_ready,
    output logic                    mp_idle_o
);

  localparam int unsigned WIDTH_W = 8;

  typedef logic [WIDTH_W-1:0] width_t;

  width_t wait_q;
  logic cmd_valid_q;
  macro_op_e cmd_op_q;
  row_t cmd_row_q;
  ref_set_t cmd_refs_q;
  pulse_kind_e cmd_kind_q;
  cell_mask_t cmd_mask_q;
  logic sense_busy_q;
  sense_tag_t sense_tag_q;
  width_t pulse_left_q;
  logic pulse_en_q;
  logic pulse_done_q;
  logic capture_valid_q;
  sense_tag_t capture_tag_q;
  levels_t capture_levels_q;

  // Source selection, arbiter first
  logic load_ok;
  logic arb_load;
  logic pv_load;
  logic sense_load;
  logic pulse_load;
  logic cmd_load;
  logic cmd_issue;
  logic sense_issue;
  logic pulse_issue;
  row_t sense_row;
  ref_set_t sense_refs;
  sense_tag_t sense_tag;
  width_t pulse_width;

  // The flop is loaded a cycle before the pins show the command, so the issue-ok
  // promise to the arbiter is made from the predicted timing. It is withdrawn
  // while a command waits in the flop, so a grant is never stacked behind a
  // command that the macro has not taken. The macro may raise mac_ready before
  // its power-up time is over, so we load nothing until the power manager
  // reports it usable.
  assign load_ok = pwr_mp_usable_i && !cmd_valid_q && (wait_q == '0);
  assign mp_arb_issue_ok_o[0] = pwr_mp_usable_i && !cmd_valid_q && (wait_q <= width_t'(1));
  assign mp_pv_sense_ready_o = load_ok && !arb_mp_sense_i.valid;
  assign mp_cs_pulse_ready_o = load_ok && !arb_mp_sense_i.valid && !pv_mp_sense_i.valid;

  assign arb_load = load_ok && arb_mp_sense_i.valid;
  assign pv_load = mp_pv_sense_ready_o && pv_mp_sense_i.valid;
  assign sense_load = arb_load || pv_load;
  assign pulse_load = mp_cs_pulse_ready_o && cs_mp_pulse_i.valid;
  assign cmd_load = sense_load || pulse_load;
  assign sense_row = arb_mp_sense_i.valid ? arb_mp_sense_i.row : pv_mp_sense_i.row;
  assign sense_refs = arb_mp_sense_i.valid ? arb_mp_sense_i.refs : pv_mp_sense_i.refs;
  assign sense_tag = arb_mp_sense_i.valid ? arb_mp_sense_i.tag : pv_mp_sense_i.tag;

  // Handshake on the pins. Valid and the fields stay in their flops until the
  // macro takes them, so no macro output depends on mac_ready.
  assign cmd_issue = cmd_valid_q && mac_ready[0];
  assign sense_issue = cmd_issue && (cmd_op_q == MOP_SENSE);
  assign pulse_issue = cmd_issue && (cmd_op_q == MOP_PULSE);

  always_comb begin
    unique case (cmd_kind_q)
      PK_SET:  pulse_width = cfg_i.timing.t_set;
      PK_PSET: pulse_width = cfg_i.timing.t_pset;
      default: pulse_width = cfg_i.timing.t_reset;
    endcase
  end

  // Cycles until the next command may be loaded, from the issue. A sense
  // issued in cycle c frees the port at c+tSENSE+1, a pulse of width W at c+W+2,
  // and the next command is loaded the cycle before.
  width_t wait_next;

  always_comb begin
    if (sense_issue) begin
      wait_next = width_t'(cfg_i.timing.t_sense) - 1'b1;
    end else if (pulse_issue) begin
      wait_next = pulse_width;
    end else begin
      wait_next = wait_q - 1'b1;
    end
  end

  lzf_reg #(
      .T(width_t)
  ) u_wait (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (cmd_issue || (wait_q != '0)),
      .d    (wait_next),
      .q    (wait_q)
  );

  // Command on the pins, held until issued
  lzf_reg #(
      .T(logic)
  ) u_cmd_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (cmd_load || cmd_issue),
      .d    (cmd_load),
      .q    (cmd_valid_q)
  );

  lzf_reg #(
      .T(macro_op_e)
  ) u_cmd_op (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (cmd_load),
      .d    (pulse_load ? MOP_PULSE : MOP_SENSE),
      .q    (cmd_op_q)
  );

  lzf_reg #(
      .T(row_t)
  ) u_cmd_row (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (cmd_load),
      .d    (pulse_load ? cs_mp_pulse_i.row : sense_row),
      .q    (cmd_row_q)
  );

  lzf_reg #(
      .T(ref_set_t)
  ) u_cmd_refs (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sense_load),
      .d    (sense_refs),
      .q    (cmd_refs_q)
  );

  lzf_reg #(
      .T(pulse_kind_e)
  ) u_cmd_kind (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pulse_load),
      .d    (cs_mp_pulse_i.kind),
      .q    (cmd_kind_q)
  );

  lzf_reg #(
      .T(cell_mask_t)
  ) u_cmd_mask (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pulse_load),
      .d    (cs_mp_pulse_i.mask),
      .q    (cmd_mask_q)
  );

  assign mac_cmd_valid[0] = cmd_valid_q;
  assign mac_cmd_op[0] = cmd_op_q;
  assign mac_cmd_row[0] = cmd_row_q;
  assign mac_cmd_refs[0] = cmd_refs_q;
  assign mac_cmd_kind[0] = cmd_kind_q;
  assign mac_cmd_mask[0] = cmd_mask_q;

  // Pulse enable for the kind's width after the issue, then the done pulse.
  // pulse_left_q counts the enable cycles still to come after this one. The
  // registers store a width of 0 as 1, so the load never wraps.
  lzf_reg #(
      .T(width_t)
  ) u_pulse_left (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pulse_issue || (pulse_left_q != '0)),
      .d    (pulse_issue ? pulse_width - 1'b1 : pulse_left_q - 1'b1),
      .q    (pulse_left_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_pulse_en (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pulse_issue || pulse_en_q),
      .d    (pulse_issue || (pulse_left_q != '0)),
      .q    (pulse_en_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_pulse_done (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pulse_en_q || pulse_done_q),
      .d    (pulse_en_q && (pulse_left_q == '0)),
      .q    (pulse_done_q)
  );

  assign mac_pulse_en[0] = pulse_en_q;
  assign mp_cs_pulse_done_o = pulse_done_q;

  // Sense in flight and level capture
  logic capture;

  assign capture = sense_busy_q && (wait_q == '0);

  lzf_reg #(
      .T(logic)
  ) u_sense_busy (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sense_issue || capture),
      .d    (sense_issue),
      .q    (sense_busy_q)
  );

  lzf_reg #(
      .T(sense_tag_t)
  ) u_sense_tag (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sense_load),
      .d    (sense_tag),
      .q    (sense_tag_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_capture_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (capture || capture_valid_q),
      .d    (capture),
      .q    (capture_valid_q)
  );

  lzf_reg #(
      .T(sense_tag_t)
  ) u_capture_tag (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (capture),
      .d    (sense_tag_q),
      .q    (capture_tag_q)
  );

  lzf_reg #(
      .T(levels_t)
  ) u_capture_levels (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (capture),
      .d    (mac_levels[0]),
      .q    (capture_levels_q)
  );

  assign mp_sense_o = '{valid: capture_valid_q, tag: capture_tag_q, levels: capture_levels_q};
  assign mp_verify_o = mp_sense_o;
  assign mp_arb_stream_ok_o = 1'b1;

  // Host sense held by mac_ready low, a cycle late, so the read front end can move
  // the R window of that read by the stalled cycles
  typedef struct packed {
    logic     valid;
    rd_slot_t slot;
  } stall_t;

  stall_t stall_q;
  logic   host_stall;

  assign host_stall = cmd_valid_q && !mac_ready[0] && (cmd_op_q == MOP_SENSE)
      && (sense_tag_q.src == SRC_HOST);

  lzf_reg #(
      .T(stall_t)
  ) u_stall (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (host_stall || stall_q.valid),
      .d    ('{valid: host_stall, slot: sense_tag_q.slot}),
      .q    (stall_q)
  );

  assign mp_rd_stall_o = stall_q.valid;
  assign mp_rd_stall_slot_o = stall_q.slot;

  assign mp_idle_o = !cmd_valid_q && (wait_q == '0) && !sense_busy_q && !capture_valid_q
      && !pulse_en_q && !pulse_done_q;

  // Configuration fields for other units
  logic unused_cfg;
  logic unused_banks;

  assign unused_cfg = ^cfg_i;
  assign unused_banks = ^{arb_mp_hold_i, arb_mp_sense_i.bank, pv_mp_sense_i.bank, cs_mp_pulse_i.bank};

endmodule
