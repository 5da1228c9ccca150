// Chip-level current arbiter model: one budget shared by the current ports of several controllers.
// A grant is registered from the previous cycle's request, is zero or between the request's
// minimum and the request, and is held until the request falls. Waiting controllers are served
// round robin, and a waiting controller that does not fit blocks those behind it, so that a large
// minimum is never starved by small ones. Every cycle the units in flight are checked against
// each grant and against the budget.
module lzf_budget_model
  import lzf_pkg::*;
#(
    parameter int unsigned CONTROLLERS = 2,
    parameter int unsigned BUDGET = 64,
    parameter int unsigned WATCHDOG = 0,
    parameter int unsigned SEED = 1,
    parameter string NAME = "budget"
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  units_t [CONTROLLERS-1:0]       cur_req_units,
    input  units_t [CONTROLLERS-1:0]       cur_req_min,
    output units_t [CONTROLLERS-1:0]       cur_grant_units,
    input  logic   [CONTROLLERS-1:0][31:0] units_in_flight
);

  // Grant policies
  localparam int POLICY_GREEDY = 0;
  localparam int POLICY_MINIMUM = 1;
  localparam int POLICY_RANDOM = 2;

  int unsigned budget = BUDGET;
  int unsigned watchdog = WATCHDOG;
  int policy = POLICY_GREEDY;
  int unsigned random_state = (SEED == 0) ? 32'h1234_5678 : SEED;
  bit expect_errors = 1'b0;

  // Statistics
  int unsigned error_count = 0;
  int unsigned max_in_flight = 0;
  int unsigned grant_count[CONTROLLERS] = '{default: 0};
  int unsigned max_wait[CONTROLLERS] = '{default: 0};

  // State
  units_t [CONTROLLERS-1:0] grant;
  units_t [CONTROLLERS-1:0] req_q;
  units_t [CONTROLLERS-1:0] min_q;
  units_t [CONTROLLERS-1:0] grant_q;
  int unsigned wait_cycles[CONTROLLERS];
  int unsigned next_index;
  logic started;

  assign cur_grant_units = grant;

  // Testbench interface
  function automatic void set_budget(input int unsigned budget_units);
    budget = budget_units;
  endfunction

  function automatic void set_policy(input int code);
    policy = code;
  endfunction

  function automatic void set_watchdog(input int unsigned cycles);
    watchdog = cycles;
  endfunction

  function automatic void set_expect_errors(input bit on);
    expect_errors = on;
  endfunction

  function automatic int unsigned errors();
    return error_count;
  endfunction

  function automatic int unsigned peak_in_flight();
    return max_in_flight;
  endfunction

  function automatic int unsigned grants(input int index);
    return grant_count[index];
  endfunction

  function automatic int unsigned longest_wait(input int index);
    return max_wait[index];
  endfunction

  function automatic void budget_error(input string text);
    error_count++;
    if (expect_errors) $display("%s: expected violation: %s", NAME, text);
    else $error("%s: %s", NAME, text);
  endfunction

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  // Size of a new grant for a request, or 0 when it is not served this cycle
  function automatic int unsigned pick(input int unsigned request, input int unsigned minimum,
                                       input int unsigned available);
    int unsigned low;
    int unsigned high;
    low  = (minimum == 0) ? 1 : minimum;
    high = (request < available) ? request : available;
    if (low > high) return 0;
    case (policy)
      POLICY_MINIMUM: return low;
      POLICY_RANDOM: return low + next_random() % (high - low + 1);
      default: return high;
    endcase
  endfunction

  // Per-cycle checks on the present cycle's values
  always @(posedge clk) begin
    if (rst_n && started) begin
      int unsigned total;
      total = 0;
      for (int i = 0; i < CONTROLLERS; i++) begin
        if ($isunknown({cur_req_units[i], cur_req_min[i], units_in_flight[i]}))
          budget_error($sformatf("controller %0d request or units unknown", i));
        total += units_in_flight[i];
        if (units_in_flight[i] > grant[i])
          budget_error($sformatf(
                       "controller %0d has %0d units in flight with a grant of %0d",
                       i,
                       units_in_flight[i],
                       grant[i]
                       ));

        // A held request changes only by falling to 0
        if (cur_req_units[i] != 0 && req_q[i] != 0 && grant_q[i] != 0 &&
            (cur_req_units[i] != req_q[i] || cur_req_min[i] != min_q[i]))
          budget_error($sformatf(
                       "controller %0d changed its request from %0d to %0d while granted",
                       i,
                       req_q[i],
                       cur_req_units[i]
                       ));
        if (cur_req_units[i] != 0 && cur_req_min[i] > cur_req_units[i])
          budget_error($sformatf(
                       "controller %0d minimum %0d above its request %0d",
                       i,
                       cur_req_min[i],
                       cur_req_units[i]
                       ));

        // Grant rule, checked on the model's own output
        if (grant_q[i] == 0 && grant[i] != 0 && (grant[i] > req_q[i] || grant[i] < min_q[i]))
          budget_error(
              $sformatf(
              "controller %0d grant %0d outside [%0d, %0d]", i, grant[i], min_q[i], req_q[i]));
        if (req_q[i] == 0 && grant[i] != 0)
          budget_error($sformatf("controller %0d grant held after its request fell", i));
        if (grant_q[i] != 0 && req_q[i] != 0 && grant[i] != grant_q[i])
          budget_error($sformatf("controller %0d grant changed while held", i));

        if (watchdog != 0 && wait_cycles[i] == watchdog + 1)
          budget_error($sformatf("controller %0d waited over %0d cycles for a grant", i, watchdog));
      end
      if (total > max_in_flight) max_in_flight = total;
      if (total > budget)
        budget_error($sformatf("%0d units in flight over the budget of %0d", total, budget));
    end
  end

  // Grants for the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant <= '0;
      req_q <= '0;
      min_q <= '0;
      grant_q <= '0;
      next_index <= 0;
      started <= 1'b0;
      for (int i = 0; i < CONTROLLERS; i++) wait_cycles[i] <= 0;
    end else begin
      units_t [CONTROLLERS-1:0] grant_next;
      int unsigned held;
      int unsigned available;
      int unsigned first;
      bit blocked;
      bit hold_off;

      started <= 1'b1;
      req_q   <= cur_req_units;
      min_q   <= cur_req_min;
      grant_q <= grant;

      // Held grants stay, released ones fall
      held = 0;
      for (int i = 0; i < CONTROLLERS; i++) begin
        grant_next[i] = (cur_req_units[i] != 0) ? grant[i] : '0;
        held += 32'(grant_next[i]);
      end
      available = (held < budget) ? budget - held : 0;

      // Round robin over waiting controllers
      first = next_index;
      blocked = 1'b0;
      hold_off = (policy == POLICY_RANDOM) && (next_random() % 4 == 0);
      for (int k = 0; k < CONTROLLERS; k++) begin
        int unsigned i;
        int unsigned size;
        i = (first + k) % CONTROLLERS;
        if (cur_req_units[i] != 0 && grant_next[i] == 0 && !blocked && !hold_off) begin
          size = pick(32'(cur_req_units[i]), 32'(cur_req_min[i]), available);
          // A minimum above the whole budget can never be served, so it must not hold others back
          if (size == 0) blocked = (32'(cur_req_min[i]) <= budget);
          else begin
            grant_next[i] = units_t'(size);
            available -= size;
            grant_count[i]++;
            next_index <= (i + 1) % CONTROLLERS;
          end
        end
      end

      // Waiting time, as seen in the next cycle
      for (int i = 0; i < CONTROLLERS; i++) begin
        if (cur_req_units[i] != 0 && grant_next[i] == 0) wait_cycles[i] <= wait_cycles[i] + 1;
        else begin
          if (wait_cycles[i] > max_wait[i]) max_wait[i] = wait_cycles[i];
          wait_cycles[i] <= 0;
        end
      end

      grant <= grant_next;
    end
  end

endmodule
