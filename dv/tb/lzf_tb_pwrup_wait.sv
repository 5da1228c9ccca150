// Power manager's wait after reset, for unit testbenches that hold the macro port without it:
// the port may use the macro from the cycle after the first one that is T_PWRUP cycles past
// reset with mac_ready high
module lzf_tb_pwrup_wait (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [7:0] t_pwrup,
    input  logic       mac_ready,
    output logic       usable
);

  int unsigned count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count  <= 0;
      usable <= 1'b0;
    end else if (!usable) begin
      usable <= (count >= t_pwrup) && mac_ready;
      count  <= count + 1;
    end
  end

endmodule
