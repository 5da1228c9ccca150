// Inversionless Berlekamp-Massey for the binary BCH code. Binary syndromes
// make every second discrepancy zero, so each iteration takes one odd
// syndrome: a discrepancy cycle, then an update cycle for Lambda, B, gamma and
// L. It runs t iterations, and since Lambda starts at 1 the first discrepancy
// is S1 itself, so we load it with the syndromes and skip that cycle (3 or 7
// cycles in all). A root search unit can take the locator straight from the
// last update cycle, otherwise it is held here.
//
// The datapath loads on syn_early_i, which the wrapper raises for every decoded
// line before its zero check settles, and only syn_valid_i starts a run. An
// early load of a clean line therefore changes registers that nothing reads.
module lzf_bch_bm
  import lzf_pkg::*;
  import lzf_bch_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     syn_early_i,
    input  logic     syn_valid_i,
    input  bch_syn_t syn_i,
    output logic     syn_ready_o,
    output logic     loc_valid_o,
    output bch_loc_t loc_o,
    input  logic     loc_take_i
);

  localparam int unsigned ITER_W = 2;
  localparam int unsigned WINDOW = 11;
  localparam int unsigned WINDOW_HEAD = 4;
  localparam int unsigned B_TERMS = LOC_TERMS - 1;

  typedef logic [ITER_W-1:0] iter_t;

  logic load;
  logic load_data;
  logic run_q;
  logic done_q;
  logic phase_q;
  iter_t iter_q;
  logic t4_q;
  seq_t seq_q;
  gf_t [LOC_TERMS-1:0] lambda_q;
  gf_t [B_TERMS-1:0] b_q;
  gf_t gamma_q;
  gf_t delta_q;
  len_t len_q;
  gf_t [WINDOW-1:0] window_q;

  logic last_iter;
  logic finish;
  logic update;
  gf_t [LOC_TERMS-1:0] product;
  gf_t [B_TERMS-1:0] b_product;
  gf_t delta;
  gf_t [LOC_TERMS-1:0] lambda_update;
  len_t len_update;
  gf_t [LOC_TERMS-1:0] lambda_d;
  gf_t [B_TERMS-1:0] b_d;
  gf_t gamma_d;
  gf_t delta_d;
  len_t len_d;
  gf_t [WINDOW-1:0] window_d;
  logic phase_d;
  iter_t iter_d;

  assign syn_ready_o = (!run_q && !done_q) || ((done_q || finish) && loc_take_i);
  assign load = syn_valid_i && syn_ready_o;
  assign load_data = syn_early_i && syn_ready_o;
  assign last_iter = (iter_q == (t4_q ? iter_t'(BCH_T_MAX - 1) : iter_t'(BCH_T_MAX / 2 - 1)));
  assign finish = run_q && phase_q && last_iter;

  // Shared multipliers: Lambda times the syndrome window, then times gamma
  always_comb begin
    for (int i = 0; i < LOC_TERMS; i++) begin
      product[i] = gf_mul(lambda_q[i], phase_q ? gamma_q : window_q[WINDOW_HEAD-i]);
    end
    for (int i = 0; i < B_TERMS; i++) begin
      b_product[i] = gf_mul(delta_q, b_q[i]);
    end
    delta = '0;
    for (int i = 0; i < LOC_TERMS; i++) begin
      delta ^= product[i];
    end
  end

  assign update = (delta_q != '0) && (len_q <= len_t'(iter_q));

  // Result of the update cycle
  always_comb begin
    lambda_update[0] = product[0];
    for (int i = 1; i < LOC_TERMS; i++) begin
      lambda_update[i] = product[i] ^ b_product[i-1];
    end
    len_update = update ? len_t'(2 * iter_q + 1) - len_q : len_q;
  end

  // Next state
  always_comb begin
    lambda_d = lambda_q;
    b_d = b_q;
    gamma_d = gamma_q;
    len_d = len_q;
    window_d = window_q;
    phase_d = !phase_q;
    iter_d = iter_q;

    if (load_data) begin
      lambda_d = '0;
      lambda_d[0] = gf_t'(1);
      b_d = '0;
      b_d[0] = gf_t'(1);
      gamma_d = gf_t'(1);
      len_d = '0;
      window_d = '0;
      window_d[WINDOW_HEAD+0] = syn_i.s1;
      window_d[WINDOW_HEAD+1] = gf_square(syn_i.s1);
      window_d[WINDOW_HEAD+2] = syn_i.s3;
      window_d[WINDOW_HEAD+3] = gf_square(gf_square(syn_i.s1));
      window_d[WINDOW_HEAD+4] = syn_i.s5;
      window_d[WINDOW_HEAD+5] = gf_square(syn_i.s3);
      window_d[WINDOW_HEAD+6] = syn_i.s7;
      phase_d = 1'b1;
      iter_d = '0;
    end else if (phase_q) begin
      lambda_d = lambda_update;
      len_d = len_update;
      if (update) begin
        b_d[0] = '0;
        for (int i = 1; i < B_TERMS; i++) begin
          b_d[i] = lambda_q[i-1];
        end
        gamma_d = delta_q;
      end else begin
        b_d[0] = '0;
        b_d[1] = '0;
        for (int i = 2; i < B_TERMS; i++) begin
          b_d[i] = b_q[i-2];
        end
      end
      window_d = window_q >> (2 * GF_M);
      iter_d   = iter_q + 1'b1;
    end
  end

  // Control
  lzf_reg #(
      .T(logic)
  ) u_run (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load | finish),
      .d    (load),
      .q    (run_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_done (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (finish | loc_take_i),
      .d    (finish & !loc_take_i),
      .q    (done_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_phase (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_data | run_q),
      .d    (phase_d),
      .q    (phase_q)
  );

  lzf_reg #(
      .T(iter_t)
  ) u_iter (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_data | run_q),
      .d    (iter_d),
      .q    (iter_q)
  );

  lzf_reg #(
      .T(logic [SEQ_W:0])
  ) u_line (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_data),
      .d    ({syn_i.t4, syn_i.seq}),
      .q    ({t4_q, seq_q})
  );

  // Datapath
  assign delta_d = load_data ? syn_i.s1 : delta;

  lzf_reg #(
      .T(gf_t[WINDOW-1:0])
  ) u_window (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_data | (run_q & phase_q)),
      .d    (window_d),
      .q    (window_q)
  );

  lzf_reg #(
      .T(gf_t)
  ) u_delta (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_data | (run_q & !phase_q)),
      .d    (delta_d),
      .q    (delta_q)
  );

  lzf_reg #(
      .T(gf_t[LOC_TERMS-1:0])
  ) u_lambda (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_data | (run_q & phase_q)),
      .d    (lambda_d),
      .q    (lambda_q)
  );

  lzf_reg #(
      .T(gf_t[B_TERMS-1:0])
  ) u_b (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_data | (run_q & phase_q)),
      .d    (b_d),
      .q    (b_q)
  );

  lzf_reg #(
      .T(gf_t)
  ) u_gamma (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_data | (run_q & phase_q)),
      .d    (gamma_d),
      .q    (gamma_q)
  );

  lzf_reg #(
      .T(len_t)
  ) u_len (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_data | (run_q & phase_q)),
      .d    (len_d),
      .q    (len_q)
  );

  assign loc_valid_o = done_q | finish;

  always_comb begin
    loc_o.t4     = t4_q;
    loc_o.seq    = seq_q;
    loc_o.len    = done_q ? len_q : len_update;
    loc_o.lambda = done_q ? lambda_q : lambda_update;
  end

endmodule
