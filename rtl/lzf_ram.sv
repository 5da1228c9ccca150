// Flop-array RAM: one write port with lane enables, READS asynchronous read ports
module lzf_ram #(
    parameter int unsigned DEPTH  = 8,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned LANES  = 1,
    parameter int unsigned READS  = 1,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                          clk,
    input  logic [ LANES-1:0]             wr_en,
    input  logic [ADDR_W-1:0]             wr_addr,
    input  logic [ WIDTH-1:0]             wr_data,
    input  logic [ READS-1:0][ADDR_W-1:0] rd_addr,
    output logic [ READS-1:0][ WIDTH-1:0] rd_data
);

  localparam int unsigned LANE_W = WIDTH / LANES;

  // Data words are not reset: every word is written before it is read.
  logic [WIDTH-1:0] mem_q[DEPTH];

  // Each lane of the addressed word is written only when its enable is set
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (wr_en[lane]) begin
        mem_q[wr_addr][lane*LANE_W+:LANE_W] <= wr_data[lane*LANE_W+:LANE_W];
      end
    end
  end

  for (genvar r = 0; r < READS; r++) begin : g_read
    assign rd_data[r] = mem_q[rd_addr[r]];
  end

endmodule
