// Map side of the line jobs: moves, retirements and the next maintenance job.
//
// A completed job changes the map of its own bank: a gap move steps GAP and
// START, a retirement claims spares and picks the table entry to write, a
// patrol save records REWRITE and a restore clears it. Every such completion
// and every region command of the patrol counts once in MAP_SEQ. The next maintenance
// job and its translations come from lzf_maint_job.
module lzf_map_jobs
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  cfg_t                                     cfg_i,
    input  job_result_t                              pv_job_result_i,
    input  logic                                     region_update_i,
    input  patrol_req_t                              scrub_arb_patrol_i,
    input  logic                                     arb_wl_maint_start_i,
    output job_grant_t                               wl_arb_maint_o,
    output logic                                     wl_arb_maint_first_o,
    output la_t                                      wl_arb_rewrite_la_o,
    output logic        [MAP_SEQ_W-1:0]              wl_map_seq_o,
    output logic                                     wl_map_change_o,
    input  logic                                     map_write_i,
    input  logic                                     rewrite_write_i,
    input  la_t         [    BANKS-1:0]              start_i,
    input  slot_t       [    BANKS-1:0]              gap_i,
    input  logic        [    BANKS-1:0][  SPARE_W:0] spare_ptr_i,
    input  logic                                     rewrite_valid_i,
    input  bank_t                                    rewrite_bank_i,
    input  slot_t                                    rewrite_slot_i,
    input  logic        [   SPARES-1:0]              retire_valid_i,
    input  bank_t       [   SPARES-1:0]              retire_bank_i,
    input  slot_t       [   SPARES-1:0]              retire_slot_i,
    input  logic        [   SPARES-1:0][SPARE_W-1:0] retire_spare_i,
    input  logic        [  REGIONS-1:0]              region_format_i,
    output bank_t                                    job_bank_o,
    output logic                                     job_move_o,
    output logic                                     job_retire_o,
    output logic        [   SPARES-1:0]              job_target_o,
    output slot_t                                    job_slot_o,
    output logic        [  SPARE_W-1:0]              job_spare_o,
    output logic        [    SPARE_W:0]              job_claim_end_o,
    output logic                                     job_save_o,
    output logic                                     job_restore_o,
    output slot_t                                    save_slot_o,
    output bank_t                                    save_bank_o
);

  localparam int unsigned SPARE_PTR_W = SPARE_W + 1;

  // Map sizes of one bank
  localparam int unsigned BANK_SPARES = bank_spares(BANKS);

  typedef logic [SPARE_PTR_W-1:0] spare_ptr_t;
  typedef logic [SPARE_W-1:0] spare_t;

  // Bank as an index of the per-bank registers, constant with one bank
  function automatic int unsigned bank_index(bank_t bank);
    return (BANKS > 1) ? int'(bank) : 0;
  endfunction

  // Job completions. A retirement claims spares from its bank's pointer on and
  // retires the destination slot to the last of them: the entry of the bank and
  // slot when there is one, else the lowest-numbered invalid entry.
  typedef struct packed {
    slot_t slot;
    la_t   la;
  } visit_t;

  job_result_t result;
  bank_t result_bank;
  logic result_retire;
  logic result_move;
  logic result_save;
  logic result_restore;
  logic job_map_update;
  logic region_update;
  spare_ptr_t claim_end;
  spare_t claim_spare;
  logic [SPARES-1:0] result_hit;
  logic [SPARES-1:0] first_free;
  logic [SPARES-1:0] result_target;
  visit_t visit_q;

  assign result = pv_job_result_i;
  assign result_bank = (BANKS > 1) ? result.bank : '0;
  assign claim_end = spare_ptr_i[bank_index(result_bank)] + spare_ptr_t'(result.spares);
  assign claim_spare = spare_t'(claim_end - 1'b1);
  assign result_retire = result.valid && (result.spares != '0)
      && (claim_end <= spare_ptr_t'(BANK_SPARES));
  assign result_move = result.valid && (result.kind == JOB_MOVE);
  assign result_save = result.valid && (result.kind == JOB_PATROL) && result.saved;
  assign result_restore = result.valid && (result.kind == JOB_RESTORE);
  assign job_map_update = result_retire || result_move || result_save || result_restore;
  assign region_update = region_update_i;

  always_comb begin
    for (int i = 0; i < SPARES; i++) begin
      result_hit[i] = retire_valid_i[i] && (retire_slot_i[i] == result.slot)
          && (retire_bank_i[i] == result_bank);
    end
  end

  // Lowest invalid entry: invalid, with every entry below it valid
  // The running AND over the entries below is a log-depth prefix tree. Written
  // as a chain, it stays a chain in synthesis and misses the clock.
  logic [SPARES-1:0] valid_below;

  always_comb begin
    valid_below = {retire_valid_i[SPARES-2:0], 1'b1};
    for (int span = 1; span < SPARES; span = span * 2) begin
      for (int i = SPARES - 1; i >= span; i--) begin
        valid_below[i] = valid_below[i] & valid_below[i-span];
      end
    end
  end

  assign first_free = valid_below & ~retire_valid_i;

  assign result_target = (|result_hit) ? result_hit : first_free;

  assign job_bank_o = result_bank;
  assign job_move_o = result_move;
  assign job_retire_o = result_retire;
  assign job_target_o = result_target;
  assign job_slot_o = result.slot;
  assign job_spare_o = claim_spare;
  assign job_claim_end_o = claim_end;
  assign job_save_o = result_save;
  assign job_restore_o = result_restore;

  // Slot and line of the patrol job in flight, for its REWRITE record
  lzf_reg #(
      .T(visit_t)
  ) u_visit (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (arb_wl_maint_start_i && (wl_arb_maint_o.kind == JOB_PATROL)),
      .d    ('{slot: wl_arb_maint_o.src.slot, la: wl_arb_maint_o.la}),
      .q    (visit_q)
  );

  assign save_slot_o = visit_q.slot;
  assign save_bank_o = la_bank(visit_q.la, BANKS);

  // Map sequence. A job completion is one change whatever it changed, and a
  // region command in the same cycle is a second one.
  typedef logic [MAP_SEQ_W-1:0] map_seq_t;

  logic [MAP_SEQ_W-1:0] map_seq_q;
  logic map_change_q;

  lzf_reg #(
      .T(map_seq_t)
  ) u_map_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_map_update || region_update),
      .d    (map_seq_q + map_seq_t'(job_map_update) + map_seq_t'(region_update)),
      .q    (map_seq_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_map_change (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_map_update || region_update || map_change_q),
      .d    (job_map_update || region_update),
      .q    (map_change_q)
  );

  assign wl_map_seq_o = map_seq_q;
  assign wl_map_change_o = map_change_q;

  // Next maintenance job
  logic map_update;

  assign map_update = map_write_i || job_map_update || region_update;

  lzf_maint_job #(
      .BANKS(BANKS)
  ) u_maint_job (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_en_i      (cfg_i.host_en),
      .map_sync_i     (cfg_i.map_sync),
      .map_ack_i      (cfg_i.map_ack),
      .gap_interval_i (cfg_i.gap_interval),
      .map_seq_i      (map_seq_q),
      .map_write_i    (map_write_i),
      .result_i       (result),
      .start_i        (start_i),
      .gap_i          (gap_i),
      .rewrite_valid_i(rewrite_valid_i),
      .rewrite_bank_i (rewrite_bank_i),
      .rewrite_slot_i (rewrite_slot_i),
      .rewrite_write_i(rewrite_write_i),
      .save_done_i    (result_save),
      .save_la_i      (visit_q.la),
      .patrol_i       (scrub_arb_patrol_i),
      .map_update_i   (map_update),
      .retire_valid_i (retire_valid_i),
      .retire_bank_i  (retire_bank_i),
      .retire_slot_i  (retire_slot_i),
      .retire_spare_i (retire_spare_i),
      .region_format_i(region_format_i),
      .maint_first_o  (wl_arb_maint_first_o),
      .rewrite_la_o   (wl_arb_rewrite_la_o),
      .maint_job_o    (wl_arb_maint_o)
  );

  // Result fields for the telemetry
  logic unused_inputs;

  assign unused_inputs = ^{result.la, result.src_uncorr, result.write_fail};

endmodule
