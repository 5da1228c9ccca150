// Age matrix of a small pool of slots: bit j of older_o[i] is set when slot j
// was taken before slot i. A slot taken in this cycle is younger than every
// slot valid now, and no other slot counts it as older. Bits about a free slot
// are left stale and are cleared when the slot is taken again, so a reader
// must mask them with its own valid vector. The slot that a take would use
// (next_i) is known from flops, so the rows are formed ahead and the take
// only enables their write.
module lzf_age_order #(
    parameter int unsigned ENTRIES = 4
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [ENTRIES-1:0]              valid_i,
    input  logic [ENTRIES-1:0]              next_i,
    input  logic                            take_i,
    output logic [ENTRIES-1:0][ENTRIES-1:0] older_o
);

  typedef logic [ENTRIES-1:0] entry_vec_t;

  entry_vec_t older_d[ENTRIES];

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (next_i[i]) begin
        older_d[i] = valid_i & ~entry_vec_t'(1 << i);
      end else begin
        older_d[i] = older_o[i] & ~next_i;
      end
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_row
    lzf_reg #(
        .T(entry_vec_t)
    ) u_older (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (take_i),
        .d    (older_d[i]),
        .q    (older_o[i])
    );
  end

endmodule
