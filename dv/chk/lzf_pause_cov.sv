// Cover points of write pausing, bound to lzf_pcmc
//
// We follow the job from the macro port alone. Its program part is a run of verify senses and
// pulses on one row, and a verify pair straight after another one is the next job's pre-read. The
// job kind comes from the last read sense before that pre-read, which is the job's source sense
// when it has one: a host program reads its own row or nothing, a move copies slot GAP-1 to the
// next row, a restore copies back the rows of the save just before it, and other copies are
// saves. A host program always has a write open, so with no write open the job is a copy. The
// lent reads come from the arbiter's lent-read event and the job's pause state.
//
// The save is still the open span when the restore's pre-read is taken, so the restore is matched
// against that span and not against the one before it. A restore run again after a reset has no
// save before it on the port and counts as a save.
module lzf_pause_cov
  import lzf_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        mac_cmd_valid,
    input macro_op_e   mac_cmd_op,
    input row_t        mac_cmd_row,
    input ref_set_t    mac_cmd_refs,
    input pulse_kind_e mac_cmd_kind,
    input logic        mac_ready,
    input logic        s_axi_awvalid,
    input logic        s_axi_awready,
    input logic        s_axi_bvalid,
    input logic        s_axi_bready,
    input logic        s_axi_arvalid,
    input logic        s_axi_arready,
    input job_pause_t  pv_arb_pause,
    input logic        arb_tel_lend
);

  // Reset values of the verify references
  localparam ref_set_t VERIFY_LO = '{r2: 6'd38, r1: 6'd21, r0: 6'd16};
  localparam ref_set_t VERIFY_HI = '{r2: 6'd42, r1: 6'd23, r0: 6'd18};
  localparam int unsigned LAST_SLOT = LINES;

  typedef enum logic [2:0] {
    KIND_HOST    = 3'd0,
    KIND_MOVE    = 3'd1,
    KIND_SAVE    = 3'd2,
    KIND_RESTORE = 3'd3,
    KIND_UNKNOWN = 3'd4
  } kind_e;

  typedef enum logic [1:0] {
    PHASE_RESET    = 2'd0,
    PHASE_SET      = 2'd1,
    PHASE_PSET     = 2'd2,
    PHASE_PRE_READ = 2'd3
  } phase_e;

  typedef enum logic [1:0] {
    OWN_MOVE_SOURCE  = 2'd0,
    OWN_SAVE_SOURCE  = 2'd1,
    OWN_RESTORE_HELD = 2'd2
  } own_e;

  // Job kind and phase at each lent read, and whether the job waited for current
  covergroup lend_cg with function sample (kind_e kind, phase_e phase, logic current_wait);
    cp_kind: coverpoint kind {
      bins host = {KIND_HOST};
      bins move = {KIND_MOVE};
      bins save = {KIND_SAVE};
      bins restore = {KIND_RESTORE};
    }
    cp_phase: coverpoint phase {
      bins pre_read = {PHASE_PRE_READ};
      bins set = {PHASE_SET};
      bins reset = {PHASE_RESET};
      bins pset = {PHASE_PSET};
    }
    cp_current_wait: coverpoint current_wait {
      bins grant_held = {1'b0};
      bins current_wait = {1'b1};
    }
    kind_x_phase: cross cp_kind, cp_phase;
  endgroup

  // Reads lent between two commands of a job
  covergroup count_cg with function sample (int unsigned lent);
    cp_lent: coverpoint lent {
      bins one = {1};
      bins two_three = {[2 : 3]};
      bins four = {4};
      bins five_to_eight = {[5 : 8]};
      bins beyond = {[9 : 255]};
    }
  endgroup

  // Reads of the job's own line
  covergroup own_cg with function sample (own_e own);
    cp_own: coverpoint own {
      bins move_source = {OWN_MOVE_SOURCE};
      bins save_source = {OWN_SAVE_SOURCE};
      bins restore_held = {OWN_RESTORE_HELD};
    }
  endgroup

  lend_cg lend_cov = new();
  count_cg count_cov = new();
  own_cg own_cov = new();

  // Span of the running job
  logic span_open;
  row_t span_row;
  row_t span_source;
  kind_e span_kind;
  phase_e span_phase;
  logic last_hi;
  longint unsigned span_last;
  int unsigned lent_since;

  // Source of the next job
  logic source_valid;
  row_t source_row;

  // Port state
  int unsigned open_writes;
  logic ar_waiting;
  longint unsigned ar_rise;
  longint unsigned cycle;
  longint unsigned restore_first;
  longint unsigned restore_last;

  logic taken;
  logic program_command;
  assign taken = mac_cmd_valid && mac_ready;
  assign program_command = mac_cmd_op == MOP_PULSE || mac_cmd_refs == VERIFY_LO ||
                           mac_cmd_refs == VERIFY_HI;

  function automatic kind_e kind_of(input row_t row);
    if (source_valid && source_row == row) return KIND_HOST;
    if (!source_valid) return open_writes != 0 ? KIND_HOST : KIND_UNKNOWN;
    if (span_open && span_kind == KIND_SAVE && source_row == span_row && row == span_source) begin
      return KIND_RESTORE;
    end
    if (32'(row) == 32'(source_row) + 1 || (32'(source_row) == LAST_SLOT && row == '0)) begin
      return KIND_MOVE;
    end
    return open_writes == 0 ? KIND_SAVE : KIND_UNKNOWN;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      span_open <= 1'b0;
      source_valid <= 1'b0;
      open_writes <= 0;
      ar_waiting <= 1'b0;
      lent_since <= 0;
      last_hi <= 1'b0;
    end else begin
      cycle <= cycle + 1;

      // Writes open at the port
      if ((s_axi_awvalid && s_axi_awready) && !(s_axi_bvalid && s_axi_bready)) begin
        open_writes <= open_writes + 1;
      end else if (!(s_axi_awvalid && s_axi_awready) && (s_axi_bvalid && s_axi_bready) &&
                   open_writes != 0) begin
        open_writes <= open_writes - 1;
      end

      // Lent reads
      if (arb_tel_lend && span_open && span_kind != KIND_UNKNOWN) begin
        lend_cov.sample(span_kind, span_phase, pv_arb_pause.current_wait);
      end

      // Commands taken
      if (taken && program_command) begin
        if (span_open && mac_cmd_row == span_row && !(mac_cmd_refs == VERIFY_LO && last_hi)) begin
          if (lent_since != 0) count_cov.sample(lent_since);
          span_last <= cycle;
        end else begin
          span_open <= 1'b1;
          span_row <= mac_cmd_row;
          span_source <= source_row;
          span_kind <= kind_of(mac_cmd_row);
          span_phase <= PHASE_PRE_READ;
          span_last <= cycle;
          if (kind_of(mac_cmd_row) == KIND_RESTORE) restore_first <= cycle;
        end
        if (mac_cmd_op == MOP_PULSE) span_phase <= phase_e'(mac_cmd_kind);
        last_hi <= mac_cmd_refs == VERIFY_HI && mac_cmd_op == MOP_SENSE;
        source_valid <= 1'b0;
      end else if (taken) begin
        source_valid <= 1'b1;
        source_row <= mac_cmd_row;
        if (span_open && mac_cmd_row == span_source && mac_cmd_row != span_row) begin
          if (span_kind == KIND_MOVE) own_cov.sample(OWN_MOVE_SOURCE);
          if (span_kind == KIND_SAVE) own_cov.sample(OWN_SAVE_SOURCE);
        end
      end
      if (taken && program_command && span_open && span_kind == KIND_RESTORE &&
          mac_cmd_row == span_row) begin
        restore_last <= cycle;
      end

      // Lent reads since the job's last command
      if (taken && program_command) lent_since <= 0;
      else if (arb_tel_lend && lent_since < 255) lent_since <= lent_since + 1;

      // An AR that waited from before a restore's first command to after its last. An AR taken
      // in the middle of the restore is a lent read (line-buffer hits aside), so one taken with no
      // lend while the restore is still the latest job came after the restore's last command.
      if (s_axi_arvalid && !ar_waiting) begin
        ar_waiting <= 1'b1;
        ar_rise <= cycle;
      end
      if (s_axi_arvalid && s_axi_arready) begin
        ar_waiting <= 1'b0;
        if (ar_waiting && !arb_tel_lend && span_open && span_kind == KIND_RESTORE &&
            ar_rise < restore_first && restore_last > restore_first) begin
          own_cov.sample(OWN_RESTORE_HELD);
        end
      end
    end
  end

endmodule
