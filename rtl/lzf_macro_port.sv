// Command timing on the macro pins and capture of sensed levels, one channel per bank.
//
// Senses come from the arbiter (first) and the sequencer, pulses from the current scheduler, and
// each goes to the channel of its bank. A channel's command flop drives its pins, valid included,
// and holds the command until a cycle with that bank's mac_ready high. A wait counter started by
// that handshake keeps the next command out of the flop until the bank will be ready again by the
// tSENSE and pulse-width rules, so back-to-back senses run every tSENSE+1 cycles. Levels are
// captured at the end of cycle c+tSENSE and broadcast the cycle after. With two banks the senses
// that feed the decoder (host reads and the job's source senses) share one stream, spaced here by
// a counter of its own, and the job's verify captures leave on mp_verify. Every source waits
// while the power manager reports the macro unusable.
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

  // Host sense held by mac_ready low
  typedef struct packed {
    logic     valid;
    rd_slot_t slot;
  } stall_t;

  // Bank of each source. With one bank every command goes to channel 0.
  bank_t arb_bank;
  bank_t pv_bank;
  bank_t pulse_bank;
  bank_t job_bank;

  assign arb_bank = (BANKS > 1) ? arb_mp_sense_i.bank : '0;
  assign pv_bank = (BANKS > 1) ? pv_mp_sense_i.bank : '0;
  assign pulse_bank = (BANKS > 1) ? cs_mp_pulse_i.bank : '0;
  assign job_bank = pv_mp_sense_i.valid ? pv_bank : pulse_bank;

  // Per-bank state, seen across the channels
  logic       [BANKS-1:0] load_ok;
  logic       [BANKS-1:0] cmd_valid_q;
  logic       [BANKS-1:0] stream_waiting;
  logic       [BANKS-1:0] stream_issue;
  logic       [BANKS-1:0] pulse_done_q;
  logic       [BANKS-1:0] channel_idle;
  sense_res_t [BANKS-1:0] bank_capture;
  stall_t     [BANKS-1:0] host_stall;

  // Sense stream. The arbiter grants a read only with mp_arb_stream_ok high, so its sense always
  // finds the spacing met. The job's source sense checks it here and yields to a read.
  logic                   stream_load_ok;
  logic                   pv_stream;

  // The ready is also the arbiter's view of a job command loading, pulses included, so the tag of
  // a sense that is not valid must not close it
  assign pv_stream = (BANKS > 1) && pv_mp_sense_i.valid && (pv_mp_sense_i.tag.src != SRC_VERIFY);

  // The job's commands go to its bank, behind the arbiter's sense to that bank. With two banks
  // the arbiter may hold them while a read of the job's bank waits for the stream.
  logic job_port_ok;
  logic job_load_ok;

  if (BANKS > 1) begin : g_job_bank
    assign job_load_ok = load_ok[job_bank];
  end else begin : g_job_one_bank
    assign job_load_ok = load_ok[0];
  end

  assign job_port_ok = job_load_ok && !((BANKS > 1) && arb_mp_hold_i)
      && !(arb_mp_sense_i.valid && (arb_bank == job_bank));
  assign mp_pv_sense_ready_o = job_port_ok
      && (!pv_stream || (stream_load_ok && !arb_mp_sense_i.valid));
  assign mp_cs_pulse_ready_o = job_port_ok && !pv_mp_sense_i.valid;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    width_t      wait_q;
    macro_op_e   cmd_op_q;
    row_t        cmd_row_q;
    ref_set_t    cmd_refs_q;
    pulse_kind_e cmd_kind_q;
    cell_mask_t  cmd_mask_q;
    logic        sense_busy_q;
    sense_tag_t  sense_tag_q;
    width_t      pulse_left_q;
    logic        pulse_en_q;
    logic        capture_valid_q;
    sense_tag_t  capture_tag_q;
    levels_t     capture_levels_q;

    // Source selection, arbiter first
    logic        arb_load;
    logic        pv_load;
    logic        sense_load;
    logic        pulse_load;
    logic        cmd_load;
    logic        cmd_issue;
    logic        sense_issue;
    logic        pulse_issue;
    row_t        sense_row;
    ref_set_t    sense_refs;
    sense_tag_t  sense_tag;
    width_t      pulse_width;
    logic        arb_here;

    // The flop is loaded a cycle before the pins show the command, so the issue-ok promise to
    // the arbiter is made from the predicted timing. It is withdrawn while a command waits in the
    // flop, so a grant is never stacked behind a command that the macro has not taken. The macro
    // may raise mac_ready before its power-up time is over, so we load nothing until the power
    // manager reports it usable.
    assign load_ok[b] = pwr_mp_usable_i && !cmd_valid_q[b] && (wait_q == '0);
    assign mp_arb_issue_ok_o[b] = pwr_mp_usable_i && !cmd_valid_q[b] && (wait_q <= width_t'(1));

    assign arb_here = arb_mp_sense_i.valid && (arb_bank == bank_t'(b));
    assign arb_load = load_ok[b] && arb_here;
    assign pv_load = mp_pv_sense_ready_o && pv_mp_sense_i.valid && (pv_bank == bank_t'(b));
    assign sense_load = arb_load || pv_load;
    assign pulse_load = mp_cs_pulse_ready_o && cs_mp_pulse_i.valid && (pulse_bank == bank_t'(b));
    assign cmd_load = sense_load || pulse_load;
    assign sense_row = arb_here ? arb_mp_sense_i.row : pv_mp_sense_i.row;
    assign sense_refs = arb_here ? arb_mp_sense_i.refs : pv_mp_sense_i.refs;
    assign sense_tag = arb_here ? arb_mp_sense_i.tag : pv_mp_sense_i.tag;

    // Handshake on the pins. Valid and the fields stay in their flops until the macro takes
    // them, so no macro output depends on mac_ready.
    assign cmd_issue = cmd_valid_q[b] && mac_ready[b];
    assign sense_issue = cmd_issue && (cmd_op_q == MOP_SENSE);
    assign pulse_issue = cmd_issue && (cmd_op_q == MOP_PULSE);

    always_comb begin
      unique case (cmd_kind_q)
        PK_SET:  pulse_width = cfg_i.timing.t_set;
        PK_PSET: pulse_width = cfg_i.timing.t_pset;
        default: pulse_width = cfg_i.timing.t_reset;
      endcase
    end

    // Cycles until the next command may be loaded, from the issue. A sense issued in cycle c
    // frees the port at c+tSENSE+1, a pulse of width W at c+W+2, and the next command is loaded
    // the cycle before.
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
        .q    (cmd_valid_q[b])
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

    assign mac_cmd_valid[b] = cmd_valid_q[b];
    assign mac_cmd_op[b] = cmd_op_q;
    assign mac_cmd_row[b] = cmd_row_q;
    assign mac_cmd_refs[b] = cmd_refs_q;
    assign mac_cmd_kind[b] = cmd_kind_q;
    assign mac_cmd_mask[b] = cmd_mask_q;

    // Pulse enable for the kind's width after the issue, then the done pulse. pulse_left_q
    // counts the enable cycles still to come after this one. The registers store a width of 0
    // as 1, so the load never wraps.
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
        .en   (pulse_en_q || pulse_done_q[b]),
        .d    (pulse_en_q && (pulse_left_q == '0)),
        .q    (pulse_done_q[b])
    );

    assign mac_pulse_en[b] = pulse_en_q;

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
        .d    (mac_levels[b]),
        .q    (capture_levels_q)
    );

    assign bank_capture[b] = '{
            valid: capture_valid_q,
            tag: capture_tag_q,
            levels: capture_levels_q
        };

    // A stream sense loaded and not yet taken by its bank
    logic stream_cmd;

    assign stream_cmd = (cmd_op_q == MOP_SENSE) && (sense_tag_q.src != SRC_VERIFY);
    assign stream_waiting[b] = cmd_valid_q[b] && stream_cmd;
    assign stream_issue[b] = sense_issue && stream_cmd;

    assign host_stall[b] = '{
            valid:
            cmd_valid_q[b]
            && !
            mac_ready[b]
            && (
            cmd_op_q == MOP_SENSE
            ) && (
            sense_tag_q.src == SRC_HOST
            ),
            slot: sense_tag_q.slot
        };

    assign channel_idle[b] = !cmd_valid_q[b] && (wait_q == '0) && !sense_busy_q
        && !capture_valid_q && !pulse_en_q && !pulse_done_q[b];
  end

  // Only the job pulses, so at most one bank reports a pulse done
  assign mp_cs_pulse_done_o = |pulse_done_q;

  // Stream spacing and captures. With one bank the channel's own timing spaces every sense, and
  // its capture carries the verify results as well.
  logic stream_idle;

  if (BANKS > 1) begin : g_stream
    width_t stream_wait_q;
    logic   stream_pending;
    logic   stream_take;
    bank_t  stream_bank;
    bank_t  verify_bank;
    bank_t  stall_bank;

    // A stream sense taken in cycle c lets the next one load in c+tSENSE and be taken in
    // c+tSENSE+1. While one waits for its bank's ready, no other stream sense loads.
    assign stream_pending = |stream_waiting;
    assign stream_take = |stream_issue;

    lzf_reg #(
        .T(width_t)
    ) u_stream_wait (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (stream_take || (stream_wait_q != '0)),
        .d    (stream_take ? width_t'(cfg_i.timing.t_sense) - 1'b1 : stream_wait_q - 1'b1),
        .q    (stream_wait_q)
    );

    assign stream_load_ok = !stream_pending && (stream_wait_q == '0);
    assign mp_arb_stream_ok_o = !stream_pending && (stream_wait_q <= width_t'(1));
    assign stream_idle = (stream_wait_q == '0);

    // Stream captures are tSENSE+1 cycles apart, so at most one bank has one in a cycle, and
    // only the job's bank has verify captures
    always_comb begin
      stream_bank = '0;
      verify_bank = '0;
      stall_bank  = '0;
      for (int unsigned i = 0; i < BANKS; i++) begin
        if (bank_capture[i].valid && (bank_capture[i].tag.src != SRC_VERIFY)) begin
          stream_bank = bank_t'(i);
        end
        if (bank_capture[i].valid && (bank_capture[i].tag.src == SRC_VERIFY)) begin
          verify_bank = bank_t'(i);
        end
        if (host_stall[i].valid) begin
          stall_bank = bank_t'(i);
        end
      end
    end

    logic stream_capture;
    logic verify_capture;

    assign stream_capture = bank_capture[stream_bank].valid
        && (bank_capture[stream_bank].tag.src != SRC_VERIFY);
    assign verify_capture = bank_capture[verify_bank].valid
        && (bank_capture[verify_bank].tag.src == SRC_VERIFY);

    always_comb begin
      mp_sense_o = bank_capture[stream_bank];
      mp_sense_o.valid = stream_capture;
      mp_verify_o = bank_capture[verify_bank];
      mp_verify_o.valid = verify_capture;
    end

    // Host sense held by its bank's mac_ready low, a cycle late, so the read front end can move
    // the R window of that read by the stalled cycles. Only one stream sense waits at a time.
    stall_t stall_q;

    lzf_reg #(
        .T(stall_t)
    ) u_stall (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (host_stall[stall_bank].valid || stall_q.valid),
        .d    (host_stall[stall_bank]),
        .q    (stall_q)
    );

    assign mp_rd_stall_o = stall_q.valid;
    assign mp_rd_stall_slot_o = stall_q.slot;
  end else begin : g_one_bank
    assign stream_load_ok = 1'b1;
    assign mp_arb_stream_ok_o = 1'b1;
    assign stream_idle = 1'b1;
    assign mp_sense_o = bank_capture[0];
    assign mp_verify_o = bank_capture[0];

    // Host sense held by mac_ready low, a cycle late, so the read front end can move the R
    // window of that read by the stalled cycles
    stall_t stall_q;

    lzf_reg #(
        .T(stall_t)
    ) u_stall (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (host_stall[0].valid || stall_q.valid),
        .d    (host_stall[0]),
        .q    (stall_q)
    );

    assign mp_rd_stall_o = stall_q.valid;
    assign mp_rd_stall_slot_o = stall_q.slot;

    logic unused_one_bank;

    assign unused_one_bank = ^{arb_mp_hold_i, arb_mp_sense_i.bank, pv_mp_sense_i.bank,
        cs_mp_pulse_i.bank, stream_waiting, stream_issue, pv_stream};
  end

  assign mp_idle_o = (&channel_idle) && stream_idle;

  // Configuration fields for other units
  logic unused_cfg;

  assign unused_cfg = ^cfg_i;

endmodule
