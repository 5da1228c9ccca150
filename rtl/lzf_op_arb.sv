// Operation arbiter: picks the next user of the macro one cycle ahead.
//
// In the decision cycle we choose, in the grant order, between a read retry, a
// new read, a restore or gap move, the oldest ready program job and a patrol
// job, and hand the chosen line to translation. In the grant cycle the
// translated read goes to the macro port with its reference codes, or the job
// goes to the sequencer, which then owns the macro until it reports done. While
// a job runs, we lend the macro to waiting reads at the job's pause points, up
// to PAUSE_READS of them between two of its commands. Read acceptance depends
// only on registered state, so the AR handshake never waits on its own valid.
// With two banks the job holds only its own bank, and lzf_op_arb_stream decides
// the reads of both banks through the one sense stream.
module lzf_op_arb
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  cfg_t                          cfg_i,
    input  rd_sense_req_t                 rd_arb_sense_i,
    output logic          [    BANKS-1:0] arb_rd_sense_ok_o,
    output logic          [    BANKS-1:0] arb_rd_park_ok_o,
    input  rd_sense_req_t [    BANKS-1:0] rd_arb_retry_i,
    input  logic                          rd_arb_retry_older_i,
    output logic          [    BANKS-1:0] arb_rd_retry_ack_o,
    input  rd_sense_req_t [    BANKS-1:0] rd_arb_park_i,
    input  logic          [    BANKS-1:0] rd_arb_park_wait_i,
    input  logic                          rd_arb_park_older_i,
    output logic          [    BANKS-1:0] arb_rd_park_ack_o,
    output line_event_t                   arb_rd_hold_o,
    input  lb_job_t                       lb_arb_job_i,
    input  logic                          lb_arb_full_i,
    output logic                          arb_lb_start_valid_o,
    output lb_idx_t                       arb_lb_start_entry_o,
    input  logic          [MAP_SEQ_W-1:0] wl_map_seq_i,
    output logic                          arb_wl_pre_valid_o,
    output logic                          arb_wl_pre_load_o,
    output logic                          arb_wl_pre_host_o,
    output logic                          arb_wl_pre_retry_o,
    output slot_pick_t                    arb_wl_slot_pick_o,
    input  xlate_t                        wl_xlate_i,
    output region_t                       arb_ref_region_o,
    output ladder_step_t                  arb_ref_step_o,
    input  ref_set_t                      ref_arb_codes_i,
    input  logic                          dec_arb_ready_i,
    output sense_cmd_t                    arb_mp_sense_o,
    input  logic          [    BANKS-1:0] mp_arb_issue_ok_i,
    input  logic                          mp_arb_stream_ok_i,
    output logic                          arb_mp_hold_o,
    input  logic                          mp_arb_job_load_ok_i,
    output job_grant_t                    arb_pv_job_o,
    input  logic                          pv_arb_done_i,
    input  job_pause_t                    pv_arb_pause_i,
    output logic                          arb_tel_lend_o,
    output logic                          arb_paused_o,
    input  job_grant_t                    wl_arb_maint_i,
    input  logic                          wl_arb_maint_first_i,
    input  logic                          wl_arb_rewrite_valid_i,
    input  la_t                           wl_arb_rewrite_la_i,
    output logic                          arb_wl_maint_start_o,
    output logic                          arb_scrub_patrol_ack_o,
    output logic                          arb_idle_o
);

  localparam int unsigned PASS_W = 8;

  typedef logic [PASS_W-1:0] pass_count_t;

  typedef enum logic [1:0] {
    GRANT_NONE  = 2'd0,
    GRANT_READ  = 2'd1,
    GRANT_JOB   = 2'd2,
    GRANT_MAINT = 2'd3
  } grant_kind_e;

  typedef struct packed {
    rd_slot_t     slot;
    ladder_step_t step;
    lb_idx_t      entry;
    la_t          la;
    bank_t        bank;
    logic         source;
  } grant_t;

  grant_kind_e grant_kind_q;
  grant_t      grant_q;
  logic        job_busy_q;
  pass_count_t pass_count_q;

  // Maintenance jobs. The wear leveler offers the next one with its
  // translations, from flops. A restore or a gap move goes before every host
  // job from the cycle it becomes ready, and reads that are waiting may pass it
  // up to READ_RUN_LIMIT times. A patrol job goes only when nothing else wants
  // the macro.
  logic        maint_first;
  logic        maint_last;
  logic        maint_pass_hit;
  logic        maint_block;
  logic        maint_pass_count_en;
  pass_count_t maint_pass_count_d;
  pass_count_t maint_pass_count_q;

  assign maint_first = wl_arb_maint_first_i;
  assign maint_last = wl_arb_maint_i.valid && (wl_arb_maint_i.kind == JOB_PATROL)
      && !wl_arb_maint_first_i;

  // A REWRITE record that software wrote back after a reset can belong to a
  // restore that the reset cut short, and then slot S holds a half-programmed
  // line. So reads pass only a restore whose save completed while HOST_EN was
  // set, which left S as it was.
  logic rewrite_seen_q;
  logic rewrite_saved_q;
  logic rewrite_saved;

  assign rewrite_saved = wl_arb_rewrite_valid_i && cfg_i.host_en
      && (rewrite_saved_q || !rewrite_seen_q);

  lzf_reg #(
      .T(logic)
  ) u_rewrite_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (wl_arb_rewrite_valid_i != rewrite_seen_q),
      .d    (wl_arb_rewrite_valid_i),
      .q    (rewrite_seen_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_rewrite_saved (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (rewrite_saved != rewrite_saved_q),
      .d    (rewrite_saved),
      .q    (rewrite_saved_q)
  );

  // With READ_RUN_LIMIT at 0 no read passes a restore or move. A restore that
  // reads could hold off without end would also hold the host writes of its
  // line, and with them every program behind that entry.
  assign maint_pass_hit = (cfg_i.read_run_limit == '0)
      || (maint_pass_count_q >= cfg_i.read_run_limit)
      || (wl_arb_rewrite_valid_i && !rewrite_saved);
  assign maint_block = maint_first && maint_pass_hit;

  // Decision cycle
  logic map_hold;
  logic job_ready;
  logic run_limit_hit;
  logic job_due;
  logic read_decide;
  logic job_decide;
  logic maint_decide;
  logic job_start;
  logic maint_start;

  // A host program of the line whose slot is being rewritten in place waits
  // for the restore
  logic rewrite_hold;

  assign map_hold = cfg_i.map_sync && (wl_map_seq_i != cfg_i.map_ack);
  assign rewrite_hold = wl_arb_rewrite_valid_i && (lb_arb_job_i.la == wl_arb_rewrite_la_i);
  assign job_ready = lb_arb_job_i.valid && !map_hold && !rewrite_hold;
  assign run_limit_hit = (cfg_i.read_run_limit != '0) && (pass_count_q >= cfg_i.read_run_limit);
  assign job_due = job_ready && (run_limit_hit || lb_arb_full_i);

  // Lending to reads at the running job's pause points
  typedef logic [PASS_W-1:0] lend_count_t;

  logic        lend_room;
  logic        lend_decide;
  logic        job_load;
  logic        restore_run_q;
  lend_count_t lend_count_q;

  assign job_load = mp_arb_job_load_ok_i && pv_arb_pause_i.command;

  // The count is compared with the register as it is now, so a write of 0 or a
  // lower limit takes effect at the next decision and never waits for equality.
  // A job that waits for its current could not use the macro anyway.
  assign lend_room = (cfg_i.pause_reads != '0)
      && ((lend_count_q < cfg_i.pause_reads) || pv_arb_pause_i.current_wait);

  // A restore rewrites its slot in place, so its line is never sensed while it
  // runs. An AR of that line waits (or with two banks is parked).
  //
  // The AR's line is compared a cycle ahead and registered, so ARREADY still
  // depends on flops only, and an undriven line never reaches it. AXI keeps a
  // waiting AR's line stable, so the compare holds while the AR waits, and a new
  // AR that appears during a restore is lent from its second cycle.
  logic ar_wait_d;
  logic ar_wait_q;
  logic ar_restore_q;
  logic ar_granted;
  logic sense_restore_hit;

  assign sense_restore_hit = restore_run_q && !(ar_wait_q && !ar_restore_q);
  // With two banks an AR that may be parked leaves the handshake without a
  // grant, so the AR there in the next cycle counts as a new one.
  logic ar_parkable;

  assign ar_parkable = arb_rd_park_ok_o[la_bank(rd_arb_sense_i.la, BANKS)];
  assign ar_wait_d = rd_arb_sense_i.valid && !ar_granted && !ar_parkable;

  lzf_reg #(
      .T(logic)
  ) u_ar_wait (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ar_wait_d != ar_wait_q),
      .d    (ar_wait_d),
      .q    (ar_wait_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_ar_restore (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (rd_arb_sense_i.valid),
      .d    (rd_arb_sense_i.la == wl_arb_rewrite_la_i),
      .q    (ar_restore_q)
  );

  // Outcome of the read decision, from either bank structure below
  logic         read_pass_job;
  logic         read_pass_maint;
  rd_slot_t     grant_slot;
  ladder_step_t grant_step;
  logic         job_hold;

  if (BANKS == 1) begin : g_one_bank
    // Retries first, then new reads, each with room in the decoder. The job's
    // flags and the port's load-ok come from flops, so lending is decided as
    // fast as a read on a free macro. A job command that the port would load in
    // this cycle ends the pause point, because our grant would reach the port a
    // cycle after it.
    rd_sense_req_t rd_retry;
    logic          macro_free;
    logic          read_allowed;
    logic          read_turn;
    logic          read_waiting;
    logic          read_take;
    logic          lend_free;
    logic          lend_allowed;
    logic          lend_retry;
    logic          lend_sense;
    logic          retry_restore_hit;
    logic          job_credit;
    logic          rd_sense_ok;
    logic          rd_retry_ack;

    assign rd_retry = rd_arb_retry_i[0];
    assign macro_free = mp_arb_issue_ok_i[0] && !job_busy_q && (grant_kind_q == GRANT_NONE);
    assign lend_free = mp_arb_issue_ok_i[0] && job_busy_q && (grant_kind_q == GRANT_NONE)
        && pv_arb_pause_i.point && !job_load;
    assign lend_allowed = lend_free && lend_room && dec_arb_ready_i;

    // A retry of the restore's line waits and lets a new read go, and the
    // retries behind it wait with it, because the front end offers one retry at
    // a time
    assign retry_restore_hit = restore_run_q && rd_retry.valid
        && (rd_retry.la == wl_arb_rewrite_la_i);

    assign read_turn = !job_due && !maint_block;
    assign read_waiting = rd_retry.valid || rd_arb_sense_i.valid;
    assign read_allowed = macro_free && dec_arb_ready_i && read_turn;
    assign lend_retry = lend_allowed && rd_retry.valid && !retry_restore_hit;
    assign lend_sense = lend_allowed && (!rd_retry.valid || retry_restore_hit)
        && !sense_restore_hit;
    assign rd_retry_ack = (read_allowed && rd_retry.valid) || lend_retry;
    assign rd_sense_ok = (read_allowed && !rd_retry.valid) || lend_sense;
    assign read_take = rd_sense_ok && rd_arb_sense_i.valid;
    assign read_decide = rd_retry_ack || read_take;
    assign lend_decide = lend_retry || (lend_sense && rd_arb_sense_i.valid);
    assign ar_granted = rd_sense_ok;

    // Reads decided on a free macro, the only ones that pass a ready job
    assign read_pass_job = read_allowed && read_waiting;
    assign read_pass_maint = read_pass_job;

    // A job whose entry needs a fill read also needs decoder room
    assign job_credit = dec_arb_ready_i || !lb_arb_job_i.partial;
    assign job_decide = macro_free && job_ready && job_credit && !maint_first
        && (job_due || !read_waiting);

    // Every maintenance job senses its source first, so it needs decoder room. A
    // read decided in the same cycle takes the grant over a restore or move.
    assign maint_decide = macro_free && dec_arb_ready_i && wl_arb_maint_i.valid
        && ((maint_first && (wl_arb_maint_i.kind != JOB_PATROL))
        || (maint_last && !job_ready && !read_waiting));

    // START is added to the AXI read, the retry and the job in parallel, so we
    // only say which of them was picked: the read here, the retry by its
    // acknowledge, else the job.
    assign arb_wl_pre_host_o = rd_arb_sense_i.valid
        && ((!rd_retry.valid && (job_busy_q || !job_due)) || retry_restore_hit);
    assign arb_wl_pre_retry_o = rd_retry_ack;
    assign arb_wl_slot_pick_o = '{park: 1'b0, bank: '0};

    // The fields do not wait for the decision: slot and step serve only a read
    logic grant_retry;

    assign grant_retry = rd_retry.valid && !retry_restore_hit;
    assign grant_slot = grant_retry ? rd_retry.slot : rd_arb_sense_i.slot;
    assign grant_step = grant_retry ? rd_retry.step : rd_arb_sense_i.step;

    assign arb_rd_sense_ok_o = rd_sense_ok;
    assign arb_rd_retry_ack_o = rd_retry_ack;
    assign arb_rd_park_ok_o = 1'b0;
    assign arb_rd_park_ack_o = 1'b0;
    assign job_hold = 1'b0;

    logic unused_one_bank;

    assign unused_one_bank = ^{rd_arb_retry_older_i, rd_arb_park_i, rd_arb_park_wait_i,
        rd_arb_park_older_i, mp_arb_stream_ok_i, pv_arb_pause_i.stream, grant_q.bank,
        grant_q.source};
  end else begin : g_two_banks
    lzf_op_arb_stream #(
        .BANKS(BANKS)
    ) u_stream (
        .clk                 (clk),
        .rst_n               (rst_n),
        .cfg_i               (cfg_i),
        .rd_arb_sense_i      (rd_arb_sense_i),
        .arb_rd_sense_ok_o   (arb_rd_sense_ok_o),
        .arb_rd_park_ok_o    (arb_rd_park_ok_o),
        .rd_arb_retry_i      (rd_arb_retry_i),
        .rd_arb_retry_older_i(rd_arb_retry_older_i),
        .arb_rd_retry_ack_o  (arb_rd_retry_ack_o),
        .rd_arb_park_i       (rd_arb_park_i),
        .rd_arb_park_wait_i  (rd_arb_park_wait_i),
        .rd_arb_park_older_i (rd_arb_park_older_i),
        .arb_rd_park_ack_o   (arb_rd_park_ack_o),
        .lb_arb_job_i        (lb_arb_job_i),
        .job_ready_i         (job_ready),
        .job_due_i           (job_due),
        .maint_first_i       (maint_first),
        .maint_last_i        (maint_last),
        .maint_block_i       (maint_block),
        .wl_arb_maint_i      (wl_arb_maint_i),
        .dec_arb_ready_i     (dec_arb_ready_i),
        .mp_arb_issue_ok_i   (mp_arb_issue_ok_i),
        .mp_arb_stream_ok_i  (mp_arb_stream_ok_i),
        .pv_arb_pause_i      (pv_arb_pause_i),
        .pv_arb_done_i       (pv_arb_done_i),
        .job_load_i          (job_load),
        .lend_room_i         (lend_room),
        .read_granted_i      (grant_kind_q == GRANT_READ),
        .job_granted_i       ((grant_kind_q == GRANT_JOB) || (grant_kind_q == GRANT_MAINT)),
        .grant_bank_i        (grant_q.bank),
        .grant_source_i      (grant_q.source),
        .job_busy_i          (job_busy_q),
        .job_start_i         (job_start || maint_start),
        .ar_wait_i           (ar_wait_q),
        .sense_restore_hit_i (sense_restore_hit),
        .read_decide_o       (read_decide),
        .lend_decide_o       (lend_decide),
        .ar_granted_o        (ar_granted),
        .job_decide_o        (job_decide),
        .maint_decide_o      (maint_decide),
        .read_pass_job_o     (read_pass_job),
        .read_pass_maint_o   (read_pass_maint),
        .pre_host_o          (arb_wl_pre_host_o),
        .pre_retry_o         (arb_wl_pre_retry_o),
        .slot_pick_o         (arb_wl_slot_pick_o),
        .grant_slot_o        (grant_slot),
        .grant_step_o        (grant_step),
        .job_hold_o          (job_hold)
    );
  end

  assign arb_mp_hold_o = job_hold;

  grant_kind_e grant_kind_next;
  grant_t grant_next;

  // The fields do not wait for the decision: slot and step serve only a read,
  // entry, line and source only a job
  bank_t job_bank_next;

  assign job_bank_next = job_decide ? la_bank(
      lb_arb_job_i.la, BANKS
  ) : ((BANKS > 1) ? wl_arb_maint_i.xl.bank : '0);
  assign grant_next = '{
          slot: grant_slot,
          step: grant_step,
          entry: lb_arb_job_i.entry,
          la: lb_arb_job_i.la,
          bank: job_bank_next,
          source: !job_decide || lb_arb_job_i.partial
      };

  always_comb begin
    grant_kind_next = GRANT_NONE;
    if (read_decide) begin
      grant_kind_next = GRANT_READ;
    end else if (job_decide) begin
      grant_kind_next = GRANT_JOB;
    end else if (maint_decide) begin
      grant_kind_next = GRANT_MAINT;
    end
  end

  assign arb_wl_pre_valid_o = read_decide || job_decide || maint_decide;

  // Any offer that a decision could take. The map loads its sums on this rather than on
  // the decision, which settles late and would have to reach every bit of the sums.
  logic [BANKS-1:0] slot_offered;

  for (genvar b = 0; b < BANKS; b++) begin : g_slot_offered
    assign slot_offered[b] = rd_arb_retry_i[b].valid || rd_arb_park_i[b].valid;
  end

  assign arb_wl_pre_load_o = rd_arb_sense_i.valid || (|slot_offered) || lb_arb_job_i.valid
      || wl_arb_maint_i.valid;

  lzf_reg #(
      .T(grant_kind_e)
  ) u_grant_kind (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (arb_wl_pre_valid_o || (grant_kind_q != GRANT_NONE)),
      .d    (grant_kind_next),
      .q    (grant_kind_q)
  );

  lzf_reg #(
      .T(grant_t)
  ) u_grant (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (arb_wl_pre_valid_o),
      .d    (grant_next),
      .q    (grant_q)
  );

  // Reads granted past a ready job, cleared when a job starts. Reads lent by a
  // running job pass nothing, so they are not counted, and with two banks
  // neither are the reads of the other bank.

  lzf_reg #(
      .T(pass_count_t)
  ) u_pass_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_start || (read_pass_job && job_ready && (pass_count_q != '1))),
      .d    (job_start ? '0 : pass_count_q + 1'b1),
      .q    (pass_count_q)
  );

  // Grant cycle. A job whose entry took a merging write after the decision is
  // no longer the ready one, so the grant is dropped and decided again. The
  // same holds for a maintenance job whose pick or map changed, which the wear
  // leveler shows by dropping its offer for a cycle.
  logic read_grant;

  assign read_grant = (grant_kind_q == GRANT_READ);
  assign job_start = (grant_kind_q == GRANT_JOB) && lb_arb_job_i.valid
      && (lb_arb_job_i.entry == grant_q.entry);
  assign maint_start = (grant_kind_q == GRANT_MAINT) && wl_arb_maint_i.valid;

  // Reads granted past a ready restore or move, cleared when it starts or
  // stops being ready
  assign maint_pass_count_en = (read_pass_maint && maint_first)
      || ((maint_start || !maint_first) && (maint_pass_count_q != '0));
  assign maint_pass_count_d = (maint_first && !maint_start) ? maint_pass_count_q + 1'b1 : '0;

  lzf_reg #(
      .T(pass_count_t)
  ) u_maint_pass_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (maint_pass_count_en),
      .d    (maint_pass_count_d),
      .q    (maint_pass_count_q)
  );

  assign arb_ref_region_o = wl_xlate_i.region;
  assign arb_ref_step_o = read_grant ? grant_q.step : '0;

  assign arb_mp_sense_o = '{
          valid: read_grant,
          bank: wl_xlate_i.bank,
          row: wl_xlate_i.row,
          refs: ref_arb_codes_i,
          tag: '{src: SRC_HOST, slot: grant_q.slot, fmt: wl_xlate_i.fmt, step: grant_q.step}
      };

  always_comb begin
    if (grant_kind_q == GRANT_MAINT) begin
      arb_pv_job_o = wl_arb_maint_i;
      arb_pv_job_o.valid = maint_start;
    end else begin
      arb_pv_job_o = '{
          valid: job_start,
          kind: JOB_HOST,
          entry: grant_q.entry,
          la: grant_q.la,
          xl: wl_xlate_i,
          src: '0,
          rewrite_all: 1'b0,
          migrating: 1'b0
      };
    end
  end

  assign arb_wl_maint_start_o   = maint_start;
  assign arb_scrub_patrol_ack_o = maint_start && (wl_arb_maint_i.kind == JOB_PATROL);

  assign arb_lb_start_valid_o   = job_start;
  assign arb_lb_start_entry_o   = grant_q.entry;

  // The sequencer owns the job's bank from job start to its done pulse
  lzf_reg #(
      .T(logic)
  ) u_job_busy (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_start || maint_start || pv_arb_done_i),
      .d    (job_start || maint_start),
      .q    (job_busy_q)
  );

  assign arb_idle_o = (grant_kind_q == GRANT_NONE) && !job_busy_q;

  // Reads lent since the job's last command
  logic        lend_count_en;
  lend_count_t lend_count_d;

  assign lend_count_en = job_start || maint_start || job_load
      || (lend_decide && (lend_count_q != '1));
  assign lend_count_d = lend_decide ? lend_count_q + 1'b1 : '0;

  lzf_reg #(
      .T(lend_count_t)
  ) u_lend_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (lend_count_en),
      .d    (lend_count_d),
      .q    (lend_count_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_restore_run (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (maint_start || pv_arb_done_i),
      .d    (maint_start && (wl_arb_maint_i.kind == JOB_RESTORE)),
      .q    (restore_run_q)
  );

  // No retry or parked read of the restore's line is offered while it runs
  assign arb_rd_hold_o = '{valid: restore_run_q, la: wl_arb_rewrite_la_i};

  // The job has lent its bank and not yet issued its next own command
  logic paused_q;

  lzf_reg #(
      .T(logic)
  ) u_paused (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (lend_decide || job_load || pv_arb_done_i),
      .d    (lend_decide && !pv_arb_done_i),
      .q    (paused_q)
  );

  assign arb_tel_lend_o = lend_decide;
  assign arb_paused_o   = paused_q;

  // Configuration fields for other units
  logic unused_cfg;

  assign unused_cfg = ^cfg_i;

endmodule
