// Clock gate for synthesis on IHP SG13G2: the PDK's integrated gate with its test enable
module lzf_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic clk_gated
);

  sg13g2_slgcp_1 u_icg (
      .GCLK(clk_gated),
      .GATE(en),
      .CLK (clk),
      .SCE (test_en)
  );

endmodule
