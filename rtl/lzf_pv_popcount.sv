// Population count in three pipeline stages: chunk counts, group sums, total
module lzf_pv_popcount #(
    parameter int unsigned WIDTH   = 292,
    parameter int unsigned CHUNK   = 8,
    parameter int unsigned GROUP   = 8,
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
  localparam int unsigned GROUPS = (CHUNKS + GROUP - 1) / GROUP;
  localparam int unsigned PADDED_W = CHUNKS * CHUNK;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK + 1);
  localparam int unsigned GROUP_COUNT_W = $clog2(CHUNK * GROUP + 1);

  typedef logic [CHUNK_COUNT_W-1:0] chunk_count_t;
  typedef logic [GROUP_COUNT_W-1:0] group_count_t;
  typedef chunk_count_t [CHUNKS-1:0] chunk_counts_t;
  typedef group_count_t [GROUPS-1:0] group_counts_t;

  logic [PADDED_W-1:0] bits_padded;
  chunk_counts_t chunk_counts;
  chunk_counts_t chunk_counts_s1;
  group_counts_t group_counts;
  group_counts_t group_counts_s2;
  logic valid_s1;
  logic valid_s2;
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

  // Stage 2: group sums
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_counts[g] = '0;
      for (int c = g * GROUP; c < (g + 1) * GROUP && c < CHUNKS; c++) begin
        group_counts[g] = group_counts[g] + group_count_t'(chunk_counts_s1[c]);
      end
    end
  end

  lzf_reg #(
      .T(group_counts_t)
  ) u_group_counts_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_s1),
      .d    (group_counts),
      .q    (group_counts_s2)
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

  // Stage 3: total
  always_comb begin
    total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      total = total + COUNT_W'(group_counts_s2[g]);
    end
  end

  lzf_reg #(
      .T(logic [COUNT_W-1:0])
  ) u_count_s3 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_s2),
      .d    (total),
      .q    (count_o)
  );

  lzf_reg #(
      .T(logic)
  ) u_valid_s3 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_s2 | valid_o),
      .d    (valid_s2),
      .q    (valid_o)
  );

endmodule
