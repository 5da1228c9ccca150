// Write-combining line buffer of four entries with byte masks.
//
// An AW opens an entry for its line or merges into the one whose job has not
// started, and its W beats merge under their strobes. An entry becomes a ready
// program job once every write merged into it has delivered WLAST, and it stays
// readable for the read lookups until its job completes. A read sees the youngest
// entry of its line laid over the older ones, so a write that lands behind a running
// program is served with the job's full entry under it. A job that changed the
// map under MAP_SYNC leaves its entry held, still readable, until MAP_ACK covers
// that change, and the write slots keep the entry's B responses back meanwhile.
module lzf_line_buf
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg_i,

    // Read lookups
    input  la_t         rd_lb_acc_la_i,
    output logic        lb_rd_acc_hit_o,
    output lb_line_t    lb_rd_acc_line_o,
    input  la_t         rd_lb_grant_la_i,
    output logic        lb_rd_grant_hit_o,
    output lb_line_t    lb_rd_grant_line_o,
    output logic        lb_rd_acc_prog_o,
    output line_event_t lb_rd_prog_line_o,
    output line_event_t lb_rd_full_o,
    output lb_line_t    lb_rd_full_line_o,

    // Write side
    input  logic                     wr_lb_open_valid_i,
    input  la_t                      wr_lb_open_la_i,
    output logic                     lb_wr_open_ready_o,
    output lb_idx_t                  lb_wr_open_entry_o,
    input  logic                     wr_lb_beat_valid_i,
    input  lb_idx_t                  wr_lb_beat_entry_i,
    input  logic    [    BEAT_W-1:0] wr_lb_beat_index_i,
    input  logic    [AXI_DATA_W-1:0] wr_lb_beat_data_i,
    input  logic    [AXI_STRB_W-1:0] wr_lb_beat_strb_i,
    input  logic                     wr_lb_beat_last_i,

    // Program jobs
    output lb_job_t             lb_arb_job_o,
    output logic                lb_arb_full_o,
    input  la_t     [BANKS-1:0] wl_lb_start_i,
    output la_t                 lb_wl_job_sum_o,
    input  logic                arb_lb_start_valid_i,
    input  lb_idx_t             arb_lb_start_entry_i,

    // Sequencer
    input  lb_idx_t   pv_lb_rd_entry_i,
    output lb_line_t  lb_pv_line_o,
    input  lb_fill_t  pv_lb_fill_i,
    input  job_done_t job_done_i,

    // Held entries
    input  logic [ MAP_SEQ_W-1:0] wl_lb_map_seq_i,
    output logic [LB_ENTRIES-1:0] lb_wr_held_o,

    output logic lb_empty_o
);

  localparam int unsigned PENDING_W = $clog2(WR_SLOTS + 1);

  typedef logic [LB_ENTRIES-1:0] entry_vec_t;
  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [AXI_DATA_W-1:0] word_t;

  typedef struct packed {
    logic     valid;
    logic     started;
    la_t      la;
    pending_t pending;
    logic     held;
    logic     seq_due;
  } entry_ctl_t;

  typedef logic [MAP_SEQ_W-1:0] map_seq_t;
  typedef la_t [BANKS-1:0] start_vec_t;

  entry_ctl_t entry_ctl_q[LB_ENTRIES];
  entry_ctl_t entry_ctl_d[LB_ENTRIES];
  logic entry_ctl_en[LB_ENTRIES];
  logic [LB_ENTRIES-1:0][LB_ENTRIES-1:0] entry_older_q;
  byte_mask_t entry_mask_q[LB_ENTRIES];
  byte_mask_t entry_mask_d[LB_ENTRIES];
  logic entry_mask_en[LB_ENTRIES];
  word_t entry_data_q[LB_ENTRIES][BEATS];
  word_t entry_data_d[LB_ENTRIES][BEATS];
  logic entry_data_en[LB_ENTRIES][BEATS];

  entry_vec_t valid;
  entry_vec_t open_match;
  entry_vec_t open_free;
  entry_vec_t open_new;
  entry_vec_t open_next;
  entry_vec_t open_merge;
  entry_vec_t beat_hit;
  entry_vec_t beat_last;
  entry_vec_t start_hit;
  entry_vec_t fill_hit;
  entry_vec_t done_hit;
  entry_vec_t done_hold;
  entry_vec_t release_hit;
  map_seq_t hold_seq_q[LB_ENTRIES];
  map_seq_t ack_distance[LB_ENTRIES];
  entry_vec_t ready;
  entry_vec_t candidate;
  entry_vec_t candidate_older[LB_ENTRIES];
  entry_vec_t first_pick;
  entry_vec_t second_pick;
  entry_vec_t acc_hit;
  entry_vec_t entry_full;
  entry_vec_t grant_hit;
  entry_vec_t same_line[LB_ENTRIES];
  entry_vec_t open_la_match;
  entry_vec_t la_same_q[LB_ENTRIES];
  entry_vec_t la_same_d[LB_ENTRIES];
  entry_vec_t line_younger[LB_ENTRIES];
  entry_vec_t line_older[LB_ENTRIES];
  entry_vec_t line_top;
  entry_vec_t below_full;
  entry_vec_t view_full;
  byte_mask_t byte_above[LB_ENTRIES];
  byte_mask_t byte_top[LB_ENTRIES];
  entry_vec_t running;
  line_event_t prog_line;
  la_t entry_sum_q[LB_ENTRIES];
  la_t entry_sum_d[LB_ENTRIES];
  start_vec_t start_seen_q;
  logic start_moved;
  logic open_fire;
  logic alive_q;
  logic open_has_match;
  lb_idx_t open_match_idx;
  lb_idx_t open_free_idx;
  lb_idx_t first_idx;
  lb_idx_t second_idx;
  logic first_merge;
  lb_idx_t job_idx;

  // Out of reset
  lzf_reg #(
      .T(logic)
  ) u_alive (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (!alive_q),
      .d    (1'b1),
      .q    (alive_q)
  );

  // Per-entry events
  always_comb begin
    for (int i = 0; i < LB_ENTRIES; i++) begin
      valid[i] = entry_ctl_q[i].valid;
      start_hit[i] = arb_lb_start_valid_i && (arb_lb_start_entry_i == lb_idx_t'(i));
      beat_hit[i] = wr_lb_beat_valid_i && (wr_lb_beat_entry_i == lb_idx_t'(i));
      beat_last[i] = beat_hit[i] && wr_lb_beat_last_i;
      fill_hit[i] = pv_lb_fill_i.valid && (pv_lb_fill_i.entry == lb_idx_t'(i));
      done_hit[i] = job_done_i.valid && (job_done_i.entry == lb_idx_t'(i));
      done_hold[i] = done_hit[i] && job_done_i.map_hold;
    end
  end

  // Held entries
  // The map change of a held job is applied at the edge that ends its done cycle,
  // so MAP_SEQ of the next cycle is its number N. The entry is released once
  // (MAP_ACK - N) mod 65,536 is below 32,768, or when MAP_SYNC is cleared.
  always_comb begin
    for (int i = 0; i < LB_ENTRIES; i++) begin
      ack_distance[i] = cfg_i.map_ack - hold_seq_q[i];
      release_hit[i] = entry_ctl_q[i].held && !entry_ctl_q[i].seq_due
          && (!cfg_i.map_sync || !ack_distance[i][MAP_SEQ_W-1]);
      lb_wr_held_o[i] = entry_ctl_q[i].held;
    end
  end

  for (genvar i = 0; i < LB_ENTRIES; i++) begin : g_hold_seq
    lzf_reg #(
        .T(map_seq_t)
    ) u_hold_seq (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (entry_ctl_q[i].seq_due),
        .d    (wl_lb_map_seq_i),
        .q    (hold_seq_q[i])
    );
  end

  // Open or merge
  always_comb begin
    for (int i = 0; i < LB_ENTRIES; i++) begin
      open_la_match[i] = entry_ctl_q[i].la == wr_lb_open_la_i;
      open_match[i] = valid[i] && !entry_ctl_q[i].started && open_la_match[i];
      open_free[i] = !valid[i];
    end
  end

  always_comb begin
    open_match_idx = '0;
    open_free_idx  = '0;
    for (int i = LB_ENTRIES - 1; i >= 0; i--) begin
      if (open_match[i]) begin
        open_match_idx = lb_idx_t'(i);
      end
      if (open_free[i]) begin
        open_free_idx = lb_idx_t'(i);
      end
    end
  end

  assign open_has_match = |open_match;
  assign lb_wr_open_ready_o = alive_q && (open_has_match || (|open_free));
  assign lb_wr_open_entry_o = open_has_match ? open_match_idx : open_free_idx;
  assign open_fire = wr_lb_open_valid_i && lb_wr_open_ready_o;

  always_comb begin
    for (int i = 0; i < LB_ENTRIES; i++) begin
      open_merge[i] = open_fire && open_match[i];
      open_next[i]  = (open_free_idx == lb_idx_t'(i));
      open_new[i]   = open_fire && !open_has_match && open_next[i];
    end
  end

  // Entry control
  always_comb begin
    for (int i = 0; i < LB_ENTRIES; i++) begin
      entry_ctl_d[i] = entry_ctl_q[i];
      if (open_new[i]) begin
        entry_ctl_d[i].valid = 1'b1;
        entry_ctl_d[i].started = 1'b0;
        entry_ctl_d[i].la = wr_lb_open_la_i;
        entry_ctl_d[i].pending = pending_t'(1);
        entry_ctl_d[i].held = 1'b0;
        entry_ctl_d[i].seq_due = 1'b0;
      end else begin
        entry_ctl_d[i].pending = entry_ctl_q[i].pending + pending_t'(open_merge[i])
            - pending_t'(beat_last[i]);
      end
      if (start_hit[i]) begin
        entry_ctl_d[i].started = 1'b1;
      end
      if (done_hit[i] || release_hit[i]) begin
        entry_ctl_d[i].valid   = done_hold[i];
        entry_ctl_d[i].started = done_hold[i];
        entry_ctl_d[i].held    = done_hold[i];
      end
      entry_ctl_d[i].seq_due = done_hold[i];
      entry_ctl_en[i] = open_new[i] || open_merge[i] || beat_last[i] || start_hit[i] || done_hit[i]
          || release_hit[i] || entry_ctl_q[i].seq_due;
    end
  end

  // LA + START per entry
  // The job's sum leaves us from flops, so the late merge only picks a finished
  // sum. Combinational sums would be shared by synthesis into one adder behind
  // the pick. The sums are redone in the cycle after START moves, and no job is
  // offered in that cycle, so a decision never takes a stale sum. The opening
  // AW's sum is formed beside the entries' own, and the late open only selects.
  la_t open_sum;

  assign open_sum = la_plus_start(wr_lb_open_la_i, wl_lb_start_i[la_bank(wr_lb_open_la_i, BANKS)],
                                  BANKS);

  always_comb begin
    for (int i = 0; i < LB_ENTRIES; i++) begin
      entry_sum_d[i] = open_new[i] ? open_sum : la_plus_start(
          entry_ctl_q[i].la, wl_lb_start_i[la_bank(entry_ctl_q[i].la, BANKS)], BANKS
      );
    end
  end

  lzf_reg #(
      .T(start_vec_t)
  ) u_start_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (start_moved),
      .d    (wl_lb_start_i),
      .q    (start_seen_q)
  );

  assign start_moved = (start_seen_q != wl_lb_start_i);

  for (genvar i = 0; i < LB_ENTRIES; i++) begin : g_sum
    lzf_reg #(
        .T(la_t)
    ) u_sum (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (open_new[i] || start_moved),
        .d    (entry_sum_d[i]),
        .q    (entry_sum_q[i])
    );
  end

  // Age order: bit j of entry_older_q[i] means entry j was opened before entry i
  lzf_age_order #(
      .ENTRIES(LB_ENTRIES)
  ) u_age (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(valid),
      .next_i (open_next),
      .take_i (open_fire && !open_has_match),
      .older_o(entry_older_q)
  );

  // Byte masks and data
  always_comb begin
    for (int i = 0; i < LB_ENTRIES; i++) begin
      entry_mask_d[i] = entry_mask_q[i];
      if (open_new[i]) begin
        entry_mask_d[i] = '0;
      end
      if (beat_hit[i]) begin
        entry_mask_d[i] = entry_mask_q[i]
            | (byte_mask_t'(wr_lb_beat_strb_i) << (BEAT_BYTES * wr_lb_beat_index_i));
      end
      if (fill_hit[i]) begin
        entry_mask_d[i] = '1;
      end
      entry_mask_en[i] = open_new[i] || (beat_hit[i] && (|wr_lb_beat_strb_i)) || fill_hit[i];

      for (int w = 0; w < BEATS; w++) begin
        for (int b = 0; b < BEAT_BYTES; b++) begin
          entry_data_d[i][w][8*b+:8] = fill_hit[i] ? pv_lb_fill_i.data[AXI_DATA_W*w+8*b+:8]
              : (wr_lb_beat_strb_i[b] ? wr_lb_beat_data_i[8*b+:8] : entry_data_q[i][w][8*b+:8]);
        end
        entry_data_en[i][w] = fill_hit[i] || (beat_hit[i] && (wr_lb_beat_index_i == BEAT_W'(w))
            && (|wr_lb_beat_strb_i));
      end
    end
  end

  for (genvar i = 0; i < LB_ENTRIES; i++) begin : g_entry
    lzf_reg #(
        .T(entry_ctl_t)
    ) u_ctl (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (entry_ctl_en[i]),
        .d    (entry_ctl_d[i]),
        .q    (entry_ctl_q[i])
    );

    lzf_reg #(
        .T(byte_mask_t)
    ) u_mask (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (entry_mask_en[i]),
        .d    (entry_mask_d[i]),
        .q    (entry_mask_q[i])
    );

    for (genvar w = 0; w < BEATS; w++) begin : g_word
      lzf_reg #(
          .T(word_t)
      ) u_data (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (entry_data_en[i][w]),
          .d    (entry_data_d[i][w]),
          .q    (entry_data_q[i][w])
      );
    end
  end

  // Oldest ready job
  // An entry taking a merge in this cycle is not offered. The arbiter starts a job
  // only while its entry is still the offer, so a write that merges between the
  // decision and the start cancels the start instead of losing its beats.
  // The merge is known only after the opening AW's line is compared, late in the
  // cycle, so the two oldest candidates and their lines are picked from flops and
  // the merge only chooses between them. At most one unstarted entry holds a line.
  always_comb begin
    for (int i = 0; i < LB_ENTRIES; i++) begin
      ready[i] = valid[i] && !entry_ctl_q[i].started && (entry_ctl_q[i].pending == '0)
          && !open_merge[i];
      candidate[i] = valid[i] && !entry_ctl_q[i].started && (entry_ctl_q[i].pending == '0);
    end
    for (int i = 0; i < LB_ENTRIES; i++) begin
      candidate_older[i] = candidate & entry_older_q[i];
      first_pick[i] = candidate[i] && (candidate_older[i] == '0);
      second_pick[i] = candidate[i] && (candidate_older[i] != '0)
          && ((candidate_older[i] & (candidate_older[i] - 1'b1)) == '0);
    end
  end

  always_comb begin
    first_idx  = '0;
    second_idx = '0;
    for (int i = 0; i < LB_ENTRIES; i++) begin
      if (first_pick[i]) begin
        first_idx = lb_idx_t'(i);
      end
      if (second_pick[i]) begin
        second_idx = lb_idx_t'(i);
      end
    end
  end

  assign first_merge = |(first_pick & open_merge);
  assign job_idx = first_merge ? second_idx : first_idx;

  assign lb_arb_job_o.valid = (|ready) && !start_moved;
  assign lb_arb_job_o.entry = job_idx;
  assign lb_arb_job_o.la = first_merge ? entry_ctl_q[second_idx].la : entry_ctl_q[first_idx].la;
  assign lb_arb_job_o.partial = first_merge ? !entry_full[second_idx] : !entry_full[first_idx];
  assign lb_arb_full_o = &valid;

  assign lb_wl_job_sum_o = first_merge ? entry_sum_q[second_idx] : entry_sum_q[first_idx];
  assign lb_empty_o = !(|valid);

  // Entries of one line
  // An entry's LA changes only when it opens, so each pair is compared once, as the
  // later of the two opens. The bits of a free entry go stale and are masked by
  // valid. This keeps the LA compares off the read lookups.
  always_comb begin
    for (int i = 0; i < LB_ENTRIES; i++) begin
      for (int j = 0; j < LB_ENTRIES; j++) begin
        if (open_new[i]) begin
          la_same_d[i][j] = open_la_match[j];
        end else if (open_new[j]) begin
          la_same_d[i][j] = open_la_match[i];
        end else begin
          la_same_d[i][j] = la_same_q[i][j];
        end
      end
    end
  end

  for (genvar i = 0; i < LB_ENTRIES; i++) begin : g_la_same
    lzf_reg #(
        .T(entry_vec_t)
    ) u_la_same (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (open_fire),
        .d    (la_same_d[i]),
        .q    (la_same_q[i])
    );
  end

  // Read view of each entry
  // Entries of one line are opened one after another, each once the one before
  // has started, so the youngest is the only unstarted one. A read sees every
  // byte from the youngest entry that holds it. The view of the youngest entry is
  // full when that entry is full or when the entry just below it is full, which
  // covers a younger partial entry over the full entry of a job in program. All
  // of this comes from flops, so the lookups only add the line compare and the
  // byte selects.
  always_comb begin
    for (int i = 0; i < LB_ENTRIES; i++) begin
      entry_full[i] = &entry_mask_q[i];
      for (int j = 0; j < LB_ENTRIES; j++) begin
        same_line[i][j] = (i != j) && valid[i] && valid[j] && la_same_q[i][j];
      end
    end
    for (int i = 0; i < LB_ENTRIES; i++) begin
      for (int j = 0; j < LB_ENTRIES; j++) begin
        line_younger[i][j] = same_line[i][j] && entry_older_q[j][i];
        line_older[i][j]   = same_line[i][j] && entry_older_q[i][j];
      end
    end
    for (int i = 0; i < LB_ENTRIES; i++) begin
      line_top[i]   = valid[i] && (line_younger[i] == '0);
      byte_above[i] = '0;
      below_full[i] = 1'b0;
      for (int j = 0; j < LB_ENTRIES; j++) begin
        byte_above[i] |= entry_mask_q[j] & {LINE_BYTES{line_younger[i][j]}};
        if (line_older[i][j] && ((line_older[i] & line_younger[j]) == '0) && entry_full[j]) begin
          below_full[i] = 1'b1;
        end
      end
      byte_top[i]  = entry_mask_q[i] & ~byte_above[i];
      view_full[i] = line_top[i] && (entry_full[i] || below_full[i]);
    end
  end

  // Read lookups
  always_comb begin
    for (int i = 0; i < LB_ENTRIES; i++) begin
      acc_hit[i]   = valid[i] && (entry_ctl_q[i].la == rd_lb_acc_la_i);
      grant_hit[i] = valid[i] && (entry_ctl_q[i].la == rd_lb_grant_la_i);
    end
  end

  always_comb begin
    lb_rd_acc_line_o   = '0;
    lb_rd_grant_line_o = '0;
    for (int i = 0; i < LB_ENTRIES; i++) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        lb_rd_acc_line_o.data[8*b+:8] |= entry_data_q[i][b/BEAT_BYTES][8*(b%BEAT_BYTES)+:8]
            & {8{acc_hit[i] && byte_top[i][b]}};
        lb_rd_grant_line_o.data[8*b+:8] |= entry_data_q[i][b/BEAT_BYTES][8*(b%BEAT_BYTES)+:8]
            & {8{grant_hit[i] && byte_top[i][b]}};
      end
      lb_rd_acc_line_o.mask |= entry_mask_q[i] & {LINE_BYTES{acc_hit[i]}};
      lb_rd_grant_line_o.mask |= entry_mask_q[i] & {LINE_BYTES{grant_hit[i]}};
    end
  end

  assign lb_rd_acc_hit_o   = |(acc_hit & view_full);
  assign lb_rd_grant_hit_o = |grant_hit;

  // Line of the running host job
  // A held entry has completed its job, so only a started entry that is not held
  // is in its job. At most one line job runs. Until its fill has merged the job's
  // entry is partial, and a read of its line waits at acceptance (with two banks it
  // is parked) instead of asking for a sense, which could be granted once the row is
  // being written.
  always_comb begin
    prog_line = '0;
    for (int i = 0; i < LB_ENTRIES; i++) begin
      running[i] = valid[i] && entry_ctl_q[i].started && !entry_ctl_q[i].held;
      if (running[i]) begin
        prog_line.valid = 1'b1;
        prog_line.la = prog_line.la | entry_ctl_q[i].la;
      end
    end
  end

  assign lb_rd_acc_prog_o  = |(acc_hit & running);
  assign lb_rd_prog_line_o = prog_line;

  // Sequencer read port
  always_comb begin
    for (int w = 0; w < BEATS; w++) begin
      lb_pv_line_o.data[AXI_DATA_W*w+:AXI_DATA_W] = entry_data_q[pv_lb_rd_entry_i][w];
    end
    lb_pv_line_o.mask = entry_mask_q[pv_lb_rd_entry_i];
  end

  // Job's entry full
  // With two banks a read of the running program's line that came while the entry
  // was partial is parked, and it completes from the view of the line in the first
  // cycle the job's entry is full. The view is that of the read lookups, the job's
  // entry with the younger entry of its line over it.
  if (BANKS > 1) begin : g_full
    entry_vec_t full_line_hit;
    entry_vec_t full_running;
    entry_vec_t full_seen_q;

    assign full_running = running & entry_full;

    lzf_reg #(
        .T(entry_vec_t)
    ) u_full_seen (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (full_running != full_seen_q),
        .d    (full_running),
        .q    (full_seen_q)
    );

    always_comb begin
      for (int i = 0; i < LB_ENTRIES; i++) begin
        full_line_hit[i] = running[i] || (|(same_line[i] & running));
      end
      lb_rd_full_line_o = '0;
      for (int i = 0; i < LB_ENTRIES; i++) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          lb_rd_full_line_o.data[8*b+:8] |= entry_data_q[i][b/BEAT_BYTES][8*(b%BEAT_BYTES)+:8]
              & {8{full_line_hit[i] && byte_top[i][b]}};
        end
        lb_rd_full_line_o.mask |= entry_mask_q[i] & {LINE_BYTES{full_line_hit[i]}};
      end
    end

    assign lb_rd_full_o = '{valid: |(full_running & ~full_seen_q), la: prog_line.la};
  end else begin : g_no_full
    assign lb_rd_full_o = '0;
    assign lb_rd_full_line_o = '0;
  end

  // The completion status is answered by the write slots
  logic unused_done_slverr;
  assign unused_done_slverr = job_done_i.slverr;

endmodule
