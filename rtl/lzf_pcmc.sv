// Controller for one two-bit MLC phase-change macro.
//
// AXI reads and line jobs share the single-bank macro through the operation
// arbiter. Reads are sensed, decoded and returned from the read slots, writes
// combine in the line buffer and are programmed by the sequencer, which spends
// current granted through the current scheduler.
module lzf_pcmc
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic clk,
    input logic rst_n,

    // AXI4 write address
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awlock,
    input  logic [           3:0] s_axi_awcache,
    input  logic [           2:0] s_axi_awprot,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,

    // AXI4 write data
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,

    // AXI4 write response
    output logic [AXI_ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,

    // AXI4 read address
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,

    // AXI4 read data
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // APB4 registers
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

    output logic irq,

    // Programming current
    output units_t cur_req_units,
    output units_t cur_req_min,
    input  units_t cur_grant_units,

    // Macro, one set per bank
    output logic        [BANKS-1:0] mac_cmd_valid,
    output macro_op_e   [BANKS-1:0] mac_cmd_op,
    output row_t        [BANKS-1:0] mac_cmd_row,
    output ref_set_t    [BANKS-1:0] mac_cmd_refs,
    output pulse_kind_e [BANKS-1:0] mac_cmd_kind,
    output cell_mask_t  [BANKS-1:0] mac_cmd_mask,
    output logic        [BANKS-1:0] mac_pulse_en,
    input  levels_t     [BANKS-1:0] mac_levels,
    output logic        [BANKS-1:0] mac_power_down,
    input  logic        [BANKS-1:0] mac_ready
);

  if ((BANKS != 1) && (BANKS != 2)) begin : g_banks_check
    $error("lzf_pcmc: BANKS must be 1 or 2");
  end

  logic rst_sync_n;

  cfg_t cfg;

  // Read side
  rd_sense_req_t rd_arb_sense;
  logic [BANKS-1:0] arb_rd_sense_ok;
  logic [BANKS-1:0] arb_rd_park_ok;
  rd_sense_req_t [BANKS-1:0] rd_arb_retry;
  logic rd_arb_retry_older;
  logic [BANKS-1:0] arb_rd_retry_ack;
  rd_sense_req_t [BANKS-1:0] rd_arb_park;
  logic [BANKS-1:0] rd_arb_park_wait;
  logic rd_arb_park_older;
  logic [BANKS-1:0] arb_rd_park_ack;
  line_event_t arb_rd_hold;
  la_t rd_lb_acc_la;
  logic lb_rd_acc_hit;
  lb_line_t lb_rd_acc_line;
  la_t rd_lb_grant_la;
  logic lb_rd_grant_hit;
  lb_line_t lb_rd_grant_line;
  logic lb_rd_acc_prog;
  line_event_t lb_rd_prog_line;
  line_event_t lb_rd_full;
  lb_line_t lb_rd_full_line;
  rd_event_t rd_tel_event;
  logic rd_idle;

  // Write side
  logic wr_lb_open_valid;
  la_t wr_lb_open_la;
  logic lb_wr_open_ready;
  lb_idx_t lb_wr_open_entry;
  logic wr_lb_beat_valid;
  lb_idx_t wr_lb_beat_entry;
  logic [BEAT_W-1:0] wr_lb_beat_index;
  logic [AXI_DATA_W-1:0] wr_lb_beat_data;
  logic [AXI_STRB_W-1:0] wr_lb_beat_strb;
  logic wr_lb_beat_last;
  logic wr_idle;

  // Line buffer toward the arbiter and the sequencer
  lb_job_t lb_arb_job;
  logic lb_arb_full;
  la_t lb_wl_job_sum;
  la_t [BANKS-1:0] wl_lb_start;
  logic arb_lb_start_valid;
  lb_idx_t arb_lb_start_entry;
  lb_idx_t pv_lb_rd_entry;
  lb_line_t lb_pv_line;
  lb_fill_t pv_lb_fill;
  job_done_t pv_job_done;
  logic [LB_ENTRIES-1:0] lb_wr_held;
  logic lb_empty;

  // Arbiter, translation and references
  logic arb_wl_pre_valid;
  logic arb_wl_pre_load;
  logic arb_wl_pre_host;
  logic arb_wl_pre_retry;
  slot_pick_t arb_wl_slot_pick;
  la_t [BANKS-1:0] rd_wl_retry_la;
  la_t [BANKS-1:0] rd_wl_park_la;
  xlate_t wl_xlate;
  region_t arb_ref_region;
  ladder_step_t arb_ref_step;
  ref_set_t ref_arb_codes;
  logic [MAP_SEQ_W-1:0] wl_map_seq;
  logic wl_map_change;
  job_grant_t arb_pv_job;
  logic pv_arb_done;
  job_pause_t pv_arb_pause;
  logic arb_tel_lend;
  logic arb_paused;
  logic arb_idle;

  // Macro port
  sense_cmd_t arb_mp_sense;
  logic [BANKS-1:0] mp_arb_issue_ok;
  logic mp_arb_stream_ok;
  logic arb_mp_hold;
  sense_cmd_t pv_mp_sense;
  logic mp_pv_sense_ready;
  pulse_cmd_t cs_mp_pulse;
  logic mp_cs_pulse_ready;
  logic mp_cs_pulse_done;
  sense_res_t mp_sense;
  sense_res_t mp_verify;
  logic mp_rd_stall;
  rd_slot_t mp_rd_stall_slot;
  logic mp_idle;

  // Codec
  enc_req_t pv_enc_req;
  enc_res_t enc_pv_res;
  dec_res_t dec_res;
  logic dec_arb_ready;
  logic dec_idle;

  // Sequencer and current
  region_t pv_ref_region;
  ref_set_t ref_pv_codes;
  region_event_t pv_ref_prog;
  pulse_cmd_t pv_cs_phase;
  logic cs_pv_phase_done;
  cs_pause_t cs_pv_pause;
  logic pv_fill_fail;
  logic pv_write_fail;
  logic pv_idle;
  logic cs_idle;

  // Register file side doors
  map_wr_t reg_unit_wr;
  logic [APB_ADDR_W-1:2] reg_unit_addr;
  logic [APB_DATA_W-1:0] wl_reg_rdata;
  logic wl_reg_hit;
  logic wl_reg_wr_err;
  logic [APB_DATA_W-1:0] ref_reg_rdata;
  logic ref_reg_hit;
  logic ref_reg_wr_err;

  // Job outcomes, maintenance requests and telemetry events
  job_result_t pv_job_result;
  line_event_t pv_line_event;
  resid_event_t pv_resid_event;
  logic [BANKS-1:0][SPARE_W:0] wl_pv_spare_ptr;
  patrol_req_t scrub_arb_patrol;
  logic arb_scrub_patrol_ack;
  region_cmd_t scrub_wl_region;
  age_set_t scrub_ref_age;
  line_event_t scrub_tel_uncorr;
  logic scrub_tel_migrate_done;
  logic scrub_pwr_due;
  logic scrub_pwr_idle;

  // Telemetry side door
  logic reg_tel_read;
  logic reg_tel_write;
  logic [APB_ADDR_W-1:2] reg_tel_addr;
  logic [IRQ_W-1:0] reg_tel_wdata;
  logic [IRQ_W-1:0] reg_tel_wmask;
  logic [APB_DATA_W-1:0] tel_reg_rdata;
  logic tel_reg_hit;
  logic tel_reg_read_only;

  // Power manager and gated clocks
  logic pwr_front_clk_en;
  logic pwr_port_clk_en;
  logic pwr_dec_clk_en;
  logic pwr_job_clk_en;
  logic pwr_host_open;
  logic pwr_mp_usable;
  logic clk_front;
  logic clk_port;
  logic clk_dec;
  logic clk_job;

  // Maintenance jobs and the map as the scrub unit sees it
  job_grant_t wl_arb_maint;
  logic wl_arb_maint_first;
  logic wl_arb_rewrite_valid;
  la_t wl_arb_rewrite_la;
  logic arb_wl_maint_start;
  logic [REGIONS-1:0] wl_scrub_format;
  logic [REGIONS-1:0] wl_scrub_migrate;
  slot_t [BANKS-1:0] wl_scrub_gap;

  // Patrol inputs
  logic block_busy;
  logic [REGIONS-1:0][$clog2(BUCKETS)-1:0] ref_scrub_age_bucket;
  logic [REGIONS-1:0][$clog2(BUCKETS)-1:0] ref_scrub_wear_bucket;
  logic ref_scrub_epoch;

  // STATUS.BUSY: a transaction, entry, job or command in flight
  assign block_busy = ~(rd_idle & wr_idle & lb_empty & arb_idle & mp_idle & dec_idle & pv_idle
      & cs_idle);

  // Reset
  lzf_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Registers
  lzf_regs #(
      .BANKS(BANKS)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .cfg_o              (cfg),
      .reg_unit_wr_o      (reg_unit_wr),
      .reg_unit_addr_o    (reg_unit_addr),
      .wl_reg_rdata_i     (wl_reg_rdata),
      .wl_reg_hit_i       (wl_reg_hit),
      .wl_reg_wr_err_i    (wl_reg_wr_err),
      .ref_reg_rdata_i    (ref_reg_rdata),
      .ref_reg_hit_i      (ref_reg_hit),
      .ref_reg_wr_err_i   (ref_reg_wr_err),
      .reg_tel_read_o     (reg_tel_read),
      .reg_tel_write_o    (reg_tel_write),
      .reg_tel_addr_o     (reg_tel_addr),
      .reg_tel_wdata_o    (reg_tel_wdata),
      .reg_tel_wmask_o    (reg_tel_wmask),
      .tel_reg_rdata_i    (tel_reg_rdata),
      .tel_reg_hit_i      (tel_reg_hit),
      .tel_reg_read_only_i(tel_reg_read_only),
      .wl_map_seq_i       (wl_map_seq),
      .busy_i             (block_busy),
      .arb_paused_i       (arb_paused)
  );

  // Telemetry
  lzf_telemetry u_telemetry (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .reg_tel_read_i          (reg_tel_read),
      .reg_tel_write_i         (reg_tel_write),
      .reg_tel_addr_i          (reg_tel_addr),
      .reg_tel_wdata_i         (reg_tel_wdata),
      .reg_tel_wmask_i         (reg_tel_wmask),
      .tel_reg_rdata_o         (tel_reg_rdata),
      .tel_reg_hit_o           (tel_reg_hit),
      .tel_reg_read_only_o     (tel_reg_read_only),
      .wl_map_change_i         (wl_map_change),
      .rd_tel_event_i          (rd_tel_event),
      .pv_fill_fail_i          (pv_fill_fail),
      .pv_write_fail_i         (pv_write_fail),
      .pv_job_result_i         (pv_job_result),
      .pv_resid_event_i        (pv_resid_event),
      .scrub_tel_uncorr_i      (scrub_tel_uncorr),
      .scrub_tel_migrate_done_i(scrub_tel_migrate_done),
      .arb_tel_lend_i          (arb_tel_lend),
      .irq_o                   (irq)
  );

  // Power manager
  lzf_pwr_mgr #(
      .BANKS(BANKS)
  ) u_pwr_mgr (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .cfg_i               (cfg),
      .s_axi_arvalid_i     (s_axi_arvalid),
      .s_axi_awvalid_i     (s_axi_awvalid),
      .s_axi_wvalid_i      (s_axi_wvalid),
      .rd_idle_i           (rd_idle),
      .wr_idle_i           (wr_idle),
      .lb_empty_i          (lb_empty),
      .arb_idle_i          (arb_idle),
      .mp_idle_i           (mp_idle),
      .dec_idle_i          (dec_idle),
      .pv_idle_i           (pv_idle),
      .cs_idle_i           (cs_idle),
      .cur_req_units_i     (cur_req_units),
      .cur_grant_units_i   (cur_grant_units),
      .scrub_pwr_idle_i    (scrub_pwr_idle),
      .scrub_pwr_due_i     (scrub_pwr_due),
      .arb_mp_sense_valid_i(arb_mp_sense.valid),
      .pv_mp_sense_valid_i (pv_mp_sense.valid),
      .cs_mp_pulse_valid_i (cs_mp_pulse.valid),
      .mp_sense_valid_i    (mp_sense.valid),
      .arb_pv_job_valid_i  (arb_pv_job.valid),
      .pwr_front_clk_en_o  (pwr_front_clk_en),
      .pwr_port_clk_en_o   (pwr_port_clk_en),
      .pwr_dec_clk_en_o    (pwr_dec_clk_en),
      .pwr_job_clk_en_o    (pwr_job_clk_en),
      .pwr_host_open_o     (pwr_host_open),
      .pwr_mp_usable_o     (pwr_mp_usable),
      .mac_ready_i         (mac_ready),
      .mac_power_down      (mac_power_down)
  );

  // Clock gates, one per unit group
  lzf_clk_gate u_gate_front (
      .clk      (clk),
      .en       (pwr_front_clk_en),
      .test_en  (1'b0),
      .clk_gated(clk_front)
  );

  lzf_clk_gate u_gate_port (
      .clk      (clk),
      .en       (pwr_port_clk_en),
      .test_en  (1'b0),
      .clk_gated(clk_port)
  );

  lzf_clk_gate u_gate_dec (
      .clk      (clk),
      .en       (pwr_dec_clk_en),
      .test_en  (1'b0),
      .clk_gated(clk_dec)
  );

  lzf_clk_gate u_gate_job (
      .clk      (clk),
      .en       (pwr_job_clk_en),
      .test_en  (1'b0),
      .clk_gated(clk_job)
  );

  // Host front end
  lzf_axi_rd #(
      .BANKS(BANKS)
  ) u_axi_rd (
      .clk               (clk_front),
      .rst_n             (rst_sync_n),
      .cfg_i             (cfg),
      .s_axi_arid        (s_axi_arid),
      .s_axi_araddr      (s_axi_araddr),
      .s_axi_arlen       (s_axi_arlen),
      .s_axi_arsize      (s_axi_arsize),
      .s_axi_arburst     (s_axi_arburst),
      .s_axi_arlock      (s_axi_arlock),
      .s_axi_arvalid     (s_axi_arvalid),
      .s_axi_arready     (s_axi_arready),
      .s_axi_rid         (s_axi_rid),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .s_axi_rlast       (s_axi_rlast),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .rd_arb_sense_o    (rd_arb_sense),
      .arb_rd_sense_ok_i (arb_rd_sense_ok),
      .arb_rd_park_ok_i  (arb_rd_park_ok),
      .rd_arb_retry_o    (rd_arb_retry),
      .rd_arb_retry_older_o(rd_arb_retry_older),
      .arb_rd_retry_ack_i(arb_rd_retry_ack),
      .rd_arb_park_o     (rd_arb_park),
      .rd_arb_park_wait_o(rd_arb_park_wait),
      .rd_arb_park_older_o(rd_arb_park_older),
      .arb_rd_park_ack_i (arb_rd_park_ack),
      .arb_rd_hold_i     (arb_rd_hold),
      .rd_lb_acc_la_o    (rd_lb_acc_la),
      .lb_rd_acc_hit_i   (lb_rd_acc_hit),
      .lb_rd_acc_line_i  (lb_rd_acc_line),
      .rd_lb_grant_la_o  (rd_lb_grant_la),
      .lb_rd_grant_hit_i (lb_rd_grant_hit),
      .lb_rd_grant_line_i(lb_rd_grant_line),
      .lb_rd_acc_prog_i  (lb_rd_acc_prog),
      .lb_rd_prog_line_i (lb_rd_prog_line),
      .lb_rd_full_i      (lb_rd_full),
      .lb_rd_full_line_i (lb_rd_full_line),
      .dec_rd_res_i      (dec_res),
      .mp_rd_stall_i     (mp_rd_stall),
      .mp_rd_stall_slot_i(mp_rd_stall_slot),
      .pv_rd_line_event_i(pv_line_event),
      .rd_tel_event_o    (rd_tel_event),
      .rd_idle_o         (rd_idle),
      .pwr_rd_host_open_i(pwr_host_open)
  );

  lzf_axi_wr u_axi_wr (
      .clk               (clk_front),
      .rst_n             (rst_sync_n),
      .cfg_i             (cfg),
      .s_axi_awid        (s_axi_awid),
      .s_axi_awaddr      (s_axi_awaddr),
      .s_axi_awlen       (s_axi_awlen),
      .s_axi_awsize      (s_axi_awsize),
      .s_axi_awburst     (s_axi_awburst),
      .s_axi_awlock      (s_axi_awlock),
      .s_axi_awvalid     (s_axi_awvalid),
      .s_axi_awready     (s_axi_awready),
      .s_axi_wdata       (s_axi_wdata),
      .s_axi_wstrb       (s_axi_wstrb),
      .s_axi_wlast       (s_axi_wlast),
      .s_axi_wvalid      (s_axi_wvalid),
      .s_axi_wready      (s_axi_wready),
      .s_axi_bid         (s_axi_bid),
      .s_axi_bresp       (s_axi_bresp),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (s_axi_bready),
      .wr_lb_open_valid_o(wr_lb_open_valid),
      .wr_lb_open_la_o   (wr_lb_open_la),
      .lb_wr_open_ready_i(lb_wr_open_ready),
      .lb_wr_open_entry_i(lb_wr_open_entry),
      .wr_lb_beat_valid_o(wr_lb_beat_valid),
      .wr_lb_beat_entry_o(wr_lb_beat_entry),
      .wr_lb_beat_index_o(wr_lb_beat_index),
      .wr_lb_beat_data_o (wr_lb_beat_data),
      .wr_lb_beat_strb_o (wr_lb_beat_strb),
      .wr_lb_beat_last_o (wr_lb_beat_last),
      .job_done_i        (pv_job_done),
      .lb_wr_held_i      (lb_wr_held),
      .wr_idle_o         (wr_idle),
      .pwr_wr_host_open_i(pwr_host_open)
  );

  lzf_line_buf #(
      .BANKS(BANKS)
  ) u_line_buf (
      .clk               (clk_front),
      .rst_n             (rst_sync_n),
      .cfg_i             (cfg),
      .rd_lb_acc_la_i    (rd_lb_acc_la),
      .lb_rd_acc_hit_o   (lb_rd_acc_hit),
      .lb_rd_acc_line_o  (lb_rd_acc_line),
      .rd_lb_grant_la_i  (rd_lb_grant_la),
      .lb_rd_grant_hit_o (lb_rd_grant_hit),
      .lb_rd_grant_line_o(lb_rd_grant_line),
      .lb_rd_acc_prog_o  (lb_rd_acc_prog),
      .lb_rd_prog_line_o (lb_rd_prog_line),
      .lb_rd_full_o      (lb_rd_full),
      .lb_rd_full_line_o (lb_rd_full_line),
      .wr_lb_open_valid_i(wr_lb_open_valid),
      .wr_lb_open_la_i   (wr_lb_open_la),
      .lb_wr_open_ready_o(lb_wr_open_ready),
      .lb_wr_open_entry_o(lb_wr_open_entry),
      .wr_lb_beat_valid_i(wr_lb_beat_valid),
      .wr_lb_beat_entry_i(wr_lb_beat_entry),
      .wr_lb_beat_index_i(wr_lb_beat_index),
      .wr_lb_beat_data_i (wr_lb_beat_data),
      .wr_lb_beat_strb_i (wr_lb_beat_strb),
      .wr_lb_beat_last_i (wr_lb_beat_last),
      .lb_arb_job_o      (lb_arb_job),
      .lb_arb_full_o     (lb_arb_full),
      .wl_lb_start_i     (wl_lb_start),
      .lb_wl_job_sum_o   (lb_wl_job_sum),
      .arb_lb_start_valid_i(arb_lb_start_valid),
      .arb_lb_start_entry_i(arb_lb_start_entry),
      .pv_lb_rd_entry_i  (pv_lb_rd_entry),
      .lb_pv_line_o      (lb_pv_line),
      .pv_lb_fill_i      (pv_lb_fill),
      .job_done_i        (pv_job_done),
      .wl_lb_map_seq_i   (wl_map_seq),
      .lb_wr_held_o      (lb_wr_held),
      .lb_empty_o        (lb_empty)
  );

  // Operation arbiter
  lzf_op_arb #(
      .BANKS(BANKS)
  ) u_op_arb (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .cfg_i               (cfg),
      .rd_arb_sense_i      (rd_arb_sense),
      .arb_rd_sense_ok_o   (arb_rd_sense_ok),
      .arb_rd_park_ok_o    (arb_rd_park_ok),
      .rd_arb_retry_i      (rd_arb_retry),
      .rd_arb_retry_older_i(rd_arb_retry_older),
      .arb_rd_retry_ack_o  (arb_rd_retry_ack),
      .rd_arb_park_i       (rd_arb_park),
      .rd_arb_park_wait_i  (rd_arb_park_wait),
      .rd_arb_park_older_i (rd_arb_park_older),
      .arb_rd_park_ack_o   (arb_rd_park_ack),
      .arb_rd_hold_o       (arb_rd_hold),
      .lb_arb_job_i        (lb_arb_job),
      .lb_arb_full_i       (lb_arb_full),
      .arb_lb_start_valid_o(arb_lb_start_valid),
      .arb_lb_start_entry_o(arb_lb_start_entry),
      .wl_map_seq_i        (wl_map_seq),
      .arb_wl_pre_valid_o  (arb_wl_pre_valid),
      .arb_wl_pre_load_o   (arb_wl_pre_load),
      .arb_wl_pre_host_o   (arb_wl_pre_host),
      .arb_wl_pre_retry_o  (arb_wl_pre_retry),
      .arb_wl_slot_pick_o  (arb_wl_slot_pick),
      .wl_xlate_i          (wl_xlate),
      .arb_ref_region_o    (arb_ref_region),
      .arb_ref_step_o      (arb_ref_step),
      .ref_arb_codes_i     (ref_arb_codes),
      .dec_arb_ready_i     (dec_arb_ready),
      .arb_mp_sense_o      (arb_mp_sense),
      .mp_arb_issue_ok_i   (mp_arb_issue_ok),
      .mp_arb_stream_ok_i  (mp_arb_stream_ok),
      .arb_mp_hold_o       (arb_mp_hold),
      .mp_arb_job_load_ok_i(mp_pv_sense_ready),
      .arb_pv_job_o        (arb_pv_job),
      .pv_arb_done_i       (pv_arb_done),
      .pv_arb_pause_i      (pv_arb_pause),
      .arb_tel_lend_o      (arb_tel_lend),
      .arb_paused_o        (arb_paused),
      .wl_arb_maint_i      (wl_arb_maint),
      .wl_arb_maint_first_i(wl_arb_maint_first),
      .wl_arb_rewrite_valid_i(wl_arb_rewrite_valid),
      .wl_arb_rewrite_la_i (wl_arb_rewrite_la),
      .arb_wl_maint_start_o(arb_wl_maint_start),
      .arb_scrub_patrol_ack_o(arb_scrub_patrol_ack),
      .arb_idle_o          (arb_idle)
  );

  // Translation
  for (genvar b = 0; b < BANKS; b++) begin : g_offer_la
    assign rd_wl_retry_la[b] = rd_arb_retry[b].la;
    assign rd_wl_park_la[b]  = rd_arb_park[b].la;
  end

  lzf_wear_lvl #(
      .BANKS(BANKS)
  ) u_wear_lvl (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .cfg_i             (cfg),
      .arb_wl_pre_valid_i(arb_wl_pre_valid),
      .arb_wl_pre_load_i (arb_wl_pre_load),
      .arb_wl_pre_host_i (arb_wl_pre_host),
      .arb_wl_pre_retry_i(arb_wl_pre_retry),
      .rd_wl_host_la_i   (rd_lb_acc_la),
      .rd_wl_retry_la_i  (rd_wl_retry_la),
      .rd_wl_park_la_i   (rd_wl_park_la),
      .arb_wl_slot_pick_i(arb_wl_slot_pick),
      .lb_wl_job_sum_i   (lb_wl_job_sum),
      .wl_lb_start_o     (wl_lb_start),
      .wl_xlate_o        (wl_xlate),
      .reg_unit_wr_i     (reg_unit_wr),
      .reg_unit_addr_i   (reg_unit_addr),
      .wl_reg_rdata_o    (wl_reg_rdata),
      .wl_reg_hit_o      (wl_reg_hit),
      .wl_reg_wr_err_o   (wl_reg_wr_err),
      .wl_map_seq_o      (wl_map_seq),
      .wl_map_change_o   (wl_map_change),
      .pv_job_result_i   (pv_job_result),
      .scrub_wl_region_i (scrub_wl_region),
      .scrub_arb_patrol_i(scrub_arb_patrol),
      .arb_wl_maint_start_i(arb_wl_maint_start),
      .wl_arb_maint_o    (wl_arb_maint),
      .wl_arb_maint_first_o(wl_arb_maint_first),
      .wl_arb_rewrite_valid_o(wl_arb_rewrite_valid),
      .wl_arb_rewrite_la_o(wl_arb_rewrite_la),
      .wl_pv_spare_ptr_o (wl_pv_spare_ptr),
      .wl_scrub_format_o (wl_scrub_format),
      .wl_scrub_migrate_o(wl_scrub_migrate),
      .wl_scrub_gap_o    (wl_scrub_gap)
  );

  // Read references
  lzf_read_ref u_read_ref (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .cfg_i                  (cfg),
      .arb_ref_region_i       (arb_ref_region),
      .arb_ref_step_i         (arb_ref_step),
      .ref_arb_codes_o        (ref_arb_codes),
      .pv_ref_region_i        (pv_ref_region),
      .ref_pv_codes_o         (ref_pv_codes),
      .pv_ref_prog_i          (pv_ref_prog),
      .scrub_ref_age_i        (scrub_ref_age),
      .ref_scrub_age_bucket_o (ref_scrub_age_bucket),
      .ref_scrub_wear_bucket_o(ref_scrub_wear_bucket),
      .ref_scrub_epoch_o      (ref_scrub_epoch),
      .reg_unit_wr_i          (reg_unit_wr),
      .reg_unit_addr_i        (reg_unit_addr),
      .ref_reg_rdata_o        (ref_reg_rdata),
      .ref_reg_hit_o          (ref_reg_hit),
      .ref_reg_wr_err_o       (ref_reg_wr_err)
  );

  // Patrol, refresh and migration. It stays on the free-running clock, because
  // its idle count and the epoch steps it follows must advance in sleep.

  lzf_scrub #(
      .BANKS(BANKS)
  ) u_scrub (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .cfg_i                    (cfg),
      .busy_i                   (block_busy),
      .s_axi_arvalid_i          (s_axi_arvalid),
      .s_axi_awvalid_i          (s_axi_awvalid),
      .wl_scrub_gap_i           (wl_scrub_gap),
      .wl_scrub_format_i    (wl_scrub_format),
      .wl_scrub_migrate_i(wl_scrub_migrate),
      .ref_scrub_age_bucket_i   (ref_scrub_age_bucket),
      .ref_scrub_wear_bucket_i  (ref_scrub_wear_bucket),
      .ref_scrub_epoch_i        (ref_scrub_epoch),
      .scrub_arb_patrol_o       (scrub_arb_patrol),
      .arb_scrub_patrol_ack_i   (arb_scrub_patrol_ack),
      .pv_job_result_i          (pv_job_result),
      .scrub_wl_region_o        (scrub_wl_region),
      .scrub_ref_age_o          (scrub_ref_age),
      .scrub_tel_uncorr_o       (scrub_tel_uncorr),
      .scrub_tel_migrate_done_o (scrub_tel_migrate_done),
      .scrub_pwr_due_o          (scrub_pwr_due),
      .scrub_pwr_idle_o         (scrub_pwr_idle)
  );

  // Macro port
  lzf_macro_port #(
      .BANKS(BANKS)
  ) u_macro_port (
      .clk                (clk_port),
      .rst_n              (rst_sync_n),
      .cfg_i              (cfg),
      .pwr_mp_usable_i    (pwr_mp_usable),
      .arb_mp_sense_i     (arb_mp_sense),
      .mp_arb_issue_ok_o  (mp_arb_issue_ok),
      .mp_arb_stream_ok_o (mp_arb_stream_ok),
      .arb_mp_hold_i      (arb_mp_hold),
      .pv_mp_sense_i      (pv_mp_sense),
      .mp_pv_sense_ready_o(mp_pv_sense_ready),
      .cs_mp_pulse_i      (cs_mp_pulse),
      .mp_cs_pulse_ready_o(mp_cs_pulse_ready),
      .mp_cs_pulse_done_o (mp_cs_pulse_done),
      .mp_sense_o         (mp_sense),
      .mp_verify_o        (mp_verify),
      .mp_rd_stall_o      (mp_rd_stall),
      .mp_rd_stall_slot_o (mp_rd_stall_slot),
      .mac_cmd_valid      (mac_cmd_valid),
      .mac_cmd_op         (mac_cmd_op),
      .mac_cmd_row        (mac_cmd_row),
      .mac_cmd_refs       (mac_cmd_refs),
      .mac_cmd_kind       (mac_cmd_kind),
      .mac_cmd_mask       (mac_cmd_mask),
      .mac_pulse_en       (mac_pulse_en),
      .mac_levels         (mac_levels),
      .mac_ready          (mac_ready),
      .mp_idle_o          (mp_idle)
  );

  // Line codec
  lzf_line_enc u_line_enc (
      .clk      (clk_job),
      .rst_n    (rst_sync_n),
      .enc_req_i(pv_enc_req),
      .enc_res_o(enc_pv_res)
  );

  lzf_line_dec u_line_dec (
      .clk            (clk_dec),
      .rst_n          (rst_sync_n),
      .mp_sense_i     (mp_sense),
      .dec_arb_ready_o(dec_arb_ready),
      .dec_res_o      (dec_res),
      .dec_idle_o     (dec_idle)
  );

  // Program-and-verify sequencer
  lzf_pv_seq #(
      .BANKS(BANKS)
  ) u_pv_seq (
      .clk                (clk_job),
      .rst_n              (rst_sync_n),
      .cfg_i              (cfg),
      .arb_pv_job_i       (arb_pv_job),
      .wl_pv_spare_ptr_i  (wl_pv_spare_ptr),
      .pv_arb_done_o      (pv_arb_done),
      .pv_lb_rd_entry_o   (pv_lb_rd_entry),
      .lb_pv_line_i       (lb_pv_line),
      .pv_lb_fill_o       (pv_lb_fill),
      .pv_job_done_o      (pv_job_done),
      .pv_enc_req_o       (pv_enc_req),
      .enc_pv_res_i       (enc_pv_res),
      .pv_mp_sense_o      (pv_mp_sense),
      .mp_pv_sense_ready_i(mp_pv_sense_ready),
      .mp_sense_i         (mp_sense),
      .mp_verify_i        (mp_verify),
      .dec_pv_res_i       (dec_res),
      .pv_ref_region_o    (pv_ref_region),
      .ref_pv_codes_i     (ref_pv_codes),
      .pv_ref_prog_o      (pv_ref_prog),
      .pv_cs_phase_o      (pv_cs_phase),
      .cs_pv_phase_done_i (cs_pv_phase_done),
      .cs_pv_pause_i      (cs_pv_pause),
      .pv_arb_pause_o     (pv_arb_pause),
      .pv_fill_fail_o     (pv_fill_fail),
      .pv_write_fail_o    (pv_write_fail),
      .pv_job_result_o    (pv_job_result),
      .pv_line_event_o    (pv_line_event),
      .pv_resid_event_o   (pv_resid_event),
      .pv_idle_o          (pv_idle)
  );

  // Current scheduler
  lzf_cur_sched u_cur_sched (
      .clk                (clk_job),
      .rst_n              (rst_sync_n),
      .cfg_i              (cfg),
      .pv_cs_phase_i      (pv_cs_phase),
      .cs_pv_phase_done_o (cs_pv_phase_done),
      .cs_mp_pulse_o      (cs_mp_pulse),
      .mp_cs_pulse_ready_i(mp_cs_pulse_ready),
      .mp_cs_pulse_done_i (mp_cs_pulse_done),
      .cs_pv_pause_o      (cs_pv_pause),
      .cur_req_units      (cur_req_units),
      .cur_req_min        (cur_req_min),
      .cur_grant_units    (cur_grant_units),
      .cs_idle_o          (cs_idle)
  );

  // Unused AXI attributes: cache and protection carry no meaning for this memory
  logic unused_axi_attr;
  assign unused_axi_attr = ^{s_axi_awcache, s_axi_awprot, s_axi_arcache, s_axi_arprot};

endmodule
