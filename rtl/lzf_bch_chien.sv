// Chien search unit: evaluates the error locator at alpha^-i for 16 positions
// a cycle (18 cycles over the 274 positions of t=2, 19 over the 292 of t=4),
// counts the roots and keeps the data positions that need flipping. The result
// is presented in the last search cycle, in which a new locator can be loaded.
// Two units taking lines in turn keep up with one corrected line every 9
// cycles at t=2. At t=4 they manage one line every 9.5 cycles, and the
// decoder credit paces the arbiter to that rate.
module lzf_bch_chien
  import lzf_pkg::*;
  import lzf_bch_pkg::*;
  import lzf_codec_tables_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     load_i,
    input  bch_loc_t loc_i,
    output logic     free_o,
    output logic     finish_soon_o,
    output bch_fix_t fix_o
);

  localparam int unsigned STEP_W = 5;
  localparam int unsigned TERMS = CHIEN_TERMS;
  localparam int unsigned LANES = CHIEN_LANES;
  localparam int unsigned LAST_STEP_T2 = (BCH_N_T2 + LANES - 1) / LANES - 1;
  localparam int unsigned LAST_STEP_T4 = (BCH_N_T4 + LANES - 1) / LANES - 1;
  localparam int unsigned SOON_STEPS = CHIEN_SOON_CYCLES;
  localparam int unsigned POS_W = 9;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned FLIP_GROUPS = (DATA_CELLS + LANES - 1) / LANES;
  localparam int unsigned LAST_LANES_T2 = BCH_N_T2 - LAST_STEP_T2 * LANES;
  localparam int unsigned LAST_LANES_T4 = BCH_N_T4 - LAST_STEP_T4 * LANES;
  localparam int unsigned LAST_LANES =
      (LAST_LANES_T4 > LAST_LANES_T2) ? LAST_LANES_T4 : LAST_LANES_T2;
  localparam int unsigned LAST_COUNT_W = $clog2(LAST_LANES + 1);

  typedef logic [STEP_W-1:0] step_t;
  typedef logic [LANES-1:0] lanes_t;

  logic busy_q;
  step_t step_q;
  logic t4_q;
  len_t len_q;
  seq_t seq_q;
  gf_t lambda0_q;
  gf_t [TERMS-1:0] term_q;
  len_t count_q;
  len_t step_roots_q;
  logic [DATA_CELLS-1:0] flip_q;

  step_t last_step;
  logic last;
  logic [POS_W-1:0] length;
  lanes_t root;
  logic [COUNT_W-1:0] root_count;
  len_t count_d;
  gf_t [TERMS-1:0] term_d;
  logic [LAST_COUNT_W-1:0] last_count;
  len_t missing;
  len_t limit;

  assign last_step = t4_q ? step_t'(LAST_STEP_T4) : step_t'(LAST_STEP_T2);
  assign last = busy_q && (step_q == last_step);
  assign length = t4_q ? POS_W'(BCH_N_T4) : POS_W'(BCH_N_T2);
  assign free_o = !busy_q || (step_q == last_step);
  assign finish_soon_o = busy_q && (step_q + step_t'(SOON_STEPS) >= last_step);

  // The accept check below needs a last step without data positions
  if (LAST_STEP_T2 < FLIP_GROUPS) begin : g_last_step_check
    $error("last search step holds data positions");
  end

  // Lanes
  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      gf_t value;
      value = lambda0_q;
      for (int k = 0; k < TERMS; k++) begin
        value ^= gf_mul(term_q[k], CHIEN_LANE_CONST[TERMS*p+k]);
      end
      root[p] = (value == '0) && ((POS_W'(step_q) * POS_W'(LANES) + POS_W'(p)) < length);
    end
  end

  always_comb begin
    root_count = '0;
    for (int p = 0; p < LANES; p++) begin
      root_count += COUNT_W'(root[p]);
    end
  end

  // Roots of a step are added in the next step, so the adder starts at flops.
  // At step s the count holds steps 0 to s-2 and step_roots_q step s-1. Roots
  // never exceed the locator degree, so the sum stays small.
  assign count_d = (step_q == '0) ? len_t'(0) : count_q + step_roots_q;

  always_comb begin
    for (int k = 0; k < TERMS; k++) begin
      term_d[k] = load_i ? loc_i.lambda[k+1] : gf_mul(term_q[k], CHIEN_STEP_CONST[k]);
    end
  end

  // Search state
  lzf_reg #(
      .T(logic)
  ) u_busy (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_i | last),
      .d    (load_i),
      .q    (busy_q)
  );

  lzf_reg #(
      .T(step_t)
  ) u_step (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_i | busy_q),
      .d    (load_i ? step_t'(0) : step_q + 1'b1),
      .q    (step_q)
  );

  lzf_reg #(
      .T(logic [LEN_W+SEQ_W:0])
  ) u_line (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_i),
      .d    ({loc_i.t4, loc_i.len, loc_i.seq}),
      .q    ({t4_q, len_q, seq_q})
  );

  lzf_reg #(
      .T(gf_t)
  ) u_lambda0 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_i),
      .d    (loc_i.lambda[0]),
      .q    (lambda0_q)
  );

  lzf_reg #(
      .T(gf_t[TERMS-1:0])
  ) u_term (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_i | busy_q),
      .d    (term_d),
      .q    (term_q)
  );

  lzf_reg #(
      .T(len_t)
  ) u_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (busy_q),
      .d    (count_d),
      .q    (count_q)
  );

  lzf_reg #(
      .T(len_t)
  ) u_step_roots (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (busy_q),
      .d    (len_t'(root_count)),
      .q    (step_roots_q)
  );

  // Data positions to flip, one group of lanes per search step
  for (genvar g = 0; g < FLIP_GROUPS; g++) begin : g_flip
    localparam int unsigned FIRST = g * LANES;
    localparam int unsigned WIDTH = (DATA_CELLS - FIRST < LANES) ? DATA_CELLS - FIRST : LANES;

    lzf_reg #(
        .T(logic [WIDTH-1:0])
    ) u_flip (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (busy_q && (step_q == step_t'(g))),
        .d    (root[WIDTH-1:0]),
        .q    (flip_q[FIRST+:WIDTH])
    );
  end

  // Result in the last search cycle. Its few lanes only hold check bits, so
  // the flips are complete, and we compare their roots with the roots still
  // missing from the earlier steps, which come straight from registers. This
  // keeps the count adder off the path into the decoder output register. A
  // count above the length wraps missing past any root count, so that line is
  // still refused.
  always_comb begin
    last_count = '0;
    for (int p = 0; p < LAST_LANES; p++) begin
      last_count += LAST_COUNT_W'(root[p]);
    end
  end

  assign missing = len_q - count_q - step_roots_q;
  assign limit   = t4_q ? len_t'(BCH_T_MAX) : len_t'(BCH_T_MAX / 2);

  always_comb begin
    fix_o.valid  = last;
    fix_o.seq    = seq_q;
    fix_o.accept = (len_t'(last_count) == missing) && (len_q <= limit);
    fix_o.len    = len_q;
    fix_o.flip   = flip_q;
  end

endmodule
