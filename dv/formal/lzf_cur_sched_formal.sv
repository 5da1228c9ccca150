// Formal harness of the current scheduler: budget, request hold, exact cover and progress
//
// The scheduler sees a free sequencer, a free budget arbiter that keeps to the level protocol of
// the current port, and a macro port model that holds pulse enable for the configured width. Only
// the cells below WINDOW may be set in a phase mask, and pulse widths are at most WIDTH_MAX, so
// that the engines finish. Every other cell must still never be pulsed.
module lzf_cur_sched_formal
  import lzf_pkg::*;
#(
    parameter int unsigned WINDOW = 16,
    parameter int unsigned WIDTH_MAX = 3,
    parameter int unsigned STALL_MAX = 2,
    parameter int unsigned QUIET_MAX = 24
) (
    input logic                     clk,
    input logic                     phase_valid_free,
    input row_t                     phase_row_free,
    input pulse_kind_e              phase_kind_free,
    input logic        [WINDOW-1:0] phase_mask_free,
    input units_t                   grant_free,
    input logic                     port_stall_free,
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

  assign pulse_en = remaining_q != '0;
  assign port_done = pulse_en_q && !pulse_en;
  assign port_ready = rst_n && !pulse_en && !port_done && !port_stall_free;
  assign port_accept = pulse.valid && port_ready;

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

      // pulses only inside a phase, with its row and kind
      if (pulse.valid) begin
        assert (phase_open_q);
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
    end
  end

endmodule
