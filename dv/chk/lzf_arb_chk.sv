// Checker bound to lzf_op_arb: grant order, credit, macro ownership and lending
module lzf_arb_chk
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input cfg_t                          cfg_i,
    input rd_sense_req_t                 rd_arb_sense_i,
    input logic          [    BANKS-1:0] sense_ok_all,
    input logic          [    BANKS-1:0] park_ok_all,
    input rd_sense_req_t [    BANKS-1:0] retry_all,
    input logic                          rd_arb_retry_older_i,
    input logic          [    BANKS-1:0] retry_ack_all,
    input rd_sense_req_t [    BANKS-1:0] park_all,
    input logic          [    BANKS-1:0] park_wait_all,
    input logic                          rd_arb_park_older_i,
    input logic          [    BANKS-1:0] park_ack_all,
    input line_event_t                   arb_rd_hold_o,
    input lb_job_t                       lb_arb_job_i,
    input logic                          lb_arb_full_i,
    input logic                          arb_lb_start_valid_o,
    input lb_idx_t                       arb_lb_start_entry_o,
    input logic          [MAP_SEQ_W-1:0] wl_map_seq_i,
    input logic                          arb_wl_pre_valid_o,
    input logic                          arb_wl_pre_load_o,
    input logic                          arb_wl_pre_host_o,
    input logic                          arb_wl_pre_retry_o,
    input slot_pick_t                    arb_wl_slot_pick_o,
    input xlate_t                        wl_xlate_i,
    input region_t                       arb_ref_region_o,
    input logic                          dec_arb_ready_i,
    input sense_cmd_t                    arb_mp_sense_o,
    input logic          [    BANKS-1:0] issue_ok_all,
    input logic                          mp_arb_stream_ok_i,
    input logic                          arb_mp_hold_o,
    input logic                          mp_arb_job_load_ok_i,
    input job_grant_t                    arb_pv_job_o,
    input logic                          pv_arb_done_i,
    input job_pause_t                    pv_arb_pause_i,
    input logic                          arb_tel_lend_o,
    input logic                          arb_paused_o,
    input job_grant_t                    wl_arb_maint_i,
    input logic                          wl_arb_maint_first_i,
    input logic                          wl_arb_rewrite_valid_i,
    input la_t                           wl_arb_rewrite_la_i,
    input logic                          arb_wl_maint_start_o,
    input logic                          arb_scrub_patrol_ack_o,
    input logic                          arb_idle_o
);

  // One-bank view. The checks written for one bank are off with two, and those of two banks
  // follow at the end.
  localparam bit TWO = (BANKS > 1);

  rd_sense_req_t rd_arb_retry_i;
  logic          arb_rd_sense_ok_o;
  logic          arb_rd_retry_ack_o;
  logic          mp_arb_issue_ok_i;

  assign rd_arb_retry_i = retry_all[0];
  assign arb_rd_sense_ok_o = sense_ok_all[0];
  assign arb_rd_retry_ack_o = retry_ack_all[0];
  assign mp_arb_issue_ok_i = issue_ok_all[0];

  // The first sampled edge can precede any reset edge in a run from a random start
  bit first_edge_seen_q = 1'b0;

  always @(posedge clk) first_edge_seen_q <= 1'b1;

  localparam int unsigned PASS_W = 8;

  // Decision of this cycle, seen from the ports
  logic read_take;
  logic retry_take;
  logic job_take;
  logic map_hold;
  logic job_ready;
  logic job_due;
  logic held_q;
  logic [PASS_W-1:0] passed_q;

  assign read_take  = rd_arb_sense_i.valid && arb_rd_sense_ok_o;
  assign retry_take = arb_rd_retry_ack_o;
  logic other_take;
  logic maint_first;
  logic maint_turn;
  logic host_turn;
  logic host_start;
  logic rewrite_hold;

  assign other_take = arb_wl_pre_valid_o && !read_take && !retry_take;
  assign map_hold = cfg_i.map_sync && (wl_map_seq_i != cfg_i.map_ack);
  assign rewrite_hold = wl_arb_rewrite_valid_i && (lb_arb_job_i.la == wl_arb_rewrite_la_i);
  assign job_ready = lb_arb_job_i.valid && !map_hold && !rewrite_hold;
  logic read_waiting;
  logic maint_reads_done;
  logic read_turn;
  logic [PASS_W-1:0] maint_passed_q;

  assign maint_first = wl_arb_maint_first_i;
  assign read_waiting = rd_arb_sense_i.valid || rd_arb_retry_i.valid;
  assign host_turn = job_ready && !maint_first && (job_due || !read_waiting);

  // Reads may pass a ready restore or move until READ_RUN_LIMIT of them have
  // done so, and none at a limit of 0. Past that, or behind a due program, it
  // is not their turn. Nor do they pass a restore unless HOST_EN has stayed
  // set since the save that set its REWRITE record, so never the restore of a
  // record written back after a reset.
  logic rewrite_valid_q;
  logic restore_after_save;
  logic restore_after_save_q;

  assign restore_after_save = wl_arb_rewrite_valid_i && cfg_i.host_en
      && (restore_after_save_q || !rewrite_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewrite_valid_q <= 1'b0;
      restore_after_save_q <= 1'b0;
    end else begin
      rewrite_valid_q <= wl_arb_rewrite_valid_i;
      restore_after_save_q <= restore_after_save;
    end
  end

  assign maint_reads_done = (cfg_i.read_run_limit == '0)
      || (maint_passed_q >= cfg_i.read_run_limit)
      || (wl_arb_rewrite_valid_i && !restore_after_save);
  assign read_turn = !job_due && !(maint_first && maint_reads_done);
  assign maint_turn = wl_arb_maint_i.valid && dec_arb_ready_i
      && ((maint_first && (wl_arb_maint_i.kind != JOB_PATROL) && (!read_turn || !read_waiting))
      || (!maint_first && (wl_arb_maint_i.kind == JOB_PATROL) && !job_ready && !read_waiting));

  // The readiness of a restore or move (MAP_SYNC hold, HOST_EN, GAP_INTERVAL) can end in one
  // cycle while its registered offer falls in the next. The arbiter does not take it in that
  // cycle, because a restore or move goes only while it is first.
  a_maint_first_offer :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (wl_arb_maint_i.valid && (wl_arb_maint_i.kind != JOB_PATROL) && !wl_arb_maint_first_i)
      |-> $past(
      wl_arb_maint_first_i
  ))
  else $error("restore or move offered while not ready");
  assign job_take = other_take && host_turn;
  assign host_start = arb_pv_job_o.valid && (arb_pv_job_o.kind == JOB_HOST);
  assign job_due = job_ready && (lb_arb_full_i || ((cfg_i.read_run_limit != '0)
      && (passed_q >= cfg_i.read_run_limit)));

  // Macro ownership and the pass-over counts, kept independently of the design
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      passed_q <= '0;
      maint_passed_q <= '0;
    end else begin
      if (arb_wl_maint_start_o || !maint_first) begin
        maint_passed_q <= '0;
      end else if ((read_take || retry_take) && !held_q) begin
        maint_passed_q <= maint_passed_q + 1'b1;
      end
      if (arb_pv_job_o.valid) begin
        held_q <= 1'b1;
      end else if (pv_arb_done_i) begin
        held_q <= 1'b0;
      end
      if (host_start) begin
        passed_q <= '0;
      end else if ((read_take || retry_take) && !held_q && job_ready && (passed_q != '1)) begin
        passed_q <= passed_q + 1'b1;
      end
    end
  end

  // Ownership. While a job holds the macro, the only decisions are reads that
  // it lends at its pause points.
  logic lend;
  logic job_load;
  logic restore_q;
  logic [PASS_W-1:0] lent_q;
  logic paused_q;

  assign lend = held_q && (read_take || retry_take);
  assign job_load = held_q && mp_arb_job_load_ok_i && pv_arb_pause_i.command;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_q <= 1'b0;
      lent_q <= '0;
      paused_q <= 1'b0;
    end else begin
      if (arb_pv_job_o.valid) begin
        restore_q <= (arb_pv_job_o.kind == JOB_RESTORE);
      end else if (pv_arb_done_i) begin
        restore_q <= 1'b0;
      end
      if (arb_pv_job_o.valid || job_load) begin
        lent_q <= '0;
      end else if (lend && (lent_q != '1)) begin
        lent_q <= lent_q + 1'b1;
      end
      if (lend) begin
        paused_q <= 1'b1;
      end else if (job_load || pv_arb_done_i) begin
        paused_q <= 1'b0;
      end
    end
  end

  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n || TWO) arb_pv_job_o.valid |-> !held_q)
  else $error("job granted while another job holds the macro");

  a_decision_in_job_is_lend :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (held_q && arb_wl_pre_valid_o) |-> (read_take || retry_take))
  else $error("decision other than a lent read while a job holds the macro");

  a_lend_at_pause_point :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      lend |-> pv_arb_pause_i.point && !job_load && (cfg_i.pause_reads != '0))
  else $error("read lent outside a pause point or with lending off");

  a_lend_limit :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (lend && !pv_arb_pause_i.current_wait) |-> (lent_q < cfg_i.pause_reads))
  else $error("more than PAUSE_READS reads lent between two job commands");

  a_lend_restore_line :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (restore_q && lend) |-> (read_take ? rd_arb_sense_i.la : rd_arb_retry_i.la)
      != wl_arb_rewrite_la_i)
  else $error("read of the line under restore lent by the restore");

  a_lend_count :
  assert property (@(posedge clk) disable iff (!rst_n || TWO) arb_tel_lend_o == lend)
  else $error("lent-read event differs from the lent grants");

  a_paused :
  assert property (@(posedge clk) disable iff (!rst_n || TWO) arb_paused_o == paused_q)
  else $error("paused status differs from the lent grants and job commands");

  // With lending on and reads waiting, a pause point with room is not left
  // unused. In a restore a new AR is lent from its second waiting cycle, once
  // its line has been compared with the restore's.
  logic sense_waited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_waited_q <= 1'b0;
    end else begin
      sense_waited_q <= rd_arb_sense_i.valid && !read_take;
    end
  end

  a_lend_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (held_q && pv_arb_pause_i.point && !job_load && mp_arb_issue_ok_i
       && !arb_mp_sense_o.valid && dec_arb_ready_i && (cfg_i.pause_reads != '0)
       && (pv_arb_pause_i.current_wait || (lent_q < cfg_i.pause_reads))
       && ((rd_arb_retry_i.valid && !(restore_q && (rd_arb_retry_i.la == wl_arb_rewrite_la_i)))
           || ((!rd_arb_retry_i.valid || (restore_q && (rd_arb_retry_i.la == wl_arb_rewrite_la_i)))
               && rd_arb_sense_i.valid && (!restore_q || sense_waited_q)
               && !(restore_q && (rd_arb_sense_i.la == wl_arb_rewrite_la_i)))))
      |-> (read_take || retry_take))
  else $error("waiting read not lent at a pause point");

  a_decide_when_free :
  assert property (@(posedge clk) disable iff (!rst_n || TWO) arb_wl_pre_valid_o |-> mp_arb_issue_ok_i)
  else $error("decision while the macro port is not free");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      !(arb_mp_sense_o.valid && arb_pv_job_o.valid))
  else $error("sense and job granted together");

  a_grant_follows_decision :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (arb_mp_sense_o.valid || arb_pv_job_o.valid) |-> $past(
      arb_wl_pre_valid_o
  ))
  else $error("grant without a decision the cycle before");

  a_no_back_to_back_decision :
  assert property (@(posedge clk) disable iff (!rst_n || TWO) arb_wl_pre_valid_o |=> !arb_wl_pre_valid_o)
  else $error("two decisions in a row");

  // Decoder credit
  a_read_credit :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (read_take || retry_take) |-> dec_arb_ready_i)
  else $error("read granted without decoder credit");

  a_fill_credit :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      job_take |-> (dec_arb_ready_i || !lb_arb_job_i.partial))
  else $error("partial-line job granted without decoder credit");

  // Grant order
  // A retry of the line under restore waits for the restore and lets new reads go
  a_retry_first :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (rd_arb_retry_i.valid && !(held_q && restore_q && (rd_arb_retry_i.la == wl_arb_rewrite_la_i)))
      |-> !arb_rd_sense_ok_o)
  else $error("new read accepted while a retry waits");

  a_retry_ack_valid :
  assert property (@(posedge clk) disable iff (!rst_n || TWO) arb_rd_retry_ack_o |-> rd_arb_retry_i.valid)
  else $error("retry acknowledged without a retry");

  a_job_due_blocks_reads :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (job_due && !held_q) |-> !arb_rd_sense_ok_o && !arb_rd_retry_ack_o)
  else $error("read granted past a due job");

  a_job_needs_turn :
  assert property (@(posedge clk) disable iff (!rst_n || TWO) other_take |-> host_turn || maint_turn)
  else $error("job chosen out of turn");

  a_maint_first :
  assert property (@(posedge clk) disable iff (!rst_n || TWO) maint_first |-> !job_take)
  else $error("host job granted past a due restore or gap move");

  a_maint_reads :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (maint_first && maint_reads_done && !held_q) |-> !arb_rd_sense_ok_o && !arb_rd_retry_ack_o)
  else $error("read granted past a restore or gap move beyond READ_RUN_LIMIT");

  // A read that waits when a line job ends goes before the next job, restore
  // and move included, unless reads have used up their turn. It then gets
  // the first decision cycle in which the macro port and the decoder can take
  // it, so it waits for that one job only.
  //
  // Both rules hold only while the read still asks for the macro. Its request
  // drops when the read turns into a line-buffer hit (a write filled its line)
  // or R has no room, and the flag below clears only a cycle later, so the
  // request of the current cycle is part of each rule.
  logic job_ends;
  logic read_behind_job_q;
  logic read_behind_job;
  logic grant_cycle_q;

  assign job_ends = held_q && pv_arb_done_i;
  assign read_behind_job = read_behind_job_q && rd_arb_sense_i.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_behind_job_q <= 1'b0;
      grant_cycle_q <= 1'b0;
    end else begin
      grant_cycle_q <= arb_wl_pre_valid_o;
      if (read_take || !rd_arb_sense_i.valid) begin
        read_behind_job_q <= 1'b0;
      end else if (job_ends) begin
        read_behind_job_q <= 1'b1;
      end
    end
  end

  a_read_before_next_job :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (read_behind_job && other_take) |-> !read_turn)
  else $error("job granted ahead of a read that waited for the job before it");

  a_read_after_job_bound :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (read_behind_job && read_turn && !rd_arb_retry_i.valid && mp_arb_issue_ok_i
       && dec_arb_ready_i && !held_q && !grant_cycle_q) |-> read_take)
  else $error("read that waited for a line job not granted in the first free cycle");

  a_rewrite_hold :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (host_start && wl_arb_rewrite_valid_i) |-> (arb_pv_job_o.la != wl_arb_rewrite_la_i))
  else $error("host program of the line being rewritten in place");

  a_held_job_not_started :
  assert property (@(posedge clk) disable iff (!rst_n || TWO) job_take |-> !map_hold)
  else $error("job chosen while MAP_SYNC holds it");

  // A gap move or patrol visit programs the gap row, which the saved map may still need, so it
  // starts only from a decision taken while MAP_ACK equalled MAP_SEQ
  a_gap_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_pv_job_o.valid && ((arb_pv_job_o.kind == JOB_MOVE) || (arb_pv_job_o.kind == JOB_PATROL)))
      |-> !$past(map_hold))
  else $error("gap move or patrol visit started while MAP_SYNC holds it");

  // Every line goes to the wear leveler on its own path, so the arbiter only marks
  // which one was picked: a new read by the host flag, a retry by its acknowledge
  a_job_pre_la :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (job_take && !maint_turn) |-> !arb_wl_pre_host_o && !arb_rd_retry_ack_o)
  else $error("job translated with the wrong line");

  a_read_pre_la :
  assert property (@(posedge clk) disable iff (!rst_n || TWO) read_take |-> arb_wl_pre_host_o)
  else $error("read translated with the wrong line");

  a_retry_pre_la :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      retry_take |-> !arb_wl_pre_host_o && rd_arb_retry_i.valid)
  else $error("retry translated with the wrong line");

  // Grant contents
  a_sense_row :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      arb_mp_sense_o.valid |-> (arb_mp_sense_o.row == wl_xlate_i.row)
                             && (arb_mp_sense_o.tag.src == SRC_HOST)
                             && (arb_mp_sense_o.tag.fmt == wl_xlate_i.fmt)
                             && (arb_ref_region_o == wl_xlate_i.region))
  else $error("sense grant does not carry its translation");

  a_job_start_pair :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (arb_lb_start_valid_o == host_start)
      && (!host_start || ((arb_lb_start_entry_o == arb_pv_job_o.entry)
                          && (arb_pv_job_o.xl == wl_xlate_i))))
  else $error("job grant and line-buffer start disagree");

  // A maintenance grant is the wear leveler's offer as it stands
  job_grant_t maint_offer;

  always_comb begin
    maint_offer = wl_arb_maint_i;
    maint_offer.valid = 1'b1;
  end

  a_maint_grant :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      (arb_pv_job_o.valid && !host_start) |-> wl_arb_maint_i.valid && (arb_pv_job_o == maint_offer)
                                               && arb_wl_maint_start_o)
  else $error("maintenance grant differs from the offer");

  a_maint_start :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      arb_wl_maint_start_o |-> arb_pv_job_o.valid && !host_start)
  else $error("maintenance start without its grant");

  a_patrol_ack :
  assert property (@(posedge clk) disable iff (!rst_n || TWO)
      arb_scrub_patrol_ack_o == (arb_pv_job_o.valid && (arb_pv_job_o.kind == JOB_PATROL)))
  else $error("patrol acknowledge without a patrol grant, or missing");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n || TWO) held_q |-> !arb_idle_o)
  else $error("arbiter idle while a job holds the macro");

  // Nothing is accepted in reset
  always @(posedge clk) begin
    if (first_edge_seen_q && !rst_n && !TWO) begin
      a_no_accept_in_reset :
      assert (!arb_rd_sense_ok_o && !arb_rd_retry_ack_o && !arb_wl_pre_valid_o)
      else $error("arbiter accepts in reset");
    end
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || TWO) !$isunknown(
      {
        arb_rd_sense_ok_o,
        arb_rd_retry_ack_o,
        arb_wl_pre_valid_o,
        arb_mp_sense_o.valid,
        arb_pv_job_o.valid,
        arb_lb_start_valid_o,
        arb_wl_maint_start_o,
        arb_scrub_patrol_ack_o,
        arb_idle_o
      }
  ))
  else $error("arbiter control output unknown");

  // Two banks: the sense stream and the banks of the reads
  // The map loads its sums on any offer, so every decision must come with the load
  a_pre_load :
  assert property (@(posedge clk) disable iff (!rst_n) arb_wl_pre_valid_o |-> arb_wl_pre_load_o)
  else $error("decision without the map's load of its sums");

  if (BANKS == 1) begin : g_one_bank_pick
    a_slot_pick_one_bank :
    assert property (@(posedge clk) disable iff (!rst_n) arb_wl_slot_pick_o == '0)
    else $error("one-bank arbiter picks a parked read or bank 1 for translation");
  end

  if (BANKS > 1) begin : g_two_banks
    la_t                slot_la;
    bank_t              ar_bank;
    logic               ar_take;
    logic  [ BANKS-1:0] decided;
    logic               any_read;
    logic               job_held_q;
    bank_t              job_bank_q;
    logic               job_decided_q;
    logic               restore_run_q;
    logic               job_command;
    logic  [PASS_W-1:0] lent_q;
    logic  [PASS_W-1:0] hold_q;
    logic               paused_q;
    logic  [       3:0] hold_limit;

    assign slot_la = arb_wl_slot_pick_o.park ? park_all[arb_wl_slot_pick_o.bank].la
        : retry_all[arb_wl_slot_pick_o.bank].la;
    assign ar_bank = la_bank(rd_arb_sense_i.la, BANKS);
    assign ar_take = rd_arb_sense_i.valid && sense_ok_all[ar_bank];
    for (genvar b = 0; b < BANKS; b++) begin : g_decided
      assign decided[b] = retry_ack_all[b] || park_ack_all[b] || (ar_take && (ar_bank == bank_t'(b)));

      a_retry_ack_offer :
      assert property (@(posedge clk) disable iff (!rst_n) retry_ack_all[b] |-> retry_all[b].valid)
      else $error("retry acknowledged without a retry offer of its bank");

      a_park_ack_offer :
      assert property (@(posedge clk) disable iff (!rst_n) park_ack_all[b] |-> park_all[b].valid)
      else $error("parked read acknowledged without a parked offer of its bank");

      a_read_port_open :
      assert property (@(posedge clk) disable iff (!rst_n) decided[b] |-> issue_ok_all[b])
      else $error("read decided while its bank's port is not free");

      a_park_ok_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          park_ok_all[b] |-> (job_held_q && (job_bank_q == bank_t'(b))) || job_decided_q)
      else $error("parking allowed in a bank that no job holds");
    end
    assign any_read = |decided;
    assign job_command = mp_arb_job_load_ok_i && pv_arb_pause_i.command;
    assign hold_limit = (cfg_i.timing.t_sense > 4'd7) ? cfg_i.timing.t_sense : 4'd7;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_held_q <= 1'b0;
        job_bank_q <= '0;
        job_decided_q <= 1'b0;
        restore_run_q <= 1'b0;
        lent_q <= '0;
        hold_q <= '0;
        paused_q <= 1'b0;
      end else begin
        job_decided_q <= arb_wl_pre_valid_o && !any_read;
        if (arb_pv_job_o.valid) begin
          job_held_q <= 1'b1;
          job_bank_q <= arb_pv_job_o.xl.bank;
          restore_run_q <= (arb_pv_job_o.kind == JOB_RESTORE);
        end else if (pv_arb_done_i) begin
          job_held_q <= 1'b0;
          restore_run_q <= 1'b0;
        end
        if (arb_pv_job_o.valid || job_command) begin
          lent_q <= '0;
        end else if (arb_tel_lend_o && (lent_q != '1)) begin
          lent_q <= lent_q + 1'b1;
        end
        if (arb_pv_job_o.valid || job_command || arb_tel_lend_o) begin
          hold_q <= '0;
        end else if (arb_mp_hold_o && pv_arb_pause_i.command && !pv_arb_pause_i.stream) begin
          hold_q <= hold_q + 1'b1;
        end
        if (arb_tel_lend_o) begin
          paused_q <= 1'b1;
        end else if (job_command || pv_arb_done_i) begin
          paused_q <= 1'b0;
        end
      end
    end

    a_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {retry_ack_all, park_ack_all, ar_take}
    ))
    else $error("two reads decided in one cycle");

    a_read_pre_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        any_read |-> arb_wl_pre_valid_o && (arb_wl_pre_host_o == ar_take)
                     && (arb_wl_pre_retry_o == !ar_take))
    else $error("decided read translated with the wrong line");

    a_slot_pick :
    assert property (@(posedge clk) disable iff (!rst_n)
        (|retry_ack_all || |park_ack_all) |-> (arb_wl_slot_pick_o
        == '{park: !(|retry_ack_all), bank: (|retry_ack_all ? retry_ack_all[1] : park_ack_all[1])}))
    else $error("retry or parked read translated with another line");

    a_read_stream_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        any_read |-> mp_arb_stream_ok_i && dec_arb_ready_i)
    else $error("read decided without the stream's spacing or decoder room");

    a_one_stream_grant :
    assert property (@(posedge clk) disable iff (!rst_n) arb_mp_sense_o.valid |=> !any_read)
    else $error("read decided in the grant cycle of another read");

    // No host read is sensed in the job's bank outside a pause point: not in its grant cycle,
    // its source part, after its last verify nor in its completion cycle
    a_job_bank_read_at_pause :
    assert property (@(posedge clk) disable iff (!rst_n)
        (job_held_q && decided[job_bank_q]) |-> pv_arb_pause_i.point && !pv_arb_done_i
                                                && (cfg_i.pause_reads != '0))
    else $error("read of the job's bank decided outside a pause point");

    a_job_bank_read_at_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(arb_pv_job_o.valid && decided[arb_pv_job_o.xl.bank]))
    else $error("read of a job's bank decided in the job's grant cycle");

    // The sequencer offers a job's first stream sense two cycles after its grant at the earliest,
    // so the read that the arbiter may decide in the grant cycle loads before it
    logic job_granted_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_granted_q <= 1'b0;
      end else begin
        job_granted_q <= arb_pv_job_o.valid;
      end
    end

    a_source_after_first_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) job_granted_q |-> !pv_arb_pause_i.stream)
    else $error("job's stream sense offered in the job's first cycle");

    a_source_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        (job_held_q && pv_arb_pause_i.stream) |-> !any_read)
    else $error("read decided while the job's source sense waits for the stream");

    a_lend_is_job_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_tel_lend_o == (job_held_q && decided[job_bank_q]))
    else $error("lent-read event differs from the reads of the job's bank");

    a_lend_limit_banks :
    assert property (@(posedge clk) disable iff (!rst_n)
        (arb_tel_lend_o && !pv_arb_pause_i.current_wait) |-> (lent_q < cfg_i.pause_reads))
    else $error("more than PAUSE_READS reads lent between two job commands");

    a_paused_banks :
    assert property (@(posedge clk) disable iff (!rst_n) arb_paused_o == paused_q)
    else $error("paused status differs from the lent reads and job commands");

    a_hold_in_job :
    assert property (@(posedge clk) disable iff (!rst_n) arb_mp_hold_o |-> job_held_q)
    else $error("job hold without a running job");

    a_hold_bound :
    assert property (@(posedge clk) disable iff (!rst_n) hold_q <= PASS_W'(hold_limit))
    else $error("job held for a read longer than max(tSENSE, 7) cycles");

    // A parked offer is a parked read that waits, and one of the job's bank that waits at a pause
    // point where it may be lent holds the job, R room or not, until the hold is spent. While the
    // job holds, no read of the free bank books a window.
    logic lend_room;

    assign lend_room = (cfg_i.pause_reads != '0)
        && ((lent_q < PASS_W'(cfg_i.pause_reads)) || pv_arb_pause_i.current_wait);

    for (genvar b = 0; b < BANKS; b++) begin : g_park_wait
      a_park_offer_waits :
      assert property (@(posedge clk) disable iff (!rst_n) park_all[b].valid |-> park_wait_all[b])
      else $error("parked read offered that does not wait");
    end

    a_park_wait_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (job_held_q && pv_arb_pause_i.point && !pv_arb_done_i && lend_room
         && issue_ok_all[job_bank_q] && park_wait_all[job_bank_q]
         && (hold_q < PASS_W'(hold_limit))) |-> arb_mp_hold_o)
    else $error("parked read of the job's bank waits at a pause point without a hold");

    a_hold_no_free_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        (job_held_q && arb_mp_hold_o) |-> ((decided & ~(BANKS'(1) << job_bank_q)) == '0))
    else $error("read of the free bank decided while the job holds for a read of its bank");

    a_restore_line_banks :
    assert property (@(posedge clk) disable iff (!rst_n)
        (job_held_q && restore_run_q && any_read) |-> (ar_take ? rd_arb_sense_i.la
        : slot_la) != wl_arb_rewrite_la_i)
    else $error("read of the line under restore decided during the restore");

    a_rd_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (job_held_q && restore_run_q) |-> arb_rd_hold_o.valid
                                          && (arb_rd_hold_o.la == wl_arb_rewrite_la_i))
    else $error("restore's line not held from the read front end");

    a_one_job_banks :
    assert property (@(posedge clk) disable iff (!rst_n) arb_pv_job_o.valid |-> !job_held_q)
    else $error("job granted while another job runs");

    a_job_after_no_read :
    assert property (@(posedge clk) disable iff (!rst_n) arb_pv_job_o.valid |-> job_decided_q)
    else $error("job granted from a cycle in which a read was decided");

    a_known_banks :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {sense_ok_all, park_ok_all, retry_ack_all, park_ack_all, arb_mp_hold_o, arb_wl_pre_valid_o}
    ))
    else $error("arbiter control output unknown");
  end

endmodule
