// Population count in two pipeline stages: chunk counts, then their sum
module lzf_pv_popcount #(
    parameter int unsigned WIDTH   = 292,
    parameter int unsigned CHUNK   = 16,
    parameter int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               valid_i,
    input  logic [  WIDTH-1:0] bits_i,
    output logic               valid_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned CHUNKS = (WIDTH + CHUNK - 1) / CHUNK;
  localparam int unsigned PADDED_W = CHUNKS * CHUNK;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK + 1);

  typedef logic [CHUNK_COUNT_W-1:0] chunk_count_t;
  typedef chunk_count_t [CHUNKS-1:0] chunk_counts_t;

  logic [PADDED_W-1:0] bits_padded;
  chunk_counts_t chunk_counts;
  chunk_counts_t chunk_counts_s1;
  logic valid_s1;
  logic [COUNT_W-1:0] total;

  assign bits_padded = PADDED_W'(bits_i);

  // Stage 1: chunk counts
  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_counts[c] = '0;
      for (int b = 0; b < CHUNK; b++) begin
        chunk_counts[c] = chunk_counts[c] + chunk_count_t'(bits_padded[c*CHUNK+b]);
      end
    end
  end

  lzf_reg #(
      .T(chunk_counts_t)
  ) u_chunk_counts_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_i),
      .d    (chunk_counts),
      .q    (chunk_counts_s1)
  );

  lzf_reg #(
      .T(logic)
  ) u_valid_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_i | valid_s1),
      .d    (valid_i),
      .q    (valid_s1)
  );

  // Stage 2: sum of the chunks
  always_comb begin
    total = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      total = total + COUNT_W'(chunk_counts_s1[c]);
    end
  end

  lzf_reg #(
      .T(logic [COUNT_W-1:0])
  ) u_count_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_s1),
      .d    (total),
      .q    (count_o)
  );

  lzf_reg #(
      .T(logic)
  ) u_valid_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_s1 | valid_o),
      .d    (valid_s1),
      .q    (valid_o)
  );

endmodule
