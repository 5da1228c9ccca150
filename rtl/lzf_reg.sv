// Flop with enable and asynchronous active-low reset
module lzf_reg #(
    parameter type T = logic,
    parameter T RESET_VALUE = T'('0)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic en,
    input  T     d,
    output T     q
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q <= RESET_VALUE;
    end else if (en) begin
      q <= d;
    end
  end

endmodule
