// Unit testbench of the line encoder and decoder against the reference codec
module tb_codec;

  import lzf_pkg::*;
  import lzf_ref_codec_pkg::*;
  import lzf_codec_tables_pkg::CHIEN_LANES;

  localparam int unsigned ID_W = 1 + RD_SLOT_W + LADDER_W;
  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned T_SENSE_NOMINAL = 8;
  localparam int unsigned T_SENSE_MIN = 2;
  localparam int unsigned LATENCY_LIMIT_T2 = 30;
  localparam int unsigned LATENCY_LIMIT_T4 = 46;
  localparam int unsigned SOLVER_LINES_TB = 4;
  localparam int unsigned CHIEN_PERIOD_T4 = (BCH_N_T4 + CHIEN_LANES - 1) / CHIEN_LANES;

  // Injection classes
  typedef enum int {
    ERR_ANY,
    ERR_EVEN_CODE,
    ERR_ODD_CODE,
    ERR_SPECIAL,
    ERR_LEVEL
  } err_kind_e;

  // One line sent to the decoder with the reference result
  typedef struct {
    bit [LEVELS_W-1:0] levels;
    sense_tag_t        tag;
    bit [511:0]        data;
    int                odd_status;
    int                even_status;
    int                even_bits;
    bit                fmt;
    bit [7:0]          flags;
    longint            want_cycle;
    longint            decide_cycle;
    longint            sense_cycle;
    int                strength;
    bit                verify;
  } line_t_ref;

  logic clk;
  logic rst_n;
  enc_req_t enc_req;
  enc_res_t enc_res;
  sense_res_t sense;
  logic dec_ready;
  dec_res_t dec_res;
  logic dec_idle;

  longint cycle;
  int errors;
  int checked;
  int seed;

  // Scoreboard, indexed by the line's tag
  line_t_ref pending[IDS];
  bit pending_valid[IDS];
  int next_id;
  line_t_ref pipe[$];

  // Measurements
  longint max_clean_latency;
  longint max_solved_latency[2];
  longint min_solved_latency[2];
  longint max_loaded_latency[2];
  longint max_wait_latency[2];
  longint max_half_latency[2][2];
  int stream_lines;
  bit ready_watch;
  longint ready_low_count;
  int stream_index[IDS];
  int solved_lines[2];
  int status_count[2][3];
  bit loaded_phase;
  longint solver_starts;
  longint ready_stalls;
  longint outputs;

  lzf_line_enc u_enc (
      .clk      (clk),
      .rst_n    (rst_n),
      .enc_req_i(enc_req),
      .enc_res_o(enc_res)
  );

  lzf_line_dec u_dec (
      .clk            (clk),
      .rst_n          (rst_n),
      .mp_sense_i     (sense),
      .dec_arb_ready_o(dec_ready),
      .dec_res_o      (dec_res),
      .dec_idle_o     (dec_idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && u_dec.u_bm.load) begin
      solver_starts <= solver_starts + 1;
    end
  end

  always @(negedge clk) begin
    if (ready_watch && rst_n && !dec_ready) begin
      ready_low_count++;
    end
  end

  // Watchdog
  initial begin
    #(64'd10_000_000);
    $fatal(1, "FAIL tb_codec: watchdog expired");
  end

  // Random helpers
  function automatic bit [511:0] random_line();
    bit [511:0] value;
    for (int w = 0; w < 16; w++) begin
      value[32*w+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic int code_length(int strength);
    return (strength == 4) ? BCH_N_T4 : BCH_N_T2;
  endfunction

  // Flip one bit of a cell_index's (odd, even) pair and map it back to a level
  function automatic void flip_bit(ref bit [LEVELS_W-1:0] levels, input int cell_index,
                                   input bit odd);
    bit [1:0] level;
    bit odd_bit;
    bit even_bit;
    level = levels[2*cell_index+:2];
    odd_bit = level[1];
    even_bit = level[1] ^ level[0];
    if (odd) begin
      odd_bit = !odd_bit;
    end else begin
      even_bit = !even_bit;
    end
    levels[2*cell_index+:2] = {odd_bit, odd_bit ^ even_bit};
  endfunction

  // A cell_index and bit chosen by the injection class
  function automatic void pick_position(input err_kind_e kind, input int strength,
                                        output int cell_index, output bit odd);
    int choice;
    case (kind)
      ERR_EVEN_CODE: begin
        cell_index = $urandom_range(code_length(strength) - 1, 0);
        odd = 1'b0;
      end
      ERR_ODD_CODE: begin
        cell_index = $urandom_range(ODD_N - 1, 0);
        odd = 1'b1;
      end
      ERR_SPECIAL: begin
        choice = $urandom_range(9, 0);
        odd = 1'($urandom_range(1, 0));
        case (choice)
          0: cell_index = ODD_FLAG_CELL + $urandom_range(FLAGS - 1, 0);
          1: begin
            cell_index = ODD_FMT_CELL;
            odd = 1'b1;
          end
          2: cell_index = ODD_CHECK_CELL + $urandom_range(ODD_R - 1, 0);
          3: begin
            cell_index = BCH_CHECK_CELL + $urandom_range(BCH_R_T4 - 1, 0);
            odd = 1'b0;
          end
          4: cell_index = EVEN_SPLIT_CELL - 1;
          5: cell_index = EVEN_SPLIT_CELL;
          6: cell_index = CELLS - 1;
          7: cell_index = EVEN_SPLIT_CELL + $urandom_range(CELLS - EVEN_SPLIT_CELL - 1, 0);
          8: cell_index = 0;
          default: cell_index = $urandom_range(DATA_CELLS - 1, DATA_CELLS - SUBBLOCK_CELLS);
        endcase
      end
      default: begin
        cell_index = $urandom_range(CELLS - 1, 0);
        odd = 1'($urandom_range(1, 0));
      end
    endcase
  endfunction

  // Flip count distinct bits
  function automatic void inject(ref bit [LEVELS_W-1:0] levels, input int count,
                                 input err_kind_e kind, input int strength);
    bit used[CELLS][2];
    int cell_index;
    bit odd;
    int placed;
    int tries;
    placed = 0;
    tries  = 0;
    while (placed < count && tries < 1000) begin
      tries++;
      if (kind == ERR_LEVEL) begin
        cell_index = $urandom_range(CELLS - 1, 0);
        if (!used[cell_index][0]) begin
          used[cell_index][0] = 1'b1;
          levels[2*cell_index+:2] = levels[2*cell_index+:2] ^ 2'($urandom_range(3, 1));
          placed++;
        end
      end else begin
        pick_position(kind, strength, cell_index, odd);
        if (!used[cell_index][odd]) begin
          used[cell_index][odd] = 1'b1;
          flip_bit(levels, cell_index, odd);
          placed++;
        end
      end
    end
  endfunction

  // Encode with the reference and fill in the expected decode
  function automatic line_t_ref make_line(input int strength, input int count,
                                          input err_kind_e kind, input bit region_fmt);
    line_t_ref item;
    bit [511:0] data;
    bit [7:0] flags;
    int odd_status;
    int even_status;
    int even_bits;
    bit fmt;
    bit [7:0] out_flags;
    bit [511:0] out_data;
    data  = random_line();
    flags = 8'($urandom());
    lzf_ref_encode(data, flags, strength == 4, item.levels);
    inject(item.levels, count, kind, strength);
    lzf_ref_decode(item.levels, region_fmt, out_data, odd_status, even_status, even_bits, fmt,
                   out_flags);
    item.data = out_data;
    item.odd_status = odd_status;
    item.even_status = even_status;
    item.even_bits = even_bits;
    item.fmt = fmt;
    item.flags = out_flags;
    item.tag.fmt = fmt_e'(region_fmt);
    item.tag.src = SRC_HOST;
    item.tag.slot = '0;
    item.tag.step = '0;
    item.strength = strength;
    item.verify = 1'b0;
    return item;
  endfunction

  // Arbiter model. The read is decided in a cycle where the decoder is ready
  // and the port is free, granted in the next, and its levels reach the
  // decoder tsense + 3 cycles after the decision.
  task automatic send_lines(ref line_t_ref lines[$], input int tsense, input int gap_max);
    longint next_ok;
    int gap;
    int wait_cycles;
    next_ok = cycle;
    stream_lines = 0;
    foreach (lines[n]) begin
      line_t_ref item;
      int id;
      item = lines[n];
      id   = next_id;
      if (!item.verify) begin
        wait_cycles = 0;
        while (pending_valid[id] && wait_cycles < 2000) begin
          wait_cycles++;
          @(negedge clk);
        end
        if (pending_valid[id]) begin
          errors++;
          $error("line id %0d never came out of the decoder", id);
        end
      end
      gap = (gap_max > 0) ? $urandom_range(gap_max, 0) : 0;
      next_ok += longint'(gap);
      while (cycle < next_ok) @(negedge clk);
      item.want_cycle = cycle;
      while (!dec_ready) begin
        ready_stalls++;
        @(negedge clk);
      end
      item.decide_cycle = cycle;
      item.sense_cycle  = cycle + longint'(tsense) + 3;
      if (!item.verify) begin
        item.tag.src = sense_src_e'(id[ID_W-1]);
        item.tag.slot = id[LADDER_W+:RD_SLOT_W];
        item.tag.step = id[LADDER_W-1:0];
        pending[id] = item;
        pending_valid[id] = 1'b1;
        stream_index[id] = stream_lines;
        stream_lines++;
        next_id = (next_id + 1) % IDS;
      end
      lines[n] = item;
      pipe.push_back(item);
      next_ok = cycle + longint'(tsense) + 1;
      @(negedge clk);
    end
  endtask

  // Capture register of the macro port, updated just after the falling edge
  // so that lines queued at the edge are seen in the same cycle
  always @(negedge clk) begin
    #1;
    sense.valid <= 1'b0;
    if (pipe.size() > 0 && pipe[0].sense_cycle <= cycle) begin
      line_t_ref item;
      item = pipe.pop_front();
      sense.valid <= 1'b1;
      sense.levels <= item.levels;
      sense.tag <= item.tag;
      if (!item.verify) begin
        int id;
        id = int'({item.tag.src[0], item.tag.slot, item.tag.step});
        pending[id].sense_cycle = cycle;
      end
    end
  end

  // Result monitor
  always @(negedge clk) begin
    if (rst_n && dec_res.valid) begin
      int id;
      line_t_ref item;
      longint latency;
      outputs++;
      id = int'({dec_res.tag.src[0], dec_res.tag.slot, dec_res.tag.step});
      if (dec_res.tag.src == SRC_VERIFY || !pending_valid[id]) begin
        $error("result for a line that was not sent: tag %0h", dec_res.tag);
        errors++;
      end else begin
        item = pending[id];
        pending_valid[id] = 1'b0;
        status_count[0][item.odd_status]++;
        status_count[1][item.even_status]++;
        latency = cycle - item.sense_cycle;
        if (cycle - item.want_cycle > max_wait_latency[int'(dec_res.fmt)]) begin
          max_wait_latency[int'(dec_res.fmt)] = cycle - item.want_cycle;
        end
        checked++;
        if (dec_res.data !== item.data || dec_res.odd_status !== half_status_e'(item.odd_status)
            || dec_res.even_status !== half_status_e'(item.even_status)
            || dec_res.even_bits !== 3'(item.even_bits) || dec_res.fmt !== fmt_e'(item.fmt)
            || dec_res.flags !== item.flags || dec_res.tag.fmt !== item.tag.fmt) begin
          errors++;
          if (errors < 20) begin
            $error(
                "decode mismatch id %0d: odd %0d/%0d even %0d/%0d bits %0d/%0d fmt %0d/%0d flags %h/%h data %0s",
                id, dec_res.odd_status, item.odd_status, dec_res.even_status, item.even_status,
                dec_res.even_bits, item.even_bits, dec_res.fmt, item.fmt, dec_res.flags,
                item.flags, (dec_res.data === item.data) ? "ok" : "differs");
          end
        end
        if (dec_res.solved !== (item.even_status != REF_CLEAN)) begin
          errors++;
          $error("id %0d: solved %0b but even status %0d", id, dec_res.solved, item.even_status);
        end
        if (dec_res.solved) begin
          int s;
          s = int'(dec_res.fmt);
          if (loaded_phase) begin
            if (latency > max_loaded_latency[s]) max_loaded_latency[s] = latency;
          end else begin
            int half;
            half = (2 * stream_index[id] >= stream_lines) ? 1 : 0;
            if (latency > max_half_latency[s][half]) max_half_latency[s][half] = latency;
            if (latency > max_solved_latency[s]) max_solved_latency[s] = latency;
            if (latency < min_solved_latency[s]) min_solved_latency[s] = latency;
          end
          solved_lines[s]++;
        end else if (latency > max_clean_latency) begin
          max_clean_latency = latency;
        end
        if (!dec_res.solved && latency != 1) begin
          errors++;
          $error("clean line id %0d took %0d cycles", id, latency);
        end
      end
    end
  end

  function automatic int outstanding();
    int count;
    count = 0;
    foreach (pending_valid[i]) count += pending_valid[i];
    return count;
  endfunction

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while ((outstanding() > 0 || pipe.size() > 0 || !dec_idle) && wait_cycles < 2000) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (outstanding() > 0) begin
      $error("%0d lines never came out of the decoder", outstanding());
      errors++;
      foreach (pending_valid[i]) pending_valid[i] = 1'b0;
    end
  endtask

  // Encoder against the reference, one request a cycle
  task automatic test_encoder(input int lines);
    bit [LEVELS_W-1:0] expected;
    bit [LEVELS_W-1:0] expected_q[$];
    int mismatches;
    mismatches = 0;
    for (int n = 0; n <= lines; n++) begin
      @(negedge clk);
      if (expected_q.size() > 0) begin
        bit [LEVELS_W-1:0] want;
        want = expected_q.pop_front();
        if (!enc_res.valid || enc_res.levels !== want) begin
          mismatches++;
          if (mismatches < 10) $error("encoder mismatch on line %0d", n - 1);
        end
      end else if (enc_res.valid) begin
        mismatches++;
        $error("encoder valid without a request");
      end
      if (n < lines) begin
        enc_req.valid = 1'b1;
        enc_req.data  = random_line();
        enc_req.flags = (n % 4 == 0) ? 8'h00 : 8'($urandom());
        enc_req.fmt   = fmt_e'($urandom_range(1, 0));
        lzf_ref_encode(enc_req.data, enc_req.flags, enc_req.fmt, expected);
        expected_q.push_back(expected);
      end else begin
        enc_req.valid = 1'b0;
      end
    end
    errors += mismatches;
    $display("encoder: %0d lines, %0d mismatches", lines, mismatches);
  endtask

  // Clean lines of one strength: every one must bypass the solver
  task automatic test_clean(input int strength, input int lines);
    line_t_ref stream[$];
    longint starts_before;
    starts_before = solver_starts;
    for (int n = 0; n < lines; n++) begin
      stream.push_back(make_line(strength, 0, ERR_ANY, 1'($urandom_range(1, 0))));
    end
    send_lines(stream, T_SENSE_MIN, 3);
    drain();
    if (solver_starts != starts_before) begin
      errors++;
      $error("t=%0d clean lines started the solver %0d times", strength,
             solver_starts - starts_before);
    end
    $display("clean t=%0d: %0d lines, solver starts %0d", strength, lines,
             solver_starts - starts_before);
  endtask

  // Random error patterns of 0 to t+2 bits
  task automatic test_errors(input int strength, input int lines, input int tsense,
                             input int gap_max);
    line_t_ref stream[$];
    int checked_before;
    checked_before = checked;
    for (int n = 0; n < lines; n++) begin
      err_kind_e kind;
      int count;
      bit region_fmt;
      kind = err_kind_e'($urandom_range(ERR_LEVEL, ERR_ANY));
      count = $urandom_range(strength + 2, 0);
      region_fmt = ($urandom_range(3, 0) == 0) ? !(strength == 4) : (strength == 4);
      stream.push_back(make_line(strength, count, kind, region_fmt));
      if ($urandom_range(15, 0) == 0) begin
        line_t_ref verify_line;
        verify_line = make_line(strength, 1, ERR_ANY, region_fmt);
        verify_line.verify = 1'b1;
        verify_line.tag.src = SRC_VERIFY;
        stream.push_back(verify_line);
      end
    end
    loaded_phase = (tsense < T_SENSE_NOMINAL);
    send_lines(stream, tsense, gap_max);
    drain();
    loaded_phase = 1'b0;
    $display("errors t=%0d tsense %0d: %0d lines checked", strength, tsense,
             checked - checked_before);
  endtask

  // Register a line and schedule its sense delay cycles from now
  task automatic queue_sense(input line_t_ref item, input int delay);
    item.tag.src = sense_src_e'(next_id[ID_W-1]);
    item.tag.slot = next_id[LADDER_W+:RD_SLOT_W];
    item.tag.step = next_id[LADDER_W-1:0];
    pending[next_id] = item;
    pending_valid[next_id] = 1'b1;
    next_id = (next_id + 1) % IDS;
    item.want_cycle = cycle;
    item.decide_cycle = cycle;
    item.sense_cycle = cycle + longint'(delay);
    pipe.push_back(item);
  endtask

  // Reset with lines in the solver, then a sense in the first cycle after it
  task automatic test_reset(input int strength);
    int lost;
    for (int n = 0; n < SOLVER_LINES_TB; n++) begin
      queue_sense(make_line(strength, strength, ERR_EVEN_CODE, strength == 4), 1 + 3 * n);
    end
    repeat (24) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (dec_ready !== 1'b0 || dec_res.valid !== 1'b0 || enc_res.valid !== 1'b0) begin
      errors++;
      $error("decoder or encoder active in reset");
    end
    pipe.delete();
    lost = outstanding();
    foreach (pending_valid[i]) pending_valid[i] = 1'b0;
    repeat (2) @(negedge clk);
    if (!dec_idle) begin
      errors++;
      $error("decoder not idle in reset");
    end
    rst_n = 1'b1;
    sense.valid = 1'b0;
    queue_sense(make_line(strength, strength, ERR_EVEN_CODE, strength == 4), 0);
    queue_sense(make_line(strength, 1, ERR_ODD_CODE, strength == 4), 3);
    queue_sense(make_line(strength, 0, ERR_ANY, strength == 4), 6);
    drain();
    $display("reset t=%0d: %0d lines dropped by the reset, three lines after it checked", strength,
             lost);
  endtask

  // Back-to-back lines that all need the solver, offered every tsense + 1
  // cycles (strength 0 mixes both formats). Two search units keep up at t=2
  // only, so at t=4 the decoder credit holds the stimulus back.
  task automatic test_throughput(input int strength, input int lines);
    line_t_ref stream[$];
    longint stalls_before;
    longint low_before;
    longint first_decide;
    longint last_decide;
    longint max_before[2];
    int held_lines;
    string name;
    max_before = max_solved_latency;
    max_solved_latency = '{0, 0};
    min_solved_latency = '{1000, 1000};
    max_wait_latency = '{0, 0};
    max_half_latency = '{'{0, 0}, '{0, 0}};
    stalls_before = ready_stalls;
    name = (strength == 0) ? "mixed" : $sformatf("%0d", strength);
    for (int n = 0; n < lines; n++) begin
      int line_strength;
      line_strength = (strength == 0) ? 2 * int'($urandom_range(2, 1)) : strength;
      stream.push_back(
          make_line(
          line_strength, $urandom_range(line_strength, 2), ERR_EVEN_CODE, line_strength == 4));
    end
    ready_low_count = 0;
    ready_watch = 1'b1;
    send_lines(stream, T_SENSE_NOMINAL, 0);
    ready_watch  = 1'b0;
    first_decide = stream[0].decide_cycle;
    last_decide  = stream[lines-1].decide_cycle;
    low_before   = ready_low_count;
    drain();

    // Rate over the issue window, held lines and held cycles
    held_lines = 0;
    foreach (stream[n]) begin
      if (stream[n].decide_cycle != stream[n].want_cycle) held_lines++;
    end
    $display(
        "throughput t=%0s: %0d lines in %0d cycles, %0d senses per 1000 cycles (one every %0d.%02d)",
        name, lines, last_decide - first_decide,
        (1000 * longint'(lines - 1)) / (last_decide - first_decide),
        (last_decide - first_decide) / (lines - 1),
        (100 * (last_decide - first_decide) / (lines - 1)) % 100);
    $display("  credit held %0d lines for %0d cycles, decoder not ready in %0d cycles", held_lines,
             ready_stalls - stalls_before, low_before);
    for (int f = 0; f < 2; f++) begin
      if (max_solved_latency[f] != 0) begin
        $display(
            "  corrected t=%0d: capture to result %0d..%0d (halves %0d, %0d), offer to result %0d",
            2 * (f + 1), min_solved_latency[f], max_solved_latency[f], max_half_latency[f][0],
            max_half_latency[f][1], max_wait_latency[f]);
      end
    end

    // Checks
    if (strength == 2 && ready_stalls != stalls_before) begin
      errors++;
      $error("decoder was not ready at one t=2 sense every %0d cycles", T_SENSE_NOMINAL + 1);
    end
    if (strength == 2 && low_before != 0) begin
      errors++;
      $error("decoder ready dropped %0d times at t=2", low_before);
    end
    if (strength == 4
        && (last_decide - first_decide) * 2 > longint'(lines - 1) * CHIEN_PERIOD_T4) begin
      errors++;
      $error("t=4 rate below one line every %0d/2 cycles", CHIEN_PERIOD_T4);
    end
    for (int f = 0; f < 2; f++) begin
      longint limit;
      limit = (f == 1) ? longint'(LATENCY_LIMIT_T4) : longint'(LATENCY_LIMIT_T2);
      if (max_solved_latency[f] > limit) begin
        errors++;
        $error("t=%0d corrected latency %0d over %0d under load", 2 * (f + 1),
               max_solved_latency[f], limit);
      end
      if (max_wait_latency[f] > limit + T_SENSE_NOMINAL + 3) begin
        errors++;
        $error("t=%0d latency from the offer %0d over %0d", 2 * (f + 1), max_wait_latency[f],
               limit + T_SENSE_NOMINAL + 3);
      end
      // The credit paces t=4 lines at 9.5 cycles against an offer every 9, so
      // the worst case can move by a cycle between halves of a steady run. A
      // mixed stream is checked against the budget only, because its worst
      // case depends on the random order of formats.
      if (strength != 0 && max_half_latency[f][1] > max_half_latency[f][0] + 1) begin
        errors++;
        $error("t=%0d corrected latency grew over the run", 2 * (f + 1));
      end
      if (max_before[f] > max_solved_latency[f]) max_solved_latency[f] = max_before[f];
    end
    min_solved_latency = '{1000, 1000};
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    checked = 0;
    next_id = 0;
    max_clean_latency = 0;
    max_solved_latency = '{0, 0};
    max_loaded_latency = '{0, 0};
    loaded_phase = 1'b0;
    ready_watch = 1'b0;
    ready_low_count = 0;
    max_wait_latency = '{0, 0};
    max_half_latency = '{'{0, 0}, '{0, 0}};
    stream_lines = 0;
    min_solved_latency = '{1000, 1000};
    solved_lines = '{0, 0};
    solver_starts = 0;
    ready_stalls = 0;
    outputs = 0;
    foreach (pending_valid[i]) pending_valid[i] = 1'b0;
    foreach (status_count[h, k]) status_count[h][k] = 0;
    enc_req = '0;
    sense   = '0;
    rst_n   = 1'b0;
    repeat (5) @(negedge clk);
    if (dec_ready !== 1'b0) begin
      errors++;
      $error("decoder ready during reset");
    end
    rst_n = 1'b1;
    @(negedge clk);

    test_encoder(2000);
    test_clean(2, 500);
    test_clean(4, 500);
    test_errors(2, 10000, T_SENSE_NOMINAL, 4);
    test_errors(4, 10000, T_SENSE_NOMINAL, 4);
    test_errors(2, 5000, T_SENSE_MIN, 0);
    test_errors(4, 5000, T_SENSE_MIN, 0);
    test_throughput(2, 1000);
    test_throughput(4, 1000);
    test_throughput(0, 1000);
    test_reset(2);
    test_reset(4);

    $display("decode latency: clean %0d, corrected t=2 %0d (%0d lines), t=4 %0d (%0d lines)",
             max_clean_latency, max_solved_latency[0], solved_lines[0], max_solved_latency[1],
             solved_lines[1]);
    $display("corrected latency at one sense every %0d cycles: t=2 %0d, t=4 %0d", T_SENSE_MIN + 1,
             max_loaded_latency[0], max_loaded_latency[1]);
    if (max_solved_latency[0] > longint'(LATENCY_LIMIT_T2)
        || max_solved_latency[1] > longint'(LATENCY_LIMIT_T4)) begin
      errors++;
      $error("corrected latency over budget");
    end
    if (u_dec.u_lzf_codec_chk.failures != 0) begin
      $display("decoder checker: %0d assertion failures", u_dec.u_lzf_codec_chk.failures);
      errors += u_dec.u_lzf_codec_chk.failures;
    end
    $display("statuses (clean, corrected, uncorrectable): odd %0d %0d %0d, even %0d %0d %0d",
             status_count[0][0], status_count[0][1], status_count[0][2], status_count[1][0],
             status_count[1][1], status_count[1][2]);
    if (errors == 0) begin
      $display("PASS tb_codec: %0d lines decoded, %0d solver starts", checked, solver_starts);
      $finish;
    end else begin
      $display("FAIL tb_codec: %0d errors", errors);
      $fatal(1, "tb_codec failed");
    end
  end

endmodule
