// Flop-array RAM: one write port with word enables, one asynchronous read port
module lzf_ram #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // Data words are not reset: every word is written before it is read.
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem_q[wr_addr] <= wr_data;
    end
  end

  assign rd_data = mem_q[rd_addr];

endmodule
