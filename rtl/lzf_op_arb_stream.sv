// Read decisions of the arbiter with two banks: who takes the next opening of the sense stream.
//
// An opening needs the port's stream spacing, decoder room and no read in its grant cycle. The
// running job's source sense takes it first, then a read of the job's bank at a pause point (a
// lent read, for which the job holds its next command), then a read of a free bank: retries
// before parked reads before the AR at the handshake, the older bank first. A ready job or a
// restore or move is passed only by reads of its own bank, and is decided in a cycle without a
// read. Every answer to the read front end comes from flops or short terms of flops.
module lzf_op_arb_stream
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  cfg_t                      cfg_i,
    input  rd_sense_req_t             rd_arb_sense_i,
    output logic          [BANKS-1:0] arb_rd_sense_ok_o,
    output logic          [BANKS-1:0] arb_rd_park_ok_o,
    input  rd_sense_req_t [BANKS-1:0] rd_arb_retry_i,
    input  logic                      rd_arb_retry_older_i,
    output logic          [BANKS-1:0] arb_rd_retry_ack_o,
    input  rd_sense_req_t [BANKS-1:0] rd_arb_park_i,
    input  logic          [BANKS-1:0] rd_arb_park_wait_i,
    input  logic                      rd_arb_park_older_i,
    output logic          [BANKS-1:0] arb_rd_park_ack_o,
    input  lb_job_t                   lb_arb_job_i,
    input  logic                      job_ready_i,
    input  logic                      job_due_i,
    input  logic                      maint_first_i,
    input  logic                      maint_last_i,
    input  logic                      maint_block_i,
    input  job_grant_t                wl_arb_maint_i,
    input  logic                      dec_arb_ready_i,
    input  logic          [BANKS-1:0] mp_arb_issue_ok_i,
    input  logic                      mp_arb_stream_ok_i,
    input  job_pause_t                pv_arb_pause_i,
    input  logic                      pv_arb_done_i,
    input  logic                      job_load_i,
    input  logic                      lend_room_i,
    input  logic                      read_granted_i,
    input  logic                      job_granted_i,
    input  bank_t                     grant_bank_i,
    input  logic                      grant_source_i,
    input  logic                      job_busy_i,
    input  logic                      job_start_i,
    input  logic                      ar_wait_i,
    input  logic                      sense_restore_hit_i,
    output logic                      read_decide_o,
    output logic                      lend_decide_o,
    output logic                      ar_granted_o,
    output logic                      job_decide_o,
    output logic                      maint_decide_o,
    output logic                      read_pass_job_o,
    output logic                      read_pass_maint_o,
    output logic                      pre_host_o,
    output logic                      pre_retry_o,
    output slot_pick_t                slot_pick_o,
    output rd_slot_t                  grant_slot_o,
    output ladder_step_t              grant_step_o,
    output logic                      job_hold_o
);

  // The bank vectors below index two banks by a one-bit bank number
  if (BANKS != 2) begin : g_banks_check
    $fatal(1, "lzf_op_arb_stream is built for two banks, BANKS is %0d", BANKS);
  end

  localparam int unsigned HOLD_W = 4;
  localparam int unsigned HOLD_MIN = 7;

  typedef logic [HOLD_W-1:0] hold_count_t;

  // Job's bank, and the first cycle of a job
  bank_t job_bank_q;
  logic  job_first_q;
  logic  job_source_q;

  lzf_reg #(
      .T(bank_t)
  ) u_job_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_start_i),
      .d    (grant_bank_i),
      .q    (job_bank_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_job_first (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_start_i || job_first_q),
      .d    (job_start_i),
      .q    (job_first_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_job_source (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_start_i),
      .d    (grant_source_i),
      .q    (job_source_q)
  );

  // Bank of the AR at the handshake, and of the one that waited there last cycle
  bank_t ar_bank;
  bank_t ar_bank_q;

  assign ar_bank = la_bank(rd_arb_sense_i.la, BANKS);

  lzf_reg #(
      .T(bank_t)
  ) u_ar_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (rd_arb_sense_i.valid),
      .d    (ar_bank),
      .q    (ar_bank_q)
  );

  // Banks held by a job, from its grant cycle to its completion. An AR of such a bank that is
  // not granted next cycle may be parked.
  logic [BANKS-1:0] held;

  for (genvar b = 0; b < BANKS; b++) begin : g_held
    assign held[b] = (job_busy_i && (job_bank_q == bank_t'(b)))
        || (job_granted_i && (grant_bank_i == bank_t'(b)));
  end

  assign arb_rd_park_ok_o = held;

  // Openings. The job's source sense goes first: in its first cycle, and whenever the sequencer
  // shows a stream sense waiting for the port. The sequencer offers that sense two cycles after
  // the grant, so a read decided in the grant cycle is on the pins by then and delays it by at
  // most tSENSE. Keeping the grant cycle's opening for the job instead would leave the stream idle
  // for a cycle.
  logic source_first;
  logic opening;

  assign source_first = (job_first_q && job_source_q) || (job_busy_i && pv_arb_pause_i.stream);
  assign opening = mp_arb_stream_ok_i && dec_arb_ready_i && !read_granted_i && !source_first;

  // Lending at a pause point. While a read of the job's bank waits there and the job's port could
  // take a command, the job holds its next command and no read of the free bank is granted. Only
  // the cycles in which a command of the job waits count against the bound of max(tSENSE, 7) per
  // lent read, and a hold that runs out ends lending until the job's next command.
  //
  // A parked read that waits only for R room is held for as well, so the reads of the free bank
  // stop booking R windows and its window comes within the hold. A hold of max(tSENSE, 7) cycles
  // may still end in a grant in the next cycle, because a window booked in the cycle before the
  // pause point frees R eight cycles later. That last cycle is held only when the read takes it,
  // so the job never waits longer.
  hold_count_t hold_count_q;
  hold_count_t hold_limit;
  logic        hold_spent;
  logic        hold_last;
  logic        lend_point;
  logic        job_retry;
  logic        job_park;
  logic        job_park_wait;
  logic        job_ar;
  logic        hold;
  logic        lend_allowed;
  logic        lend_retry;
  logic        lend_park;
  logic        lend_sense;

  assign hold_limit = (cfg_i.timing.t_sense > hold_count_t'(HOLD_MIN)) ? cfg_i.timing.t_sense
      : hold_count_t'(HOLD_MIN);
  assign hold_spent = (hold_count_q > hold_limit);
  assign hold_last = (hold_count_q == hold_limit);
  assign lend_point = job_busy_i && !pv_arb_done_i && pv_arb_pause_i.point && lend_room_i
      && !hold_spent;
  assign job_retry = rd_arb_retry_i[job_bank_q].valid;
  assign job_park = rd_arb_park_i[job_bank_q].valid;
  assign job_park_wait = rd_arb_park_wait_i[job_bank_q];
  assign job_ar = ar_wait_i && (ar_bank_q == job_bank_q) && !sense_restore_hit_i;
  assign hold = lend_point && mp_arb_issue_ok_i[job_bank_q]
      && (hold_last ? (opening && (job_retry || job_park))
      : (job_retry || job_park || job_park_wait || job_ar));

  // The hold keeps the job's command out of the port, so a lent sense never queues behind it.
  // Without a hold a command loading now ends the pause point, as with one bank.
  assign lend_allowed = lend_point && opening && mp_arb_issue_ok_i[job_bank_q] && !job_load_i;
  assign lend_retry = lend_allowed && job_retry;
  assign lend_park = lend_allowed && !job_retry && job_park;
  assign lend_sense = lend_allowed && !job_retry && !job_park && !sense_restore_hit_i;

  // Reads of a free bank. A ready job, restore or move blocks only the reads of its own bank.
  // The bank of a restore or move is known once its offer is valid, and until then it blocks
  // both.
  bank_t             host_bank;
  logic  [BANKS-1:0] read_turn;
  logic  [BANKS-1:0] free_ok;
  logic  [BANKS-1:0] free_retry;
  logic  [BANKS-1:0] free_park;

  assign host_bank = la_bank(lb_arb_job_i.la, BANKS);

  for (genvar b = 0; b < BANKS; b++) begin : g_free
    logic maint_here;

    assign maint_here = !wl_arb_maint_i.valid || (wl_arb_maint_i.xl.bank == bank_t'(b));
    assign read_turn[b] = !(job_due_i && (host_bank == bank_t'(b)))
        && !(maint_block_i && maint_here);
    assign free_ok[b] = !held[b] && read_turn[b] && opening && mp_arb_issue_ok_i[b] && !hold;
    assign free_retry[b] = free_ok[b] && rd_arb_retry_i[b].valid;
    assign free_park[b] = free_ok[b] && rd_arb_park_i[b].valid;
  end

  // Oldest first across the banks
  logic  any_free_retry;
  logic  any_free_park;
  bank_t retry_bank;
  bank_t park_bank;

  assign any_free_retry = |free_retry;
  assign any_free_park = |free_park;
  assign retry_bank = bank_t'(free_retry[1] && (!free_retry[0] || rd_arb_retry_older_i));
  assign park_bank = bank_t'(free_park[1] && (!free_park[0] || rd_arb_park_older_i));

  // Decisions. A lent retry or parked read holds the job, so no free read is granted beside it.
  // A new AR of the job's bank is lent only when no free retry or parked read takes the opening,
  // and otherwise the front end parks it.
  logic                      ar_free;
  logic                      slot_pick;
  bank_t                     slot_bank;
  logic                      slot_park;
  rd_sense_req_t             slot_read;
  logic          [BANKS-1:0] retry_ack;
  logic          [BANKS-1:0] park_ack;

  assign ar_free = !any_free_retry && !any_free_park;

  for (genvar b = 0; b < BANKS; b++) begin : g_ack
    logic job_here;

    assign job_here = (job_bank_q == bank_t'(b));
    assign retry_ack[b] = (lend_retry && job_here) || (any_free_retry && (retry_bank == bank_t'(b)));
    assign park_ack[b] = (lend_park && job_here)
        || (!any_free_retry && any_free_park && (park_bank == bank_t'(b)));
    assign arb_rd_sense_ok_o[b] = ar_free && (free_ok[b] || (lend_sense && job_here));
  end

  assign arb_rd_retry_ack_o = retry_ack;
  assign arb_rd_park_ack_o  = park_ack;

  // The retry or parked read that would be picked. The map has LA + START of every offer ready,
  // so the pick, which waits on the job's bank and the hold, only selects a sum.
  always_comb begin
    slot_pick = 1'b1;
    slot_bank = job_bank_q;
    slot_park = 1'b0;
    if (lend_retry) begin
      slot_bank = job_bank_q;
    end else if (lend_park) begin
      slot_park = 1'b1;
    end else if (any_free_retry) begin
      slot_bank = retry_bank;
    end else if (any_free_park) begin
      slot_bank = park_bank;
      slot_park = 1'b1;
    end else begin
      slot_pick = 1'b0;
    end
  end

  assign slot_read = slot_park ? rd_arb_park_i[slot_bank] : rd_arb_retry_i[slot_bank];

  assign ar_granted_o = rd_arb_sense_i.valid && arb_rd_sense_ok_o[ar_bank];
  assign read_decide_o = (|retry_ack) || (|park_ack) || ar_granted_o;
  assign lend_decide_o = lend_retry || lend_park
      || (lend_sense && ar_granted_o && (ar_bank == job_bank_q));

  assign pre_host_o = ar_granted_o;
  assign pre_retry_o = (|retry_ack) || (|park_ack);
  assign slot_pick_o = '{park: slot_park, bank: slot_bank};
  assign grant_slot_o = slot_pick ? slot_read.slot : rd_arb_sense_i.slot;
  assign grant_step_o = slot_pick ? slot_read.step : rd_arb_sense_i.step;

  // Reads that pass a ready job or a restore or move: free reads of its bank
  bank_t decided_bank;
  logic  free_decide;

  assign decided_bank = slot_pick ? slot_bank : ar_bank;
  assign free_decide = read_decide_o && !lend_decide_o;
  assign read_pass_job_o = free_decide && (decided_bank == host_bank);
  assign read_pass_maint_o = free_decide
      && (!wl_arb_maint_i.valid || (wl_arb_maint_i.xl.bank == decided_bank));

  // Jobs. Only reads of the job's own bank hold it back, and it is decided in a cycle without a
  // read, which the grant register's priority gives.
  logic job_free;
  logic host_reads;
  logic patrol_reads;

  assign job_free = !job_busy_i && !job_granted_i;
  assign host_reads = rd_arb_retry_i[host_bank].valid || rd_arb_park_wait_i[host_bank]
      || (rd_arb_sense_i.valid && (ar_bank == host_bank));
  assign patrol_reads = rd_arb_retry_i[wl_arb_maint_i.xl.bank].valid
      || rd_arb_park_wait_i[wl_arb_maint_i.xl.bank]
      || (rd_arb_sense_i.valid && (ar_bank == wl_arb_maint_i.xl.bank));
  assign job_decide_o = job_free && job_ready_i && !maint_first_i && (job_due_i || !host_reads);
  assign maint_decide_o = job_free && wl_arb_maint_i.valid
      && ((maint_first_i && (wl_arb_maint_i.kind != JOB_PATROL))
      || (maint_last_i && !job_ready_i && !patrol_reads));

  // The job's commands wait while it holds for a lent read, and its stream sense waits while the
  // decoder has no room, because that sense no longer follows a decision that checked the room
  assign job_hold_o = hold || (job_busy_i && pv_arb_pause_i.stream && !dec_arb_ready_i);

  // Hold cycles since the job's last command or lent read
  logic hold_clear;

  assign hold_clear = job_start_i || job_load_i || lend_decide_o;

  lzf_reg #(
      .T(hold_count_t)
  ) u_hold_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (hold_clear || (hold && pv_arb_pause_i.command)),
      .d    (hold_clear ? '0 : hold_count_q + 1'b1),
      .q    (hold_count_q)
  );

  // Configuration fields for other units
  logic unused_cfg;
  logic unused_offer;

  assign unused_cfg = ^cfg_i;
  assign unused_offer = ^{lb_arb_job_i, wl_arb_maint_i, pv_arb_pause_i.current_wait,
      slot_read.valid, slot_read.la};

endmodule
