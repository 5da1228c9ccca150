// Checker bound to lzf_reg: known enable out of reset, and the activity count
module lzf_reg_chk #(
    parameter int unsigned BITS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic en
);

  a_en_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(en))
  else $error("lzf_reg enable unknown");

  // Activity count, limited to the scope given at start
  string path;
  int unsigned seen_generation = 0;
  bit in_scope = 1'b0;
  bit ticked = 1'b0;

  initial begin
    path = $sformatf("%m");
    lzf_act_pkg::declare(path, BITS);
  end

  always @(posedge clk) begin
    if (lzf_act_pkg::counting && rst_n) begin
      if (seen_generation != lzf_act_pkg::generation) begin
        seen_generation = lzf_act_pkg::generation;
        in_scope = lzf_act_pkg::in_scope(path);
        ticked = lzf_act_pkg::under_ticker(path);
      end
      // Under a power manager the free clock counts our bits; we add only the enabled ones
      if (in_scope && ticked) begin
        lzf_act_pkg::add_active(BITS, en);
      end else if (in_scope) begin
        lzf_act_pkg::add(BITS, en);
      end
    end
  end

endmodule
