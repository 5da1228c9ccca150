// Checker bound to lzf_line_dec
module lzf_codec_chk
  import lzf_pkg::*;
  import lzf_bch_pkg::*;
  import lzf_codec_tables_pkg::*;
#(
    parameter int unsigned COUNT_W = 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input sense_res_t               mp_sense_i,
    input logic                     dec_arb_ready_o,
    input dec_res_t                 dec_res_o,
    input logic                     dec_idle_o,
    input dec_res_t                 front_res,
    input logic                     front_solve,
    input logic                     ctx_push_ready,
    input logic                     syn_push_ready,
    input logic                     syn_bypass,
    input logic                     stage_valid_q,
    input logic                     syn_push_valid,
    input logic                     ctx_valid,
    input seq_t                     ctx_head_seq,
    input logic       [COUNT_W-1:0] ctx_count,
    input logic       [COUNT_W-1:0] syn_count,
    input logic                     bm_early,
    input logic                     bm_valid,
    input logic                     bm_ready,
    input logic                     bm_t4,
    input logic                     loc_valid,
    input logic                     loc_take,
    input logic                     loc_t4,
    input logic       [        1:0] chien_free,
    input logic       [        1:0] chien_load,
    input logic       [        1:0] chien_soon,
    input logic       [        1:0] chien_done,
    input logic                     fix_valid,
    input seq_t                     fix_seq,
    input logic                     solve_valid,
    input logic                     hold_valid_q
);

  localparam int unsigned BM_CYCLES_T2 = 2 * (BCH_T_MAX / 2) - 1;
  localparam int unsigned BM_CYCLES_T4 = 2 * BCH_T_MAX - 1;
  localparam int unsigned CHIEN_CYCLES_T2 = (BCH_N_T2 + CHIEN_LANES - 1) / CHIEN_LANES;
  localparam int unsigned CHIEN_CYCLES_T4 = (BCH_N_T4 + CHIEN_LANES - 1) / CHIEN_LANES;
  localparam int unsigned SOON_CYCLES = CHIEN_SOON_CYCLES;
  // A sense decided with the credit lands at least tSENSE + 3 cycles later
  // (tSENSE >= 2), and the context FIFO frees its entry the cycle after a pop
  localparam int unsigned T_SENSE_MIN = 2;
  localparam int unsigned SOON_LIMIT = T_SENSE_MIN + 3 - 1;

  // The first sampled edge can precede any reset edge in a run from a random start
  bit first_edge_seen_q = 1'b0;

  always @(posedge clk) first_edge_seen_q <= 1'b1;

  int unsigned failures = 0;
  logic decode;
  logic bm_load;

  assign decode  = mp_sense_i.valid && (mp_sense_i.tag.src != SRC_VERIFY);
  assign bm_load = bm_valid && bm_ready;

  // Arbiter pacing the decoder relies on
  a_sense_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) decode |=> !decode [* 2])
  else begin
    failures++;
    $error("decoded senses closer than three cycles");
  end

  a_ready_in_reset :
  assert property (@(posedge clk) first_edge_seen_q && !rst_n |-> !dec_arb_ready_o)
  else begin
    failures++;
    $error("decoder ready during reset");
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dec_arb_ready_o, dec_res_o.valid, dec_idle_o}
  ))
  else begin
    failures++;
    $error("decoder control unknown");
  end

  // No line lost on the way to the solver
  a_ctx_room :
  assert property (@(posedge clk) disable iff (!rst_n) front_solve |-> ctx_push_ready)
  else begin
    failures++;
    $error("solver line with the context FIFO full");
  end

  a_syn_room :
  assert property (@(posedge clk) disable iff (!rst_n) syn_push_valid |-> syn_push_ready)
  else begin
    failures++;
    $error("staged line with the syndrome FIFO full");
  end

  a_syn_behind_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      (syn_count + COUNT_W'(stage_valid_q)) <= ctx_count)
  else begin
    failures++;
    $error("more syndromes than waiting lines");
  end

  // A solver line either enters BM from the front or waits one cycle in the stage
  a_stage_or_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) front_solve |=> (stage_valid_q != $past(
      syn_bypass
  )))
  else begin
    failures++;
    $error("solver line neither staged nor taken by BM");
  end

  a_bm_early :
  assert property (@(posedge clk) disable iff (!rst_n) bm_valid |-> bm_early)
  else begin
    failures++;
    $error("BM offered a line without its early load");
  end

  a_one_path :
  assert property (@(posedge clk) disable iff (!rst_n) !(front_res.valid && front_solve))
  else begin
    failures++;
    $error("line took both paths");
  end

  // Berlekamp-Massey takes t iterations of two cycles, less the first
  // discrepancy cycle, which is loaded with the syndromes
  a_bm_cycles_t2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bm_load && !bm_t4) |-> ##BM_CYCLES_T2 (loc_valid && !loc_t4))
  else begin
    failures++;
    $error("BM t=2 not done in %0d cycles", BM_CYCLES_T2);
  end

  a_bm_cycles_t4 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bm_load && bm_t4) |-> ##BM_CYCLES_T4 (loc_valid && loc_t4))
  else begin
    failures++;
    $error("BM t=4 not done in %0d cycles", BM_CYCLES_T4);
  end

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) loc_take |-> loc_valid)
  else begin
    failures++;
    $error("locator taken while BM busy");
  end

  // Chien units
  for (genvar u = 0; u < 2; u++) begin : g_unit
    a_load_free :
    assert property (@(posedge clk) disable iff (!rst_n) chien_load[u] |-> chien_free[u])
    else begin
      failures++;
      $error("Chien unit %0d loaded while busy", u);
    end

    a_chien_cycles_t2 :
    assert property (@(posedge clk) disable iff (!rst_n)
        (chien_load[u] && !loc_t4) |-> ##CHIEN_CYCLES_T2 chien_done[u])
    else begin
      failures++;
      $error("Chien unit %0d t=2 not done in time", u);
    end

    a_chien_cycles_t4 :
    assert property (@(posedge clk) disable iff (!rst_n)
        (chien_load[u] && loc_t4) |-> ##CHIEN_CYCLES_T4 chien_done[u])
    else begin
      failures++;
      $error("Chien unit %0d t=4 not done in time", u);
    end

    a_soon_before_done :
    assert property (@(posedge clk) disable iff (!rst_n) chien_done[u] |-> $past(
        chien_soon[u], SOON_CYCLES
    ))
    else begin
      failures++;
      $error("Chien unit %0d finished without notice", u);
    end

    a_soon_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        chien_soon[u] |-> ##[0:SOON_LIMIT] chien_done[u])
    else begin
      failures++;
      $error("Chien unit %0d reported finish_soon more than %0d cycles ahead", u, SOON_LIMIT);
    end
  end

  a_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(chien_load[0] && chien_load[1]))
  else begin
    failures++;
    $error("both Chien units loaded at once");
  end

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(chien_done[0] && chien_done[1]))
  else begin
    failures++;
    $error("both Chien units done at once");
  end

  // Search results leave in line order
  a_fix_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_valid |-> (ctx_valid && (ctx_head_seq == fix_seq)))
  else begin
    failures++;
    $error("search result does not belong to the oldest waiting line");
  end

  // Holding register: filled only when clean and corrected lines meet, and
  // empty again before anything else arrives
  a_hold_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid_q |-> (!front_res.valid && !solve_valid))
  else begin
    failures++;
    $error("holding register overflow");
  end

  a_hold_once :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid_q |=> !hold_valid_q)
  else begin
    failures++;
    $error("holding register held two cycles");
  end

  a_clean_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_res.valid |=> (dec_res_o.valid && !dec_res_o.solved))
  else begin
    failures++;
    $error("clean line not out in one cycle");
  end

  a_solved_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      solve_valid |=> (dec_res_o.valid && (dec_res_o.solved || hold_valid_q)))
  else begin
    failures++;
    $error("corrected line lost");
  end

  a_hold_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid_q |=> (dec_res_o.valid && dec_res_o.solved))
  else begin
    failures++;
    $error("held line lost");
  end

  // Statuses
  a_status_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_res_o.valid |-> (dec_res_o.odd_status != 2'd3) && (dec_res_o.even_status != 2'd3))
  else begin
    failures++;
    $error("status out of range");
  end

  a_solved_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_res_o.valid |-> (dec_res_o.solved == (dec_res_o.even_status != HALF_CLEAN)))
  else begin
    failures++;
    $error("solved flag and even status disagree");
  end

  a_even_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_res_o.valid && (dec_res_o.even_status != HALF_CORR)) |-> (dec_res_o.even_bits == 0))
  else begin
    failures++;
    $error("bit count without a correction");
  end

  a_even_bits_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_res_o.valid && (dec_res_o.even_status == HALF_CORR)) |->
      (dec_res_o.even_bits != 0)
      && (32'(dec_res_o.even_bits) <= ((dec_res_o.fmt == FMT_T4) ? BCH_T_MAX : BCH_T_MAX / 2)))
  else begin
    failures++;
    $error("bit count over the code strength");
  end

  a_no_verify_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_res_o.valid |-> (dec_res_o.tag.src != SRC_VERIFY))
  else begin
    failures++;
    $error("verify sense decoded");
  end

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_idle_o |-> (ctx_count == 0) && !hold_valid_q)
  else begin
    failures++;
    $error("idle with lines inside");
  end

endmodule
