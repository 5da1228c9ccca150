// APB4 master bus-functional model, checked against the reference register map
`timescale 1ns / 1ps

interface lzf_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

package lzf_apb_bfm_pkg;
  import tb_top_pkg::*;
  import lzf_txn_model_pkg::*;

  class lzf_apb_master;
    virtual lzf_apb_if vif;
    int inst;
    int wait_limit = 64;

    function new(virtual lzf_apb_if vif, int inst);
      this.vif = vif;
      this.inst = inst;
    endfunction

    task automatic idle();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
      vif.pstrb   <= '0;
      vif.pprot   <= '0;
    endtask

    // One transfer: setup phase, then access phase until PREADY
    task automatic transfer(input bit write, input int addr, input int wdata, input int strb,
                            output int rdata, output bit slverr);
      int waited = 0;
      @(posedge vif.clk);
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= 12'(addr);
      vif.pwdata  <= wdata;
      vif.pstrb   <= write ? 4'(strb) : 4'b0;
      vif.pprot   <= 3'($urandom);
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (vif.pready !== 1'b1 && waited < wait_limit);
      if (vif.pready !== 1'b1) begin
        report_error($sformatf("instance %0d: APB access to 0x%03x got no PREADY", inst, addr));
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr === 1'b1;
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task automatic write(input int addr, input int wdata, input int strb = 4'hf);
      int rdata;
      bit slverr;
      bit expected;
      transfer(1'b1, addr, wdata, strb, rdata, slverr);
      expected = lzf_txn_apb_write(inst, addr, wdata, strb) != 0;
      if (slverr != expected) begin
        report_error($sformatf("instance %0d: APB write 0x%08x to 0x%03x got PSLVERR %0d, expected %0d",
                               inst, wdata, addr, slverr, expected));
      end
    endtask

    task automatic read(input int addr, output int data);
      bit slverr;
      bit expected;
      int expected_data;
      int check_mask;
      transfer(1'b0, addr, 0, 0, data, slverr);
      expected = lzf_txn_apb_read(inst, addr, expected_data, check_mask) != 0;
      if (slverr != expected) begin
        report_error($sformatf("instance %0d: APB read of 0x%03x got PSLVERR %0d, expected %0d", inst,
                               addr, slverr, expected));
      end
      if (((data ^ expected_data) & check_mask) != 0) begin
        report_error($sformatf("instance %0d: APB read of 0x%03x got 0x%08x, expected 0x%08x (mask 0x%08x)",
                               inst, addr, data, expected_data, check_mask));
      end
    endtask

  endclass

endpackage
