// Formal harness of the arbiter with two banks: no host read is sensed in the job's bank outside
// a pause point, and no read of a running restore's line is granted
//
// Reads of both banks (the AR at the handshake, retries and parked reads), program jobs,
// maintenance offers, the pause flags, decoder room and the port's readiness are all free within
// the rules of their interfaces. The translation gives each line the bank of its LA bit 14, as
// the map does. A read decided for the job's bank must come at a pause point of the job and not
// in its completion cycle, and none is decided for a job's bank in the job's grant cycle, so none
// is sensed in the job's source part or after its last verify. The prove task closes by
// induction at depth 20, at two banks, PAUSE_READS up to 3 and tSENSE up to 4.
module lzf_op_arb_banks_formal
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS      = 2,
    parameter int unsigned PAUSE_MAX  = 3,
    parameter int unsigned TSENSE_MAX = 4
) (
    input logic                                clk,
    input logic                    [       63:0] constants_free,
    input rd_sense_req_t                       sense_free,
    input rd_sense_req_t           [BANKS-1:0] retry_free,
    input logic                                retry_older_free,
    input rd_sense_req_t           [BANKS-1:0] park_free,
    input logic                    [BANKS-1:0] park_wait_free,
    input logic                                park_older_free,
    input lb_job_t                             lb_job_free,
    input logic                                lb_full_free,
    input logic                [MAP_SEQ_W-1:0] map_seq_free,
    input xlate_t                              xlate_free,
    input logic                                dec_ready_free,
    input logic                    [BANKS-1:0] issue_ok_free,
    input logic                                stream_ok_free,
    input logic                                job_load_ok_free,
    input logic                                done_free,
    input job_pause_t                          pause_free,
    input job_grant_t                          maint_free,
    input logic                                maint_first_free,
    input logic                                rewrite_valid_free,
    input la_t                                 rewrite_la_free,
    input logic                                park_room_free
);

  // Configuration, free in the first cycle and constant after it
  typedef struct packed {
    logic                 host_en;
    logic                 map_sync;
    logic [MAP_SEQ_W-1:0] map_ack;
    logic [7:0]           read_run_limit;
    logic [7:0]           pause_reads;
    logic [3:0]           t_sense;
  } constants_t;

  constants_t constants;
  constants_t constants_q;

  assign constants = constants_t'(constants_free[$bits(constants_t)-1:0]);

  always @(posedge clk) constants_q <= constants;

  cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.host_en = constants.host_en;
    cfg.map_sync = constants.map_sync;
    cfg.map_ack = constants.map_ack;
    cfg.read_run_limit = constants.read_run_limit;
    cfg.pause_reads = constants.pause_reads;
    cfg.timing.t_sense = constants.t_sense;
  end

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  always_comb begin
    assume (constants.pause_reads <= 8'(PAUSE_MAX));
    assume (constants.t_sense >= 4'd2 && constants.t_sense <= 4'(TSENSE_MAX));
    if (started_q) begin
      assume (constants == constants_q);
    end
  end

  // Arbiter under proof
  logic [BANKS-1:0] sense_ok;
  logic [BANKS-1:0] park_ok;
  logic [BANKS-1:0] retry_ack;
  logic [BANKS-1:0] park_ack;
  line_event_t rd_hold;
  logic lb_start_valid;
  lb_idx_t lb_start_entry;
  logic pre_valid;
  logic pre_host;
  logic pre_retry;
  slot_pick_t slot_pick;
  la_t slot_la;
  region_t ref_region;
  ladder_step_t ref_step;
  sense_cmd_t arb_sense;
  logic hold;
  job_grant_t job;
  logic tel_lend;
  logic paused;
  logic maint_start;
  logic patrol_ack;
  logic idle;

  lzf_op_arb #(
      .BANKS(BANKS)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_i                 (cfg),
      .rd_arb_sense_i        (sense_free),
      .arb_rd_sense_ok_o     (sense_ok),
      .arb_rd_park_ok_o      (park_ok),
      .rd_arb_retry_i        (retry_free),
      .rd_arb_retry_older_i  (retry_older_free),
      .arb_rd_retry_ack_o    (retry_ack),
      .rd_arb_park_i         (park_free),
      .rd_arb_park_wait_i    (park_wait_free),
      .rd_arb_park_older_i   (park_older_free),
      .arb_rd_park_ack_o     (park_ack),
      .arb_rd_hold_o         (rd_hold),
      .lb_arb_job_i          (lb_job_free),
      .lb_arb_full_i         (lb_full_free),
      .arb_lb_start_valid_o  (lb_start_valid),
      .arb_lb_start_entry_o  (lb_start_entry),
      .wl_map_seq_i          (map_seq_free),
      .arb_wl_pre_valid_o    (pre_valid),
      .arb_wl_pre_load_o     (),
      .arb_wl_pre_host_o     (pre_host),
      .arb_wl_pre_retry_o    (pre_retry),
      .arb_wl_slot_pick_o    (slot_pick),
      .wl_xlate_i            (xlate_free),
      .arb_ref_region_o      (ref_region),
      .arb_ref_step_o        (ref_step),
      .ref_arb_codes_i       ('0),
      .dec_arb_ready_i       (dec_ready_free),
      .arb_mp_sense_o        (arb_sense),
      .mp_arb_issue_ok_i     (issue_ok_free),
      .mp_arb_stream_ok_i    (stream_ok_free),
      .arb_mp_hold_o         (hold),
      .mp_arb_job_load_ok_i  (job_load_ok_free),
      .arb_pv_job_o          (job),
      .pv_arb_done_i         (done_free),
      .pv_arb_pause_i        (pause_free),
      .arb_tel_lend_o        (tel_lend),
      .arb_paused_o          (paused),
      .wl_arb_maint_i        (maint_free),
      .wl_arb_maint_first_i  (maint_first_free),
      .wl_arb_rewrite_valid_i(rewrite_valid_free),
      .wl_arb_rewrite_la_i   (rewrite_la_free),
      .arb_wl_maint_start_o  (maint_start),
      .arb_scrub_patrol_ack_o(patrol_ack),
      .arb_idle_o            (idle)
  );

  // Map: the translation of the line picked in a decision carries that line's bank, and an offer
  // of the wear leveler changes only after it has dropped
  la_t pick_la_q;
  logic pick_q = 1'b0;
  job_grant_t maint_q;

  assign slot_la = slot_pick.park ? park_free[slot_pick.bank].la : retry_free[slot_pick.bank].la;

  always @(posedge clk) begin
    pick_q <= pre_valid;
    pick_la_q <= pre_host ? sense_free.la : (pre_retry ? slot_la : lb_job_free.la);
    maint_q <= maint_free;
  end

  always_comb begin
    if (pick_q) begin
      assume (xlate_free.bank == la_bank(pick_la_q, BANKS));
    end
    if (maint_free.valid) begin
      assume (maint_free.xl.bank == maint_free.src.bank);
    end
    if (started_q && maint_free.valid && maint_q.valid) begin
      assume (maint_free == maint_q);
    end
  end

  // Line job, from its grant to the sequencer's done pulse, in the bank of its rows
  logic job_run_q = 1'b0;
  logic restore_run_q = 1'b0;
  bank_t job_bank_q = '0;

  always @(posedge clk) begin
    if (job.valid) begin
      job_run_q <= 1'b1;
      restore_run_q <= (job.kind == JOB_RESTORE);
      job_bank_q <= job.xl.bank;
    end else if (done_free) begin
      job_run_q <= 1'b0;
      restore_run_q <= 1'b0;
    end
  end

  // AXI and the read front end: an AR that is neither granted nor parked (a park needs a free
  // place, park_room_free) stays with its line. A ready restore comes from a valid REWRITE
  // record, whose line stays while the restore runs, and no retry or parked read of the held
  // line is offered.
  logic sense_wait_q = 1'b0;
  logic sense_valid_q = 1'b0;
  la_t sense_la_q;
  la_t rewrite_la_q;
  bank_t sense_bank;

  assign sense_bank = la_bank(sense_free.la, BANKS);

  always @(posedge clk) begin
    sense_wait_q <= rst_n && sense_free.valid && !sense_ok[sense_bank]
        && !(park_ok[sense_bank] && park_room_free);
    sense_valid_q <= rst_n && sense_free.valid;
    sense_la_q <= sense_free.la;
    rewrite_la_q <= rewrite_la_free;
  end

  always_comb begin
    if (sense_wait_q) begin
      assume (sense_free.valid && sense_free.la == sense_la_q);
    end
    if (maint_free.valid && maint_free.kind == JOB_RESTORE) begin
      assume (rewrite_valid_free);
      assume (maint_free.xl.bank == la_bank(rewrite_la_free, BANKS));
    end
    if (restore_run_q) begin
      assume (rewrite_valid_free && rewrite_la_free == rewrite_la_q);
    end
  end

  // Sequencer: pause flags and done only inside a job, a current wait only at a pause point
  always_comb begin
    if (!job_run_q) begin
      assume (!done_free);
      assume (pause_free == '0);
    end
    if (pause_free.current_wait) begin
      assume (pause_free.point && !pause_free.command);
    end
    if (done_free) begin
      assume (!pause_free.point && !pause_free.command && !pause_free.stream);
    end
  end

  // Offers of the read front end are of their own bank and not of the held line
  for (genvar b = 0; b < BANKS; b++) begin : g_offer
    always_comb begin
      if (retry_free[b].valid) begin
        assume (la_bank(retry_free[b].la, BANKS) == bank_t'(b));
        assume (!(rd_hold.valid && (retry_free[b].la == rd_hold.la)));
      end
      if (park_free[b].valid) begin
        assume (la_bank(park_free[b].la, BANKS) == bank_t'(b));
        assume (!(rd_hold.valid && (park_free[b].la == rd_hold.la)));
        assume (park_wait_free[b]);
      end
    end
  end

  // Reads decided in this cycle, by bank
  bank_t ar_bank;
  logic [BANKS-1:0] decided;

  assign ar_bank = la_bank(sense_free.la, BANKS);

  for (genvar b = 0; b < BANKS; b++) begin : g_decided
    assign decided[b] = (retry_ack[b] && retry_free[b].valid) || (park_ack[b] && park_free[b].valid)
        || (sense_free.valid && sense_ok[b] && (ar_bank == bank_t'(b)));
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      // a read of the job's bank is decided only at a pause point, with lending on, and not in
      // the job's completion cycle
      if (job_run_q && decided[job_bank_q]) begin
        assert (pause_free.point && !done_free && (constants.pause_reads != '0));
      end

      // no read of a job's bank is decided in the job's grant cycle
      if (job.valid) begin
        assert (!decided[job.xl.bank]);
      end

      // the harness's view of the job agrees with the arbiter's, which lets induction close
      assert (job_run_q == u_dut.job_busy_q);
      if (job_run_q) begin
        assert (job_bank_q == u_dut.g_two_banks.u_stream.job_bank_q);
      end
      assert (restore_run_q == u_dut.restore_run_q);
      if (restore_run_q) begin
        assert (job_run_q && (job_bank_q == la_bank(rewrite_la_q, BANKS)));
      end
      if (u_dut.ar_wait_q) begin
        assert (sense_wait_q);
      end
      if (sense_valid_q) begin
        assert (u_dut.ar_restore_q == (sense_la_q == rewrite_la_q));
      end

      // the line of a running restore is never decided
      if (restore_run_q && sense_free.valid && sense_ok[sense_bank]) begin
        assert (sense_free.la != rewrite_la_free);
      end

      // one read at a time, and none while the job's source sense waits for the stream
      assert ((decided & (decided - 1'b1)) == '0);
      if (job_run_q && pause_free.stream) begin
        assert (decided == '0);
      end
    end
  end

  // Reachability: a read lent in the job's bank, a free-bank read beside a job, and a parked read
  // granted at a pause point
  always @(posedge clk) begin
    if (rst_n) begin
      cover (job_run_q && decided[job_bank_q]);
      cover (job_run_q && decided[!job_bank_q]);
      cover (job_run_q && park_ack[job_bank_q] && park_free[job_bank_q].valid);
    end
  end

endmodule
