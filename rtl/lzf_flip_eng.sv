// Subblock flip engine: picks the flip flags of a line from its first write.
//
// We compare the target levels with the last verify of the first write. A data cell that is off
// target on either verify sense is stuck, and we judge it by the sense that disagrees, as the
// residual count does. Inverting a subblock's even bits inverts the even bit of every target
// there and keeps the odd bit, so a stuck cell with a wrong even bit now would be right after the
// flip, and one with a right even bit would be wrong. Subblock j is flipped when more of its stuck
// cells have a wrong even bit now than after the flip. A cell that reads at its old target is not
// stuck and does not count, even when it turns out to be stuck at that level after the flip.
module lzf_flip_eng
  import lzf_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    pv_flip_start_i,
    input  levels_t pv_flip_target_i,
    input  levels_t pv_flip_verify_lo_i,
    input  levels_t pv_flip_verify_hi_i,
    output logic    flip_pv_valid_o,
    output flags_t  flip_pv_flags_o
);

  localparam int unsigned SUB_COUNT_W = $clog2(SUBBLOCK_CELLS + 1);

  typedef logic [DATA_CELLS-1:0] data_mask_t;
  typedef logic [SUB_COUNT_W-1:0] sub_count_t;
  typedef sub_count_t [FLAGS-1:0] sub_counts_t;

  // Stage 1: per-cell even-bit verdicts
  data_mask_t wrong_now;
  data_mask_t wrong_after;
  data_mask_t wrong_now_s1;
  data_mask_t wrong_after_s1;
  logic valid_s1;

  always_comb begin
    for (int i = 0; i < DATA_CELLS; i++) begin
      logic [LEVEL_W-1:0] target;
      logic [LEVEL_W-1:0] level_lo;
      logic [LEVEL_W-1:0] level_hi;
      logic [LEVEL_W-1:0] level_seen;
      logic stuck;
      logic even_wrong;

      target = pv_flip_target_i[LEVEL_W*i+:LEVEL_W];
      level_lo = pv_flip_verify_lo_i[LEVEL_W*i+:LEVEL_W];
      level_hi = pv_flip_verify_hi_i[LEVEL_W*i+:LEVEL_W];
      level_seen = (level_lo != target) ? level_lo : level_hi;
      stuck = (level_lo != target) || (level_hi != target);
      even_wrong = (level_seen[1] ^ level_seen[0]) != (target[1] ^ target[0]);

      wrong_now[i] = stuck && even_wrong;
      wrong_after[i] = stuck && !even_wrong;
    end
  end

  lzf_reg #(
      .T(data_mask_t)
  ) u_wrong_now_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pv_flip_start_i),
      .d    (wrong_now),
      .q    (wrong_now_s1)
  );

  lzf_reg #(
      .T(data_mask_t)
  ) u_wrong_after_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pv_flip_start_i),
      .d    (wrong_after),
      .q    (wrong_after_s1)
  );

  lzf_reg #(
      .T(logic)
  ) u_valid_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pv_flip_start_i | valid_s1),
      .d    (pv_flip_start_i),
      .q    (valid_s1)
  );

  // Stage 2: per-subblock counts
  sub_counts_t now_counts;
  sub_counts_t after_counts;
  sub_counts_t now_counts_s2;
  sub_counts_t after_counts_s2;
  logic valid_s2;

  always_comb begin
    for (int j = 0; j < FLAGS; j++) begin
      now_counts[j]   = '0;
      after_counts[j] = '0;
      for (int b = 0; b < SUBBLOCK_CELLS; b++) begin
        now_counts[j]   = now_counts[j] + sub_count_t'(wrong_now_s1[SUBBLOCK_CELLS*j+b]);
        after_counts[j] = after_counts[j] + sub_count_t'(wrong_after_s1[SUBBLOCK_CELLS*j+b]);
      end
    end
  end

  lzf_reg #(
      .T(sub_counts_t)
  ) u_now_counts_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_s1),
      .d    (now_counts),
      .q    (now_counts_s2)
  );

  lzf_reg #(
      .T(sub_counts_t)
  ) u_after_counts_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_s1),
      .d    (after_counts),
      .q    (after_counts_s2)
  );

  lzf_reg #(
      .T(logic)
  ) u_valid_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_s1 | valid_s2),
      .d    (valid_s1),
      .q    (valid_s2)
  );

  // Stage 3: compare
  flags_t flags;

  always_comb begin
    for (int j = 0; j < FLAGS; j++) begin
      flags[j] = now_counts_s2[j] > after_counts_s2[j];
    end
  end

  lzf_reg #(
      .T(flags_t)
  ) u_flags (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_s2),
      .d    (flags),
      .q    (flip_pv_flags_o)
  );

  lzf_reg #(
      .T(logic)
  ) u_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_s2 | flip_pv_valid_o),
      .d    (valid_s2),
      .q    (flip_pv_valid_o)
  );

  // Check cells carry no data bits and are never flipped
  logic unused_check_cells;
  assign unused_check_cells = ^{
      pv_flip_target_i[LEVELS_W-1:LEVEL_W*DATA_CELLS],
      pv_flip_verify_lo_i[LEVELS_W-1:LEVEL_W*DATA_CELLS],
      pv_flip_verify_hi_i[LEVELS_W-1:LEVEL_W*DATA_CELLS]
  };

endmodule
