// Read slot offers to the arbiter: per bank the oldest retry and the oldest parked read that may
// go, and parked reads that complete from the running program's entry.
//
// With one bank only the retry offer is left, the lowest waiting slot as released. With two banks
// each bank offers its oldest retry and its oldest parked read, and the older bits let the
// arbiter pick across the banks. A parked read of the running program's line is not offered. It
// takes the job's entry in the first cycle that entry is full, and is written into its slot as
// soon as the store port is free, one slot a cycle.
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
    input logic                                      r_room_i,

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
    output logic            retry_fire_o,
    output rd_slot_t        retry_slot_o,
    output logic            park_fire_o,
    output rd_slot_t        park_slot_o,
    output logic            park_room_o,
    output logic     [11:0] park_behind_o,

    // Completion from the job's entry
    input  line_event_t lb_rd_full_i,
    input  lb_line_t    lb_rd_full_line_i,
    input  logic        full_write_ok_i,
    output logic        full_pend_o,
    output logic        full_fire_o,
    output rd_slot_t    full_slot_o,
    output line_t       full_data_o,

    // Beats of finished reads that wait behind a parked read of their ID
    output logic [11:0] deferred_beats_o
);

  typedef logic [RD_SLOTS-1:0] slot_vec_t;
  typedef logic [11:0] work_t;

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
    assign park_room_o = 1'b0;
    assign park_behind_o = '0;
    assign full_pend_o = 1'b0;
    assign full_fire_o = 1'b0;
    assign full_slot_o = '0;
    assign full_data_o = '0;
    assign deferred_beats_o = '0;

    logic unused_one;
    assign unused_one = ^{clk, rst_n, slot_open_i, slot_parked_i, slot_prog_i, prog_line_i,
        slot_done_i, slot_len_i, slot_older_i, slot_same_id_older_i, r_room_i, arb_rd_park_ack_i,
        arb_rd_hold_i, lb_rd_full_i, lb_rd_full_line_i, full_write_ok_i};
  end else begin : g_two
    slot_vec_t slot_bank[BANKS];
    slot_vec_t slot_hold;
    slot_vec_t slot_prog_now;
    slot_vec_t retry_cand;
    slot_vec_t park_cand;
    slot_vec_t full_pend_q;
    slot_vec_t full_pend_d;
    slot_vec_t full_match;
    slot_vec_t full_write;
    slot_vec_t deferred;
    rd_slot_t retry_idx[BANKS];
    rd_slot_t park_idx[BANKS];
    rd_slot_t full_idx;
    line_t full_line_q;
    work_t deferred_sum;
    work_t behind_sum[BANKS];

    // Bank and hold line of each slot
    always_comb begin
      for (int i = 0; i < RD_SLOTS; i++) begin
        for (int b = 0; b < BANKS; b++) begin
          slot_bank[b][i] = la_bank(slot_la_i[i], BANKS) == bank_t'(b);
        end
        slot_hold[i] = arb_rd_hold_i.valid && (slot_la_i[i] == arb_rd_hold_i.la);
        slot_prog_now[i] = prog_line_i.valid && (slot_la_i[i] == prog_line_i.la);
      end
    end

    // Offers per bank
    // A parked read goes only into an R window that its grant can book, and never while
    // the running program owns its line or it waits to complete from that program's entry.
    // The registered line compare lags the job's start by a cycle, which a pause point of
    // the other bank's job can meet, so the line is also compared as it is now.
    assign retry_cand = slot_retry_i & ~slot_hold & ~slot_prog_now;
    assign park_cand  = slot_parked_i & ~slot_prog_i & ~slot_prog_now & ~slot_hold & ~full_pend_q;

    always_comb begin
      for (int b = 0; b < BANKS; b++) begin
        retry_idx[b] = oldest(retry_cand & slot_bank[b], slot_older_i);
        park_idx[b] = oldest(park_cand & slot_bank[b], slot_older_i);
        rd_arb_retry_o[b] = '{
            valid: offer_ok_i && (|(retry_cand & slot_bank[b])),
            slot: retry_idx[b],
            la: slot_la_i[retry_idx[b]],
            step: slot_step_i[retry_idx[b]]
        };
        rd_arb_park_o[b] = '{
            valid: offer_ok_i && r_room_i && (|(park_cand & slot_bank[b])),
            slot: park_idx[b],
            la: slot_la_i[park_idx[b]],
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
        && slot_older_i[retry_idx[0]][retry_idx[1]];
    assign rd_arb_park_older_o = rd_arb_park_o[0].valid && rd_arb_park_o[1].valid
        && slot_older_i[park_idx[0]][park_idx[1]];

    // Grants
    // Reads behind each parked offer
    // The open reads of its ID that came after it take R only after its burst, so its
    // grant books its window with their beats added. Those behind another parked read
    // too are counted again at that read's grant, which only errs on the safe side.
    always_comb begin
      for (int b = 0; b < BANKS; b++) begin
        behind_sum[b] = '0;
        for (int i = 0; i < RD_SLOTS; i++) begin
          if (slot_open_i[i] && !slot_parked_i[i] && slot_same_id_older_i[i][park_idx[b]]) begin
            behind_sum[b] += work_t'(slot_len_i[i]) + work_t'(1);
          end
        end
      end
    end

    // The arbiter acknowledges one offer at most
    always_comb begin
      retry_fire_o  = 1'b0;
      retry_slot_o  = retry_idx[0];
      park_fire_o   = 1'b0;
      park_slot_o   = park_idx[0];
      park_behind_o = behind_sum[0];
      for (int b = 0; b < BANKS; b++) begin
        if (arb_rd_retry_ack_i[b] && rd_arb_retry_o[b].valid) begin
          retry_fire_o = 1'b1;
          retry_slot_o = retry_idx[b];
        end
        if (arb_rd_park_ack_i[b] && rd_arb_park_o[b].valid) begin
          park_fire_o   = 1'b1;
          park_slot_o   = park_idx[b];
          park_behind_o = behind_sum[b];
        end
      end
    end
    assign park_room_o = $countones(slot_parked_i) < PARK_LIMIT;

    // Completion from the job's entry
    // Every parked read of the line takes the view of that cycle. A read granted in the
    // same cycle has left the parked state and senses the line instead.
    always_comb begin
      for (int i = 0; i < RD_SLOTS; i++) begin
        full_match[i] = lb_rd_full_i.valid && slot_parked_i[i] && !full_pend_q[i]
            && (slot_la_i[i] == lb_rd_full_i.la) && !(park_fire_o && (park_slot_o == rd_slot_t'(i)));
      end
    end

    assign full_idx = lowest(full_pend_q);
    assign full_fire_o = (|full_pend_q) && full_write_ok_i;
    assign full_write = (slot_vec_t'(1) << full_idx) & {RD_SLOTS{full_fire_o}};
    assign full_pend_d = (full_pend_q & ~full_write) | full_match;

    lzf_reg #(
        .T(slot_vec_t)
    ) u_full_pend (
        .clk  (clk),
        .rst_n(rst_n),
        .en   ((|full_pend_q) || (|full_match)),
        .d    (full_pend_d),
        .q    (full_pend_q)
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

    assign full_pend_o = |full_pend_q;
    assign full_slot_o = full_idx;
    assign full_data_o = full_line_q;

    // Finished reads behind a parked read of their ID
    // They cannot take R before the parked read, which books its own window at its
    // grant, so their beats are left out of the R room until then. Otherwise they
    // would close R to the very grant they wait for.
    always_comb begin
      deferred_sum = '0;
      for (int i = 0; i < RD_SLOTS; i++) begin
        deferred[i] = |(slot_same_id_older_i[i] & slot_parked_i);
        if (deferred[i] && slot_done_i[i]) begin
          deferred_sum += work_t'(slot_len_i[i]) + work_t'(1);
        end
      end
    end

    assign deferred_beats_o = deferred_sum;

    logic unused_two;
    assign unused_two = ^lb_rd_full_line_i.mask;
  end

endmodule
