// R room of the read front end: may a sense AR be taken now.
//
// The work count holds the beats the beat logic still owes, including those of
// sensed lines booked and not yet decoded, and the window count holds the cycles
// to the end of the last booked window. A sense AR books cycles tSENSE+4 to
// tSENSE+3+beats from its handshake and is taken only when both counts end before
// them. Each booked line is tracked to the cycle it should leave the decoder, and
// a cycle in which the macro holds its sense back moves that cycle and the window
// count by one. With two banks the grant of a parked read books its window as a
// sense AR's handshake does, stretched by the reads of its ID that wait behind it,
// and parked reads that complete from the job's entry add their beats as a line
// buffer hit does. The R room of a parked read is registered a cycle ahead.
module lzf_axi_rd_pace
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg_i,

    // AR offer and handshake
    input logic           ar_valid_i,
    input logic           ar_fire_i,
    input logic           sense_fire_i,
    input logic     [7:0] ar_len_i,
    input rd_slot_t       ar_slot_i,

    // Parked reads granted or completed from the job's entry
    input logic                 park_fire_i,
    input rd_slot_t             park_slot_i,
    input logic [RD_WORK_W-1:0] park_beats_i,
    input logic [RD_WORK_W-1:0] park_span_i,
    input logic                 full_done_i,
    input logic [RD_WORK_W-1:0] full_beats_i,
    input logic [RD_WORK_W-1:0] deferred_beats_i,

    // Lines leaving the decoder and beats leaving the beat logic
    input logic                         dec_host_i,
    input logic                         dec_finish_i,
    input rd_slot_t                     dec_slot_i,
    input logic     [RD_SLOTS-1:0][7:0] slot_len_i,
    input logic                         r_fire_i,
    input logic                         skid_valid_i,
    input logic                         skid_next_i,

    // Host sense held by the macro
    input logic     mp_rd_stall_i,
    input rd_slot_t mp_rd_stall_slot_i,

    output logic                 r_room_o,
    output logic                 park_r_room_o,
    output logic [RD_WORK_W-1:0] work_count_o,
    output logic                 book_lost_o
);

  localparam int unsigned WORK_W = RD_WORK_W;
  localparam int unsigned WINDOW_W = 10;
  localparam int unsigned BOOKINGS = 2;
  localparam int unsigned BOOK_DELAY_W = 5;

  typedef logic [WORK_W-1:0] work_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [BOOK_DELAY_W-1:0] book_delay_t;

  typedef struct packed {
    logic        valid;
    book_delay_t delay;
    rd_slot_t    slot;
  } book_t;

  typedef struct packed {
    logic    taken;
    logic    sense;
    work_t   beats;
    window_t window;
  } ar_late_t;

  typedef struct packed {
    logic    taken;
    logic    sense;
    logic    full;
    work_t   beats;
    work_t   full_beats;
    window_t window;
  } grant_late_t;

  book_t book_q[BOOKINGS];
  book_t book_d[BOOKINGS];
  logic [BOOKINGS-1:0] book_next;
  logic [BOOKINGS-1:0] book_push;
  logic book_load;
  logic [BOOKINGS-1:0] book_due;
  logic [BOOKINGS-1:0] book_match;
  logic [BOOKINGS-1:0] book_hit;
  logic [BOOKINGS-1:0] book_end;
  logic [BOOKINGS-1:0] book_drop;
  logic [BOOKINGS-1:0] book_stall;
  logic dec_late;
  work_t r_work_q;
  work_t work_idle;
  work_t work_done;
  work_t work_next[4];
  work_t ar_beats;
  work_t late_beats;
  work_t drop_idle;
  work_t drop_done;
  window_t r_window_q;
  window_t window_start;
  ar_late_t ar_late_q;
  work_t work_now;
  window_t window_now;
  logic book_fire;
  rd_slot_t book_slot;
  grant_late_t grant_late_q;
  work_t ar_taken_beats;
  work_t grant_beats;

  // Reads that need no sense add their beats at once, and while a window is booked
  // they also extend it, because they may wait for its line behind an older read of
  // their ID. A line that misses its window (through the solver, or on a retry) has
  // its booked beats dropped when the window comes due and adds them again when it
  // finishes, so a corrected line is charged once. Beats held by an R stall stay in
  // the count, so it also holds under R backpressure.
  assign dec_late   = dec_finish_i && !(|book_hit);
  assign ar_beats   = work_t'(ar_len_i) + work_t'(1);
  assign late_beats = (|book_match) ? '0 : work_t'(slot_len_i[dec_slot_i]) + work_t'(1);

  // Booked windows on their way, each due in the cycle its line would be decoded
  always_comb begin
    book_next = '0;
    for (int k = BOOKINGS - 1; k >= 0; k--) begin
      book_due[k]   = book_q[k].valid && (book_q[k].delay == '0);
      book_match[k] = book_q[k].valid && (book_q[k].slot == dec_slot_i);
      book_hit[k]   = dec_finish_i && book_match[k];
      book_end[k]   = book_due[k] || book_hit[k];
      book_stall[k] = book_q[k].valid && mp_rd_stall_i && (book_q[k].slot == mp_rd_stall_slot_i);
      if (!book_q[k].valid || book_end[k]) begin
        book_next = '0;
        book_next[k] = 1'b1;
      end
    end
  end

  assign book_fire = sense_fire_i || park_fire_i;
  assign book_slot = park_fire_i ? park_slot_i : ar_slot_i;
  assign book_push = book_next & {BOOKINGS{book_fire}};
  assign book_load = (BANKS > 1) ? book_fire : ar_valid_i;

  // Whether a line leaves the decoder now settles late, after the retry decision, so
  // the beats to drop are summed for both outcomes
  always_comb begin
    drop_idle = '0;
    drop_done = '0;
    for (int k = 0; k < BOOKINGS; k++) begin
      book_drop[k] = book_due[k] && !book_hit[k];
      if (book_due[k]) begin
        drop_idle += work_t'(slot_len_i[book_q[k].slot]) + work_t'(1);
      end
      if (book_due[k] && !book_match[k]) begin
        drop_done += work_t'(slot_len_i[book_q[k].slot]) + work_t'(1);
      end
      // The tracker that a sense AR would take is loaded whether or not the AR is taken,
      // and the handshake only sets its valid bit. The fields of a tracker that is not
      // valid are never read. With one bank a free tracker loads while an AR is offered,
      // so the handshake, which settles late, does not enable its fields.
      book_d[k] = book_q[k];
      if (book_next[k]) begin
        book_d[k].valid = book_fire;
        book_d[k].delay = book_delay_t'(cfg_i.timing.t_sense) + book_delay_t'(3);
        book_d[k].slot  = book_slot;
      end else if (book_end[k]) begin
        book_d[k].valid = 1'b0;
      end else if (!book_stall[k]) begin
        book_d[k].delay = book_q[k].delay - book_delay_t'(1);
      end
    end
  end

  for (genvar k = 0; k < BOOKINGS; k++) begin : g_book
    lzf_reg #(
        .T(book_t)
    ) u_book (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (book_q[k].valid || (book_next[k] && book_load)),
        .d    (book_d[k]),
        .q    (book_q[k])
    );
  end

  // The AR handshake settles late in the cycle, after the burst checks, so the
  // beats and the window of an accepted AR are registered as they are and enter
  // the counts in the next cycle. The counts seen by acceptance (work_now and
  // window_now) are therefore those of the cycle. The register loads every offered
  // AR, and the handshake only drives its taken and sense flags, because the beats
  // and the window are read only in the cycle after a take.
  assign window_start = window_t'(cfg_i.timing.t_sense) + window_t'(4);

  lzf_reg #(
      .T(ar_late_t)
  ) u_ar_late (
      .clk(clk),
      .rst_n(rst_n),
      .en(ar_valid_i || ar_late_q.taken),
      .d(
      '{
          taken: ar_fire_i,
          sense: sense_fire_i,
          beats: ar_beats,
          window: window_start + window_t'(ar_len_i)
      }
      ),
      .q(ar_late_q)
  );

  // Parked reads granted or completed, registered like the AR. None of them meets a
  // sense AR's booking or another of them in one cycle, because the arbiter grants one
  // read a cycle and no parked read is offered while reads complete from the entry. The
  // beats and span of a granted read come registered with its offer, so the grant only
  // selects.
  if (BANKS > 1) begin : g_grant_late
    lzf_reg #(
        .T(grant_late_t)
    ) u_grant_late (
        .clk(clk),
        .rst_n(rst_n),
        .en(park_fire_i || full_done_i || grant_late_q.taken),
        .d(
        '{
            taken: park_fire_i || full_done_i,
            sense: park_fire_i,
            full: full_done_i,
            beats: park_fire_i ? park_beats_i : (full_done_i ? full_beats_i : '0),
            full_beats: full_done_i ? full_beats_i : '0,
            window: window_start + window_t'(park_span_i)
        }
        ),
        .q(grant_late_q)
    );

    // Eight reads of at most 64 beats wait behind a parked read, well inside a window
    logic unused_span;
    assign unused_span = ^park_span_i[WORK_W-1:WINDOW_W];
  end else begin : g_no_grant_late
    assign grant_late_q = '0;

    logic unused_grant_late;
    assign unused_grant_late = ^{park_fire_i, park_slot_i, park_beats_i, park_span_i, full_done_i,
        full_beats_i};
  end

  assign ar_taken_beats = ar_late_q.taken ? ar_late_q.beats : '0;
  assign grant_beats = grant_late_q.beats;
  assign work_now = (BANKS > 1) ? r_work_q + ar_taken_beats + grant_beats
      : (ar_late_q.taken ? r_work_q + ar_late_q.beats : r_work_q);

  // Beats that need no sense extend a window booked in the same cycle
  always_comb begin
    if (ar_late_q.sense) begin
      window_now = ar_late_q.window + window_t'(grant_late_q.full_beats);
    end else if (grant_late_q.sense) begin
      window_now = grant_late_q.window + window_t'(ar_taken_beats)
          + window_t'(grant_late_q.full_beats);
    end else if ((ar_late_q.taken || grant_late_q.taken) && (r_window_q != '0)) begin
      window_now = r_window_q + window_t'(ar_taken_beats) + window_t'(grant_late_q.full_beats);
    end else begin
      window_now = r_window_q;
    end
  end

  // The decode outcome and the beat fire settle late as well, so the four sums are
  // formed beforehand and both only select
  assign work_idle = work_now - drop_idle;
  assign work_done = work_now - drop_done + late_beats;
  assign work_next[0] = work_idle;
  assign work_next[1] = work_idle - work_t'(1);
  assign work_next[2] = work_done;
  assign work_next[3] = work_done - work_t'(1);

  lzf_reg #(
      .T(work_t)
  ) u_r_work (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ar_late_q.taken || grant_late_q.taken || r_fire_i || dec_late || (|book_drop)),
      .d    (work_next[{dec_finish_i, r_fire_i}]),
      .q    (r_work_q)
  );

  // A held sense is the last one booked, because no read is granted while a
  // command waits on the pins, so holding the count moves exactly its window.
  lzf_reg #(
      .T(window_t)
  ) u_r_window (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (window_now != '0),
      .d    (mp_rd_stall_i ? window_now : window_now - window_t'(1)),
      .q    (r_window_q)
  );

  // A full skid register may stall the beat logic now, which costs a cycle. A late
  // line finishing now is not in the count yet, so no sense AR is taken with it.
  // With two banks the finished reads held behind a parked read of their ID are left
  // out, because they leave R free until that read's own window. Their count comes a
  // cycle late, which is safe except after reads complete from the job's entry, so no
  // sense AR is taken in the cycle after that. The registered terms of the count are
  // moved to the limit's side, where they are summed from flops beside the AR's beats, so
  // the comparison has the depth of the one-bank count.
  if (BANKS > 1) begin : g_room_two
    typedef logic signed [WORK_W:0] room_t;

    room_t room_limit;
    room_t room_need;

    assign room_limit = room_t'(window_start) + room_t'(deferred_beats_i) - room_t'(grant_beats);
    assign room_need = room_t'(r_work_q) + room_t'(ar_taken_beats);
    assign r_room_o = !dec_late && !grant_late_q.full && (window_now <= window_start)
        && ((room_need + room_t'(skid_valid_i)) <= room_limit);

    // R room of a parked read, a cycle ahead
    // The offer of a parked read comes from flops, so the room of the next cycle is formed
    // now, from the counts and the skid register that the next cycle will hold if nothing is
    // taken now. Whatever is taken now, or a line finishing late in the next cycle, closes
    // the offer then, and a parked read taken in the last cycle keeps it closed now, because
    // the beats left out behind it are counted a cycle late. The room must not wait for the
    // cycle in which a sense AR could be taken, because that AR would take it first, every
    // time.
    //
    // The next count less the limit is summed in one carry-save tree for each decode
    // outcome, with the beats that leave and the limit as negative terms, so the room is a
    // sign and a small compare of one sum. The beat fire and the skid register settle late
    // and only pick which compare applies: room means the next count, less one beat when one
    // fires, plus one when the skid register fills, is at most the limit.
    typedef logic [PREFIX_ADD_W-1:0] total_t;
    typedef total_t [1:0] total_pair_t;

    localparam int unsigned TOTAL_TERMS = 9;

    function automatic total_pair_t compress(total_t a, total_t b, total_t c);
      return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
    endfunction

    // Nine terms: three, two, one and one rows of 3:2 compressors leave two
    function automatic total_t total_of(total_t [TOTAL_TERMS-1:0] terms);
      total_pair_t [2:0] level1;
      total_pair_t [1:0] level2;
      total_pair_t       level3;
      total_pair_t       level4;

      for (int g = 0; g < 3; g++) begin
        level1[g] = compress(terms[3*g], terms[3*g+1], terms[3*g+2]);
      end
      level2[0] = compress(level1[0][0], level1[0][1], level1[1][0]);
      level2[1] = compress(level1[1][1], level1[2][0], level1[2][1]);
      level3 = compress(level2[0][0], level2[0][1], level2[1][0]);
      level4 = compress(level3[0], level3[1], level2[1][1]);
      return prefix_add(level4[0], level4[1]);
    endfunction

    function automatic logic room_of(total_t total, logic fire, logic skid);
      logic below;
      logic zero;
      logic one;

      below = total[PREFIX_ADD_W-1];
      zero  = (total == '0);
      one   = (total == total_t'(1));
      case ({fire, skid})
        2'b01:   return below;
        2'b10:   return below || zero || one;
        default: return below || zero;
      endcase
    endfunction

    // A beat count less than 2^PREFIX_ADD_W is negated as its complement plus one, and the
    // beats of a due booking, len + 1, as the complement of len
    total_t [TOTAL_TERMS-1:0] idle_terms;
    total_t [TOTAL_TERMS-1:0] done_terms;
    total_t total_idle;
    total_t total_done;

    always_comb begin
      idle_terms[0] = total_t'(r_work_q);
      idle_terms[1] = total_t'(ar_taken_beats);
      idle_terms[2] = total_t'(grant_beats);
      idle_terms[3] = ~total_t'(window_start);
      idle_terms[4] = ~total_t'(deferred_beats_i);
      idle_terms[5] = total_t'(2);
      idle_terms[6] = '0;
      done_terms[5:0] = idle_terms[5:0];
      done_terms[6] = total_t'(late_beats);
      for (int k = 0; k < BOOKINGS; k++) begin
        idle_terms[7+k] = book_due[k] ? ~total_t'(slot_len_i[book_q[k].slot]) : '0;
        done_terms[7+k] = (book_due[k] && !book_match[k]) ? ~total_t'(slot_len_i[book_q[k].slot])
            : '0;
      end
    end

    assign total_idle = total_of(idle_terms);
    assign total_done = total_of(done_terms);

    logic park_room_q;
    logic park_room_d;
    logic dec_maybe_late;
    window_t window_next;

    assign window_next = ((window_now == '0) || mp_rd_stall_i) ? window_now
        : window_now - window_t'(1);
    assign park_room_d = !grant_late_q.taken && (window_next <= window_start)
        && (dec_finish_i ? room_of(total_done, r_fire_i, skid_next_i)
        : room_of(total_idle, r_fire_i, skid_next_i));

    lzf_reg #(
        .T(logic)
    ) u_park_room (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (park_room_q || park_room_d),
        .d    (park_room_d),
        .q    (park_room_q)
    );

    assign dec_maybe_late = dec_host_i && !(|book_match);
    assign park_r_room_o = park_room_q && !ar_late_q.taken && !grant_late_q.taken && !dec_maybe_late;
  end else begin : g_room_one
    assign r_room_o = !dec_late && (window_now <= window_start)
        && ((work_now - work_t'(deferred_beats_i) + work_t'(skid_valid_i)) <= work_t'(window_start));
    assign park_r_room_o = 1'b0;

    logic unused_room_one;
    assign unused_room_one = ^{dec_host_i, grant_late_q.full, skid_next_i};
  end

  assign work_count_o = work_now;
  assign book_lost_o = book_fire && (book_push == '0);

endmodule
