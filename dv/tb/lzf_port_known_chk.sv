// Checker bound to lzf_pcmc in netlist runs: known outputs once the reset input is released
module lzf_port_known_chk
  import lzf_pkg::*;
#(
    // The two-bank build defines LZF_BANKS as 2, and the netlist then has a macro port per bank
`ifdef LZF_BANKS
    parameter int BANKS = `LZF_BANKS
`else
    parameter int BANKS = 1
`endif
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               s_axi_awready,
    input logic                                               s_axi_wready,
    input logic [      AXI_ID_W-1:0]                          s_axi_bid,
    input logic [               1:0]                          s_axi_bresp,
    input logic                                               s_axi_bvalid,
    input logic                                               s_axi_arready,
    input logic [      AXI_ID_W-1:0]                          s_axi_rid,
    input logic [    AXI_DATA_W-1:0]                          s_axi_rdata,
    input logic [               1:0]                          s_axi_rresp,
    input logic                                               s_axi_rlast,
    input logic                                               s_axi_rvalid,
    input logic                                               psel,
    input logic                                               penable,
    input logic                                               pwrite,
    input logic [    APB_DATA_W-1:0]                          prdata,
    input logic                                               pready,
    input logic                                               pslverr,
    input logic                                               irq,
    input logic [$bits(units_t)-1:0]                          cur_req_units,
    input logic [$bits(units_t)-1:0]                          cur_req_min,
    input logic [         BANKS-1:0]                          mac_cmd_valid,
    input logic [         BANKS-1:0][  $bits(macro_op_e)-1:0] mac_cmd_op,
    input logic [         BANKS-1:0][       $bits(row_t)-1:0] mac_cmd_row,
    input logic [         BANKS-1:0][   $bits(ref_set_t)-1:0] mac_cmd_refs,
    input logic [         BANKS-1:0][$bits(pulse_kind_e)-1:0] mac_cmd_kind,
    input logic [         BANKS-1:0][ $bits(cell_mask_t)-1:0] mac_cmd_mask,
    input logic [         BANKS-1:0]                          mac_pulse_en,
    input logic [         BANKS-1:0]                          mac_power_down
);

  // Valids, readies and the current and power outputs
  function automatic string unknown_controls();
    string names = "";
    if ($isunknown(s_axi_awready)) names = {names, " s_axi_awready"};
    if ($isunknown(s_axi_wready)) names = {names, " s_axi_wready"};
    if ($isunknown(s_axi_bvalid)) names = {names, " s_axi_bvalid"};
    if ($isunknown(s_axi_arready)) names = {names, " s_axi_arready"};
    if ($isunknown(s_axi_rvalid)) names = {names, " s_axi_rvalid"};
    if ($isunknown(pready)) names = {names, " pready"};
    if ($isunknown(pslverr)) names = {names, " pslverr"};
    if ($isunknown(irq)) names = {names, " irq"};
    if ($isunknown(cur_req_units)) names = {names, " cur_req_units"};
    if ($isunknown(cur_req_min)) names = {names, " cur_req_min"};
    if ($isunknown(mac_cmd_valid)) names = {names, " mac_cmd_valid"};
    if ($isunknown(mac_pulse_en)) names = {names, " mac_pulse_en"};
    if ($isunknown(mac_power_down)) names = {names, " mac_power_down"};
    return names;
  endfunction

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) unknown_controls() == "")
  else $error("control output unknown after reset:%s", unknown_controls());

  // Data outputs under their valid
  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> !$isunknown(
      {s_axi_bid, s_axi_bresp}
  ))
  else $error("B response unknown while valid");

  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> !$isunknown(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ))
  else $error("R beat unknown while valid");

  a_prdata_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && pready && !pwrite |-> !$isunknown(
      prdata
  ))
  else $error("APB read data unknown at completion");

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_mac_cmd_known :
    assert property (@(posedge clk) disable iff (!rst_n) mac_cmd_valid[bank] |-> !$isunknown(
        {
          mac_cmd_op[bank],
          mac_cmd_row[bank],
          mac_cmd_refs[bank],
          mac_cmd_kind[bank],
          mac_cmd_mask[bank]
        }
    ))
    else $error("macro command of bank %0d unknown while valid", bank);
  end

endmodule
