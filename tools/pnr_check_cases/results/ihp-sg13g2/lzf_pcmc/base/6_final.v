// generated-by: laypnr 0.25.0 source=a6fef608b6be
module lzf_pcmc (clk,
    irq,
    rst_n,
    sleep);
 input clk;
 output irq;
 input rst_n;
 input sleep;

 wire _001_;
 wire _002_;
 wire _003_;
 wire clknet_0_clk;
 wire net1;
 wire net2;
 wire \u_rst_sync.sync_q[0] ;

 sg13g2_buf_8 clkbuf_0_clk (.A(clk),
    .X(clknet_0_clk));
 sg13g2_dfrbpq_1 \u_rst_sync.sync_q[0]$_DFF_PN0_  (.RESET_B(rst_n),
    .D(net1),
    .Q(\u_rst_sync.sync_q[0] ),
    .CLK(clknet_0_clk));
 sg13g2_tiehi \u_rst_sync.sync_q[0]$_DFF_PN0__1  (.L_HI(net1));
 sg13g2_dfrbpq_1 \u_rst_sync.sync_q[1]$_DFF_PN0_  (.RESET_B(rst_n),
    .D(\u_rst_sync.sync_q[0] ),
    .Q(_001_),
    .CLK(clknet_0_clk));
 sg13g2_dfrbpq_1 \u_pwr_mgr.u_gate_en.q$_DFF_PN0_  (.RESET_B(_001_),
    .D(sleep),
    .Q(_002_),
    .CLK(clknet_0_clk));
 sg13g2_slgcp_1 \u_gate_port.u_icg  (.GATE(_002_),
    .SCE(net2),
    .CLK(clknet_0_clk),
    .GCLK(_003_));
 sg13g2_tielo \u_gate_port.u_icg_2  (.L_LO(net2));
 lzf_telemetry u_telemetry (.clk(_003_),
    .rst_n(_001_),
    .irq_o(irq));
endmodule
module lzf_telemetry (clk,
    rst_n,
    irq_o);
 input clk;
 input rst_n;
 output irq_o;

 wire _001_;
 wire clknet_0_clk;

 sg13g2_buf_4 clkbuf_0_clk (.A(clk),
    .X(clknet_0_clk));
 sg13g2_dfrbpq_1 \u_irq.q$_DFF_PN0_  (.RESET_B(rst_n),
    .D(_001_),
    .Q(irq_o),
    .CLK(clknet_0_clk));
 sg13g2_dfrbpq_1 \u_cause.q$_DFF_PN0_  (.RESET_B(rst_n),
    .D(irq_o),
    .Q(_001_),
    .CLK(clknet_0_clk));
endmodule
