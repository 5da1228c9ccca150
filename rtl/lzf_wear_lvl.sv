// Wear leveler: start-gap map, retirement remap and their registers.
//
// The map registers and their APB side sit in lzf_map_regs, the translation of
// host and job accesses in lzf_map_xlate, and the map changes of completed line
// jobs with the next maintenance job in lzf_map_jobs. This level only connects
// them, so synthesis keeps the three as units of their own.
module lzf_wear_lvl
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  cfg_t                                    cfg_i,
    input  logic                                    arb_wl_pre_valid_i,
    input  logic                                    arb_wl_pre_load_i,
    input  logic                                    arb_wl_pre_host_i,
    input  logic                                    arb_wl_pre_retry_i,
    input  la_t                                     rd_wl_host_la_i,
    input  la_t         [     BANKS-1:0]            rd_wl_retry_la_i,
    input  la_t         [     BANKS-1:0]            rd_wl_park_la_i,
    input  slot_pick_t                              arb_wl_slot_pick_i,
    input  la_t                                     lb_wl_job_sum_i,
    output la_t         [     BANKS-1:0]            wl_lb_start_o,
    output xlate_t                                  wl_xlate_o,
    input  map_wr_t                                 reg_unit_wr_i,
    input  logic        [APB_ADDR_W-1:2]            reg_unit_addr_i,
    output logic        [APB_DATA_W-1:0]            wl_reg_rdata_o,
    output logic                                    wl_reg_hit_o,
    output logic                                    wl_reg_wr_err_o,
    output logic        [ MAP_SEQ_W-1:0]            wl_map_seq_o,
    output logic                                    wl_map_change_o,
    input  job_result_t                             pv_job_result_i,
    input  region_cmd_t                             scrub_wl_region_i,
    input  patrol_req_t                             scrub_arb_patrol_i,
    input  logic                                    arb_wl_maint_start_i,
    output job_grant_t                              wl_arb_maint_o,
    output logic                                    wl_arb_maint_first_o,
    output logic                                    wl_arb_rewrite_valid_o,
    output la_t                                     wl_arb_rewrite_la_o,
    output logic        [     BANKS-1:0][SPARE_W:0] wl_pv_spare_ptr_o,
    output logic        [   REGIONS-1:0]            wl_scrub_format_o,
    output logic        [   REGIONS-1:0]            wl_scrub_migrate_o,
    output slot_t       [     BANKS-1:0]            wl_scrub_gap_o
);

  // Map registers and their table views
  la_t [BANKS-1:0] start_bank;
  slot_t [BANKS-1:0] gap_bank;
  logic [BANKS-1:0][SPARE_W:0] spare_ptr_bank;
  logic map_write;
  logic rewrite_write;
  logic rewrite_valid;
  bank_t rewrite_bank;
  slot_t rewrite_slot;
  logic [SPARES-1:0] retire_valid;
  bank_t [SPARES-1:0] retire_bank;
  slot_t [SPARES-1:0] retire_slot;
  logic [SPARES-1:0][SPARE_W-1:0] retire_spare;
  logic [REGIONS-1:0] region_format;

  // Map changes of a completed job
  bank_t job_bank;
  logic job_move;
  logic job_retire;
  logic [SPARES-1:0] job_target;
  slot_t job_slot;
  logic [SPARE_W-1:0] job_spare;
  logic [SPARE_W:0] job_claim_end;
  logic job_save;
  logic job_restore;
  slot_t save_slot;
  bank_t save_bank;

  lzf_map_regs #(
      .BANKS(BANKS)
  ) u_map_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .host_en_i        (cfg_i.host_en),
      .reg_unit_wr_i    (reg_unit_wr_i),
      .reg_unit_addr_i  (reg_unit_addr_i),
      .wl_reg_rdata_o   (wl_reg_rdata_o),
      .wl_reg_hit_o     (wl_reg_hit_o),
      .wl_reg_wr_err_o  (wl_reg_wr_err_o),
      .scrub_wl_region_i(scrub_wl_region_i),
      .job_bank_i       (job_bank),
      .job_move_i       (job_move),
      .job_retire_i     (job_retire),
      .job_target_i     (job_target),
      .job_slot_i       (job_slot),
      .job_spare_i      (job_spare),
      .job_claim_end_i  (job_claim_end),
      .job_save_i       (job_save),
      .job_restore_i    (job_restore),
      .save_slot_i      (save_slot),
      .save_bank_i      (save_bank),
      .map_write_o      (map_write),
      .rewrite_write_o  (rewrite_write),
      .start_o          (start_bank),
      .gap_o            (gap_bank),
      .spare_ptr_o      (spare_ptr_bank),
      .rewrite_valid_o  (rewrite_valid),
      .rewrite_bank_o   (rewrite_bank),
      .rewrite_slot_o   (rewrite_slot),
      .retire_valid_o   (retire_valid),
      .retire_bank_o    (retire_bank),
      .retire_slot_o    (retire_slot),
      .retire_spare_o   (retire_spare),
      .region_format_o  (region_format),
      .region_migrate_o (wl_scrub_migrate_o)
  );

  lzf_map_xlate #(
      .BANKS(BANKS)
  ) u_map_xlate (
      .clk               (clk),
      .rst_n             (rst_n),
      .arb_wl_pre_valid_i(arb_wl_pre_valid_i),
      .arb_wl_pre_load_i (arb_wl_pre_load_i),
      .arb_wl_pre_host_i (arb_wl_pre_host_i),
      .arb_wl_pre_retry_i(arb_wl_pre_retry_i),
      .rd_wl_host_la_i   (rd_wl_host_la_i),
      .rd_wl_retry_la_i  (rd_wl_retry_la_i),
      .rd_wl_park_la_i   (rd_wl_park_la_i),
      .arb_wl_slot_pick_i(arb_wl_slot_pick_i),
      .lb_wl_job_sum_i   (lb_wl_job_sum_i),
      .wl_xlate_o        (wl_xlate_o),
      .start_i           (start_bank),
      .gap_i             (gap_bank),
      .retire_valid_i    (retire_valid),
      .retire_bank_i     (retire_bank),
      .retire_slot_i     (retire_slot),
      .retire_spare_i    (retire_spare),
      .region_format_i   (region_format)
  );

  lzf_map_jobs #(
      .BANKS(BANKS)
  ) u_map_jobs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_i               (cfg_i),
      .pv_job_result_i     (pv_job_result_i),
      .region_update_i     (scrub_wl_region_i.valid),
      .scrub_arb_patrol_i  (scrub_arb_patrol_i),
      .arb_wl_maint_start_i(arb_wl_maint_start_i),
      .wl_arb_maint_o      (wl_arb_maint_o),
      .wl_arb_maint_first_o(wl_arb_maint_first_o),
      .wl_arb_rewrite_la_o (wl_arb_rewrite_la_o),
      .wl_map_seq_o        (wl_map_seq_o),
      .wl_map_change_o     (wl_map_change_o),
      .map_write_i         (map_write),
      .rewrite_write_i     (rewrite_write),
      .start_i             (start_bank),
      .gap_i               (gap_bank),
      .spare_ptr_i         (spare_ptr_bank),
      .rewrite_valid_i     (rewrite_valid),
      .rewrite_bank_i      (rewrite_bank),
      .rewrite_slot_i      (rewrite_slot),
      .retire_valid_i      (retire_valid),
      .retire_bank_i       (retire_bank),
      .retire_slot_i       (retire_slot),
      .retire_spare_i      (retire_spare),
      .region_format_i     (region_format),
      .job_bank_o          (job_bank),
      .job_move_o          (job_move),
      .job_retire_o        (job_retire),
      .job_target_o        (job_target),
      .job_slot_o          (job_slot),
      .job_spare_o         (job_spare),
      .job_claim_end_o     (job_claim_end),
      .job_save_o          (job_save),
      .job_restore_o       (job_restore),
      .save_slot_o         (save_slot),
      .save_bank_o         (save_bank)
  );

  // Unit outputs
  assign wl_lb_start_o = start_bank;
  assign wl_scrub_gap_o = gap_bank;
  assign wl_pv_spare_ptr_o = spare_ptr_bank;
  assign wl_scrub_format_o = region_format;
  assign wl_arb_rewrite_valid_o = rewrite_valid;

endmodule
