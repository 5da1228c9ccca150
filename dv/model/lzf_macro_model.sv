// Macro model: port timing and protocol checks around the C array model.
// A command is taken in a cycle with valid and ready high; a valid that waits for ready must hold
// its fields. A sense reads the array when its command is taken and shows the levels in the
// tSENSE-th cycle after it. A pulse takes effect when pulse enable falls, after its width has been checked.
// Protocol violations are reported with $error, or only counted in expect-error mode.
module lzf_macro_model
  import lzf_pkg::*;
#(
    parameter int unsigned SEED = 1,
    parameter int unsigned ROWS = lzf_pkg::ROWS,
    parameter int unsigned T_SENSE = 8,
    parameter int unsigned T_PWRUP = 16,
    parameter int unsigned T_RESET = 4,
    parameter int unsigned T_SET = 24,
    parameter int unsigned T_PSET = 8,
    parameter int unsigned MIN_T_RESET = 2,
    parameter int unsigned MIN_T_SET = 12,
    parameter int unsigned MIN_T_PSET = 4,
    parameter int unsigned RESET_WEIGHT = 4,
    parameter int unsigned SET_WEIGHT = 2,
    parameter int unsigned PSET_WEIGHT = 1,
    parameter string NAME = "macro"
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              mac_cmd_valid,
    input  logic              mac_cmd_op,
    input  row_t              mac_cmd_row,
    input  ref_set_t          mac_cmd_refs,
    input  logic       [ 1:0] mac_cmd_kind,
    input  cell_mask_t        mac_cmd_mask,
    input  logic              mac_pulse_en,
    output levels_t           mac_levels,
    input  logic              mac_power_down,
    output logic              mac_ready,
    output logic       [31:0] mac_units_in_flight
);

  // C array model
  import "DPI-C" function chandle lzf_macro_dpi_new_rows(
    input int seed,
    input int rows
  );
  import "DPI-C" function void lzf_macro_dpi_cycle(
    input chandle h,
    input longint cycle
  );
  import "DPI-C" function void lzf_macro_dpi_load_all(
    input chandle h,
    input bit [LEVELS_W-1:0] levels
  );
  import "DPI-C" function void lzf_macro_dpi_load_row(
    input chandle h,
    input int row,
    input bit [LEVELS_W-1:0] levels
  );
  import "DPI-C" function void lzf_macro_dpi_sense(
    input chandle h,
    input int row,
    input int refs,
    output bit [LEVELS_W-1:0] levels
  );
  import "DPI-C" function void lzf_macro_dpi_pulse(
    input chandle h,
    input int row,
    input int kind,
    input bit [CELLS-1:0] mask
  );
  import "DPI-C" function void lzf_macro_dpi_pulse_cut(
    input chandle h,
    input int row,
    input int kind,
    input bit [CELLS-1:0] mask
  );
  import "DPI-C" function real lzf_macro_dpi_resistance(
    input chandle h,
    input int row,
    input int cell_index
  );
  import "DPI-C" function void lzf_macro_dpi_set_stuck(
    input chandle h,
    input int row,
    input int cell_index,
    input int level
  );
  import "DPI-C" function void lzf_macro_dpi_set_raw_ber(
    input chandle h,
    input real p,
    input int seed
  );
  import "DPI-C" function void lzf_macro_dpi_set_age(
    input chandle h,
    input int row,
    input real seconds
  );
  import "DPI-C" function void lzf_macro_dpi_advance(
    input chandle h,
    input real seconds
  );
  import "DPI-C" function void lzf_macro_dpi_set_time_scale(
    input chandle h,
    input real seconds_per_cycle
  );
  import "DPI-C" function void lzf_macro_dpi_set_spread(
    input chandle h,
    input int level,
    input real sigma
  );
  import "DPI-C" function void lzf_macro_dpi_set_drift(
    input chandle h,
    input real nu,
    input real ratio,
    input real t0
  );
  import "DPI-C" function void lzf_macro_dpi_set_overshoot(
    input chandle h,
    input real p
  );
  import "DPI-C" function void lzf_macro_dpi_set_wear(
    input chandle h,
    input int row,
    input int cell_index,
    input int count
  );
  import "DPI-C" function int lzf_macro_dpi_pulses(
    input chandle h,
    input int row,
    input int cell_index
  );
  import "DPI-C" function int lzf_macro_dpi_program_count(
    input chandle h,
    input int row,
    input int cell_index
  );
  import "DPI-C" function int lzf_macro_dpi_flips(
    input chandle h,
    input int row,
    input int cell_index
  );
  import "DPI-C" function real lzf_macro_dpi_threshold(input int code);
  import "DPI-C" function real lzf_macro_dpi_now(input chandle h);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SENSE,
    ST_PULSE
  } state_e;

  chandle handle = null;
  longint unsigned cycle_count = 0;

  // Runtime settings, initialized from the parameters
  int unsigned t_sense = T_SENSE;
  int unsigned t_pwrup = T_PWRUP;
  int unsigned t_width[3] = '{T_RESET, T_SET, T_PSET};
  int unsigned t_min[3] = '{MIN_T_RESET, MIN_T_SET, MIN_T_PSET};
  int unsigned weight[3] = '{RESET_WEIGHT, SET_WEIGHT, PSET_WEIGHT};
  bit expect_errors = 1'b0;
  bit abort_allowed = 1'b0;

  // Random ready-low windows while idle: in each idle cycle a window starts with a chance of
  // stall_percent, and lasts 0 to stall_max cycles (+MAC_READY_STALL=percent,max sets both)
  int unsigned stall_percent = 0;
  int unsigned stall_max = 0;
  int unsigned stall_left = 0;
  int unsigned stall_windows = 0;

  // Power-up: ready returns pwrup_ready cycles after power-down falls (-1 follows t_pwrup), and
  // the first command after the fall is checked against t_pwrup on its own, so that a test can
  // give ready back early and still catch a controller that does not count T_PWRUP
  int pwrup_ready = -1;
  bit pwrup_pending = 1'b0;
  longint unsigned pwrup_fall_cycle = 0;
  int unsigned pwrup_gap = 0;

  // Statistics
  int unsigned error_count = 0;
  int unsigned aborted_count = 0;
  int unsigned sense_count = 0;
  int unsigned pulse_count = 0;

  // Port state
  state_e state;
  int unsigned sense_left;
  int unsigned pwrup_left;
  logic down_q;
  levels_t sensed;
  logic cmd_waiting;
  logic [1+ROW_W+$bits(ref_set_t)+2+CELLS-1:0] cmd_fields_q;
  row_t pulse_row;
  logic [1:0] pulse_kind;
  cell_mask_t pulse_mask;
  int unsigned pulse_width;
  logic width_flagged;

  function automatic chandle array();
    if (handle == null) handle = lzf_macro_dpi_new_rows(int'(SEED), int'(ROWS));
    lzf_macro_dpi_cycle(handle, longint'(cycle_count));
    return handle;
  endfunction

  function automatic void protocol_error(input string text);
    error_count++;
    if (expect_errors) $display("%s: expected violation: %s", NAME, text);
    else begin
      $error("%s: %s", NAME, text);
      // A broken port repeats its fault every cycle, so the run ends before the log grows huge
      if (error_count >= 200) $fatal(1, "%s: %0d protocol errors, run stopped", NAME, error_count);
    end
  endfunction

  // Testbench interface
  function automatic void load_all(input levels_t levels);
    lzf_macro_dpi_load_all(array(), levels);
  endfunction

  function automatic void load_row(input int row, input levels_t levels);
    lzf_macro_dpi_load_row(array(), row, levels);
  endfunction

  function automatic levels_t peek_row(input int row, input ref_set_t refs);
    bit [LEVELS_W-1:0] levels;
    lzf_macro_dpi_sense(array(), row, int'(refs), levels);
    return levels;
  endfunction

  function automatic real peek_resistance(input int row, input int cell_index);
    return lzf_macro_dpi_resistance(array(), row, cell_index);
  endfunction

  function automatic void set_stuck(input int row, input int cell_index, input int level);
    lzf_macro_dpi_set_stuck(array(), row, cell_index, level);
  endfunction

  function automatic void set_raw_ber(input real p, input int unsigned seed);
    lzf_macro_dpi_set_raw_ber(array(), p, int'(seed));
  endfunction

  function automatic void set_age(input int row, input real seconds);
    lzf_macro_dpi_set_age(array(), row, seconds);
  endfunction

  function automatic void advance_time(input real seconds);
    lzf_macro_dpi_advance(array(), seconds);
  endfunction

  function automatic void set_time_scale(input real seconds_per_cycle);
    lzf_macro_dpi_set_time_scale(array(), seconds_per_cycle);
  endfunction

  function automatic real model_time();
    return lzf_macro_dpi_now(array());
  endfunction

  function automatic void set_spread(input int level, input real sigma_log10);
    lzf_macro_dpi_set_spread(array(), level, sigma_log10);
  endfunction

  function automatic void set_drift(input real nu, input real nu_sigma_ratio,
                                    input real t0_seconds);
    lzf_macro_dpi_set_drift(array(), nu, nu_sigma_ratio, t0_seconds);
  endfunction

  function automatic void set_overshoot(input real p);
    lzf_macro_dpi_set_overshoot(array(), p);
  endfunction

  function automatic void set_wear(input int row, input int cell_index, input int unsigned count);
    lzf_macro_dpi_set_wear(array(), row, cell_index, int'(count));
  endfunction

  function automatic int unsigned pulses(input int row, input int cell_index);
    return int'(lzf_macro_dpi_pulses(array(), row, cell_index));
  endfunction

  function automatic int unsigned program_count(input int row, input int cell_index);
    return int'(lzf_macro_dpi_program_count(array(), row, cell_index));
  endfunction

  function automatic int unsigned raw_flips(input int row, input int cell_index);
    return int'(lzf_macro_dpi_flips(array(), row, cell_index));
  endfunction

  function automatic real threshold(input int code);
    return lzf_macro_dpi_threshold(code);
  endfunction

  function automatic void set_timing(input int unsigned sense, input int unsigned pwrup,
                                     input int unsigned reset_width, input int unsigned set_width,
                                     input int unsigned pset_width);
    t_sense = (sense == 0) ? 1 : sense;
    t_pwrup = pwrup;
    t_width[PK_RESET] = reset_width;
    t_width[PK_SET] = set_width;
    t_width[PK_PSET] = pset_width;
  endfunction

  function automatic void set_min_widths(
      input int unsigned reset_width, input int unsigned set_width, input int unsigned pset_width);
    t_min[PK_RESET] = reset_width;
    t_min[PK_SET]   = set_width;
    t_min[PK_PSET]  = pset_width;
  endfunction

  function automatic void set_weights(input int unsigned reset_weight,
                                      input int unsigned set_weight,
                                      input int unsigned pset_weight);
    weight[PK_RESET] = reset_weight;
    weight[PK_SET]   = set_weight;
    weight[PK_PSET]  = pset_weight;
  endfunction

  function automatic void set_ready_stalls(input int unsigned percent, input int unsigned max_cycles);
    stall_percent = percent;
    stall_max = max_cycles;
  endfunction

  function automatic int unsigned ready_stall_windows();
    return stall_windows;
  endfunction

  function automatic void set_pwrup_ready(input int cycles);
    pwrup_ready = cycles;
  endfunction

  // Cycles from the last fall of power-down to the first command after it
  function automatic int unsigned last_pwrup_gap();
    return pwrup_gap;
  endfunction

  // One bank of the two-bank macro has 16,417 rows; the row port stays ROW_W bits
  initial begin
    if (ROWS == 0 || ROWS > (1 << ROW_W))
      $fatal(1, "%s: ROWS %0d outside 1 to %0d", NAME, ROWS, 1 << ROW_W);
  end

  initial begin
    string stall_arg;
    int unsigned percent;
    int unsigned max_cycles;
    if ($value$plusargs("MAC_READY_STALL=%s", stall_arg)
        && $sscanf(stall_arg, "%d,%d", percent, max_cycles) == 2) begin
      set_ready_stalls(percent, max_cycles);
    end
  end

  function automatic void set_expect_errors(input bit on);
    expect_errors = on;
  endfunction

  function automatic void set_abort_allowed(input bit on);
    abort_allowed = on;
  endfunction

  function automatic int unsigned errors();
    return error_count;
  endfunction

  function automatic int unsigned aborted_pulses();
    return aborted_count;
  endfunction

  function automatic int unsigned sense_commands();
    return sense_count;
  endfunction

  function automatic int unsigned pulse_commands();
    return pulse_count;
  endfunction

  // Model time
  always @(posedge clk) cycle_count <= cycle_count + 1;

  // Outputs
  assign mac_ready = rst_n && (state == ST_IDLE) && !down_q && (pwrup_left == 0) && (stall_left == 0);

`ifdef VERILATOR
  localparam levels_t LEVELS_IDLE = '0;
`else
  localparam levels_t LEVELS_IDLE = 'x;
`endif

  assign mac_levels = (state == ST_SENSE && sense_left == 1) ? sensed : LEVELS_IDLE;

  always_comb begin
    mac_units_in_flight = '0;
    if (state == ST_PULSE && mac_pulse_en === 1'b1)
      mac_units_in_flight = 32'($countones(pulse_mask) * weight[pulse_kind]);
  end

  // Pulse end, with width checks
  function automatic void finish_pulse();
    // A controller reset in the cycle after the command cuts the pulse before its enable rises, so
    // no cell sees current
    if (pulse_width == 0) begin
      if (abort_allowed) begin
        aborted_count++;
        return;
      end
      protocol_error("pulse enable did not rise in the cycle after the pulse command");
      return;
    end
    // A pulse below the minimum, such as one cut short by a controller reset, takes effect on a
    // random half of its cells.
    if (pulse_width < t_min[pulse_kind]) begin
      lzf_macro_dpi_pulse_cut(array(), int'(pulse_row), int'(pulse_kind), pulse_mask);
      if (abort_allowed) begin
        aborted_count++;
        return;
      end
      protocol_error($sformatf(
                     "pulse enable high %0d cycles, below the minimum %0d of kind %0d",
                     pulse_width,
                     t_min[pulse_kind],
                     pulse_kind
                     ));
      return;
    end
    lzf_macro_dpi_pulse(array(), int'(pulse_row), int'(pulse_kind), pulse_mask);
  endfunction

  // Command intake and port timing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (state == ST_PULSE && pulse_width != 0)
        lzf_macro_dpi_pulse_cut(array(), int'(pulse_row), int'(pulse_kind), pulse_mask);
      state <= ST_IDLE;
      sense_left <= 0;
      pwrup_left <= t_pwrup;
      down_q <= 1'b0;
      pulse_width <= 0;
      width_flagged <= 1'b0;
      stall_left <= 0;
      cmd_waiting <= 1'b0;
      pwrup_pending <= 1'b0;
    end else begin
      // Ready-low windows
      if (stall_left != 0) stall_left <= stall_left - 1;
      else if (state == ST_IDLE && stall_percent != 0 && !(mac_cmd_valid === 1'b1 && mac_ready)
               && ($urandom % 100) < stall_percent) begin
        stall_left <= $urandom % (stall_max + 1);
        stall_windows++;
      end

      // A command waiting for ready holds valid and its fields
      if (cmd_waiting) begin
        if (mac_cmd_valid !== 1'b1) protocol_error("command valid fell before ready");
        else if ({mac_cmd_op, mac_cmd_row, mac_cmd_refs, mac_cmd_kind, mac_cmd_mask} !== cmd_fields_q)
          protocol_error("command fields changed while waiting for ready");
      end
      cmd_waiting <= (mac_cmd_valid === 1'b1) && !mac_ready && (mac_power_down !== 1'b1) && !down_q;
      cmd_fields_q <= {mac_cmd_op, mac_cmd_row, mac_cmd_refs, mac_cmd_kind, mac_cmd_mask};

      // Power
      if ($isunknown(mac_power_down)) protocol_error("power-down unknown");
      down_q <= (mac_power_down === 1'b1);
      if (mac_power_down === 1'b1 && state != ST_IDLE)
        protocol_error("power-down during an operation");
      if (mac_power_down !== 1'b1 && down_q) begin
        int unsigned ready_after;
        ready_after = (pwrup_ready < 0) ? t_pwrup : pwrup_ready;
        pwrup_left <= (ready_after == 0) ? 0 : ready_after - 1;
        pwrup_pending <= 1'b1;
        pwrup_fall_cycle <= cycle_count;
      end else if (pwrup_left != 0) pwrup_left <= pwrup_left - 1;

      // Operation in progress
      case (state)
        ST_SENSE: begin
          if (mac_pulse_en !== 1'b0) protocol_error("pulse enable during a sense");
          if (sense_left <= 1) state <= ST_IDLE;
          else sense_left <= sense_left - 1;
        end
        ST_PULSE: begin
          if (mac_pulse_en === 1'b1) begin
            pulse_width <= pulse_width + 1;
            if (pulse_width + 1 > t_width[pulse_kind] && !width_flagged) begin
              width_flagged <= 1'b1;
              protocol_error($sformatf(
                             "pulse enable high longer than %0d cycles for kind %0d",
                             t_width[pulse_kind],
                             pulse_kind
                             ));
            end
          end else begin
            if (mac_pulse_en !== 1'b0) protocol_error("pulse enable unknown");
            finish_pulse();
            state <= ST_IDLE;
          end
        end
        default: begin
          if (mac_pulse_en !== 1'b0) protocol_error("pulse enable without a pulse command");
        end
      endcase

      // New command
      if (mac_cmd_valid === 1'b1 && mac_ready && mac_power_down !== 1'b1 && !down_q && pwrup_pending)
      begin
        pwrup_pending <= 1'b0;
        pwrup_gap <= int'(cycle_count - pwrup_fall_cycle);
      end
      if (mac_cmd_valid !== 1'b0) begin
        if (mac_cmd_valid !== 1'b1) protocol_error("command valid unknown");
        else if (mac_power_down === 1'b1 || down_q) protocol_error("command while powered down");
        else if (!mac_ready) begin
          // held until ready
        end else if ($isunknown({mac_cmd_op, mac_cmd_row})) protocol_error("command pins unknown");
        else if (int'(mac_cmd_row) >= int'(ROWS))
          protocol_error($sformatf("row %0d out of range", mac_cmd_row));
        else if (mac_cmd_op == MOP_SENSE) begin
          if ($isunknown(mac_cmd_refs)) protocol_error("sense references unknown");
          else begin
            lzf_macro_dpi_sense(array(), int'(mac_cmd_row), int'(mac_cmd_refs), sensed);
            sense_count++;
            sense_left <= t_sense;
            state <= ST_SENSE;
          end
        end else begin
          if ($isunknown({mac_cmd_kind, mac_cmd_mask}))
            protocol_error("pulse kind or mask unknown");
          else if (mac_cmd_kind > PK_PSET)
            protocol_error($sformatf("pulse kind %0d", mac_cmd_kind));
          else begin
            pulse_count++;
            pulse_row <= mac_cmd_row;
            pulse_kind <= mac_cmd_kind;
            pulse_mask <= mac_cmd_mask;
            pulse_width <= 0;
            width_flagged <= 1'b0;
            state <= ST_PULSE;
          end
        end
      end
    end
  end

endmodule
