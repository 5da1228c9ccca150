// Line decoder: the front finishes clean lines in one cycle, and lines with a
// nonzero even syndrome queue for Berlekamp-Massey and then one of two Chien
// units, which take locators in turn. The decoded line waits in a context
// FIFO until its root search ends. Clean and corrected results share one
// output register, with a one-line holding register for the cycle they meet.
// Syndromes that cannot enter Berlekamp-Massey at once wait one cycle in a
// stage register before they are queued, so the zero check, which waits on the
// SEC-DED correction for the format, reaches only a few valid flops.
module lzf_line_dec
  import lzf_pkg::*;
  import lzf_bch_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  sense_res_t mp_sense_i,
    output logic       dec_arb_ready_o,
    output dec_res_t   dec_res_o,
    output logic       dec_idle_o
);

  localparam int unsigned CHIEN_UNITS = 2;
  localparam int unsigned COUNT_W = $clog2(SOLVER_LINES) + 1;

  typedef logic [COUNT_W-1:0] count_t;

  dec_res_t front_res;
  logic front_decode;
  logic front_solve;
  bch_syn_parts_t front_syn;
  seq_t seq_q;

  dec_ctx_t ctx_push;
  dec_ctx_t ctx_head;
  count_t ctx_count;
  bch_syn_parts_t syn_push;
  logic stage_valid_q;
  bch_syn_parts_t stage_q;
  logic stage_take;
  logic syn_push_valid;
  logic syn_valid;
  bch_syn_t syn_head;
  logic syn_pop;
  logic bm_ready;
  logic bm_early;
  logic bm_valid;
  bch_syn_t stage_syn;
  bch_syn_t bm_syn;
  logic syn_bypass;

  logic loc_valid;
  bch_loc_t loc;
  logic loc_take;
  logic [CHIEN_UNITS-1:0] chien_free;
  logic [CHIEN_UNITS-1:0] chien_load;
  logic [CHIEN_UNITS-1:0] chien_soon;
  bch_fix_t [CHIEN_UNITS-1:0] chien_fix;
  bch_fix_t fix;

  // Only the bound checker reads these
  // verilator lint_off UNUSEDSIGNAL
  logic ctx_push_ready;
  logic ctx_valid;
  logic syn_push_ready;
  count_t syn_count;
  seq_t ctx_head_seq;
  seq_t fix_seq;
  // verilator lint_on UNUSEDSIGNAL

  dec_res_t solve_res;
  logic hold_valid_q;
  dec_res_t hold_q;
  logic hold_load;
  dec_res_t out_d;
  logic out_load;
  dec_res_t out_q;
  logic active_q;
  count_t soon_count;

  // Front
  lzf_dec_front u_front (
      .mp_sense_i    (mp_sense_i),
      .front_res_o   (front_res),
      .front_decode_o(front_decode),
      .front_solve_o (front_solve),
      .front_syn_o   (front_syn)
  );

  // Solver line numbers, used to match each search result with its line
  lzf_reg #(
      .T(seq_t)
  ) u_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (front_solve),
      .d    (seq_q + 1'b1),
      .q    (seq_q)
  );

  always_comb begin
    ctx_push.seq        = seq_q;
    ctx_push.tag        = front_res.tag;
    ctx_push.odd_status = front_res.odd_status;
    ctx_push.fmt        = front_res.fmt;
    ctx_push.flags      = front_res.flags;
    ctx_push.data       = front_res.data;
    syn_push            = front_syn;
    syn_push.seq        = seq_q;
  end

  // Lines waiting for their even correction
  lzf_fifo #(
      .T    (dec_ctx_t),
      .DEPTH(SOLVER_LINES)
  ) u_ctx_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(front_solve),
      .push_ready(ctx_push_ready),
      .push_data (ctx_push),
      .pop_valid (ctx_valid),
      .pop_ready (fix.valid),
      .pop_data  (ctx_head),
      .count     (ctx_count)
  );

  // Stage in front of the queue
  // The stage loads on every decoded line, and only its valid flop waits for
  // the zero check. A staged line enters the solver or the queue in the next
  // cycle, and the queue has room because every staged line holds a context.
  assign syn_bypass = front_solve && !syn_valid && !stage_valid_q && bm_ready;
  assign stage_take = stage_valid_q && !syn_valid && bm_ready;
  assign syn_push_valid = stage_valid_q && !stage_take;

  lzf_reg #(
      .T(logic)
  ) u_stage_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (front_decode | stage_valid_q),
      .d    (front_solve & !syn_bypass),
      .q    (stage_valid_q)
  );

  lzf_reg #(
      .T(bch_syn_parts_t)
  ) u_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (front_decode),
      .d    (syn_push),
      .q    (stage_q)
  );

  assign stage_syn = bch_syn_join(stage_q);

  // Syndromes waiting for Berlekamp-Massey
  lzf_fifo #(
      .T    (bch_syn_t),
      .DEPTH(SOLVER_LINES)
  ) u_syn_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(syn_push_valid),
      .push_ready(syn_push_ready),
      .push_data (stage_syn),
      .pop_valid (syn_valid),
      .pop_ready (syn_pop),
      .pop_data  (syn_head),
      .count     (syn_count)
  );

  // Solver, oldest line first: queue, then stage, then the front directly
  assign bm_valid = syn_valid || stage_valid_q || front_solve;
  assign bm_early = syn_valid || stage_valid_q || front_decode;

  always_comb begin
    if (syn_valid) begin
      bm_syn = syn_head;
    end else if (stage_valid_q) begin
      bm_syn = stage_syn;
    end else begin
      bm_syn = bch_syn_join(syn_push);
    end
  end

  assign syn_pop = syn_valid && bm_ready;

  lzf_bch_bm u_bm (
      .clk        (clk),
      .rst_n      (rst_n),
      .syn_early_i(bm_early),
      .syn_valid_i(bm_valid),
      .syn_i      (bm_syn),
      .syn_ready_o(bm_ready),
      .loc_valid_o(loc_valid),
      .loc_o      (loc),
      .loc_take_i (loc_take)
  );

  assign loc_take = loc_valid && (|chien_free);
  assign chien_load[0] = loc_take && chien_free[0];
  assign chien_load[1] = loc_take && !chien_free[0];

  for (genvar u = 0; u < CHIEN_UNITS; u++) begin : g_chien
    lzf_bch_chien u_chien (
        .clk          (clk),
        .rst_n        (rst_n),
        .load_i       (chien_load[u]),
        .loc_i        (loc),
        .free_o       (chien_free[u]),
        .finish_soon_o(chien_soon[u]),
        .fix_o        (chien_fix[u])
    );
  end

  // Units finish at least two cycles apart
  assign fix = chien_fix[0].valid ? chien_fix[0] : chien_fix[1];
  assign fix_seq = fix.seq;
  assign ctx_head_seq = ctx_head.seq;

  // Even correction of the oldest waiting line
  always_comb begin
    solve_res.valid      = fix.valid;
    solve_res.tag        = ctx_head.tag;
    solve_res.odd_status = ctx_head.odd_status;
    solve_res.fmt        = ctx_head.fmt;
    solve_res.flags      = ctx_head.flags;
    solve_res.solved     = 1'b1;
    solve_res.data       = ctx_head.data;
    if (fix.accept) begin
      solve_res.even_status = HALF_CORR;
      solve_res.even_bits   = fix.len[2:0];
      for (int i = 0; i < DATA_CELLS; i++) begin
        solve_res.data[2*i] = ctx_head.data[2*i] ^ fix.flip[i];
      end
    end else begin
      solve_res.even_status = HALF_UNCORR;
      solve_res.even_bits   = '0;
    end
  end

  // Output register and holding register. A clean line goes out first when
  // both arrive together; the next arrival is at least two cycles later, so
  // the holding register is always empty again by then.
  always_comb begin
    hold_load = 1'b0;
    if (hold_valid_q) begin
      out_d = hold_q;
    end else if (front_res.valid) begin
      out_d = front_res;
      hold_load = solve_res.valid;
    end else begin
      out_d = solve_res;
    end
  end

  assign out_load = hold_valid_q || front_res.valid || solve_res.valid;

  lzf_reg #(
      .T(logic)
  ) u_hold_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (hold_load | hold_valid_q),
      .d    (hold_load),
      .q    (hold_valid_q)
  );

  lzf_reg #(
      .T(dec_res_t)
  ) u_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (hold_load),
      .d    (solve_res),
      .q    (hold_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_out_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (out_load | out_q.valid),
      .d    (out_d.valid),
      .q    (out_q.valid)
  );

  lzf_reg #(
      .T(logic [$bits(dec_res_t)-2:0])
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (out_load),
      .d    (out_d[$bits(dec_res_t)-2:0]),
      .q    (out_q[$bits(dec_res_t)-2:0])
  );

  assign dec_res_o = out_q;

  // Room for a sense decided now. One earlier sense may still be on its way,
  // and the new one lands no earlier than tSENSE + 3 >= 5 cycles from now, by
  // when every unit that reports finish_soon has freed its line. At t=4 this
  // is what paces the arbiter to the 9.5-cycle rate of the two search units.
  // The units give only two cycles of notice, the least that never holds a
  // t=2 stream, because any earlier notice lets lines in only to wait longer
  // for a search unit and so lengthens the latency under load.
  always_comb begin
    soon_count = '0;
    for (int u = 0; u < CHIEN_UNITS; u++) begin
      soon_count += count_t'(chien_soon[u]);
    end
  end

  lzf_reg #(
      .T(logic)
  ) u_active (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (!active_q),
      .d    (1'b1),
      .q    (active_q)
  );

  assign dec_arb_ready_o = active_q && (ctx_count <= count_t'(SOLVER_LINES - 2) + soon_count);

  assign dec_idle_o = (ctx_count == '0) && !hold_valid_q && !out_q.valid;

endmodule
