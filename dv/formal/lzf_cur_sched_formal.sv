// Formal harness of the current scheduler: budget, request hold, exact cover and progress
//
// The scheduler sees a free sequencer, a free budget arbiter that keeps to the level protocol of
// the current port, and a macro port model that holds pulse enable for the configured width and
// can be lent to reads for a pause of any length.
// WINDOW and WIDTH_MAX can narrow the phase masks and pulse widths for quicker runs, and cells at
// WINDOW and above must then never be pulsed.
module lzf_cur_sched_formal
  import lzf_pkg::*;
#(
    parameter int unsigned WINDOW = CELLS,
    parameter int unsigned WIDTH_MAX = 255,
    parameter int unsigned STALL_MAX = 2,
    parameter int unsigned QUIET_MAX = 30
) (
    input logic                     clk,
    input logic                     phase_valid_free,
    input bank_t                    phase_bank_free,
    input row_t                     phase_row_free,
    input pulse_kind_e              phase_kind_free,
    input logic        [WINDOW-1:0] phase_mask_free,
    input units_t                   grant_free,
    input logic                     port_stall_free,
    input logic                     pause_free,
    input logic        [      95:0] constants_free
);

  localparam int unsigned FLIGHT_W = 20;
  localparam int unsigned QUIET_W = $clog2(QUIET_MAX + 2);
  localparam int unsigned STALL_W = $clog2(STALL_MAX + 2);

  typedef logic [FLIGHT_W-1:0] flight_t;

  // Configuration and the watched cell, free in the first cycle and constant after it
  typedef struct packed {
    units_t reset_weight;
    units_t set_weight;
    units_t pset_weight;
    units_t max_request;
    logic [7:0] t_reset;
    logic [7:0] t_set;
    logic [7:0] t_pset;
    logic [$clog2(CELLS)-1:0] watch_cell;
  } constants_t;

  constants_t constants;
  constants_t constants_q;
  units_t reset_weight;
  units_t set_weight;
  units_t pset_weight;
  units_t max_request;
  logic [7:0] t_reset;
  logic [7:0] t_set;
  logic [7:0] t_pset;
  logic [$clog2(CELLS)-1:0] watch_cell;

  assign constants = constants_t'(constants_free[$bits(constants_t)-1:0]);

  always @(posedge clk) constants_q <= constants;

  assign reset_weight = constants.reset_weight;
  assign set_weight = constants.set_weight;
  assign pset_weight = constants.pset_weight;
  assign max_request = constants.max_request;
  assign t_reset = constants.t_reset;
  assign t_set = constants.t_set;
  assign t_pset = constants.t_pset;
  assign watch_cell = constants.watch_cell;

  cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.current.reset_weight = reset_weight;
    cfg.current.set_weight = set_weight;
    cfg.current.pset_weight = pset_weight;
    cfg.current.max_request = max_request;
    cfg.timing.t_reset = t_reset;
    cfg.timing.t_set = t_set;
    cfg.timing.t_pset = t_pset;
  end

  function automatic units_t weight_of(pulse_kind_e kind);
    unique case (kind)
      PK_RESET: return reset_weight;
      PK_SET:   return set_weight;
      default:  return pset_weight;
    endcase
  endfunction

  function automatic logic [7:0] width_of(pulse_kind_e kind);
    unique case (kind)
      PK_RESET: return t_reset;
      PK_SET:   return t_set;
      default:  return t_pset;
    endcase
  endfunction

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  always_comb begin
    if (started_q) begin
      assume (constants == constants_q);
    end
  end

  // Scheduler under proof
  pulse_cmd_t phase;
  logic phase_done;
  pulse_cmd_t pulse;
  logic port_ready;
  logic port_done;
  units_t req_units;
  units_t req_min;
  units_t grant_units;
  cs_pause_t pause_out;
  logic idle;

  lzf_cur_sched u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_i              (cfg),
      .pv_cs_phase_i      (phase),
      .cs_pv_phase_done_o (phase_done),
      .cs_mp_pulse_o      (pulse),
      .mp_cs_pulse_ready_i(port_ready),
      .mp_cs_pulse_done_i (port_done),
      .cs_pv_pause_o      (pause_out),
      .cur_req_units      (req_units),
      .cur_req_min        (req_min),
      .cur_grant_units    (grant_units),
      .cs_idle_o          (idle)
  );

  // Sequencer: one phase at a time, a new one from the cycle after done
  logic phase_open_q = 1'b0;
  pulse_cmd_t phase_q;

  always_comb begin
    phase = '0;
    phase.valid = phase_valid_free && rst_n && !phase_open_q;
    phase.bank = phase_bank_free;
    phase.row = phase_row_free;
    phase.kind = phase_kind_free;
    phase.mask[WINDOW-1:0] = phase_mask_free;
  end

  always @(posedge clk) begin
    if (phase.valid) begin
      phase_open_q <= 1'b1;
      phase_q <= phase;
    end else if (phase_done) begin
      phase_open_q <= 1'b0;
    end
  end

  // Legal kinds and configuration: nonzero weights, widths up to WIDTH_MAX, MAX_REQUEST at least
  // every weight
  always_comb begin
    assume (phase_kind_free != pulse_kind_e'(2'd3));
    assume (t_reset >= 8'd1 && t_reset <= 8'(WIDTH_MAX));
    assume (t_set >= 8'd1 && t_set <= 8'(WIDTH_MAX));
    assume (t_pset >= 8'd1 && t_pset <= 8'(WIDTH_MAX));
    assume (reset_weight != '0 && set_weight != '0 && pset_weight != '0);
    assume (max_request >= reset_weight && max_request >= set_weight && max_request >= pset_weight);
    assume (watch_cell < CELLS);
  end

  // Budget arbiter
  units_t req_units_q = '0;
  units_t req_min_q = '0;
  units_t grant_q = '0;

  always @(posedge clk) begin
    req_units_q <= req_units;
    req_min_q <= req_min;
    grant_q <= grant_units;
  end

  assign grant_units = grant_free;

  always_comb begin
    if (!rst_n || req_units_q == '0) begin
      assume (grant_free == '0);
    end else if (grant_q != '0) begin
      assume (grant_free == grant_q);
    end else begin
      assume (grant_free == '0 || (grant_free >= req_min_q && grant_free <= req_units_q));
    end
  end

  // Macro port: command in c, pulse enable in c+1..c+W, done in c+W+1, next command from c+W+2
  logic [7:0] remaining_q = '0;
  logic pulse_en_q = 1'b0;
  cell_mask_t flight_mask_q;
  pulse_kind_e flight_kind_q;
  logic [STALL_W-1:0] stall_run_q = '0;
  logic pulse_en;
  logic port_accept;
  logic pause_q = 1'b0;
  logic pause_point;

  assign pulse_en = remaining_q != '0;
  assign port_done = pulse_en_q && !pulse_en;
  assign port_ready = rst_n && !pulse_en && !port_done && !port_stall_free && !pause_q;
  assign port_accept = pulse.valid && port_ready;

  // Pause: the arbiter lends the macro to reads in a cycle with no pulse in flight and none taken,
  // and the port then takes no pulse until the lent senses are over. The lending rules bound the
  // pause, but nothing here relies on that, so its length is left free.
  assign pause_point = rst_n && !pulse_en && !port_done && !port_accept;

  always @(posedge clk) begin
    pause_q <= pause_free && (pause_q || pause_point);
  end

  always @(posedge clk) begin
    pulse_en_q <= pulse_en;
    if (port_accept) begin
      remaining_q   <= width_of(pulse.kind);
      flight_mask_q <= pulse.mask;
      flight_kind_q <= pulse.kind;
    end else if (pulse_en) begin
      remaining_q <= remaining_q - 8'd1;
    end
    stall_run_q <= port_stall_free ? stall_run_q + 1'b1 : '0;
  end

  always_comb begin
    assume (stall_run_q < STALL_W'(STALL_MAX));
  end

  // Units in flight
  flight_t flight_units;

  assign flight_units = FLIGHT_W'($countones(flight_mask_q)) * FLIGHT_W'(weight_of(flight_kind_q));

  // Units of the pulse offered
  flight_t pulse_units;

  assign pulse_units = FLIGHT_W'($countones(pulse.mask)) * FLIGHT_W'(weight_of(pulse.kind));

  // Exact cover of the watched cell
  logic [1:0] watch_count_q = '0;

  always @(posedge clk) begin
    if (phase.valid) begin
      watch_count_q <= '0;
    end else if (port_accept && pulse.mask[watch_cell] && watch_count_q != 2'd3) begin
      watch_count_q <= watch_count_q + 2'd1;
    end
  end

  // Progress: once a phase holds a grant, the scheduler never sits for more than QUIET_MAX cycles
  // without a pulse offered or running, or the phase ending. Every pulse takes at least one cell,
  // so a phase of n cells ends within n * (QUIET_MAX + WIDTH_MAX + STALL_MAX + 2) + QUIET_MAX
  // cycles of its first grant.
  logic granted_q = 1'b0;
  logic [QUIET_W-1:0] quiet_q = '0;
  logic busy_port;

  assign busy_port = pulse.valid || pulse_en || port_done;

  always @(posedge clk) begin
    if (phase.valid || phase_done) begin
      granted_q <= 1'b0;
    end else if (phase_open_q && grant_units != '0) begin
      granted_q <= 1'b1;
    end
    if (phase.valid || phase_done || busy_port || !(granted_q || grant_units != '0)) begin
      quiet_q <= '0;
    end else if (quiet_q != QUIET_W'(QUIET_MAX + 1)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // Scheduler state seen by the induction invariants
  localparam int unsigned CHUNK = 16;
  localparam int unsigned SCAN_CHUNKS = (CELLS + CHUNK - 1) / CHUNK;
  localparam int unsigned SCAN_W = SCAN_CHUNKS * CHUNK;
  localparam int unsigned COUNT_CHUNK = 8;
  localparam int unsigned COUNT_GROUP = 64;
  localparam int unsigned COUNT_CHUNKS = (CELLS + COUNT_CHUNK - 1) / COUNT_CHUNK;
  localparam int unsigned COUNT_GROUPS = (CELLS + COUNT_GROUP - 1) / COUNT_GROUP;
  localparam int unsigned COUNT_W = COUNT_GROUPS * COUNT_GROUP;
  localparam int unsigned CHUNK_IDX_W = $clog2(SCAN_CHUNKS);
  localparam int unsigned BOUND_W = QUIET_W + 2;

  typedef logic [CHUNK-1:0] chunk_bits_t;
  typedef logic [SCAN_W-1:0] scan_cells_t;
  typedef logic [SCAN_CHUNKS-1:0] chunk_flags_t;

  logic st_idle;
  logic st_count;
  logic st_request;
  logic st_grant;
  logic st_divide;
  logic st_pulse;
  logic st_return;
  logic [COUNT_W-1:0] count_padded;
  scan_cells_t scan_padded;
  scan_cells_t window_cells;
  scan_cells_t ahead_cells;
  scan_cells_t group_padded;
  chunk_bits_t chunk_cells;
  chunk_bits_t window;
  chunk_bits_t split_take;
  cell_mask_t group_mask;
  units_t capacity;
  units_t group_cells;
  units_t weight;
  logic [CHUNK_IDX_W-1:0] chunk;
  chunk_flags_t busy;
  chunk_flags_t busy_behind;
  chunk_flags_t busy_ahead;
  logic [BOUND_W-1:0] busy_total;
  logic [BOUND_W-1:0] busy_left;
  logic split;
  logic scan_done;
  logic in_flight;
  logic [1:0] watch_places;

  // The scheduler's state encoding (cs_state_e in declaration order), which the harness cannot
  // name through the hierarchy
  assign st_idle = u_dut.state_q == 3'd0;
  assign st_count = u_dut.state_q == 3'd1;
  assign st_request = u_dut.state_q == 3'd2;
  assign st_grant = u_dut.state_q == 3'd3;
  assign st_divide = u_dut.state_q == 3'd4;
  assign st_pulse = u_dut.state_q == 3'd5;
  assign st_return = u_dut.state_q == 3'd6;

  assign window = u_dut.window_q;
  assign split_take = u_dut.split_take_q;
  assign group_mask = u_dut.group_q.mask;
  assign capacity = u_dut.group_q.capacity;
  assign group_cells = u_dut.group_cells_q;
  assign weight = u_dut.weight_q;
  assign split = u_dut.split_q;
  assign scan_done = u_dut.scan_done_q;
  assign in_flight = u_dut.in_flight_q;
  assign chunk = u_dut.chunk_q;
  assign busy = u_dut.busy_q;

  // Cells of the current chunk, of the window in place, and of the chunks not scanned yet
  assign count_padded = COUNT_W'(u_dut.phase_mask_q);
  assign scan_padded = SCAN_W'(u_dut.phase_mask_q);
  assign group_padded = SCAN_W'(group_mask);
  assign chunk_cells = CHUNK'(scan_padded >> (CHUNK * chunk));
  assign window_cells = SCAN_W'(window) << (CHUNK * chunk);
  assign ahead_cells = ~((SCAN_W'(1) << (CHUNK * (chunk + 1))) - 1'b1);
  assign busy_behind = busy & ((chunk_flags_t'(1) << chunk) - 1'b1);
  assign busy_ahead = busy & ~((chunk_flags_t'(1) << (chunk + 1)) - 1'b1);
  assign busy_total = BOUND_W'($countones(busy));
  assign busy_left = BOUND_W'($countones(busy_ahead));

  // Places the watched cell can be in during a phase: in the scan window, in a chunk not scanned
  // yet, in the group being built, in the pulse offered, or already pulsed
  assign watch_places = 2'(!scan_done && (watch_cell / CHUNK == chunk)
      && window[watch_cell%CHUNK]) + 2'(!scan_done && (watch_cell / CHUNK > chunk)
      && u_dut.phase_mask_q[watch_cell]) + 2'(group_mask[watch_cell])
      + 2'(pulse.valid && pulse.mask[watch_cell]) + watch_count_q;

  // Restoring division after STEP steps: the quotient register holds the unused dividend bits
  // above the quotient bits so far
  function automatic logic divide_holds(units_t quotient, units_t remainder, logic [7:0] step,
                                        units_t dividend, units_t divisor);
    logic [15:0] consumed;
    logic [15:0] quotient_low;
    consumed = 16'(dividend) >> (8 - step);
    quotient_low = 16'(quotient) & ((16'd1 << step) - 16'd1);
    return (step < 8) && ((quotient >> step) == (dividend & (8'hff >> step)))
        && (remainder < divisor) && (quotient_low * 16'(divisor) + 16'(remainder) == consumed);
  endfunction

  // Induction invariants, each proven like the properties
  always @(posedge clk) begin
    // The harness registers start from their initial values, which an induction step would
    // otherwise not know in the reset cycle
    if (!started_q) begin
      assert (!phase_open_q && watch_count_q == '0 && !granted_q && quiet_q == '0);
      assert (remaining_q == '0 && !pulse_en_q && !pause_q);
      assert (req_units_q == '0 && req_min_q == '0 && grant_q == '0);
    end

    if (rst_n) begin
      // phase bookkeeping
      assert (st_idle || st_count || st_request || st_grant || st_divide || st_pulse || st_return);
      assert (phase_open_q == (!st_idle || phase_done));
      if (phase_done) begin
        assert (st_idle);
      end
      if (phase_open_q) begin
        assert (phase_q.bank == u_dut.row_q.bank);
        assert (phase_q.row == u_dut.row_q.row);
        assert (phase_q.kind == u_dut.kind_q);
        assert (phase_q.mask == u_dut.phase_mask_q);
        assert (weight == weight_of(u_dut.kind_q));
      end
      assert ((u_dut.phase_mask_q >> WINDOW) == '0);

      // phase count pipeline
      assert (st_count == (u_dut.u_phase_count.valid_s1 || u_dut.u_phase_count.valid_s2
          || u_dut.count_valid));
      assert (2'(u_dut.u_phase_count.valid_s1) + 2'(u_dut.u_phase_count.valid_s2)
          + 2'(u_dut.count_valid) <= 2'd1);
      for (int c = 0; c < COUNT_CHUNKS; c++) begin
        assert (u_dut.u_phase_count.chunk_counts_s1[c] ==
                4'($countones(count_padded[c*COUNT_CHUNK+:COUNT_CHUNK])));
      end
      if (!u_dut.u_phase_count.valid_s1) begin
        for (int g = 0; g < COUNT_GROUPS; g++) begin
          assert (u_dut.u_phase_count.group_counts_s2[g] ==
                  7'($countones(count_padded[g*COUNT_GROUP+:COUNT_GROUP])));
        end
        for (int c = 0; c < SCAN_CHUNKS; c++) begin
          assert (u_dut.chunk_counts_q[c] == 5'($countones(scan_padded[c*CHUNK+:CHUNK])));
        end
        if (!u_dut.u_phase_count.valid_s2) begin
          assert (u_dut.phase_cells == 9'($countones(u_dut.phase_mask_q)));
        end
      end

      // scan position, window and split
      assert (chunk < CHUNK_IDX_W'(SCAN_CHUNKS));
      if (!st_count) begin
        assert (busy == u_dut.chunk_busy);
      end
      assert (u_dut.window_count_q == 5'($countones(window)));
      if (st_request || st_grant || st_divide) begin
        assert (window == chunk_cells);
        assert (busy_behind == '0);
        assert (busy[chunk] == (busy != '0));
        assert (!scan_done);
      end
      if (st_grant || st_divide) begin
        assert (window != '0);
      end
      if (st_return || st_idle) begin
        assert (scan_done || (window == '0 && busy == '0));
      end
      if (st_pulse && !scan_done) begin
        assert (window != '0);
        assert ((window & ~chunk_cells) == '0);
        assert ((group_padded & window_cells) == '0);
        assert ((group_padded & ahead_cells) == '0);
      end
      if (split) begin
        assert (st_pulse && !u_dut.group_q.ready && !scan_done);
        assert ((split_take & ~window) == '0);
        assert (8'($countones(split_take)) == capacity);
        assert (8'(u_dut.window_count_q) > capacity);
      end

      // group under construction
      if (!st_pulse) begin
        assert (group_mask == '0 && !u_dut.group_q.ready && !u_dut.group_q.last);
        assert (!pulse.valid && !in_flight);
      end
      if (st_pulse) begin
        assert (10'($countones(group_mask)) + 10'(capacity) == 10'(group_cells));
        assert (group_cells != '0);
        assert (16'(group_cells) * 16'(weight) <= 16'(grant_units));
        if (!u_dut.group_q.ready && !scan_done) begin
          assert (capacity != '0);
        end
      end
      if (u_dut.group_q.ready) begin
        assert (u_dut.group_q.last == scan_done);
      end
      if (u_dut.group_q.last) begin
        assert (u_dut.group_q.ready);
      end
      if (st_pulse && scan_done && !u_dut.group_q.ready) begin
        assert (group_mask == '0);
        assert (pulse.valid || in_flight);
        assert (u_dut.last_flight_q);
      end

      // pulse offered and in flight
      assert (in_flight == (pulse_en || port_done));
      if (pulse.valid) begin
        assert (!in_flight);
        assert (pulse.bank == u_dut.row_q.bank);
        assert (pulse.row == u_dut.row_q.row);
      end
      if (pulse.valid || in_flight) begin
        assert (st_pulse);
        assert (pulse.kind == u_dut.kind_q);
        assert (9'($countones(pulse.mask)) <= 9'(group_cells));
        if (u_dut.last_flight_q) begin
          assert (scan_done && !u_dut.group_q.ready);
        end
      end
      if (in_flight) begin
        assert (flight_mask_q == pulse.mask && flight_kind_q == pulse.kind);
      end
      if (pause_q) begin
        assert (!in_flight);
      end

      // exact cover of the watched cell
      assert (watch_count_q <= 2'd1);
      if (st_count) begin
        assert (watch_count_q == '0);
      end else if (phase_open_q) begin
        assert (watch_places == 2'(u_dut.phase_mask_q[watch_cell]));
      end

      // request and grant
      if (st_idle || st_count || st_request || st_return) begin
        assert (req_units == '0 && req_min == '0);
      end
      if (st_idle || st_count || st_request) begin
        assert (req_units_q == '0 && grant_q == '0);
      end
      if (st_grant || st_divide || st_pulse) begin
        assert (req_units != '0 && req_units <= max_request);
        assert (req_min == weight && weight <= req_units);
      end
      if (st_grant) begin
        assert (grant_q == '0);
        assert (req_units_q == req_units || req_units_q == '0);
        if (req_units_q != '0) begin
          assert (req_min_q == req_min);
        end
      end
      if (st_divide || st_pulse) begin
        assert (req_units_q == req_units);
        assert (grant_q != '0 && grant_units == grant_q);
        assert (grant_units >= weight && grant_units <= req_units);
      end
      if (st_divide) begin
        assert (divide_holds(
            u_dut.divide_q.quotient,
            u_dut.divide_q.remainder,
            8'(u_dut.divide_q.step),
            grant_units,
            weight
        ));
      end

      // Quiet stretches. The first group of a phase is built after the division, one scan step a
      // cycle, and every later one while the pulse before it runs, so the quiet count plus the
      // busy chunks still ahead is bounded while a group is built.
      if (st_count || st_request || st_grant || (st_idle && !phase_done)) begin
        assert (quiet_q == '0);
        assert (!granted_q);
      end
      if (st_divide) begin
        assert (quiet_q == QUIET_W'(u_dut.divide_q.step) + 1'b1);
      end
      if (st_pulse && busy_port) begin
        assert (BOUND_W'(quiet_q) <= busy_total + BOUND_W'(11));
      end
      if (st_pulse && !busy_port) begin
        if (u_dut.group_q.ready) begin
          assert (BOUND_W'(quiet_q) <= busy_total + BOUND_W'(10));
        end else if (split) begin
          assert (BOUND_W'(quiet_q) + busy_left <= busy_total + BOUND_W'(9));
        end else begin
          assert (BOUND_W'(quiet_q) + busy_left <= busy_total + BOUND_W'(8));
        end
      end
      if (st_return) begin
        assert (quiet_q <= QUIET_W'(1));
        if (quiet_q != '0) begin
          assert (req_units_q == '0);
        end
      end
      if (st_idle && phase_done) begin
        assert (quiet_q <= QUIET_W'(2));
      end
    end
  end

  // Reachability: a phase that ends after several pulses, one of them cut inside a chunk
  logic split_seen_q = 1'b0;
  logic [1:0] pulses_q = '0;

  always @(posedge clk) begin
    if (phase.valid) begin
      split_seen_q <= 1'b0;
      pulses_q <= '0;
    end else begin
      if (split) begin
        split_seen_q <= 1'b1;
      end
      if (port_accept && pulses_q != 2'd3) begin
        pulses_q <= pulses_q + 2'd1;
      end
    end
  end

  // Reachability: a pause of three cycles or more between two pulse groups of one phase, in which
  // the next group waits at the port and the grant stays as it was before the pause
  logic [1:0] pause_run_q = '0;
  logic pause_between_q = 1'b0;
  units_t pause_grant_q = '0;

  always @(posedge clk) begin
    if (!pause_q) begin
      pause_run_q <= '0;
    end else if (pause_run_q != 2'd3) begin
      pause_run_q <= pause_run_q + 2'd1;
    end
    if (!pause_q) begin
      pause_grant_q <= grant_units;
    end
    if (phase.valid) begin
      pause_between_q <= 1'b0;
    end else if (pause_q && pause_run_q == 2'd2 && pulses_q != '0 && pulse.valid
        && grant_units == pause_grant_q) begin
      pause_between_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (phase_done && pulses_q >= 2'd2 && split_seen_q);
      cover (port_accept && pause_between_q && grant_units != '0 && grant_units == pause_grant_q);
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      // budget: units in flight never above the grant
      if (pulse_en) begin
        assert (flight_units <= FLIGHT_W'(grant_units));
      end

      // request held while current flows
      if (pulse_en) begin
        assert (req_units != '0);
      end

      // request within MAX_REQUEST and changed only at zero grant or by dropping it
      assert (req_units <= max_request);
      if (req_units != req_units_q) begin
        assert (req_units == '0 || grant_q == '0);
      end

      // pulses only inside a phase, with its bank, row and kind
      if (pulse.valid) begin
        assert (phase_open_q);
        assert (pulse.bank == phase_q.bank);
        assert (pulse.row == phase_q.row);
        assert (pulse.kind == phase_q.kind);
      end

      // watched cell pulsed at most once, and only when the phase holds it
      if (port_accept && pulse.mask[watch_cell]) begin
        assert (watch_count_q == 2'd0);
        assert (phase_q.mask[watch_cell]);
      end

      // done only for an open phase, after every cell was pulsed and the request fell
      if (phase_done) begin
        assert (phase_open_q);
        assert (watch_count_q == 2'(phase_q.mask[watch_cell]));
        assert (req_units == '0);
        assert (!pulse_en);
      end

      // progress
      assert (quiet_q <= QUIET_W'(QUIET_MAX));

      // pause output: the waiting command is the pulse offered, and a current wait has no pulse
      // offered or in flight while the request stands
      assert (pause_out.command == pulse.valid);
      if (pause_out.current_wait) begin
        assert (phase_open_q && !pulse.valid && !pulse_en && !port_done);
        assert (req_units != '0);
      end

      // through a pause the request stands while units are granted, and a pulse that waits for
      // the port keeps its request and grant and fits that grant
      if (pause_q && grant_q != '0) begin
        assert (req_units == req_units_q);
      end
      if (pause_q && pulse.valid) begin
        assert (req_units != '0 && grant_units != '0);
        assert (pulse_units <= FLIGHT_W'(grant_units));
      end

      // units are returned only once every cell of the phase was pulsed and no pulse is offered
      if (req_units_q != '0 && req_units == '0) begin
        assert (!pause_q && !pulse.valid && !pulse_en);
        assert (watch_count_q == 2'(phase_q.mask[watch_cell]));
      end
    end
  end

endmodule
