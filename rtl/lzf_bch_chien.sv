// Chien search unit: evaluates the error locator at alpha^-i for 16 positions
// a cycle (18 cycles over the 274 positions of t=2, 19 over the 292 of t=4),
// counts the roots and keeps the data positions that need flipping. A new
// locator can be loaded in the last search cycle, and the result of the line
// before is presented in the cycle after it, beside the new search.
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
  localparam int unsigned SOON_STEPS = 3;
  localparam int unsigned POS_W = 9;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned FLIP_GROUPS = (DATA_CELLS + LANES - 1) / LANES;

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
  logic [DATA_CELLS-1:0] flip_q;
  logic done_q;
  len_t result_len_q;
  logic result_t4_q;
  seq_t result_seq_q;

  step_t last_step;
  logic last;
  logic [POS_W-1:0] length;
  lanes_t root;
  logic [COUNT_W-1:0] root_count;
  len_t count_d;
  gf_t [TERMS-1:0] term_d;
  len_t limit;

  assign last_step = t4_q ? step_t'(LAST_STEP_T4) : step_t'(LAST_STEP_T2);
  assign last = busy_q && (step_q == last_step);
  assign length = t4_q ? POS_W'(BCH_N_T4) : POS_W'(BCH_N_T2);
  assign free_o = !busy_q || (step_q == last_step);
  assign finish_soon_o = done_q || (busy_q && (step_q + step_t'(SOON_STEPS) >= last_step));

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

  // Roots never exceed the locator degree, so the sum stays small
  assign count_d = ((step_q == '0) ? len_t'(0) : count_q) + len_t'(root_count);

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

  // Result of the line that just finished
  lzf_reg #(
      .T(logic)
  ) u_done (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (last | done_q),
      .d    (last),
      .q    (done_q)
  );

  lzf_reg #(
      .T(logic [LEN_W+SEQ_W:0])
  ) u_result (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (last),
      .d    ({t4_q, len_q, seq_q}),
      .q    ({result_t4_q, result_len_q, result_seq_q})
  );

  assign limit = result_t4_q ? len_t'(BCH_T_MAX) : len_t'(BCH_T_MAX / 2);

  always_comb begin
    fix_o.valid  = done_q;
    fix_o.seq    = result_seq_q;
    fix_o.accept = (count_q == result_len_q) && (result_len_q <= limit);
    fix_o.len    = result_len_q;
    fix_o.flip   = flip_q;
  end

endmodule
