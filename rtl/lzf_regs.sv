// APB4 register file of the controller.
//
// We decode the bus here and answer from three places: the configuration
// registers (lzf_regs_cfg), the telemetry unit, which answers in the access
// cycle, and the units that keep the map registers and region counters, which
// see the forwarded word address and answer with read data and a hit. A write
// to a unit register takes one wait state, in which we register the merged
// word and its address, so the units check and store it from flops.
module lzf_regs
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output cfg_t cfg_o,

    // Registers held by other units
    output map_wr_t                  reg_unit_wr_o,
    output logic    [APB_ADDR_W-1:2] reg_unit_addr_o,
    input  logic    [APB_DATA_W-1:0] wl_reg_rdata_i,
    input  logic                     wl_reg_hit_i,
    input  logic                     wl_reg_wr_err_i,
    input  logic    [APB_DATA_W-1:0] ref_reg_rdata_i,
    input  logic                     ref_reg_hit_i,
    input  logic                     ref_reg_wr_err_i,

    // Telemetry registers
    output logic                  reg_tel_read_o,
    output logic                  reg_tel_write_o,
    output logic [APB_ADDR_W-1:2] reg_tel_addr_o,
    output logic [     IRQ_W-1:0] reg_tel_wdata_o,
    output logic [     IRQ_W-1:0] reg_tel_wmask_o,
    input  logic [APB_DATA_W-1:0] tel_reg_rdata_i,
    input  logic                  tel_reg_hit_i,
    input  logic                  tel_reg_read_only_i,

    // Status
    input logic [MAP_SEQ_W-1:0] wl_map_seq_i,
    input logic                 busy_i,
    input logic                 arb_paused_i
);

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [APB_ADDR_W-1:2] word_addr_t;

  // Bus phases
  logic pready_q;
  logic setup_s0;
  logic wait_s0;
  logic access_s0;
  logic access_write_s0;
  logic access_read_s0;
  word_addr_t access_addr_s0;
  word_t strobe_mask_s0;
  logic unit_hit_s0;
  logic unit_wait_s0;

  // PREADY falls for the first access cycle of a unit write and rises after
  // reset, so an access that began in reset also completes one cycle late.
  assign setup_s0 = psel & !penable;
  assign unit_hit_s0 = wl_reg_hit_i | ref_reg_hit_i;
  assign unit_wait_s0 = setup_s0 & pwrite & unit_hit_s0;

  lzf_reg #(
      .T(logic)
  ) u_pready (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (!pready_q | unit_wait_s0),
      .d    (!unit_wait_s0),
      .q    (pready_q)
  );

  assign wait_s0 = psel & penable & !pready_q;
  assign access_s0 = psel & penable & pready_q;
  assign access_write_s0 = access_s0 & pwrite;
  assign access_read_s0 = access_s0 & !pwrite;
  assign access_addr_s0 = paddr[APB_ADDR_W-1:2];

  for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : g_strobe
    assign strobe_mask_s0[8*byte_index+:8] = {8{pstrb[byte_index]}};
  end

  // Configuration registers
  word_t cfg_rdata_s0;
  logic  cfg_hit_s0;

  lzf_regs_cfg u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .access_write_i(access_write_s0),
      .access_addr_i (access_addr_s0),
      .wdata_i       (pwdata),
      .strb_i        (pstrb),
      .rdata_o       (cfg_rdata_s0),
      .hit_o         (cfg_hit_s0),
      .cfg_o         (cfg_o)
  );

  // Telemetry registers
  assign reg_tel_read_o  = access_read_s0;
  assign reg_tel_write_o = access_write_s0;
  assign reg_tel_addr_o  = access_addr_s0;
  assign reg_tel_wdata_o = pwdata[IRQ_W-1:0];
  assign reg_tel_wmask_o = strobe_mask_s0[IRQ_W-1:0];

  // Read-only status
  logic  hit_id;
  logic  hit_version;
  logic  hit_status;
  logic  hit_map_seq;
  logic  hit_status_ro;
  logic  map_hold_s0;
  word_t status_rdata_s0;

  assign hit_id = (access_addr_s0 == RA_ID);
  assign hit_version = (access_addr_s0 == RA_VERSION);
  assign hit_status = (access_addr_s0 == RA_STATUS);
  assign hit_map_seq = (access_addr_s0 == RA_MAP_SEQ);
  assign hit_status_ro = hit_id | hit_version | hit_status | hit_map_seq;
  assign map_hold_s0 = cfg_o.map_sync && (cfg_o.map_ack != wl_map_seq_i);

  always_comb begin
    status_rdata_s0 = '0;
    unique case (1'b1)
      hit_id: status_rdata_s0 = LZF_ID_VALUE;
      hit_version: status_rdata_s0 = word_t'({LZF_VERSION_MAJOR, LZF_VERSION_MINOR});
      hit_status: status_rdata_s0 = word_t'({arb_paused_i, map_hold_s0, busy_i});
      hit_map_seq: status_rdata_s0 = word_t'(wl_map_seq_i);
      default: status_rdata_s0 = '0;
    endcase
  end

  // Write data of a unit register merged under PSTRB with the current value
  word_t unit_rdata_s0;
  word_t unit_wdata_s0;
  word_t unit_wdata_q;

  assign unit_rdata_s0 = wl_reg_hit_i ? wl_reg_rdata_i : ref_reg_rdata_i;
  assign unit_wdata_s0 = (pwdata & strobe_mask_s0) | (unit_rdata_s0 & ~strobe_mask_s0);

  // Unit write word and address, taken in the wait state
  // The address is held from a flop too, although APB keeps PADDR stable, so that
  // the map unit's entry decode and refusal checks start the cycle from flops.
  word_addr_t unit_addr_q;
  logic unit_capture_s0;

  assign unit_capture_s0 = wait_s0 & pwrite & unit_hit_s0;

  lzf_reg #(
      .T(word_t)
  ) u_unit_wdata (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (unit_capture_s0),
      .d    (unit_wdata_s0),
      .q    (unit_wdata_q)
  );

  // Unit write in its completion cycle, from the wait state. Any access clears
  // it, so an access without a wait state never sees a stale one.
  logic unit_write_q;

  lzf_reg #(
      .T(logic)
  ) u_unit_write (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (wait_s0 | access_s0),
      .d    (unit_capture_s0),
      .q    (unit_write_q)
  );

  lzf_reg #(
      .T(word_addr_t)
  ) u_unit_addr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (unit_capture_s0),
      .d    (access_addr_s0),
      .q    (unit_addr_q)
  );

  // Bus response
  logic local_hit_s0;
  logic map_busy_s0;
  logic write_error_s0;
  logic unmapped_s0;

  // Map registers stay closed while any work is in flight, so that a job that
  // was running when HOST_EN fell finishes on the map it started with.
  assign local_hit_s0 = cfg_hit_s0 | hit_status_ro | tel_reg_hit_i;
  assign map_busy_s0 = unit_hit_s0 & busy_i;
  assign unmapped_s0 = !(local_hit_s0 | unit_hit_s0);
  assign write_error_s0 = hit_status_ro | tel_reg_read_only_i | ref_reg_wr_err_i |
      wl_reg_wr_err_i | map_busy_s0;

  assign pready = pready_q;
  assign pslverr = access_s0 & (unmapped_s0 | (pwrite & write_error_s0));

  always_comb begin
    prdata = '0;
    if (access_read_s0) begin
      unique case (1'b1)
        cfg_hit_s0: prdata = cfg_rdata_s0;
        hit_status_ro: prdata = status_rdata_s0;
        tel_reg_hit_i: prdata = tel_reg_rdata_i;
        wl_reg_hit_i: prdata = wl_reg_rdata_i;
        ref_reg_hit_i: prdata = ref_reg_rdata_i;
        default: prdata = '0;
      endcase
    end
  end

  // Forwarding to the units
  assign reg_unit_addr_o = access_addr_s0;
  assign reg_unit_wr_o = '{
          write: access_write_s0 & unit_write_q & !busy_i,
          addr: unit_addr_q,
          wdata: unit_wdata_q
      };

  // Protection and byte offsets carry no meaning here
  logic unused_inputs;
  assign unused_inputs = ^{pprot, paddr[1:0]};

endmodule
