// Clock gate: latch on the low phase, then AND
module lzf_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic clk_gated
);

  logic en_latched;

  always_latch begin
    if (!clk) begin
      en_latched = en | test_en;
    end
  end

  assign clk_gated = clk & en_latched;

endmodule
