// Self-test of the macro model and the current-budget model, driving their pins directly
module tb_models;
  import lzf_pkg::*;

  localparam int unsigned MACROS = 2;
  localparam int unsigned T_SENSE = 8;
  localparam int unsigned T_PWRUP = 16;
  localparam int unsigned T_RESET = 4;
  localparam int unsigned T_SET = 24;
  localparam int unsigned T_PSET = 8;
  localparam int unsigned WEIGHT[3] = '{4, 2, 1};
  localparam int unsigned BUDGET = 64;
  localparam ref_set_t REFS_READ = '{r2: 6'd40, r1: 6'd22, r0: 6'd17};
  localparam ref_set_t REFS_ALL_SET = '{r2: 6'd63, r1: 6'd63, r0: 6'd63};
  localparam ref_set_t REFS_ALL_RESET = '{r2: 6'd0, r1: 6'd0, r0: 6'd0};
  localparam real DROP_A = 151601.0;
  localparam real DROP_B = 0.16036;

  logic clk = 1'b0;
  logic mac_rst_n = 1'b0;
  logic bud_rst_n = 1'b0;

  // Macro pins
  logic [MACROS-1:0] cmd_valid;
  logic [MACROS-1:0] cmd_op;
  row_t cmd_row[MACROS];
  ref_set_t cmd_refs[MACROS];
  logic [1:0] cmd_kind[MACROS];
  cell_mask_t cmd_mask[MACROS];
  logic [MACROS-1:0] pulse_en;
  logic [MACROS-1:0] power_down;
  levels_t levels[MACROS];
  logic [MACROS-1:0] ready;
  logic [MACROS-1:0][31:0] in_flight;

  // Current ports
  units_t [MACROS-1:0] req_units;
  units_t [MACROS-1:0] req_min;
  units_t [MACROS-1:0] grant;

  int unsigned failures;
  int unsigned checks;
  int unsigned random_state = 32'h2545_f491;

  always #5 clk = ~clk;

  for (genvar m = 0; m < MACROS; m++) begin : g_macro
    lzf_macro_model #(
        .SEED   (11 + m),
        .T_SENSE(T_SENSE),
        .T_PWRUP(T_PWRUP),
        .T_RESET(T_RESET),
        .T_SET  (T_SET),
        .T_PSET (T_PSET),
        .NAME   ($sformatf("macro%0d", m))
    ) u_macro (
        .clk                (clk),
        .rst_n              (mac_rst_n),
        .mac_cmd_valid      (cmd_valid[m]),
        .mac_cmd_op         (cmd_op[m]),
        .mac_cmd_row        (cmd_row[m]),
        .mac_cmd_refs       (cmd_refs[m]),
        .mac_cmd_kind       (cmd_kind[m]),
        .mac_cmd_mask       (cmd_mask[m]),
        .mac_pulse_en       (pulse_en[m]),
        .mac_levels         (levels[m]),
        .mac_power_down     (power_down[m]),
        .mac_ready          (ready[m]),
        .mac_units_in_flight(in_flight[m])
    );
  end

  lzf_budget_model #(
      .CONTROLLERS(MACROS),
      .BUDGET     (BUDGET),
      .SEED       (7)
  ) u_budget (
      .clk            (clk),
      .rst_n          (bud_rst_n),
      .cur_req_units  (req_units),
      .cur_req_min    (req_min),
      .cur_grant_units(grant),
      .units_in_flight(in_flight)
  );

  // A third controller shows the order rule, which two controllers never exercise
  units_t [2:0] trio_req_units;
  units_t [2:0] trio_req_min;
  units_t [2:0] trio_grant;

  lzf_budget_model #(
      .CONTROLLERS(3),
      .BUDGET     (10),
      .NAME       ("budget3")
  ) u_budget3 (
      .clk            (clk),
      .rst_n          (bud_rst_n),
      .cur_req_units  (trio_req_units),
      .cur_req_min    (trio_req_min),
      .cur_grant_units(trio_grant),
      .units_in_flight('0)
  );

  // Helpers
  function automatic int unsigned rnd();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic void check(input bit ok, input string text);
    checks++;
    if (!ok) begin
      failures++;
      $display("FAIL %0t: %s", $time, text);
    end
  endfunction

  function automatic levels_t zero_line();
    levels_t line;
    for (int i = 0; i < CELLS; i++) line[2*i+:2] = (i < 275) ? LVL_RESET : LVL_SET;
    return line;
  endfunction

  function automatic levels_t random_line();
    levels_t line;
    for (int i = 0; i < CELLS; i++) line[2*i+:2] = 2'(rnd());
    return line;
  endfunction

  function automatic levels_t uniform_line(input logic [1:0] level);
    levels_t line;
    for (int i = 0; i < CELLS; i++) line[2*i+:2] = level;
    return line;
  endfunction

  function automatic cell_mask_t range_mask(input int first, input int last);
    cell_mask_t mask;
    mask = '0;
    for (int i = first; i <= last; i++) mask[i] = 1'b1;
    return mask;
  endfunction

  function automatic real nominal(input int level);
    case (level)
      0: return 2300.0e3;
      1: return 46.0e3;
      2: return 15.0e3;
      default: return 10.0e3;
    endcase
  endfunction

  function automatic real log10_of(input real x);
    return $ln(x) / $ln(10.0);
  endfunction

  function automatic bit close(input real value, input real expected, input real tolerance);
    real diff;
    diff = value - expected;
    if (diff < 0.0) diff = -diff;
    return diff <= tolerance * ((expected < 0.0) ? -expected : expected);
  endfunction

  // Access to the two instances by index
  function automatic levels_t peek(input int m, input int row, input ref_set_t refs);
    if (m == 0) return g_macro[0].u_macro.peek_row(row, refs);
    return g_macro[1].u_macro.peek_row(row, refs);
  endfunction

  function automatic real resistance(input int m, input int row, input int cell_index);
    if (m == 0) return g_macro[0].u_macro.peek_resistance(row, cell_index);
    return g_macro[1].u_macro.peek_resistance(row, cell_index);
  endfunction

  function automatic int unsigned macro_errors(input int m);
    if (m == 0) return g_macro[0].u_macro.errors();
    return g_macro[1].u_macro.errors();
  endfunction

  // Drivers: inputs change and outputs are sampled at the falling edge
  task automatic cycle();
    @(negedge clk);
  endtask

  task automatic idle_pins(input int m);
    cmd_valid[m] = 1'b0;
    cmd_op[m] = 1'b0;
    cmd_row[m] = '0;
    cmd_refs[m] = '0;
    cmd_kind[m] = '0;
    cmd_mask[m] = '0;
    pulse_en[m] = 1'b0;
    power_down[m] = 1'b0;
  endtask

  task automatic wait_ready(input int m);
    int guard;
    guard = 0;
    while (ready[m] !== 1'b1 && guard < 1000) begin
      cycle();
      guard++;
    end
    check(ready[m] === 1'b1, $sformatf("macro%0d never became ready", m));
  endtask

  // Sense with full timing checks; the command is in cycle c
  task automatic sense(input int m, input int row, input ref_set_t refs, output levels_t result);
    wait_ready(m);
    cmd_valid[m] = 1'b1;
    cmd_op[m] = MOP_SENSE;
    cmd_row[m] = row_t'(row);
    cmd_refs[m] = refs;
    cycle();
    idle_pins(m);
    for (int j = 1; j <= T_SENSE; j++) begin
      check(ready[m] === 1'b0, $sformatf("macro%0d ready in sense cycle c+%0d", m, j));
      if (j == T_SENSE) result = levels[m];
`ifndef VERILATOR
      if (j != T_SENSE)
        check($isunknown(levels[m]), $sformatf("macro%0d levels driven in cycle c+%0d", m, j));
`endif
      cycle();
    end
    check(ready[m] === 1'b1, $sformatf("macro%0d not ready in cycle c+tSENSE+1", m));
`ifndef VERILATOR
    check($isunknown(levels[m]), $sformatf("macro%0d levels driven after the data cycle", m));
`endif
  endtask

  // Pulse of a legal width with timing and current checks
  task automatic pulse(input int m, input int row, input pulse_kind_e kind, input cell_mask_t mask,
                       input int width);
    int unsigned expected_units;
    expected_units = $countones(mask) * WEIGHT[kind];
    wait_ready(m);
    cmd_valid[m] = 1'b1;
    cmd_op[m] = MOP_PULSE;
    cmd_row[m] = row_t'(row);
    cmd_kind[m] = kind;
    cmd_mask[m] = mask;
    check(in_flight[m] == 0, "units in flight in the command cycle");
    cycle();
    idle_pins(m);
    pulse_en[m] = 1'b1;
    for (int j = 1; j <= width; j++) begin
      #1;
      check(ready[m] === 1'b0, $sformatf("macro%0d ready during the pulse", m));
      check(in_flight[m] == expected_units, $sformatf(
            "macro%0d units in flight %0d, expected %0d", m, in_flight[m], expected_units));
      cycle();
    end
    pulse_en[m] = 1'b0;
    #1;
    check(in_flight[m] == 0, "units in flight after pulse enable fell");
    check(ready[m] === 1'b0, $sformatf("macro%0d ready in the cycle pulse enable fell", m));
    cycle();
    check(ready[m] === 1'b1, $sformatf("macro%0d not ready in cycle c+W+2", m));
  endtask

  function automatic int unsigned width_of(input pulse_kind_e kind);
    case (kind)
      PK_RESET: return T_RESET;
      PK_SET:   return T_SET;
      default:  return T_PSET;
    endcase
  endfunction

  task automatic pulse_rows(input int m, input int first, input int count, input pulse_kind_e kind);
    for (int row = first; row < first + count; row++) pulse(m, row, kind, '1, width_of(kind));
  endtask

  // Mean and deviation of log10 R over whole rows
  task automatic log_stats(input int m, input int first, input int count, input real offset,
                           output real mean, output real sigma);
    real sum;
    real sum_sq;
    real x;
    int  n;
    sum = 0.0;
    sum_sq = 0.0;
    n = 0;
    for (int row = first; row < first + count; row++)
      for (int i = 0; i < CELLS; i++) begin
        x = log10_of(resistance(m, row, i) + offset);
        sum += x;
        sum_sq += x * x;
        n++;
      end
    mean  = sum / n;
    sigma = $sqrt(sum_sq / n - mean * mean);
  endtask

  function automatic int count_level(input int m, input int first, input int count,
                                     input logic [1:0] level);
    int n;
    levels_t line;
    n = 0;
    for (int row = first; row < first + count; row++) begin
      line = peek(m, row, REFS_READ);
      for (int i = 0; i < CELLS; i++) if (line[2*i+:2] == level) n++;
    end
    return n;
  endfunction

  // Tests
  task automatic test_power_up();
    int low;
    mac_rst_n = 1'b0;
    repeat (3) cycle();
    check(ready == '0, "ready during reset");
    mac_rst_n = 1'b1;
    low = 0;
    while (ready[0] !== 1'b1 && low < 100) begin
      cycle();
      low++;
    end
    // rst_n rose in cycle r; the loop counts r..r+T_PWRUP-1 as low
    check(low == T_PWRUP, $sformatf("ready low %0d cycles after reset, expected %0d", low, T_PWRUP
          ));
    check(ready[1] === 1'b1, "second macro not ready after power-up");
  endtask

  task automatic test_sense();
    bit [LEVELS_W-1:0] encoded;
    levels_t line;
    levels_t loaded;
    check(peek(0, 100, REFS_READ) == zero_line(), "fresh row is not the encoded zero line");
    lzf_ref_codec_pkg::lzf_ref_encode('0, '0, FMT_T2, encoded);
    check(encoded == zero_line(), "the reference encoder disagrees on the zero line");
    sense(0, 32832, REFS_READ, line);
    check(line == zero_line(), "sense of the last row");

    loaded = random_line();
    g_macro[0].u_macro.load_row(5, loaded);
    sense(0, 5, REFS_READ, line);
    check(line == loaded, "sense of a loaded row");
    sense(0, 5, REFS_ALL_SET, line);
    check(line == uniform_line(LVL_SET), "every cell reads SET with all references at code 63");
    sense(0, 5, REFS_ALL_RESET, line);
    check(line == uniform_line(LVL_RESET), "every cell reads RESET with all references at code 0");

    // back to back: the next command in c+tSENSE+1
    sense(0, 5, REFS_READ, line);
    sense(0, 5, REFS_READ, line);
    check(line == loaded, "back-to-back sense");
    check(g_macro[0].u_macro.sense_commands() == 6, "sense command count");

    check(close(g_macro[0].u_macro.threshold(17), 12.0e3, 0.01), "threshold of code 17");
    check(close(g_macro[0].u_macro.threshold(63), 10.0e6, 1e-9), "threshold of code 63");
  endtask

  task automatic test_pulses();
    levels_t line;
    levels_t expected;
    g_macro[0].u_macro.set_overshoot(0.0);
    g_macro[0].u_macro.load_row(7, zero_line());

    pulse(0, 7, PK_SET, range_mask(0, 99), T_SET);
    expected = zero_line();
    for (int i = 0; i <= 99; i++) expected[2*i+:2] = LVL_SET;
    sense(0, 7, REFS_READ, line);
    check(line == expected, "SET ramp");

    pulse(0, 7, PK_RESET, range_mask(50, 149), T_RESET);
    for (int i = 50; i <= 149; i++) expected[2*i+:2] = LVL_RESET;
    check(peek(0, 7, REFS_READ) == expected, "RESET pulse");

    pulse(0, 7, PK_PSET, range_mask(50, 59), T_PSET);
    for (int i = 50; i <= 59; i++) expected[2*i+:2] = LVL_01;
    check(peek(0, 7, REFS_READ) == expected, "partial-SET step 00 to 01");
    pulse(0, 7, PK_PSET, range_mask(50, 54), T_PSET);
    for (int i = 50; i <= 54; i++) expected[2*i+:2] = LVL_10;
    check(peek(0, 7, REFS_READ) == expected, "partial-SET step 01 to 10");
    pulse(0, 7, PK_PSET, range_mask(50, 50), T_PSET);
    expected[101:100] = LVL_SET;
    check(peek(0, 7, REFS_READ) == expected, "partial-SET step 10 to 11");
    pulse(0, 7, PK_PSET, range_mask(50, 50), T_PSET);
    check(peek(0, 7, REFS_READ) == expected, "partial-SET step on a SET cell");

    check(g_macro[0].u_macro.pulses(7, 0) == 1, "pulse count of cell 0");
    check(g_macro[0].u_macro.pulses(7, 50) == 6, "pulse count of cell 50");
    check(g_macro[0].u_macro.pulses(7, 149) == 1, "pulse count of cell 149");
    check(g_macro[0].u_macro.pulses(7, 200) == 0, "pulse count of an idle cell");
    check(g_macro[0].u_macro.program_count(7, 50) == 1, "program count counts RESET pulses");
  endtask

  task automatic test_spread();
    real mean;
    real sigma;
    int  base;
    base = 40;
    g_macro[0].u_macro.set_overshoot(0.0);
    pulse_rows(0, base, 20, PK_SET);
    log_stats(0, base, 20, 0.0, mean, sigma);
    $display("SET spread: mean log10 R %f, sigma %f", mean, sigma);
    check(close(mean, 4.0, 1e-3) && close(sigma, 0.004, 0.1), "SET distribution");

    // the drop after one RESET is a N^b with N = 1
    pulse_rows(0, base, 20, PK_RESET);
    log_stats(0, base, 20, DROP_A, mean, sigma);
    $display("RESET spread: mean log10 (R + a) %f, sigma %f", mean, sigma);
    check(close(mean, log10_of(nominal(0)), 1e-3) && close(sigma, 0.17, 0.1), "RESET distribution");

    pulse_rows(0, base, 20, PK_PSET);
    log_stats(0, base, 20, 0.0, mean, sigma);
    $display("01 spread: mean log10 R %f, sigma %f", mean, sigma);
    check(close(mean, log10_of(nominal(1)), 1e-3) && close(sigma, 0.05, 0.1),
          "level 01 distribution");
    check(count_level(0, base, 20, LVL_01) == 20 * CELLS, "every cell at 01 after one step");

    pulse_rows(0, base, 20, PK_PSET);
    log_stats(0, base, 20, 0.0, mean, sigma);
    $display("10 spread: mean log10 R %f, sigma %f", mean, sigma);
    check(close(mean, log10_of(nominal(2)), 1e-3) && close(sigma, 0.008, 0.1),
          "level 10 distribution");
    check(count_level(0, base, 20, LVL_10) == 20 * CELLS, "every cell at 10 after two steps");
  endtask

  task automatic test_overshoot();
    int  n;
    int  at_10;
    real expected;
    real sigma;
    g_macro[0].u_macro.set_overshoot(0.25);
    pulse_rows(0, 60, 20, PK_RESET);
    pulse_rows(0, 60, 20, PK_PSET);
    n = 20 * CELLS;
    at_10 = count_level(0, 60, 20, LVL_10);
    expected = 0.25 * n;
    sigma = $sqrt(n * 0.25 * 0.75);
    $display("overshoot: %0d of %0d cells went from 00 to 10 (expected %0.1f)", at_10, n, expected);
    check(at_10 > expected - 4.0 * sigma && at_10 < expected + 4.0 * sigma, "overshoot rate");
    check(at_10 + count_level(0, 60, 20, LVL_01) == n, "overshoot goes exactly one level further");
    g_macro[0].u_macro.set_overshoot(0.0);
  endtask

  task automatic test_stuck();
    levels_t line;
    levels_t expected;
    g_macro[0].u_macro.load_row(8, uniform_line(LVL_10));
    g_macro[0].u_macro.set_stuck(8, 3, int'(LVL_01));
    g_macro[0].u_macro.set_stuck(8, 4, int'(LVL_SET));
    g_macro[0].u_macro.set_stuck(8, 5, int'(LVL_RESET));
    expected = uniform_line(LVL_SET);
    expected[7:6] = LVL_01;
    expected[9:8] = LVL_SET;
    expected[11:10] = LVL_RESET;
    pulse(0, 8, PK_SET, '1, T_SET);
    sense(0, 8, REFS_READ, line);
    check(line == expected, "stuck cells after a SET ramp");
    pulse(0, 8, PK_RESET, '1, T_RESET);
    expected = uniform_line(LVL_RESET);
    expected[7:6] = LVL_01;
    expected[9:8] = LVL_SET;
    check(peek(0, 8, REFS_READ) == expected, "stuck cells after a RESET pulse");
    check(g_macro[0].u_macro.pulses(8, 3) == 2, "stuck cells still count pulses");

    // a stuck cell keeps its level through a backdoor load as well
    g_macro[0].u_macro.load_row(8, uniform_line(LVL_10));
    line = peek(0, 8, REFS_READ);
    check(line[7:6] == LVL_01, "stuck cell through a load");

    g_macro[0].u_macro.set_stuck(8, 3, -1);
    pulse(0, 8, PK_SET, range_mask(3, 3), T_SET);
    line = peek(0, 8, REFS_READ);
    check(line[7:6] == LVL_SET, "released cell follows pulses again");
  endtask

  task automatic test_stuck_set_drop();
    real expected;
    real ohm;
    levels_t line;
    g_macro[0].u_macro.set_spread(int'(LVL_RESET), 0.0);
    g_macro[0].u_macro.set_wear(30, -1, 999_999);
    pulse(0, 30, PK_RESET, range_mask(0, 9), T_RESET);
    expected = nominal(0) - DROP_A * $pow(1.0e6, DROP_B);
    ohm = resistance(0, 30, 4);
    $display("RESET after 1e6 programs: %0.0f ohm (expected %0.0f)", ohm, expected);
    check(close(ohm, expected, 1e-4), "stuck-SET drop at N = 1e6");
    check(g_macro[0].u_macro.program_count(30, 4) == 1_000_000, "program count after the pulse");
    line = peek(0, 30, REFS_READ);
    check(line[9:8] == LVL_RESET, "worn cell still reads RESET at 1e6");

    g_macro[0].u_macro.set_wear(30, 4, 9_999_999);
    pulse(0, 30, PK_RESET, range_mask(4, 4), T_RESET);
    expected = nominal(0) - DROP_A * $pow(1.0e7, DROP_B);
    ohm = resistance(0, 30, 4);
    $display("RESET after 1e7 programs: %0.0f ohm (expected %0.0f)", ohm, expected);
    check(close(ohm, expected, 1e-4), "stuck-SET drop at N = 1e7");
    line = peek(0, 30, REFS_READ);
    check(line[9:8] == LVL_01, "worn RESET cell reads 01 (even bit error)");
    g_macro[0].u_macro.set_spread(int'(LVL_RESET), 0.17);
    g_macro[0].u_macro.set_wear(30, -1, 0);
  endtask

  task automatic test_drift();
    levels_t pattern;
    levels_t expected;
    real ratio;
    int crossed[4];
    real ages[4] = '{10.0, 100.0, 1000.0, 10000.0};
    real elapsed;

    // deterministic drift exponent
    g_macro[0].u_macro.set_drift(0.11, 0.0, 1.0);
    for (int i = 0; i < CELLS; i++) pattern[2*i+:2] = 2'(i);
    g_macro[0].u_macro.load_row(20, pattern);
    g_macro[0].u_macro.advance_time(10.0);
    for (int level = 0; level < 4; level++) begin
      ratio = resistance(0, 20, level) / nominal(level);
      check(close(ratio, (level == int'(LVL_SET)) ? 1.0 : $pow(10.0, 0.11), 1e-5), $sformatf(
            "drift ratio of level %0d after 10 s is %f", level, ratio));
    end
    check(peek(0, 20, REFS_READ) == pattern, "every level still reads right after 10 s");

    g_macro[0].u_macro.advance_time(990.0);
    expected = pattern;
    for (int i = 0; i < CELLS; i++) if (pattern[2*i+:2] == LVL_10) expected[2*i+:2] = LVL_01;
    check(peek(0, 20, REFS_READ) == expected, "level 10 drifts to 01 after 1000 s");
    g_macro[0].u_macro.set_age(20, 0.0);
    check(peek(0, 20, REFS_READ) == pattern, "set_age 0 restores the row");

    // the drift clock can also follow simulated cycles
    g_macro[0].u_macro.set_time_scale(10.0);
    repeat (100) cycle();
    g_macro[0].u_macro.set_time_scale(0.0);
    check(peek(0, 20, REFS_READ) == expected, "level 10 drifts to 01 after 100 cycles of 10 s");

    // spread of the exponent, 40 % of the mean: the 01 read fraction of level 10 cells grows
    g_macro[0].u_macro.set_drift(0.11, 0.4, 1.0);
    for (int row = 70; row < 80; row++) g_macro[0].u_macro.load_row(row, uniform_line(LVL_10));
    elapsed = 0.0;
    for (int k = 0; k < 4; k++) begin
      g_macro[0].u_macro.advance_time(ages[k] - elapsed);
      elapsed = ages[k];
      crossed[k] = count_level(0, 70, 10, LVL_01);
      $display("drift: %0d of %0d level-10 cells read 01 after %0.0f s", crossed[k], 10 * CELLS,
               ages[k]);
    end
    check(crossed[0] < crossed[1] && crossed[1] < crossed[2] && crossed[2] < crossed[3],
          "drift errors grow with retention time");
    check(crossed[1] > 0.44 * 10 * CELLS && crossed[1] < 0.56 * 10 * CELLS,
          "about half the level-10 cells cross the 10/01 reference after 100 s");
    g_macro[0].u_macro.set_age(-1, 0.0);
  endtask

  task automatic test_raw_ber(input int m, input real p, input int unsigned seed);
    int odd_errors;
    int even_errors;
    int cells;
    int row;
    levels_t loaded[70];
    levels_t line;
    levels_t again;
    real mean;
    real sigma;
    logic [1:0] written;
    logic [1:0] read;

    if (m == 0) g_macro[0].u_macro.set_raw_ber(p, seed);
    else g_macro[1].u_macro.set_raw_ber(p, seed);
    for (int k = 0; k < 70; k++) begin
      loaded[k] = random_line();
      if (m == 0) g_macro[0].u_macro.load_row(1000 + k, loaded[k]);
      else g_macro[1].u_macro.load_row(1000 + k, loaded[k]);
    end

    odd_errors = 0;
    even_errors = 0;
    cells = 0;
    for (int k = 0; k < 70 && cells < 20000; k++) begin
      line  = peek(m, 1000 + k, REFS_READ);
      again = peek(m, 1000 + k, REFS_READ);
      check(line == again, "raw bit errors persist across reads");
      for (int i = 0; i < CELLS && cells < 20000; i++) begin
        written = loaded[k][2*i+:2];
        read = line[2*i+:2];
        if (written[1] != read[1]) odd_errors++;
        if ((written[1] ^ written[0]) != (read[1] ^ read[0])) even_errors++;
        cells++;
      end
    end
    mean  = p * cells;
    sigma = $sqrt(cells * p * (1.0 - p));
    $display(
        "raw BER %g: %0d odd and %0d even bit errors in %0d cells (expected %0.1f +- %0.1f each)",
        p, odd_errors, even_errors, cells, mean, sigma);
    check(odd_errors > mean - 3.0 * sigma && odd_errors < mean + 3.0 * sigma, "odd-bit error rate");
    check(even_errors > mean - 3.0 * sigma && even_errors < mean + 3.0 * sigma,
          "even-bit error rate");
    check(odd_errors + even_errors > 2.0 * mean - 3.0 * $sqrt(2.0
          ) * sigma && odd_errors + even_errors < 2.0 * mean + 3.0 * $sqrt(2.0) * sigma,
          "total bit error rate");

    // the port returns the same errors as the backdoor
    row = 1000;
    sense(m, row, REFS_READ, line);
    check(line == peek(m, row, REFS_READ), "sense through the port shows the raw errors");

    if (m == 0) g_macro[0].u_macro.set_raw_ber(0.0, 0);
    else g_macro[1].u_macro.set_raw_ber(0.0, 0);
  endtask

  task automatic test_power_down();
    int low;
    levels_t kept;
    kept = peek(0, 5, REFS_READ);
    wait_ready(0);
    power_down[0] = 1'b1;
    cycle();
    repeat (5) begin
      check(ready[0] === 1'b0, "ready while powered down");
      cycle();
    end
    power_down[0] = 1'b0;
    low = 0;
    while (ready[0] !== 1'b1 && low < 100) begin
      cycle();
      low++;
    end
    check(low == T_PWRUP, $sformatf(
          "ready low %0d cycles after power-down, expected %0d", low, T_PWRUP));
    check(peek(0, 5, REFS_READ) == kept, "contents kept through power-down");
  endtask

  task automatic test_instances();
    levels_t a;
    levels_t b;
    a = random_line();
    b = random_line();
    g_macro[0].u_macro.load_row(9, a);
    g_macro[1].u_macro.load_row(9, b);
    check(peek(0, 9, REFS_READ) == a && peek(1, 9, REFS_READ) == b,
          "instances hold separate arrays");
  endtask

  // Each violation must be counted exactly once
  task automatic expect_violation(input int m, input int unsigned count_before, input string text);
    wait_ready(m);
    check(macro_errors(m) == count_before + 1, $sformatf(
          "violation not flagged once: %s (%0d)", text, macro_errors(m) - count_before));
  endtask

  task automatic test_protocol();
    int unsigned count_before;
    int cut_cells;
    int m;
    m = 1;
    g_macro[1].u_macro.set_expect_errors(1'b1);

    count_before = macro_errors(m);
    wait_ready(m);
    cmd_valid[m] = 1'b1;
    cmd_op[m] = MOP_SENSE;
    cmd_refs[m] = REFS_READ;
    cycle();
    cycle();
    idle_pins(m);
    expect_violation(m, count_before, "command while ready is low");

    count_before = macro_errors(m);
    pulse_en[m]  = 1'b1;
    cycle();
    idle_pins(m);
    expect_violation(m, count_before, "pulse enable without a pulse command");

    count_before = macro_errors(m);
    wait_ready(m);
    cmd_valid[m] = 1'b1;
    cmd_op[m] = MOP_PULSE;
    cmd_kind[m] = PK_RESET;
    cmd_mask[m] = range_mask(0, 3);
    cycle();
    idle_pins(m);
    pulse_en[m] = 1'b1;
    repeat (T_RESET + 1) cycle();
    pulse_en[m] = 1'b0;
    cycle();
    expect_violation(m, count_before, "pulse enable longer than the width");

    count_before = macro_errors(m);
    cmd_valid[m] = 1'b1;
    cmd_op[m] = MOP_PULSE;
    cmd_kind[m] = PK_RESET;
    cmd_mask[m] = range_mask(0, 3);
    cycle();
    idle_pins(m);
    pulse_en[m] = 1'b1;
    cycle();
    pulse_en[m] = 1'b0;
    cycle();
    expect_violation(m, count_before, "pulse enable shorter than the minimum");

    count_before = macro_errors(m);
    cmd_valid[m] = 1'b1;
    cmd_op[m] = MOP_PULSE;
    cmd_kind[m] = PK_SET;
    cmd_mask[m] = range_mask(0, 3);
    cycle();
    idle_pins(m);
    cycle();
    expect_violation(m, count_before, "pulse enable not raised after the pulse command");

    count_before = macro_errors(m);
    cmd_valid[m] = 1'b1;
    cmd_op[m] = MOP_SENSE;
    cmd_refs[m] = REFS_READ;
    cycle();
    idle_pins(m);
    cycle();
    pulse_en[m] = 1'b1;
    cycle();
    pulse_en[m] = 1'b0;
    expect_violation(m, count_before, "pulse enable during a sense");

    count_before = macro_errors(m);
    cmd_valid[m] = 1'b1;
    cmd_op[m] = MOP_SENSE;
    cmd_refs[m] = REFS_READ;
    cycle();
    idle_pins(m);
    cycle();
    power_down[m] = 1'b1;
    cycle();
    power_down[m] = 1'b0;
    expect_violation(m, count_before, "power-down during an operation");

    count_before  = macro_errors(m);
    power_down[m] = 1'b1;
    cycle();
    cycle();
    cmd_valid[m] = 1'b1;
    cmd_op[m] = MOP_SENSE;
    cycle();
    idle_pins(m);
    expect_violation(m, count_before, "command while powered down");

    count_before = macro_errors(m);
    cmd_valid[m] = 1'b1;
    cmd_op[m] = MOP_SENSE;
    cmd_row[m] = row_t'(ROWS);
    cycle();
    idle_pins(m);
    expect_violation(m, count_before, "row out of range");

    count_before = macro_errors(m);
    cmd_valid[m] = 1'b1;
    cmd_op[m] = MOP_PULSE;
    cmd_kind[m] = 2'd3;
    cycle();
    idle_pins(m);
    expect_violation(m, count_before, "pulse kind 3");

`ifdef VERILATOR
    $display("NOTE: X checks on the command pins are not exercised under Verilator (two-state)");
`else
    count_before = macro_errors(m);
    cmd_valid[m] = 1'b1;
    cmd_op[m] = MOP_SENSE;
    cmd_row[m] = 'x;
    cycle();
    idle_pins(m);
    expect_violation(m, count_before, "unknown row");

    count_before = macro_errors(m);
    cmd_valid[m] = 1'b1;
    cmd_op[m] = MOP_PULSE;
    cmd_kind[m] = PK_SET;
    cmd_mask[m] = 'x;
    cycle();
    idle_pins(m);
    expect_violation(m, count_before, "unknown mask");

    count_before = macro_errors(m);
    cmd_valid[m] = 1'bx;
    cycle();
    idle_pins(m);
    expect_violation(m, count_before, "unknown command valid");
`endif

    // a pulse cut short by a controller reset is counted, not flagged, when allowed
    g_macro[1].u_macro.set_abort_allowed(1'b1);
    g_macro[1].u_macro.load_row(500, uniform_line(LVL_SET));
    count_before = macro_errors(m);
    cmd_valid[m] = 1'b1;
    cmd_op[m] = MOP_PULSE;
    cmd_row[m] = 500;
    cmd_kind[m] = PK_RESET;
    cmd_mask[m] = '1;
    cycle();
    idle_pins(m);
    pulse_en[m] = 1'b1;
    cycle();
    pulse_en[m] = 1'b0;
    wait_ready(m);
    check(macro_errors(m) == count_before, "allowed abort flagged");
    check(g_macro[1].u_macro.aborted_pulses() == 1, "aborted pulse not counted");
    cut_cells = count_level(1, 500, 1, LVL_RESET);
    $display("pulse cut by the controller: %0d of %0d cells reset", cut_cells, CELLS);
    check(cut_cells > 100 && cut_cells < 192, "a cut pulse acts on about half its cells");
    g_macro[1].u_macro.set_abort_allowed(1'b0);

    // the model's own reset in mid-pulse cuts it as well, without a violation
    g_macro[1].u_macro.load_row(501, uniform_line(LVL_RESET));
    count_before = macro_errors(m);
    cmd_valid[m] = 1'b1;
    cmd_op[m] = MOP_PULSE;
    cmd_row[m] = 501;
    cmd_kind[m] = PK_SET;
    cmd_mask[m] = '1;
    cycle();
    idle_pins(m);
    pulse_en[m] = 1'b1;
    repeat (3) cycle();
    mac_rst_n   = 1'b0;
    pulse_en[m] = 1'b0;
    cycle();
    mac_rst_n = 1'b1;
    wait_ready(m);
    check(macro_errors(m) == count_before, "a reset in mid-pulse was flagged");
    cut_cells = count_level(1, 501, 1, LVL_SET);
    $display("pulse cut by the macro reset: %0d of %0d cells set", cut_cells, CELLS);
    check(cut_cells > 100 && cut_cells < 192, "a pulse cut by reset acts on about half its cells");

    g_macro[1].u_macro.set_expect_errors(1'b0);
  endtask

  // Current budget: grants on the level protocol
  task automatic request(input int c, input int units_wanted, input int minimum);
    req_units[c] = units_t'(units_wanted);
    req_min[c]   = units_t'(minimum);
  endtask

  task automatic test_budget_grants();
    int unsigned first_grants[2];
    int previous;
    bud_rst_n = 1'b1;
    req_units = '0;
    req_min   = '0;
    cycle();

    // single controller, greedy grant one cycle after the request
    request(0, 10, 4);
    check(grant[0] == 0, "grant in the request cycle");
    cycle();
    check(grant[0] == 10, $sformatf("grant %0d, expected 10", grant[0]));
    repeat (5) begin
      cycle();
      check(grant[0] == 10, "grant held");
    end
    request(0, 0, 0);
    check(grant[0] == 10, "grant fell in the cycle the request fell");
    cycle();
    check(grant[0] == 0, "grant not released the cycle after the request fell");

    // two controllers share the rest of the budget
    request(0, 40, 4);
    request(1, 40, 2);
    cycle();
    check(int'(grant[0]) + int'(grant[1]) == BUDGET, $sformatf(
          "grants %0d + %0d, expected the whole budget", grant[0], grant[1]));
    check(grant[0] != 0 && grant[1] != 0, "both controllers granted");
    request(0, 0, 0);
    request(1, 0, 0);
    cycle();
    cycle();

    // never below the minimum: budget 6 and two RESET minimums of 4
    u_budget.set_budget(6);
    request(0, 8, 4);
    request(1, 8, 4);
    cycle();
    check((grant[0] == 6) != (grant[1] == 6), "exactly one controller granted 6");
    check(grant[0] == 0 || grant[1] == 0, "a grant below the minimum");
    if (grant[0] != 0) request(0, 0, 0);
    else request(1, 0, 0);
    cycle();
    cycle();
    check(grant[0] == 6 || grant[1] == 6, "the waiting controller got the units");
    request(0, 0, 0);
    request(1, 0, 0);
    cycle();
    cycle();

    // round robin between two controllers that always want more than half
    u_budget.set_budget(10);
    first_grants[0] = u_budget.grants(0);
    first_grants[1] = u_budget.grants(1);
    for (int k = 0; k < 8; k++) begin
      int winner;
      request(0, 8, 4);
      request(1, 8, 4);
      cycle();
      winner = (grant[0] != 0) ? 0 : 1;
      check(grant[winner] == 8 && grant[1-winner] == 0, "one grant of 8");
      request(winner, 0, 0);
      cycle();
      cycle();
      check(grant[1-winner] == 8, "the other controller is next");
      request(1 - winner, 0, 0);
      cycle();
      cycle();
    end
    check(u_budget.grants(0) - first_grants[0] == 8 && u_budget.grants(1) - first_grants[1] == 8,
          $sformatf(
          "unfair grants: %0d and %0d",
          u_budget.grants(
              0
          ) - first_grants[0],
          u_budget.grants(
              1
          ) - first_grants[1]
          ));

    // when the loser withdraws, the next contest goes to the other controller
    previous = -1;
    for (int k = 0; k < 4; k++) begin
      int winner;
      request(0, 8, 4);
      request(1, 8, 4);
      cycle();
      winner = (grant[0] != 0) ? 0 : 1;
      check(winner != previous, "round robin did not alternate");
      previous = winner;
      request(0, 0, 0);
      request(1, 0, 0);
      cycle();
      cycle();
    end

    // minimum policy grants exactly the minimum
    u_budget.set_budget(BUDGET);
    u_budget.set_policy(1);
    request(0, 40, 4);
    request(1, 40, 2);
    cycle();
    check(grant[0] == 4 && grant[1] == 2, $sformatf(
          "minimum policy granted %0d and %0d", grant[0], grant[1]));
    request(0, 0, 0);
    request(1, 0, 0);
    cycle();
    cycle();
    u_budget.set_policy(0);

    // a waiting controller that does not fit holds back those behind it
    trio_req_units = '0;
    trio_req_min = '0;
    trio_req_units[0] = 6;
    trio_req_min[0] = 6;
    cycle();
    check(trio_grant[0] == 6, "first of three granted");
    trio_req_units[1] = 6;
    trio_req_min[1]   = 6;
    trio_req_units[2] = 2;
    trio_req_min[2]   = 2;
    repeat (3) begin
      cycle();
      check(trio_grant[1] == 0 && trio_grant[2] == 0,
            "a later controller overtook the waiting one");
    end
    trio_req_units[0] = 0;
    trio_req_min[0]   = 0;
    cycle();
    cycle();
    check(trio_grant[1] == 6 && trio_grant[2] == 2, $sformatf(
          "after release: %0d and %0d", trio_grant[1], trio_grant[2]));

    // a minimum above the whole budget blocks nobody
    trio_req_units = '0;
    trio_req_min   = '0;
    cycle();
    cycle();
    trio_req_units[0] = 20;
    trio_req_min[0]   = 20;
    trio_req_units[1] = 3;
    trio_req_min[1]   = 3;
    cycle();
    check(trio_grant[1] == 3, "an impossible request held back another controller");
    trio_req_units = '0;
    trio_req_min   = '0;
    cycle();
  endtask

  task automatic test_budget_checks();
    int unsigned count_before;
    u_budget.set_expect_errors(1'b1);

    // in_flight in flight above the grant
    count_before = u_budget.errors();
    request(0, 8, 4);
    cycle();
    cycle();
    check(grant[0] == 8, "grant for the overdraw test");
    pulse(0, 300, PK_RESET, range_mask(0, 2), T_RESET);
    check(u_budget.errors() == count_before + T_RESET, $sformatf(
          "overdraw flagged %0d times, expected %0d", u_budget.errors() - count_before, T_RESET));

    // total above the budget with every controller inside its grant
    count_before = u_budget.errors();
    u_budget.set_budget(4);
    pulse(0, 300, PK_RESET, range_mask(0, 1), T_RESET);
    check(u_budget.errors() == count_before + T_RESET, "total over the budget not flagged");
    u_budget.set_budget(BUDGET);

    // request changed while granted
    count_before = u_budget.errors();
    request(0, 6, 4);
    cycle();
    check(u_budget.errors() == count_before + 1, "request change while granted not flagged");
    request(0, 0, 0);
    cycle();
    cycle();

    // minimum above the request
    count_before = u_budget.errors();
    request(1, 2, 4);
    cycle();
    request(1, 0, 0);
    cycle();
    check(u_budget.errors() == count_before + 1, "minimum above request not flagged");

    // watchdog on a request that never fits
    count_before = u_budget.errors();
    u_budget.set_watchdog(10);
    request(1, 100, 100);
    repeat (20) cycle();
    request(1, 0, 0);
    cycle();
    check(u_budget.errors() == count_before + 1, "watchdog did not fire once");
    u_budget.set_watchdog(0);
    cycle();

    u_budget.set_expect_errors(1'b0);
  endtask

  // A protocol-correct controller: request, pulse in groups that fit the grant, release
  task automatic controller(input int c, input int jobs, input int max_cells, input bit reset_only);
    for (int job = 0; job < jobs; job++) begin
      pulse_kind_e kind;
      int cells;
      int weight;
      int done;
      int group;
      int guard;
      kind = reset_only ? PK_RESET : pulse_kind_e'(rnd() % 3);
      weight = WEIGHT[kind];
      cells = 1 + rnd() % max_cells;
      req_units[c] = units_t'((cells * weight > 128) ? 128 : cells * weight);
      req_min[c] = units_t'(weight);
      guard = 0;
      cycle();
      while (grant[c] == 0 && guard < 5000) begin
        cycle();
        guard++;
      end
      check(grant[c] != 0, $sformatf("controller %0d never granted", c));
      check(int'(grant[c]) >= weight, $sformatf("controller %0d granted below its minimum", c));
      done = 0;
      while (done < cells) begin
        group = int'(grant[c]) / weight;
        if (group > cells - done) group = cells - done;
        pulse(c, 400 + c, kind, range_mask(done, done + group - 1), width_of(kind));
        done += group;
      end
      req_units[c] = '0;
      req_min[c]   = '0;
      repeat (1 + rnd() % 4) cycle();
    end
  endtask

  task automatic test_budget_stress();
    int unsigned count_before;
    count_before = u_budget.errors();

    u_budget.set_budget(48);
    u_budget.set_policy(2);
    u_budget.set_watchdog(400);
    fork
      controller(0, 40, 60, 1'b0);
      controller(1, 40, 60, 1'b0);
    join
    $display("random policy: peak %0d units, grants %0d and %0d, longest waits %0d and %0d",
             u_budget.peak_in_flight(), u_budget.grants(0), u_budget.grants(1),
             u_budget.longest_wait(0), u_budget.longest_wait(1));

    // budget 6 with RESET weight 4 on both sides, the case of a grant below one cell
    u_budget.set_budget(6);
    u_budget.set_policy(0);
    fork
      controller(0, 20, 3, 1'b1);
      controller(1, 20, 3, 1'b1);
    join
    $display("budget 6, RESET only: peak %0d units, longest waits %0d and %0d",
             u_budget.peak_in_flight(), u_budget.longest_wait(0), u_budget.longest_wait(1));
    check(u_budget.errors() == count_before, "budget model flagged a protocol-correct run");
    u_budget.set_watchdog(0);
    u_budget.set_budget(BUDGET);
  endtask

  initial begin
    for (int m = 0; m < MACROS; m++) idle_pins(m);
    req_units = '0;
    req_min = '0;
    trio_req_units = '0;
    trio_req_min = '0;
    cycle();

    test_power_up();
    test_sense();
    test_pulses();
    test_spread();
    test_overshoot();
    test_stuck();
    test_stuck_set_drop();
    test_drift();
    test_raw_ber(1, 1.55e-3, 21);
    test_raw_ber(1, 1.0e-2, 22);
    test_power_down();
    test_instances();
    test_protocol();
    test_budget_grants();
    test_budget_checks();
    test_budget_stress();

    check(macro_errors(0) == 0, "macro0 flagged violations");
    if (failures == 0) begin
      $display("PASS tb_models: %0d checks", checks);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_models: %0d of %0d checks failed", failures, checks);
    end
  end

endmodule
