// Read slot offers to the arbiter: per bank the oldest retry and the oldest parked read that may
// go, and parked reads that complete from the running program's entry.
//
// With one bank only the retry offer is left, the lowest waiting slot as released. With two banks
// each bank offers its oldest retry and its oldest parked read, and the older bits let the
// arbiter pick across the banks. These offers are registered a cycle ahead, a parked read's with
// the R span its grant books, so only checks of the offered slot itself are left in the offer
// cycle. A parked read of the running program's line is not offered. It completes in the first
// cycle in which that program's entry is full, and R reads its line from a capture register
// until the line has been copied into its slot.
module lzf_axi_rd_park
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic clk,
    input logic rst_n,

    // Slots, from flops
    input logic                                      offer_ok_i,
    input logic         [RD_SLOTS-1:0]               slot_retry_i,
    input logic         [RD_SLOTS-1:0]               slot_parked_i,
    input logic         [RD_SLOTS-1:0]               slot_prog_i,
    input line_event_t                               prog_line_i,
    input logic         [RD_SLOTS-1:0]               slot_open_i,
    input logic         [RD_SLOTS-1:0]               slot_done_i,
    input la_t          [RD_SLOTS-1:0]               slot_la_i,
    input ladder_step_t [RD_SLOTS-1:0]               slot_step_i,
    input logic         [RD_SLOTS-1:0][         7:0] slot_len_i,
    input logic         [RD_SLOTS-1:0][RD_SLOTS-1:0] slot_older_i,
    input logic         [RD_SLOTS-1:0][RD_SLOTS-1:0] slot_same_id_older_i,
    input logic                                      park_r_room_i,

    // Arbiter
    output rd_sense_req_t [BANKS-1:0] rd_arb_retry_o,
    output logic                      rd_arb_retry_older_o,
    input  logic          [BANKS-1:0] arb_rd_retry_ack_i,
    output rd_sense_req_t [BANKS-1:0] rd_arb_park_o,
    output logic                      rd_arb_park_older_o,
    output logic          [BANKS-1:0] rd_arb_park_wait_o,
    input  logic          [BANKS-1:0] arb_rd_park_ack_i,
    input  line_event_t               arb_rd_hold_i,

    // Granted offers
    output logic                     retry_fire_o,
    output rd_slot_t                 retry_slot_o,
    output logic                     park_fire_o,
    output rd_slot_t                 park_slot_o,
    output la_t                      park_la_o,
    output logic     [RD_WORK_W-1:0] park_beats_o,
    output logic     [RD_WORK_W-1:0] park_span_o,
    output logic                     park_room_o,
    output logic     [ RD_SLOTS-1:0] grant_slots_o,

    // Completion from the job's entry
    input  line_event_t                 lb_rd_full_i,
    input  lb_line_t                    lb_rd_full_line_i,
    input  logic                        full_write_ok_i,
    output logic        [ RD_SLOTS-1:0] full_done_o,
    output logic        [RD_WORK_W-1:0] full_beats_o,
    output logic        [ RD_SLOTS-1:0] full_src_o,
    output logic                        full_pend_o,
    output logic                        full_copy_o,
    output rd_slot_t                    full_slot_o,
    output line_t                       full_data_o,

    // Beats of finished reads that wait behind a parked read of their ID
    output logic [RD_WORK_W-1:0] deferred_beats_o
);

  typedef logic [RD_SLOTS-1:0] slot_vec_t;
  typedef logic [RD_WORK_W-1:0] work_t;

  function automatic rd_slot_t lowest(input slot_vec_t vec);
    lowest = '0;
    for (int i = RD_SLOTS - 1; i >= 0; i--) begin
      if (vec[i]) begin
        lowest = rd_slot_t'(i);
      end
    end
  endfunction

  // Oldest of a set of open slots
  function automatic rd_slot_t oldest(input slot_vec_t vec,
                                      input logic [RD_SLOTS-1:0][RD_SLOTS-1:0] older);
    slot_vec_t pick;
    for (int i = 0; i < RD_SLOTS; i++) begin
      pick[i] = vec[i] && !(|(vec & older[i]));
    end
    return lowest(pick);
  endfunction

  // Sums of beat counts go through a carry-save tree and the parallel-prefix adder, because
  // synthesis builds a chain of additions as written
  typedef logic [RD_SLOTS:0][RD_WORK_W-1:0] terms_t;

  function automatic terms_t compress(input terms_t terms, input int unsigned first);
    terms_t out;
    out = terms;
    out[first] = terms[first] ^ terms[first+1] ^ terms[first+2];
    out[first+1] = ((terms[first] & terms[first+1]) | (terms[first] & terms[first+2])
        | (terms[first+1] & terms[first+2])) << 1;
    out[first+2] = '0;
    return out;
  endfunction

  // Nine terms: three, two, one and one rows of 3:2 compressors leave two
  function automatic work_t beat_sum(input terms_t terms);
    terms_t level;
    level = compress(terms, 0);
    level = compress(level, 3);
    level = compress(level, 6);
    level[2] = level[3];
    level[3] = level[4];
    level[4] = level[6];
    level[5] = level[7];
    level = compress(level, 0);
    level = compress(level, 3);
    level[2] = level[3];
    level = compress(level, 0);
    level[2] = level[4];
    level = compress(level, 0);
    return work_t'(prefix_add(prefix_add_t'(level[0]), prefix_add_t'(level[1])));
  endfunction

  if (BANKS == 1) begin : g_one
    rd_slot_t retry_idx;

    assign retry_idx = lowest(slot_retry_i);

    always_comb begin
      rd_arb_retry_o = '0;
      rd_arb_retry_o[0] = '{
          valid: offer_ok_i && (|slot_retry_i),
          slot: retry_idx,
          la: slot_la_i[retry_idx],
          step: slot_step_i[retry_idx]
      };
    end

    assign rd_arb_retry_older_o = 1'b0;
    assign rd_arb_park_o = '0;
    assign rd_arb_park_older_o = 1'b0;
    assign rd_arb_park_wait_o = '0;
    assign retry_fire_o = rd_arb_retry_o[0].valid && arb_rd_retry_ack_i[0];
    assign retry_slot_o = retry_idx;
    assign park_fire_o = 1'b0;
    assign park_slot_o = '0;
    assign park_la_o = '0;
    assign park_beats_o = '0;
    assign park_span_o = '0;
    assign park_room_o = 1'b0;
    assign grant_slots_o = (slot_vec_t'(1) << retry_idx) & {RD_SLOTS{retry_fire_o}};
    assign full_done_o = '0;
    assign full_beats_o = '0;
    assign full_src_o = '0;
    assign full_pend_o = 1'b0;
    assign full_copy_o = 1'b0;
    assign full_slot_o = '0;
    assign full_data_o = '0;
    assign deferred_beats_o = '0;

    logic unused_one;
    assign unused_one = ^{clk, rst_n, slot_open_i, slot_parked_i, slot_prog_i, prog_line_i,
        slot_done_i, slot_len_i, slot_older_i, slot_same_id_older_i, park_r_room_i,
        arb_rd_park_ack_i, arb_rd_hold_i, lb_rd_full_i, lb_rd_full_line_i, full_write_ok_i};
  end else begin : g_two
    typedef struct packed {
      logic     valid;
      rd_slot_t slot;
      la_t      la;
    } retry_offer_t;

    typedef struct packed {
      logic     valid;
      rd_slot_t slot;
      la_t      la;
      work_t    beats;
      work_t    span;
    } park_offer_t;

    slot_vec_t slot_bank[BANKS];
    slot_vec_t slot_hold;
    slot_vec_t retry_cand;
    slot_vec_t park_cand;
    slot_vec_t full_src_q;
    slot_vec_t full_src_d;
    slot_vec_t full_copy_pend;
    slot_vec_t full_match;
    slot_vec_t full_write;
    slot_vec_t deferred;
    rd_slot_t retry_idx[BANKS];
    rd_slot_t park_idx[BANKS];
    rd_slot_t full_idx;
    line_t full_line_q;
    work_t deferred_sum;
    work_t deferred_q;
    work_t beats[RD_SLOTS];
    work_t span[RD_SLOTS];
    work_t full_sum;
    terms_t span_terms[RD_SLOTS];
    terms_t deferred_terms;
    terms_t full_terms;
    retry_offer_t retry_next[BANKS];
    retry_offer_t retry_q[BANKS];
    park_offer_t park_next[BANKS];
    park_offer_t park_q[BANKS];
    logic retry_older_q;
    logic park_older_q;
    logic [BANKS-1:0] retry_live;
    logic [BANKS-1:0] park_live;

    // Bank and hold line of each slot
    always_comb begin
      for (int i = 0; i < RD_SLOTS; i++) begin
        for (int b = 0; b < BANKS; b++) begin
          slot_bank[b][i] = la_bank(slot_la_i[i], BANKS) == bank_t'(b);
        end
        slot_hold[i] = arb_rd_hold_i.valid && (slot_la_i[i] == arb_rd_hold_i.la);
      end
    end

    // Offers, formed a cycle ahead
    // Each bank's oldest retry and oldest parked read are registered with the line they name,
    // and a parked read with the R span its grant books: its own beats and those of the open
    // reads of its ID behind it, which take R only after its burst. Reads behind another
    // parked read too are counted again at that read's grant, which only errs on the safe side.
    // The spans of all slots are summed side by side with the age pick.
    assign retry_cand = slot_retry_i & ~slot_hold;
    assign park_cand  = slot_parked_i & ~slot_prog_i & ~slot_hold;

    always_comb begin
      for (int i = 0; i < RD_SLOTS; i++) begin
        beats[i] = work_t'(slot_len_i[i]) + work_t'(1);
      end
      for (int j = 0; j < RD_SLOTS; j++) begin
        span_terms[j] = '0;
        span_terms[j][RD_SLOTS] = work_t'(slot_len_i[j]);
        for (int i = 0; i < RD_SLOTS; i++) begin
          if (slot_open_i[i] && !slot_parked_i[i] && slot_same_id_older_i[i][j]) begin
            span_terms[j][i] = beats[i];
          end
        end
        span[j] = beat_sum(span_terms[j]);
      end
      for (int b = 0; b < BANKS; b++) begin
        retry_idx[b] = oldest(retry_cand & slot_bank[b], slot_older_i);
        park_idx[b] = oldest(park_cand & slot_bank[b], slot_older_i);
        retry_next[b] = '{
            valid: |(retry_cand & slot_bank[b]),
            slot: retry_idx[b],
            la: slot_la_i[retry_idx[b]]
        };
        park_next[b] = '{
            valid: |(park_cand & slot_bank[b]),
            slot: park_idx[b],
            la: slot_la_i[park_idx[b]],
            beats: beats[park_idx[b]],
            span: span[park_idx[b]]
        };
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_offer
      lzf_reg #(
          .T(retry_offer_t)
      ) u_retry (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (retry_q[b].valid || retry_next[b].valid),
          .d    (retry_next[b]),
          .q    (retry_q[b])
      );

      lzf_reg #(
          .T(park_offer_t)
      ) u_park (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (park_q[b].valid || park_next[b].valid),
          .d    (park_next[b]),
          .q    (park_q[b])
      );
    end

    lzf_reg #(
        .T(logic)
    ) u_retry_older (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (retry_older_q || (retry_next[0].valid && retry_next[1].valid)),
        .d    (slot_older_i[retry_idx[0]][retry_idx[1]]),
        .q    (retry_older_q)
    );

    lzf_reg #(
        .T(logic)
    ) u_park_older (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (park_older_q || (park_next[0].valid && park_next[1].valid)),
        .d    (slot_older_i[park_idx[0]][park_idx[1]]),
        .q    (park_older_q)
    );

    // An offer goes only while its slot still waits and its line is still free. A parked read
    // goes only into an R window that its grant can book, and not in a cycle in which reads
    // complete from the job's entry, whose beats come first. The line of a program that
    // started in the last cycle is not in the registered compare yet, so it is compared here
    // as well. Whatever else changed in the last cycle makes an offer at most one cycle late:
    // a read that started waiting then is never older than the one offered, and a booking
    // then closes the R room for one cycle.
    always_comb begin
      for (int b = 0; b < BANKS; b++) begin
        retry_live[b] = retry_q[b].valid && slot_retry_i[retry_q[b].slot]
            && !(prog_line_i.valid && (prog_line_i.la == retry_q[b].la))
            && !(arb_rd_hold_i.valid && (arb_rd_hold_i.la == retry_q[b].la));
        park_live[b] = park_q[b].valid && slot_parked_i[park_q[b].slot]
            && !(prog_line_i.valid && (prog_line_i.la == park_q[b].la))
            && !(arb_rd_hold_i.valid && (arb_rd_hold_i.la == park_q[b].la));
        rd_arb_retry_o[b] = '{
            valid: offer_ok_i && retry_live[b],
            slot: retry_q[b].slot,
            la: retry_q[b].la,
            step: slot_step_i[retry_q[b].slot]
        };
        rd_arb_park_o[b] = '{
            valid: offer_ok_i && park_r_room_i && !lb_rd_full_i.valid && park_live[b],
            slot: park_q[b].slot,
            la: park_q[b].la,
            step: '0
        };
      end
    end

    // A parked read that waits only for R room, so the arbiter can hold a job for it and keep
    // the R windows of the other bank from being booked meanwhile
    for (genvar b = 0; b < BANKS; b++) begin : g_park_wait
      assign rd_arb_park_wait_o[b] = offer_ok_i && (|(park_cand & slot_bank[b]));
    end

    assign rd_arb_retry_older_o = rd_arb_retry_o[0].valid && rd_arb_retry_o[1].valid
        && retry_older_q;
    assign rd_arb_park_older_o = rd_arb_park_o[0].valid && rd_arb_park_o[1].valid && park_older_q;

    // The arbiter acknowledges one offer at most
    always_comb begin
      retry_fire_o  = 1'b0;
      retry_slot_o  = retry_q[0].slot;
      park_fire_o   = 1'b0;
      park_slot_o   = park_q[0].slot;
      park_la_o     = park_q[0].la;
      park_beats_o  = park_q[0].beats;
      park_span_o   = park_q[0].span;
      grant_slots_o = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (arb_rd_retry_ack_i[b] && rd_arb_retry_o[b].valid) begin
          retry_fire_o = 1'b1;
          retry_slot_o = retry_q[b].slot;
          grant_slots_o |= slot_vec_t'(1) << retry_q[b].slot;
        end
        if (arb_rd_park_ack_i[b] && rd_arb_park_o[b].valid) begin
          park_fire_o  = 1'b1;
          park_slot_o  = park_q[b].slot;
          park_la_o    = park_q[b].la;
          park_beats_o = park_q[b].beats;
          park_span_o  = park_q[b].span;
          grant_slots_o |= slot_vec_t'(1) << park_q[b].slot;
        end
      end
    end
    assign park_room_o = $countones(slot_parked_i) < PARK_LIMIT;

    // Completion from the job's entry
    // Every parked read of the line completes in the first cycle in which the entry is full,
    // like a line buffer hit taken then, and none of them can be granted in that cycle because
    // the line is the running program's. R reads the captured line until the store port is
    // free to copy it into the slot, one slot a cycle. A job lasts far longer than those copies,
    // so a new capture never meets one pending; if it ever did, its reads would stay parked and
    // be sensed after the job.
    always_comb begin
      full_terms = '0;
      for (int i = 0; i < RD_SLOTS; i++) begin
        full_match[i] = lb_rd_full_i.valid && slot_parked_i[i] && (slot_la_i[i] == lb_rd_full_i.la)
            && !(|full_copy_pend);
        if (full_match[i]) begin
          full_terms[i] = beats[i];
        end
      end
      full_sum = beat_sum(full_terms);
    end

    // A slot whose burst has left R before its copy is freed, and needs none
    assign full_copy_pend = full_src_q & slot_open_i;
    assign full_idx = lowest(full_copy_pend);
    assign full_copy_o = (|full_copy_pend) && full_write_ok_i;
    assign full_write = (slot_vec_t'(1) << full_idx) & {RD_SLOTS{full_copy_o}};
    assign full_src_d = (full_copy_pend & ~full_write) | full_match;

    lzf_reg #(
        .T(slot_vec_t)
    ) u_full_src (
        .clk  (clk),
        .rst_n(rst_n),
        .en   ((|full_src_q) || (|full_match)),
        .d    (full_src_d),
        .q    (full_src_q)
    );

    lzf_reg #(
        .T(line_t)
    ) u_full_line (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (|full_match),
        .d    (lb_rd_full_line_i.data),
        .q    (full_line_q)
    );

    assign full_done_o  = full_match;
    assign full_beats_o = full_sum;
    assign full_src_o   = full_src_q;
    assign full_pend_o  = |full_copy_pend;
    assign full_slot_o  = full_idx;
    assign full_data_o  = full_line_q;

    // Finished reads behind a parked read of their ID
    // They cannot take R before the parked read, which books its own window at its
    // grant, so their beats are left out of the R room until then. Otherwise they
    // would close R to the very grant they wait for.
    always_comb begin
      deferred_terms = '0;
      for (int i = 0; i < RD_SLOTS; i++) begin
        deferred[i] = |(slot_same_id_older_i[i] & slot_parked_i);
        if (deferred[i] && slot_done_i[i]) begin
          deferred_terms[i] = beats[i];
        end
      end
      deferred_sum = beat_sum(deferred_terms);
    end

    // The sum is registered, which keeps it off the AR handshake. It lags by a cycle, in which
    // it can only have grown, unless a parked read left its state then: the R room is closed
    // in that cycle (by the window of its grant, or by the pace after a completion).
    lzf_reg #(
        .T(work_t)
    ) u_deferred (
        .clk  (clk),
        .rst_n(rst_n),
        .en   ((deferred_q != '0) || (|slot_parked_i)),
        .d    (deferred_sum),
        .q    (deferred_q)
    );

    assign deferred_beats_o = deferred_q;

    logic unused_two;
    assign unused_two = ^lb_rd_full_line_i.mask;
  end

endmodule
