// Current scheduler: requests programming current for a phase and issues it as pulse groups.
//
// A phase from the sequencer is counted and turned into a request of units. When the budget
// arbiter grants, we divide the grant by the cell weight to get a group size in cells, then scan
// the phase mask one 16-cell chunk a cycle into the next group while the current pulse runs (a
// group that ends inside a chunk takes one cycle more). The request falls after the last pulse has
// ended, and the phase is reported done once the grant is back to zero, so units are only
// returned between phases. A pause of the job for reads changes nothing here: the request and
// the grant stay, and the next group simply waits at the port.
module lzf_cur_sched
  import lzf_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  cfg_t       cfg_i,
    input  pulse_cmd_t pv_cs_phase_i,
    output logic       cs_pv_phase_done_o,
    output pulse_cmd_t cs_mp_pulse_o,
    input  logic       mp_cs_pulse_ready_i,
    input  logic       mp_cs_pulse_done_i,
    output cs_pause_t  cs_pv_pause_o,
    output units_t     cur_req_units,
    output units_t     cur_req_min,
    input  units_t     cur_grant_units,
    output logic       cs_idle_o
);

  localparam int unsigned CHUNK = 16;
  localparam int unsigned CHUNKS = (CELLS + CHUNK - 1) / CHUNK;
  localparam int unsigned PADDED_W = CHUNKS * CHUNK;
  localparam int unsigned CHUNK_IDX_W = $clog2(CHUNKS);
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK + 1);
  localparam int unsigned COUNT_W = $clog2(CELLS + 1);
  localparam int unsigned COST_W = COUNT_W + UNITS_W;
  localparam int unsigned DIV_STEP_W = $clog2(UNITS_W);

  typedef logic [COUNT_W-1:0] cell_count_t;
  typedef logic [CHUNK_IDX_W-1:0] chunk_idx_t;
  typedef logic [CHUNK_COUNT_W-1:0] chunk_count_t;
  typedef logic [CHUNK-1:0] chunk_bits_t;
  typedef logic [DIV_STEP_W-1:0] div_step_t;
  typedef logic [COST_W-1:0] cost_t;
  typedef chunk_count_t [CHUNKS-1:0] chunk_counts_t;
  typedef chunk_count_t [CHUNK-1:0] chunk_prefix_t;

  typedef enum logic [2:0] {
    CS_IDLE,
    CS_COUNT,
    CS_REQUEST,
    CS_GRANT,
    CS_DIVIDE,
    CS_PULSE,
    CS_RETURN
  } cs_state_e;

  // Restoring division of the grant by the weight, one quotient bit a cycle
  typedef struct packed {
    units_t    remainder;
    units_t    quotient;
    div_step_t step;
  } divide_t;

  // Bank and row of the phase
  typedef struct packed {
    bank_t bank;
    row_t  row;
  } phase_row_t;

  // Pulse group under construction
  typedef struct packed {
    logic       ready;
    logic       last;
    units_t     capacity;
    cell_mask_t mask;
  } group_t;

  cs_state_e state_q;
  cs_state_e state_d;
  phase_row_t row_q;
  pulse_kind_e kind_q;
  units_t weight_q;
  cell_mask_t phase_mask_q;
  units_t group_cells_q;
  divide_t divide_q;
  group_t group_q;
  pulse_cmd_t pulse_q;
  logic in_flight_q;
  logic last_flight_q;
  units_t request_q;
  units_t request_min_q;
  logic phase_done_q;

  logic phase_start;
  logic count_valid;
  cell_count_t phase_cells;
  logic grant_seen;
  logic divide_end;
  logic build;
  logic move;
  logic pulse_accept;
  logic pulse_end;
  logic phase_end;
  logic return_end;
  logic request_load;

  assign phase_start = (state_q == CS_IDLE) && pv_cs_phase_i.valid;
  assign grant_seen = (state_q == CS_GRANT) && (cur_grant_units != '0);
  assign pulse_accept = pulse_q.valid && mp_cs_pulse_ready_i;
  assign pulse_end = in_flight_q && mp_cs_pulse_done_i;
  assign phase_end = pulse_end && last_flight_q;
  assign return_end = (state_q == CS_RETURN) && (cur_grant_units == '0);

  // Phase capture
  units_t kind_weight;

  always_comb begin
    unique case (pv_cs_phase_i.kind)
      PK_RESET: kind_weight = cfg_i.current.reset_weight;
      PK_SET:   kind_weight = cfg_i.current.set_weight;
      default:  kind_weight = cfg_i.current.pset_weight;
    endcase
    // A zero weight is taken as one so that a phase always asks for a grant and cannot hang
    if (kind_weight == '0) begin
      kind_weight = UNITS_W'(1);
    end
  end

  // The bank rides with the row, so with one bank its constant bit adds no enable of its own
  lzf_reg #(
      .T(phase_row_t)
  ) u_row (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (phase_start),
      .d    ('{bank: pv_cs_phase_i.bank, row: pv_cs_phase_i.row}),
      .q    (row_q)
  );

  lzf_reg #(
      .T(pulse_kind_e),
      .RESET_VALUE(PK_RESET)
  ) u_kind (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (phase_start),
      .d    (pv_cs_phase_i.kind),
      .q    (kind_q)
  );

  lzf_reg #(
      .T(units_t)
  ) u_weight (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (phase_start),
      .d    (kind_weight),
      .q    (weight_q)
  );

  // Phase cell count
  lzf_pv_popcount #(
      .WIDTH(CELLS)
  ) u_phase_count (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(phase_start),
      .bits_i (pv_cs_phase_i.mask),
      .valid_o(count_valid),
      .count_o(phase_cells)
  );

  // Request: every cell of the phase at its weight, capped at MAX_REQUEST but never below one
  // cell, because a request under the minimum could never be granted. The product is registered
  // with the count, so the cap and the floor start from flops in the request cycle.
  cost_t  phase_cost;
  cost_t  phase_cost_q;
  units_t request_units;

  assign phase_cost = cost_t'(phase_cells) * cost_t'(weight_q);

  lzf_reg #(
      .T(cost_t)
  ) u_phase_cost (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (count_valid),
      .d    (phase_cost),
      .q    (phase_cost_q)
  );

  always_comb begin
    if (phase_cost_q > cost_t'(cfg_i.current.max_request)) begin
      request_units = cfg_i.current.max_request;
    end else begin
      request_units = units_t'(phase_cost_q);
    end
    if (request_units < weight_q) begin
      request_units = weight_q;
    end
  end

  assign request_load = (state_q == CS_REQUEST) && (phase_cells != '0);

  lzf_reg #(
      .T(units_t)
  ) u_request (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (request_load | phase_end),
      .d    (request_load ? request_units : '0),
      .q    (request_q)
  );

  lzf_reg #(
      .T(units_t)
  ) u_request_min (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (request_load | phase_end),
      .d    (request_load ? weight_q : '0),
      .q    (request_min_q)
  );

  assign cur_req_units = request_q;
  assign cur_req_min   = request_min_q;

  // Group size in cells from the grant
  divide_t divide_d;
  logic [UNITS_W:0] divide_shifted;

  assign divide_shifted = {divide_q.remainder, divide_q.quotient[UNITS_W-1]};
  assign divide_end = (state_q == CS_DIVIDE) && (divide_q.step == div_step_t'(UNITS_W - 1));

  always_comb begin
    divide_d = divide_q;
    if (grant_seen) begin
      divide_d.remainder = '0;
      divide_d.quotient = cur_grant_units;
      divide_d.step = '0;
    end else begin
      divide_d.step = divide_q.step + 1'b1;
      if (divide_shifted >= {1'b0, weight_q}) begin
        divide_d.remainder = units_t'(divide_shifted - {1'b0, weight_q});
        divide_d.quotient  = {divide_q.quotient[UNITS_W-2:0], 1'b1};
      end else begin
        divide_d.remainder = units_t'(divide_shifted);
        divide_d.quotient  = {divide_q.quotient[UNITS_W-2:0], 1'b0};
      end
    end
  end

  lzf_reg #(
      .T(divide_t)
  ) u_divide (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (grant_seen | (state_q == CS_DIVIDE)),
      .d    (divide_d),
      .q    (divide_q)
  );

  lzf_reg #(
      .T(units_t)
  ) u_group_cells (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (divide_end),
      .d    (divide_d.quotient),
      .q    (group_cells_q)
  );

  // Chunk scan. The phase's busy chunks and the cell count of every chunk are noted once, and a
  // pointer moves forward over the busy chunks. The remaining cells of the current chunk and their
  // count sit in registers, so taking the whole chunk is decided by one compare on flops.
  logic [PADDED_W-1:0] phase_padded;
  logic [CHUNKS-1:0] chunk_busy;
  logic [CHUNKS-1:0] busy_q;
  chunk_counts_t chunk_counts;
  chunk_counts_t chunk_counts_q;
  chunk_idx_t first_chunk;
  chunk_idx_t chunk_q;
  chunk_idx_t chunk_next;
  logic chunk_more;
  chunk_bits_t window_q;
  chunk_count_t window_count_q;
  logic split_q;
  chunk_bits_t split_take_q;
  logic scan_done_q;

  // Running count of set bits up to and including each position, in log2(CHUNK) adder levels
  function automatic chunk_prefix_t chunk_prefix(chunk_bits_t bits);
    chunk_prefix_t sums;
    for (int b = 0; b < CHUNK; b++) begin
      sums[b] = chunk_count_t'(bits[b]);
    end
    for (int span = 1; span < CHUNK; span = span * 2) begin
      for (int b = CHUNK - 1; b >= span; b--) begin
        sums[b] = sums[b] + sums[b-span];
      end
    end
    return sums;
  endfunction

  function automatic chunk_count_t chunk_count(chunk_bits_t bits);
    chunk_prefix_t sums;
    sums = chunk_prefix(bits);
    return sums[CHUNK-1];
  endfunction

  assign phase_padded = PADDED_W'(phase_mask_q);

  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_busy[c]   = |phase_padded[c*CHUNK+:CHUNK];
      chunk_counts[c] = chunk_count(phase_padded[c*CHUNK+:CHUNK]);
    end
  end

  always_comb begin
    first_chunk = '0;
    for (int c = CHUNKS - 1; c >= 0; c--) begin
      if (chunk_busy[c]) begin
        first_chunk = chunk_idx_t'(c);
      end
    end
  end

  always_comb begin
    chunk_next = chunk_q;
    chunk_more = 1'b0;
    for (int c = CHUNKS - 1; c >= 0; c--) begin
      if (busy_q[c] && (chunk_idx_t'(c) > chunk_q)) begin
        chunk_next = chunk_idx_t'(c);
        chunk_more = 1'b1;
      end
    end
  end

  function automatic chunk_bits_t phase_chunk(chunk_idx_t index);
    chunk_bits_t bits;
    bits = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      if (index == chunk_idx_t'(c)) begin
        bits = phase_padded[c*CHUNK+:CHUNK];
      end
    end
    return bits;
  endfunction

  function automatic chunk_count_t phase_chunk_count(chunk_idx_t index);
    chunk_count_t count;
    count = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      if (index == chunk_idx_t'(c)) begin
        count = chunk_counts_q[c];
      end
    end
    return count;
  endfunction

  // Take the whole window while it fits. A group that ends inside the window takes two cycles:
  // the first registers which cells still fit and the second takes them. This keeps the prefix
  // count of the window out of the loop through the window register, at one cycle per such group.
  chunk_prefix_t window_prefix;
  chunk_bits_t split_take;
  logic chunk_done;
  logic build_whole;
  logic build_split;
  logic build_take;
  logic scan_end;
  chunk_bits_t chunk_take;
  units_t capacity_next;
  cell_mask_t take_mask;
  logic group_full;

  assign window_prefix = chunk_prefix(window_q);

  always_comb begin
    for (int b = 0; b < CHUNK; b++) begin
      split_take[b] = window_q[b] && (UNITS_W'(window_prefix[b]) <= group_q.capacity);
    end
  end

  assign build = (state_q == CS_PULSE) && !group_q.ready && !scan_done_q;
  assign move = group_q.ready && !pulse_q.valid && !in_flight_q;
  assign chunk_done = (UNITS_W'(window_count_q) <= group_q.capacity);
  assign build_whole = build && !split_q && chunk_done;
  assign build_split = build && !split_q && !chunk_done;
  assign build_take = build_whole || (build && split_q);
  assign scan_end = chunk_done && !chunk_more;
  assign chunk_take = split_q ? split_take_q : window_q;
  assign capacity_next = split_q ? '0 : group_q.capacity - UNITS_W'(window_count_q);
  assign group_full = (capacity_next == '0) || scan_end;

  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      take_mask[i] = chunk_take[i%CHUNK] && (chunk_q == chunk_idx_t'(i / CHUNK));
    end
  end

  lzf_reg #(
      .T(cell_mask_t)
  ) u_phase_mask (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (phase_start),
      .d    (pv_cs_phase_i.mask),
      .q    (phase_mask_q)
  );

  // The mask is held from the cycle after phase start, so the chunk counts are ready before
  // the phase count is
  lzf_reg #(
      .T(chunk_counts_t)
  ) u_chunk_counts (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (state_q == CS_COUNT),
      .d    (chunk_counts),
      .q    (chunk_counts_q)
  );

  lzf_reg #(
      .T(logic [CHUNKS-1:0])
  ) u_busy (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (count_valid),
      .d    (chunk_busy),
      .q    (busy_q)
  );

  lzf_reg #(
      .T(chunk_idx_t)
  ) u_chunk (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (count_valid | build_whole),
      .d    (count_valid ? first_chunk : chunk_next),
      .q    (chunk_q)
  );

  chunk_bits_t  window_d;
  chunk_count_t window_count_d;

  always_comb begin
    if (count_valid) begin
      window_d = phase_chunk(first_chunk);
      window_count_d = phase_chunk_count(first_chunk);
    end else if (split_q) begin
      window_d = window_q & ~split_take_q;
      window_count_d = window_count_q - chunk_count_t'(group_q.capacity);
    end else begin
      window_d = phase_chunk(chunk_next);
      window_count_d = phase_chunk_count(chunk_next);
    end
  end

  lzf_reg #(
      .T(chunk_bits_t)
  ) u_window (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (count_valid | build_take),
      .d    (window_d),
      .q    (window_q)
  );

  lzf_reg #(
      .T(chunk_count_t)
  ) u_window_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (count_valid | build_take),
      .d    (window_count_d),
      .q    (window_count_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_split (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (count_valid | build),
      .d    (build_split),
      .q    (split_q)
  );

  lzf_reg #(
      .T(chunk_bits_t)
  ) u_split_take (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (build_split),
      .d    (split_take),
      .q    (split_take_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_scan_done (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (count_valid | (build_whole & scan_end)),
      .d    (!count_valid),
      .q    (scan_done_q)
  );

  group_t group_d;

  always_comb begin
    group_d = group_q;
    if (divide_end) begin
      group_d = '{ready: 1'b0, last: 1'b0, capacity: divide_d.quotient, mask: '0};
    end else if (move) begin
      group_d = '{ready: 1'b0, last: 1'b0, capacity: group_cells_q, mask: '0};
    end else if (build_take) begin
      group_d.mask = group_q.mask | take_mask;
      group_d.capacity = capacity_next;
      group_d.ready = group_full;
      group_d.last = scan_end;
    end
  end

  lzf_reg #(
      .T(group_t)
  ) u_group (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (divide_end | move | build_take),
      .d    (group_d),
      .q    (group_q)
  );

  // Pulse command, held until the port takes it
  pulse_cmd_t pulse_d;

  always_comb begin
    pulse_d = pulse_q;
    if (move) begin
      pulse_d = '{
          valid: 1'b1,
          bank: row_q.bank,
          row: row_q.row,
          kind: kind_q,
          mask: group_q.mask
      };
    end else if (pulse_accept) begin
      pulse_d.valid = 1'b0;
    end
  end

  lzf_reg #(
      .T(pulse_cmd_t)
  ) u_pulse (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (move | pulse_accept),
      .d    (pulse_d),
      .q    (pulse_q)
  );

  assign cs_mp_pulse_o = pulse_q;

  // Pause state for the sequencer, from flops. We wait for current while the grant is awaited or
  // the next group is still being built with no pulse on the port, and a read lent then costs the
  // job no more than the sense that may still run when the group is ready.
  logic current_wait;

  assign current_wait = ((state_q == CS_GRANT) || (state_q == CS_DIVIDE) || (state_q == CS_PULSE))
      && !in_flight_q && !pulse_q.valid && !group_q.ready;
  assign cs_pv_pause_o = '{current_wait: current_wait, command: pulse_q.valid};

  lzf_reg #(
      .T(logic)
  ) u_in_flight (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pulse_accept | pulse_end),
      .d    (pulse_accept),
      .q    (in_flight_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_last_flight (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (move),
      .d    (group_q.last),
      .q    (last_flight_q)
  );

  // Phase control
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CS_IDLE: begin
        if (phase_start) begin
          state_d = CS_COUNT;
        end
      end
      CS_COUNT: begin
        if (count_valid) begin
          state_d = CS_REQUEST;
        end
      end
      CS_REQUEST: begin
        state_d = (phase_cells == '0) ? CS_RETURN : CS_GRANT;
      end
      CS_GRANT: begin
        if (grant_seen) begin
          state_d = CS_DIVIDE;
        end
      end
      CS_DIVIDE: begin
        if (divide_end) begin
          state_d = CS_PULSE;
        end
      end
      CS_PULSE: begin
        if (phase_end) begin
          state_d = CS_RETURN;
        end
      end
      CS_RETURN: begin
        if (return_end) begin
          state_d = CS_IDLE;
        end
      end
      default: state_d = CS_IDLE;
    endcase
  end

  lzf_reg #(
      .T(cs_state_e),
      .RESET_VALUE(CS_IDLE)
  ) u_state (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (state_d != state_q),
      .d    (state_d),
      .q    (state_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_phase_done (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (return_end | phase_done_q),
      .d    (return_end),
      .q    (phase_done_q)
  );

  assign cs_pv_phase_done_o = phase_done_q;
  assign cs_idle_o = (state_q == CS_IDLE) && !phase_done_q;

  // Fields of the configuration that belong to other units
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

endmodule
