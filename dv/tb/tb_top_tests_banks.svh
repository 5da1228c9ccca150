// Top-level tests of the two-bank configuration, included in tb_top

// Helpers of tb_top for the tests of two banks
//
// Configuration
//   BANKS                           banks of both controllers (1 or 2), BANK_ROWS rows per bank
//   require_banks(banks)            fails the test at once unless BANKS and VERSION.DUAL_BANK of
//                                   both controllers give that many banks. Tests registered in the
//                                   two banks' files are marked, and any other test fails at once in
//                                   the two-bank build.
//   bank_la(bank, line)             LA of line 0 to 16,383 of a bank
//   line_bank(inst, la)             bank of a line (0 with one bank)
//
// Rows. A testbench row names a bank and its row: bank * BANK_ROWS + row with two banks, the row
// itself with one. line_row, mac_peek, mac_poke, preload_line, damage_line, scan_arrays and
// scan_map take and give testbench rows, so they act on the right bank's macro model.
//   tb_row(bank, row), row_bank(tb_row), bank_row(tb_row)
//   line_row(inst, la), line_fmt(inst, la), slot_row(inst, bank, slot)
//
// Macro models, one per bank (u_macro is bank 0, u_macro1 bank 1)
//   mac_set_timing(inst, sense, reset_width, set_width, pset_width)
//                                   TIMING0/1 and every bank model, and t_sense for instance 0
//   mac_set_min_widths(inst, reset, set, pset), mac_set_overshoot(inst, p),
//   mac_set_spread(inst, level, sigma), mac_set_drift(inst, nu, ratio, t0),
//   mac_set_raw_ber(inst, p, seed)  every bank model of a controller
//   mac_set_stuck(inst, tb_row, cell, level), mac_set_age(inst, tb_row, seconds)
//   mac_set_ready_stalls(inst, bank, percent, max_cycles), mac_set_pwrup_ready(inst, bank, cycles)
//   mac_errors(inst)                protocol errors counted by the bank models
//   mac_peek_refs(inst, tb_row, refs)  levels a sense with other references would return
//
// Port monitors, [instance][bank], bank 1 idle with one bank
//   port_cmd_valid, port_cmd_op, port_cmd_row, port_cmd_refs, port_cmd_kind, port_cmd_mask,
//   port_pulse_en, port_levels, port_power_down, port_ready
//   bank_senses[i][b], bank_pulses[i][b], bank_stream_senses[i][b]
//   cmd_log[i]                      every command taken by a bank model (cycle, bank, op, row,
//                                   refs, kind, cells), kept while cmd_log_on[i] is set
//   stream_sense(inst, refs)        1 for a sense that is not a verify sense (VERIFY_LO/HI as last
//                                   written through write_reg)
//   The monitors check every cycle: pulse enable in one bank at most, power-down equal in both
//   banks, the units in flight of both banks within the grant, every bit of the macro port low
//   in reset, and stream senses tSENSE + 1 cycles apart over both banks (check_stream_spacing).
//
// AXI and APB (unchanged): axi[i].read/write, write_line, read_line, random_write, random_read,
//   axi[i].wait_txn/wait_idle; lzf_axi_txn has valid_ps (first edge with ARVALID or AWVALID
//   high), start_ps (AR handshake; for a write, when it was queued), aw_ps (AW handshake),
//   first_beat_ps and done_ps. write_reg, read_reg, bring_up,
//   host_enable, wait_quiet, save_map, restore_map, measure_reads.
//
// Helpers of this file: banks_stick (stuck cell kept for the end-of-test flag check),
//   banks_flip_setup, banks_spare_setup, banks_fresh_line, banks_plan_write and banks_issue
//   (whole or partial writes with flips or spare reruns, W early), banks_run_writes,
//   banks_stream (saturating 64-byte reads, eight open), banks_clean_lines, banks_worst,
//   banks_spans (program parts of a bank's jobs from cmd_log, with their lent reads),
//   park_long_program (a bank-1 program with 200-cycle SET pulses, returned at its first pulse).
//
// Scoreboard: the lzf_txn_* calls of lzf_txn_model_pkg, set to BANKS banks for both controllers
//   before any traffic; lzf_txn_translate_bank, lzf_txn_gap_move_bank, lzf_txn_slot_row_bank and
//   lzf_txn_map_check; job rules through lzf_txn_job_begin and lzf_txn_job_end.

localparam int BANKS_SPARE_ROW = 16385;
localparam int BANKS_WRITE_ID = 8;

function automatic longint banks_cycles(input longint from_ps, input longint to_ps);
  return (to_ps - from_ps) / longint'(CLK_PERIOD * 1000.0);
endfunction

function automatic longint banks_ps_cycle(input longint time_ps);
  return time_ps / longint'(CLK_PERIOD * 1000.0);
endfunction

// Stuck cell of a testbench row, kept in the maps of the flip tests so that the end-of-test scan
// checks the flags of its line
function automatic void banks_stick(input int inst, input int row, input int cell_index,
                                    input int level);
  mac_set_stuck(inst, row, cell_index, level);
  if (!flip_stuck_mask[inst].exists(row)) begin
    flip_stuck_mask[inst][row] = '0;
    flip_stuck_levels[inst][row] = '0;
  end
  flip_stuck_mask[inst][row][cell_index] = 1'b1;
  flip_stuck_levels[inst][row][2*cell_index+:2] = 2'(level);
  stuck_injected[inst] = 1'b1;
endfunction

// The same stuck cells on the same row of the other controller
function automatic void banks_copy_stuck(input int from, input int to, input int row);
  if (!flip_stuck_mask[from].exists(row)) return;
  for (int c = 0; c < CELLS; c++) begin
    if (flip_stuck_mask[from][row][c]) banks_stick(to, row, c, int'(flip_stuck_levels[from][row][2*c+:2]));
  end
endfunction

// Stuck cells in one subblock of a line's row with a right odd bit and a wrong even bit for the
// data, so that the program flips the subblock and ends with no residual bit
function automatic line_t banks_flip_setup(input int inst, input int la);
  int row = line_row(inst, la);
  int fmt = line_fmt(inst, la);
  int flags;
  int odd_bits;
  int even_bits;
  int ties;
  int cells[$];
  bit [291:0] mask;
  bit [583:0] levels;
  levels_t target;
  line_t data;
  for (int attempt = 0; attempt < 100; attempt++) begin
    int subblock = $urandom % 8;
    data = random_line();
    lzf_ref_encode(data, 8'h00, 1'(fmt), target);
    mask = flip_stuck_mask[inst].exists(row) ? flip_stuck_mask[inst][row] : '0;
    levels = flip_stuck_levels[inst].exists(row) ? flip_stuck_levels[inst][row] : '0;
    cells.delete();
    while (cells.size() < 3) begin
      int cell_index = 32 * subblock + $urandom % 32;
      if (mask[cell_index]) continue;
      mask[cell_index] = 1'b1;
      levels[2*cell_index+:2] = target[2*cell_index+:2] ^ 2'b01;
      cells.push_back(cell_index);
    end
    lzf_flip_expect(data, fmt, mask, levels, flags, odd_bits, even_bits, ties);
    if (flags != 0 && odd_bits == 0 && even_bits <= 1) begin
      foreach (cells[k]) banks_stick(inst, row, cells[k], int'(levels[2*cells[k]+:2]));
      return data;
    end
  end
  report_error($sformatf("instance %0d: no flip set-up found for line 0x%04x", inst, la));
  return data;
endfunction

// One stuck data cell with a wrong odd bit for the data, over RETIRE_ODD 0, so that the program
// reruns on its bank's next spare
function automatic void banks_spare_setup(input int inst, input int la, input line_t data);
  levels_t target;
  int row = line_row(inst, la);
  int cell_index;
  lzf_ref_encode(data, 8'h00, 1'(line_fmt(inst, la)), target);
  do cell_index = $urandom % DATA_CELLS; while (flip_is_stuck(inst, row, cell_index));
  banks_stick(inst, row, cell_index, int'(target[2*cell_index+:2] ^ 2'b11));
endfunction

// Distinct lines of a bank not yet used by the test
int banks_used_lines[INSTANCES][int];

function automatic int banks_fresh_line(input int inst, input int bank);
  int la;
  do la = bank_la(bank, $urandom % BANK_LINES); while (banks_used_lines[inst].exists(la));
  banks_used_lines[inst][la] = 1;
  return la;
endfunction

// A host write to be issued on one or both controllers: a whole line, or a partial burst
class banks_write_t;
  int la;
  int addr;
  int len;
  int size;
  int burst;
  longint unsigned beats[$];
  bit [7:0] strobes[$];
  int kind;
endclass

localparam int BANKS_CLEAN = 0;
localparam int BANKS_FLIP = 1;
localparam int BANKS_SPARE = 2;

// Plans a host program of a fresh line of a bank on the controllers from..to, with the same
// stuck cells on each. A partial write goes to a line preloaded with clean data, so that its fill
// read decodes.
function automatic banks_write_t banks_plan_write(input int first_inst, input int last_inst,
                                                  input int bank, input bit whole,
                                                  input int kind);
  banks_write_t w = new;
  line_t data;
  int la = banks_fresh_line(first_inst, bank);
  for (int i = first_inst + 1; i <= last_inst; i++) banks_used_lines[i][la] = 1;
  w.la = la;
  w.kind = kind;
  if (whole) begin
    case (kind)
      BANKS_FLIP: data = banks_flip_setup(first_inst, la);
      BANKS_SPARE: begin
        data = random_line();
        banks_spare_setup(first_inst, la, data);
      end
      default: data = random_line();
    endcase
    for (int i = first_inst + 1; i <= last_inst; i++) banks_copy_stuck(first_inst, i, line_row(i, la));
    w.addr = la * 64;
    w.len = 7;
    w.size = 3;
    w.burst = BURST_INCR;
    for (int beat = 0; beat < BEATS; beat++) begin
      w.beats.push_back(data[64*beat+:64]);
      w.strobes.push_back(8'hff);
    end
  end else begin
    data = random_line();
    for (int i = first_inst; i <= last_inst; i++) preload_line(i, la, data);
    lzf_axi_master::random_burst(la, 1'b0, w.addr, w.len, w.size, w.burst);
    lzf_axi_master::random_strobes(w.addr, w.len, w.size, w.burst, 1'b0, w.strobes);
    for (int beat = 0; beat <= w.len; beat++) w.beats.push_back({$urandom, $urandom});
  end
  return w;
endfunction

function automatic lzf_axi_txn banks_issue(input int inst, input int id, input banks_write_t w);
  lzf_axi_txn txn = axi[inst].write(id, w.addr, w.len, w.size, w.burst, w.beats, w.strobes);
  txn.w_early = 1'b1;
  return txn;
endfunction

// Host programs, at most open_limit writes open, until every write is done or
// banks_writes_stop is set, into banks_write_txns. The processes share these through module
// variables, because a task with ref arguments may not reach the module's signals.
bit banks_writes_stop[INSTANCES];
lzf_axi_txn banks_write_txns[INSTANCES][$];
bit banks_stream_stop[INSTANCES];
lzf_axi_txn banks_stream_reads[INSTANCES][$];

task automatic banks_run_writes(input int inst, input banks_write_t writes[$], input int open_limit);
  int next = 0;
  int open;
  while (next < writes.size() && !banks_writes_stop[inst]) begin
    open = 0;
    foreach (banks_write_txns[inst][k]) begin
      if (!banks_write_txns[inst][k].done && !banks_write_txns[inst][k].aborted) open++;
    end
    if (open >= open_limit) begin
      @(posedge clk);
      continue;
    end
    banks_write_txns[inst].push_back(banks_issue(inst, BANKS_WRITE_ID + next % open_limit, writes[next]));
    next++;
  end
  foreach (banks_write_txns[inst][k]) axi[inst].wait_txn(banks_write_txns[inst][k]);
endtask

// Saturating stream of 64-byte INCR reads of the given lines on one ID, eight open, until
// banks_stream_stop, into banks_stream_reads
task automatic banks_stream(input int inst, input int id, input int lines[$]);
  lzf_axi_txn open[$];
  while (!banks_stream_stop[inst]) begin
    while (open.size() != 0 && (open[0].done || open[0].aborted)) void'(open.pop_front());
    if (open.size() >= 8) begin
      @(posedge clk);
      continue;
    end
    open.push_back(read_line(inst, id, lines[$urandom%lines.size()]));
    banks_stream_reads[inst].push_back(open[$]);
  end
  foreach (open[k]) axi[inst].wait_txn(open[k]);
endtask

// Clean lines of a bank, preloaded
function automatic void banks_clean_lines(input int inst, input int bank, input int count,
                                          inout int lines[$]);
  for (int k = 0; k < count; k++) begin
    lines.push_back(banks_fresh_line(inst, bank));
    preload_line(inst, lines[$], random_line());
  end
endfunction

// Worst first-beat latency of reads, from the handshake or from ARVALID rising
function automatic longint banks_worst(input lzf_axi_txn reads[$], input bit from_valid);
  longint worst = 0;
  foreach (reads[k]) begin
    longint cycles;
    if (!reads[k].done) continue;
    cycles = banks_cycles(from_valid ? reads[k].valid_ps : reads[k].start_ps, reads[k].first_beat_ps);
    if (cycles > worst) worst = cycles;
  end
  return worst;
endfunction

// Program parts of jobs in a bank, from the command log: a run of verify senses and pulses on one
// row (its first command is the pre-read), with the stream senses of that bank inside it
typedef struct {
  int row;
  longint unsigned first;
  longint unsigned last;
  int senses;
  int pulses;
  int lent;
  int kinds[3];
  bit second;
  bit on_spare;
  longint unsigned grant_waits;
} banks_span_t;

function automatic void banks_spans(input int inst, input int bank, input longint unsigned from,
                                    output banks_span_t spans[$]);
  banks_span_t span;
  bit open = 1'b0;
  bit late_pulse = 1'b0;
  int lent_pending = 0;
  longint unsigned last_waits = 0;
  spans.delete();
  foreach (cmd_log[inst][k]) begin
    port_cmd_t cmd = cmd_log[inst][k];
    if (cmd.cycle < from || cmd.bank != bank) continue;
    if (!cmd.pulse && stream_sense(inst, cmd.refs)) begin
      if (open) lent_pending++;
      continue;
    end
    if (!open || cmd.row != span.row) begin
      if (open) begin
        span.grant_waits = last_waits - span.grant_waits;
        spans.push_back(span);
      end
      span = '{row: cmd.row, first: cmd.cycle, last: cmd.cycle, senses: 0, pulses: 0, lent: 0,
               kinds: '{0, 0, 0}, second: 1'b0, on_spare: cmd.row >= BANKS_SPARE_ROW,
               grant_waits: cmd.grant_waits};
      // A rerun on a spare follows its job's first write, and the reads between them were lent
      if (!span.on_spare) lent_pending = 0;
      open = 1'b1;
      late_pulse = 1'b0;
    end
    span.lent += lent_pending;
    lent_pending = 0;
    span.last = cmd.cycle;
    last_waits = cmd.grant_waits;
    if (cmd.pulse) begin
      span.pulses++;
      span.kinds[int'(cmd.kind)]++;
      if (cmd.kind == PK_SET && late_pulse) span.second = 1'b1;
      if (cmd.kind != PK_SET) late_pulse = 1'b1;
    end else span.senses++;
  end
  if (open) begin
    span.grant_waits = last_waits - span.grant_waits;
    spans.push_back(span);
  end
endfunction

function automatic bit banks_in_span(input banks_span_t spans[$], input longint unsigned at);
  foreach (spans[k]) if (at >= spans[k].first && at <= spans[k].last) return 1'b1;
  return 1'b0;
endfunction

// Released tests with two banks

task automatic test_banks_perf_clean();
  lzf_axi_txn reads[$];
  int lines[$];
  int count = 1000;
  require_banks(2);
  void'($value$plusargs("OPS=%d", count));
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  banks_clean_lines(0, 0, 32, lines);
  banks_clean_lines(0, 1, 32, lines);
  axi[0].r_ready_percent = 100;
  wait_cycles(20);
  axi[0].r_beats = 0;
  for (int k = 0; k < count; k++) reads.push_back(read_line(0, 0, lines[$urandom%64]));
  axi[0].wait_idle();
  measure_reads(0, reads, "banks_perf_clean", t_sense + 5, 1'b1);
  $display("banks_perf_clean: stream senses bank 0 %0d, bank 1 %0d", bank_stream_senses[0][0],
           bank_stream_senses[0][1]);
endtask

task automatic test_banks_perf_corrected();
  lzf_axi_txn txns[$];
  lzf_axi_txn reads[$];
  int lines[2][$];
  require_banks(2);
  for (int i = 0; i < INSTANCES; i++) begin
    write_reg(i, REG_REGION0 + 4 * 1, 1);
    write_reg(i, REG_REGION0 + 4 * 17, 1);
  end
  for (int i = 0; i < INSTANCES; i++) bring_up(i);

  // Half of each set in each bank: regions 0 and 16 at t=2, regions 1 and 17 at t=4
  for (int k = 0; k < 16; k++) begin
    lines[0].push_back(bank_la(k % 2, 'h040 + k));
    lines[1].push_back(bank_la(k % 2, 'h440 + k));
    txns.push_back(write_line(0, k, lines[0][k], random_line()));
    txns.push_back(write_line(0, k, lines[1][k], random_line()));
  end
  axi[0].wait_idle();
  wait_quiet(0);
  for (int k = 0; k < 16; k++) begin
    if (line_fmt(0, lines[0][k]) != 0 || line_fmt(0, lines[1][k]) != 1) begin
      report_error($sformatf("banks_perf_corrected: lines 0x%04x and 0x%04x not at t=2 and t=4",
                             lines[0][k], lines[1][k]));
    end
    damage_line(0, lines[0][k], 1, 2);
    damage_line(0, lines[1][k], 1, 4);
  end
  axi[0].r_ready_percent = 100;
  for (int fmt = 0; fmt < 2; fmt++) begin
    reads.delete();
    for (int pass = 0; pass < 13; pass++) begin
      for (int k = 0; k < lines[fmt].size(); k++) reads.push_back(read_line(0, 0, lines[fmt][k]));
    end
    axi[0].wait_idle();
    measure_reads(0, reads, fmt == 0 ? "banks_perf_corrected t=2" : "banks_perf_corrected t=4",
                  t_sense + (fmt == 0 ? 36 : 52), 1'b0);
  end
endtask

// Smoke traffic with two lines in each bank
task automatic banks_smoke_instance(input int inst);
  lzf_axi_txn txns[$];
  int lines[$] = '{5, 'h401, 'h4006, 'h7ffe};
  foreach (lines[k]) txns.push_back(write_line(inst, k, lines[k], random_line()));
  foreach (txns[k]) axi[inst].wait_txn(txns[k]);
  txns.delete();
  foreach (lines[k]) txns.push_back(read_line(inst, 4 + k, lines[k]));
  foreach (lines[k]) txns.push_back(random_write(inst, 8 + k, lines[k], 1'b0));
  foreach (lines[k]) txns.push_back(random_read(inst, 12 + k, lines[k], 1'b0));
  foreach (txns[k]) axi[inst].wait_txn(txns[k]);
  foreach (lines[k]) txns.push_back(read_line(inst, k, lines[k]));
  axi[inst].wait_idle();
endtask

task automatic test_banks_idle_activity();
  localparam int SETTLE = 100;
  localparam int WINDOW = 10000;
  localparam real LIMIT = 2.0;
  real percent;
  longint unsigned started;
  require_banks(2);
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  fork
    banks_smoke_instance(0);
    banks_smoke_instance(1);
  join
  for (int i = 0; i < INSTANCES; i++) begin
    if (bank_senses[i][0] == 0 || bank_senses[i][1] == 0) begin
      report_error($sformatf("banks_idle_activity: instance %0d sensed %0d and %0d rows in banks 0 and 1",
                             i, bank_senses[i][0], bank_senses[i][1]));
    end
  end
  for (int i = 0; i < INSTANCES; i++) wait_quiet(i);
  for (int i = 0; i < INSTANCES; i++) begin
    while (cycle < last_activity[i] + SETTLE) @(posedge clk);
    @(posedge clk);
    started = cycle;
    lzf_act_pkg::start($sformatf("g_inst[%0d].u_dut.", i));
    repeat (WINDOW) @(posedge clk);
    lzf_act_pkg::stop();
    percent = lzf_act_pkg::active_percent();
    $display("banks_idle_activity: instance %0d: %0d of %0d flop-bit edges enabled over %0d cycles, %0.3f%% (limit %0.1f%%)",
             i, lzf_act_pkg::active_bits, lzf_act_pkg::total_bits, WINDOW, percent, LIMIT);
    if (last_activity[i] >= started) begin
      report_error($sformatf("banks_idle_activity: instance %0d was active in the window (cycle %0d)",
                             i, last_activity[i]));
    end
    if (lzf_act_pkg::total_bits == 0) begin
      report_error($sformatf("banks_idle_activity: instance %0d: no lzf_reg counted", i));
    end else if (percent > LIMIT) begin
      report_error($sformatf("banks_idle_activity: instance %0d: %0.3f%% of flop enables active, limit %0.1f%%",
                             i, percent, LIMIT));
    end
  end
endtask

// banks_error_rate: 10,000 lines in the t=2 regions of each bank, stored through the reference
// encoder with persistent raw bit errors in every bank model, each read once
task automatic test_banks_error_rate();
  localparam real RAW_BER = 1.55e-3;
  int per_bank = 10000;
  int count;
  string out_dir = ".";
  lzf_axi_txn reads[$];
  int las[];
  line_t written[];
  line_t decoded[];
  bit [7:0] ref_flags[];
  bit ref_fmt[];
  int ref_odd[];
  int ref_even[];
  int odd_fail = 0;
  int even_fail = 0;
  int slverr = 0;
  int mismatches = 0;
  int ref_counts[4];
  int hw_counts[4];
  int fd;
  longint unsigned cycles_before;
  line_t even_mask;
  line_t odd_mask;
  require_banks(2);
  for (int b = 0; b < LINE_BITS; b++) begin
    even_mask[b] = b % 2 == 0;
    odd_mask[b] = b % 2 == 1;
  end
  void'($value$plusargs("LINES=%d", per_bank));
  void'($value$plusargs("OUT=%s", out_dir));
  count = 2 * per_bank;
  las = new[count];
  written = new[count];
  decoded = new[count];
  ref_flags = new[count];
  ref_fmt = new[count];
  ref_odd = new[count];
  ref_even = new[count];
  ref_counts = '{0, 0, 0, 0};

  mac_set_raw_ber(0, RAW_BER, seed);
  for (int n = 0; n < count; n++) begin
    levels_t levels;
    int even_bits;
    las[n] = bank_la(n % 2, n / 2);
    written[n] = random_line();
    lzf_ref_encode(written[n], 8'h00, 1'b0, levels);
    mac_poke(0, line_row(0, las[n]), levels);
    lzf_ref_decode(mac_peek(0, line_row(0, las[n])), 1'b0, decoded[n], ref_odd[n], ref_even[n],
                   even_bits, ref_fmt[n], ref_flags[n]);
  end
  write_reg(0, REG_LADDER_STEPS, 0);
  bring_up(0);

  axi[0].r_ready_percent = 100;
  cycles_before = cycle;
  for (int n = 0; n < count; n++) begin
    while (axi[0].outstanding >= 8) @(posedge clk);
    reads.push_back(read_line(0, n % 4, las[n]));
  end
  axi[0].wait_idle();
  $display("banks_error_rate: %0d lines read in %0d cycles, senses bank 0 %0d bank 1 %0d", count,
           cycle - cycles_before, bank_senses[0][0], bank_senses[0][1]);

  for (int n = 0; n < count; n++) begin
    bit hw_slverr = reads[n].resp.size() != 0 && reads[n].resp[0] == RESP_SLVERR;
    bit odd_uncorr = ref_odd[n] == REF_UNCORR;
    bit even_uncorr = ref_even[n] == REF_UNCORR;
    line_t flag_mask = '0;
    line_t returned;
    for (int j = 0; j < BEATS; j++) begin
      if (ref_flags[n][j]) flag_mask[64*j+:64] = even_mask[63:0];
    end
    if (ref_odd[n] == REF_CORR) ref_counts[0]++;
    if (ref_even[n] == REF_CORR) ref_counts[1]++;
    if (odd_uncorr) ref_counts[2]++;
    if (even_uncorr) ref_counts[3]++;
    if (!reads[n].done || reads[n].data.size() != BEATS) begin
      report_error($sformatf("banks_error_rate: read of line 0x%04x incomplete", las[n]));
      continue;
    end
    if (hw_slverr) slverr++;
    if (hw_slverr != (odd_uncorr || even_uncorr)) begin
      mismatches++;
      report_error($sformatf("banks_error_rate: line 0x%04x: SLVERR %0d, reference statuses odd %0d even %0d",
                             las[n], hw_slverr, ref_odd[n], ref_even[n]));
    end
    for (int beat = 0; beat < BEATS; beat++) returned[64*beat+:64] = reads[n].data[beat];
    if (!hw_slverr && returned != decoded[n]) begin
      mismatches++;
      report_error($sformatf("banks_error_rate: line 0x%04x: returned data differ from the reference decode",
                             las[n]));
    end
    if (odd_uncorr || ((decoded[n] ^ written[n]) & odd_mask) != 0 || ref_flags[n] != 0 ||
        ref_fmt[n] != 1'b0) begin
      odd_fail++;
    end
    if (even_uncorr || ((decoded[n] ^ flag_mask ^ written[n]) & even_mask) != 0) even_fail++;
  end

  for (int k = 0; k < 4; k++) read_reg(0, REG_CNT_CORR_ODD + 4 * k, hw_counts[k]);
  $display("banks_error_rate: counters corr odd %0d even %0d, uncorr odd %0d even %0d (reference %0d %0d %0d %0d)",
           hw_counts[0], hw_counts[1], hw_counts[2], hw_counts[3], ref_counts[0], ref_counts[1],
           ref_counts[2], ref_counts[3]);
  for (int k = 0; k < 4; k++) begin
    if (hw_counts[k] != ref_counts[k]) begin
      report_error($sformatf("banks_error_rate: error counter %0d reads %0d, reference decoder gives %0d",
                             k, hw_counts[k], ref_counts[k]));
    end
  end
  $display("banks_error_rate: %0d lines, %0d SLVERR, failed halves odd %0d even %0d", count, slverr,
           odd_fail, even_fail);

  fd = $fopen({out_dir, "/error_rate.txt"}, "w");
  if (fd == 0) begin
    report_error($sformatf("banks_error_rate: cannot write %s/error_rate.txt", out_dir));
    return;
  end
  $fdisplay(fd, "raw_ber %0.6e", RAW_BER);
  $fdisplay(fd, "lines %0d", count);
  $fdisplay(fd, "odd_fail %0d", odd_fail);
  $fdisplay(fd, "even_fail %0d", even_fail);
  $fdisplay(fd, "mismatches %0d", mismatches);
  $fclose(fd);
endtask

// rww_latency: a saturating stream of clean bank-0 reads while bank 1 runs back-to-back host
// programs, at tSENSE 8, 2 and 15
task automatic rww_latency_phase(input int sense);
  lzf_axi_txn reads[$];
  lzf_axi_txn txns[$];
  banks_write_t writes[$];
  banks_span_t spans[$];
  int lines[$];
  longint unsigned stream_begin;
  longint unsigned stream_end;
  longint stream_begin_ps;
  longint stream_end_ps;
  int programs_inside;
  int fills_inside = 0;
  int reruns_inside = 0;
  int seconds_inside = 0;
  int bank1_reads;
  longint worst;
  real busy;
  string label = $sformatf("rww_latency tSENSE %0d", sense);

  host_enable(0, 1'b0);
  wait_quiet(0);
  mac_set_timing(0, sense, 4, 24, 8);
  host_enable(0, 1'b1);
  banks_clean_lines(0, 0, 64, lines);
  for (int k = 0; k < 80; k++) begin
    int kind = BANKS_CLEAN;
    bit whole = $urandom % 2 == 0;
    if (k % 8 == 3) kind = BANKS_SPARE;
    else if (k % 3 == 0) kind = BANKS_FLIP;
    if (kind != BANKS_CLEAN) whole = 1'b1;
    writes.push_back(banks_plan_write(0, 0, 1, whole, kind));
  end
  axi[0].r_ready_percent = 100;
  axi[0].b_ready_percent = 100;
  cmd_log[0].delete();
  cmd_log_on[0] = 1'b1;
  bank1_reads = bank_stream_senses[0][1];

  banks_writes_stop[0] = 1'b0;
  banks_write_txns[0].delete();
  banks_stream_stop[0] = 1'b0;
  banks_stream_reads[0].delete();
  fork
    banks_run_writes(0, writes, 4);
    begin
      wait_cycles(50);
      axi[0].r_beats = 0;
      stream_begin = cycle;
      stream_begin_ps = now_ps();
      fork
        banks_stream(0, 0, lines);
        begin
          do begin
            @(posedge clk);
            programs_inside = 0;
            foreach (banks_write_txns[0][k]) begin
              if (banks_write_txns[0][k].done && banks_write_txns[0][k].done_ps >= stream_begin_ps) begin
                programs_inside++;
              end
            end
          end while (!(banks_stream_reads[0].size() >= 1000 && programs_inside >= 20) &&
                     cycle < stream_begin + 400000);
          banks_stream_stop[0] = 1'b1;
          stream_end = cycle;
          stream_end_ps = now_ps();
          banks_writes_stop[0] = 1'b1;
        end
      join
    end
  join
  reads = banks_stream_reads[0];
  txns = banks_write_txns[0];
  axi[0].wait_idle();
  wait_quiet(0);
  cmd_log_on[0] = 1'b0;

  // Only reads of the stream's bank: the bank-1 stream senses are the programs' fill reads
  worst = banks_worst(reads, 1'b0);
  busy = real'(axi[0].r_beats) /
      real'(banks_cycles(axi[0].r_first_ps, axi[0].r_last_ps) + 1);
  banks_spans(0, 1, stream_begin, spans);
  foreach (spans[k]) begin
    if (spans[k].last > stream_end) continue;
    if (spans[k].on_spare && spans[k].pulses != 0) reruns_inside++;
    if (spans[k].second) seconds_inside++;
  end
  foreach (cmd_log[0][k]) begin
    if (cmd_log[0][k].bank == 1 && !cmd_log[0][k].pulse && stream_sense(0, cmd_log[0][k].refs) &&
        cmd_log[0][k].cycle >= stream_begin && cmd_log[0][k].cycle <= stream_end) begin
      fills_inside++;
    end
  end
  programs_inside = 0;
  foreach (txns[k]) begin
    if (txns[k].done && txns[k].done_ps >= stream_begin_ps && txns[k].done_ps <= stream_end_ps) begin
      programs_inside++;
    end
    if (txns[k].done && txns[k].bresp != RESP_OKAY) begin
      report_error($sformatf("%s: %s ended with BRESP %0d", label, txns[k].describe(), txns[k].bresp));
    end
  end
  $display("%s: %0d reads, %0d programs in the stream (%0d fill senses, %0d second writes, %0d spare reruns), worst first beat %0d cycles (limit %0d), R utilization %0.1f%%",
           label, reads.size(), programs_inside, fills_inside, seconds_inside, reruns_inside, worst,
           sense + 5, 100.0 * busy);
  if (reads.size() < 1000) report_error($sformatf("%s: only %0d reads", label, reads.size()));
  if (programs_inside < 20) report_error($sformatf("%s: only %0d programs inside the stream", label, programs_inside));
  if (worst > sense + 5) begin
    report_error($sformatf("%s: free-bank first beat %0d cycles after the handshake, limit %0d", label,
                           worst, sense + 5));
  end
  if (sense == 8 && busy < 0.80) report_error($sformatf("%s: R utilization %0.3f below 0.80", label, busy));
  if (fills_inside == 0) report_error($sformatf("%s: no fill read inside the stream", label));
  if (reruns_inside == 0) report_error($sformatf("%s: no rerun on a spare inside the stream", label));
  if (seconds_inside == 0) report_error($sformatf("%s: no second write inside the stream", label));
endtask

task automatic test_rww_latency();
  require_banks(2);
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  rww_latency_phase(8);
  rww_latency_phase(2);
  rww_latency_phase(15);
endtask

// rww_progress: the same host programs of bank 1 on both controllers, controller 1 beside a
// saturating stream of clean bank-0 reads; controller 1 may take at most 1% longer, plus tSENSE
// per source sense with partial lines

// Bank-1 job commands of a controller from a cycle on: verify senses, pulses and source senses
function automatic void banks_job_commands(input int inst, input longint unsigned from,
                                           output port_cmd_t commands[$]);
  commands.delete();
  foreach (cmd_log[inst][k]) begin
    if (cmd_log[inst][k].bank == 1 && cmd_log[inst][k].cycle >= from) commands.push_back(cmd_log[inst][k]);
  end
endfunction

// A line aged so that its fill read decodes only at ladder step 1 or 2, on both controllers
function automatic bit banks_age_line(input int la, input ref_set_t steps[3], output line_t data);
  for (int draw = 0; draw < 20; draw++) begin
    bit ok = 1'b1;
    data = random_line();
    for (int i = 0; i < INSTANCES; i++) begin
      preload_line(i, la, data);
      mac_set_age(i, line_row(i, la), 1000.0);
    end
    // Step 0 must be uncorrectable, not miscorrected, and the first step that decodes must give
    // the data, or the fill would merge wrong bytes
    for (int i = 0; i < INSTANCES && ok; i++) begin
      bit decided = 1'b0;
      for (int step = 0; step < 3 && !decided; step++) begin
        line_t decoded;
        int odd_status;
        int even_status;
        int even_bits;
        bit fmt;
        bit [7:0] flags;
        lzf_ref_decode(mac_peek_refs(i, line_row(i, la), steps[step]), 1'(line_fmt(i, la)), decoded,
                       odd_status, even_status, even_bits, fmt, flags);
        if (odd_status != REF_UNCORR && even_status != REF_UNCORR) begin
          decided = 1'b1;
          ok = step != 0 && decoded == data;
        end
      end
      if (!decided) ok = 1'b0;
    end
    if (ok) return 1'b1;
  end
  return 1'b0;
endfunction

int rww_progress_lines[$];
int rww_progress_limits[2] = '{8, 0};

task automatic rww_progress_run(input string label, input banks_write_t writes[$], input bit partial);
  lzf_axi_txn txns[INSTANCES][$];
  lzf_axi_txn reads[$];
  port_cmd_t commands[INSTANCES][$];
  longint unsigned from = cycle;
  longint first_aw[INSTANCES];
  longint last_b[INSTANCES];
  longint duration[INSTANCES];
  int source_senses = 0;
  real limit;
  for (int i = 0; i < INSTANCES; i++) begin
    cmd_log[i].delete();
    cmd_log_on[i] = 1'b1;
    axi[i].r_ready_percent = 100;
    axi[i].b_ready_percent = 100;
    banks_writes_stop[i] = 1'b0;
    banks_write_txns[i].delete();
  end
  banks_stream_stop[1] = 1'b0;
  banks_stream_reads[1].delete();
  fork
    banks_stream(1, 0, rww_progress_lines);
    begin
      wait_cycles(40);
      fork
        banks_run_writes(0, writes, 4);
        banks_run_writes(1, writes, 4);
      join
      banks_stream_stop[1] = 1'b1;
    end
  join
  reads = banks_stream_reads[1];
  for (int i = 0; i < INSTANCES; i++) txns[i] = banks_write_txns[i];
  for (int i = 0; i < INSTANCES; i++) begin
    axi[i].wait_idle();
    wait_quiet(i);
    cmd_log_on[i] = 1'b0;
  end

  for (int i = 0; i < INSTANCES; i++) begin
    first_aw[i] = txns[i][0].aw_ps;
    last_b[i] = txns[i][0].done_ps;
    foreach (txns[i][k]) begin
      if (txns[i][k].aw_ps < first_aw[i]) first_aw[i] = txns[i][k].aw_ps;
      if (txns[i][k].done_ps > last_b[i]) last_b[i] = txns[i][k].done_ps;
      if (txns[i][k].bresp != RESP_OKAY) begin
        report_error($sformatf("%s: instance %0d: %s ended with BRESP %0d", label, i,
                               txns[i][k].describe(), txns[i][k].bresp));
      end
    end
    duration[i] = banks_cycles(first_aw[i], last_b[i]);
    banks_job_commands(i, from, commands[i]);
  end

  // The same job commands on both controllers, in the same order
  if (commands[0].size() != commands[1].size()) begin
    report_error($sformatf("%s: %0d bank-1 commands on instance 0 and %0d on instance 1, unmatched",
                           label, commands[0].size(), commands[1].size()));
  end
  for (int k = 0; k < commands[0].size() && k < commands[1].size(); k++) begin
    port_cmd_t a = commands[0][k];
    port_cmd_t b = commands[1][k];
    if (a.pulse != b.pulse || a.row != b.row || a.refs != b.refs || (a.pulse && a.kind != b.kind) ||
        a.cells != b.cells) begin
      report_error($sformatf("%s: bank-1 command %0d differs: %s row %0d cells %0d on instance 0, %s row %0d cells %0d on instance 1, unmatched",
                             label, k, a.pulse ? "pulse" : "sense", a.row, a.cells,
                             b.pulse ? "pulse" : "sense", b.row, b.cells));
      break;
    end
  end
  foreach (commands[1][k]) begin
    if (!commands[1][k].pulse && stream_sense(1, commands[1][k].refs)) source_senses++;
  end
  limit = 1.01 * real'(duration[0]) + (partial ? real'(t_sense * source_senses) : 0.0);
  $display("%s: instance 0 %0d cycles alone, instance 1 %0d cycles beside %0d reads, ratio %0.4f, %0d source senses, limit %0.1f cycles",
           label, duration[0], duration[1], reads.size(), real'(duration[1]) / real'(duration[0]),
           source_senses, limit);
  if (real'(duration[1]) > limit) begin
    report_error($sformatf("%s: %0d cycles beside the stream, limit %0.1f", label, duration[1], limit));
  end
  if (reads.size() == 0) report_error($sformatf("%s: no bank-0 read in the stream", label));
  for (int i = 0; i < INSTANCES; i++) save_map(i);
endtask

task automatic test_rww_progress();
  banks_write_t writes[$];
  ref_set_t steps[3];
  int programs = 100;
  int aged = 0;
  require_banks(2);
  void'($value$plusargs("OPS=%d", programs));
  set_budget(256);
  for (int i = 0; i < INSTANCES; i++) begin
    mac_set_overshoot(i, 0.0);
    mac_set_spread(i, 0, 0.17 / 2);
    mac_set_spread(i, 1, 0.05 / 2);
    mac_set_spread(i, 2, 0.008 / 2);
    mac_set_spread(i, 3, 0.004 / 2);
    bring_up(i);
  end
  banks_clean_lines(1, 0, 64, rww_progress_lines);

  // Whole lines: a third with flips, one in eight rerunning on a spare
  for (int k = 0; k < programs; k++) begin
    int kind = (k % 8 == 5) ? BANKS_SPARE : (k % 3 == 0) ? BANKS_FLIP : BANKS_CLEAN;
    writes.push_back(banks_plan_write(0, 1, 1, 1'b1, kind));
  end
  rww_progress_run("rww_progress whole lines", writes, 1'b0);

  // Partial lines with gap moves and fill reads that need ladder steps
  steps[0] = READ_REFS;
  steps[1] = '{r2: 6'd40, r1: 6'd23, r0: 6'd17};
  steps[2] = '{r2: 6'd40, r1: 6'd27, r0: 6'd17};
  for (int i = 0; i < INSTANCES; i++) begin
    host_enable(i, 1'b0);
    wait_quiet(i);
    gap_interval[i] = 25;
    write_reg(i, REG_WEAR, 25);
    write_reg(i, REG_LADDER_STEPS, 2);
    write_reg(i, REG_LADDER0, 1 << 8);
    write_reg(i, REG_LADDER0 + 4, 5 << 8);
    mac_set_drift(i, 0.11, 0.0, 1.0);
    host_enable(i, 1'b1);
  end
  foreach (rww_progress_limits[n]) begin
    for (int i = 0; i < INSTANCES; i++) write_reg(i, REG_ARB, (4 << 8) | rww_progress_limits[n]);
    writes.delete();
    for (int k = 0; k < programs; k++) begin
      banks_write_t w = banks_plan_write(0, 1, 1, 1'b0, BANKS_CLEAN);
      if (k % 4 == 1) begin
        line_t data;
        if (banks_age_line(w.la, steps, data)) aged++;
        else begin
          data = random_line();
          for (int i = 0; i < INSTANCES; i++) begin
            mac_set_age(i, line_row(i, w.la), 0.0);
            preload_line(i, w.la, data);
          end
        end
      end
      writes.push_back(w);
    end
    rww_progress_run($sformatf("rww_progress partial lines, READ_RUN_LIMIT %0d", rww_progress_limits[n]),
                     writes, 1'b1);
  end
  $display("rww_progress: %0d lines aged to need a ladder step", aged);
  if (aged == 0) report_error("rww_progress: no line aged to need a ladder step");
endtask

// rww_job_bank: single reads of bank 1 at random times while bank 1 runs host programs one at a
// time, beside a saturating stream of clean bank-0 reads, against the job-bank bound
int rww_job_bank_spares;

task automatic rww_job_bank_setting(input int sense, input bit unit_widths, input int pause_reads,
                                    input bit r_stalls);
  lzf_axi_txn stream_reads[$];
  lzf_axi_txn bank1_reads[$];
  lzf_axi_txn txns[$];
  banks_span_t spans[$];
  int read_lines[$];
  int stream_lines[$];
  int widths[3];
  int w_max;
  int bound;
  int counted = 0;
  int lent = 0;
  int pause_before;
  int pause_after;
  int programs = 0;
  longint worst = 0;
  longint from;
  string label = $sformatf("rww_job_bank tSENSE %0d W %0d PAUSE_READS %0d%s", sense,
                           unit_widths ? 1 : 24, pause_reads, r_stalls ? " RREADY stalls" : "");

  widths = unit_widths ? '{1, 1, 1} : '{4, 24, 8};
  w_max = unit_widths ? 1 : 24;
  bound = ((sense + w_max + 2 > 3 * sense + 16) ? sense + w_max + 2 : 3 * sense + 16) +
      (sense > 7 ? sense : 7) + sense + 5;
  host_enable(0, 1'b0);
  wait_quiet(0);
  mac_set_timing(0, sense, widths[PK_RESET], widths[PK_SET], widths[PK_PSET]);
  mac_set_min_widths(0, unit_widths ? 1 : 2, unit_widths ? 1 : 12, unit_widths ? 1 : 4);
  write_reg(0, REG_ARB, (pause_reads << 8) | 8);
  write_reg(0, REG_LADDER_STEPS, 0);
  host_enable(0, 1'b1);
  banks_clean_lines(0, 0, 32, stream_lines);
  banks_clean_lines(0, 1, 16, read_lines);
  read_reg(0, REG_PAUSE_COUNT, pause_before);
  axi[0].r_ready_percent = 100;
  axi[0].b_ready_percent = 100;
  cmd_log[0].delete();
  cmd_log_on[0] = 1'b1;
  from = cycle;

  banks_stream_stop[0] = 1'b0;
  banks_stream_reads[0].delete();
  fork
    banks_stream(0, 0, stream_lines);

    // Host programs of bank 1, one at a time
    begin
      while (!banks_stream_stop[0]) begin
        int kind = BANKS_CLEAN;
        bit whole = $urandom % 2 == 0;
        banks_write_t w;
        if (programs % 4 == 2 && rww_job_bank_spares < 24) begin
          kind = BANKS_SPARE;
          rww_job_bank_spares++;
        end else if (programs % 4 == 0) kind = BANKS_FLIP;
        if (kind != BANKS_CLEAN) whole = 1'b1;
        w = banks_plan_write(0, 0, 1, whole, kind);
        txns.push_back(banks_issue(0, BANKS_WRITE_ID, w));
        axi[0].wait_txn(txns[$]);
        programs++;
      end
    end

    // Single reads of bank 1 on ID 1
    begin
      while (!banks_stream_stop[0]) begin
        wait_cycles($urandom % (2 * sense + 40));
        bank1_reads.push_back(read_line(0, 1, read_lines[$urandom%read_lines.size()]));
        axi[0].wait_txn(bank1_reads[$]);
        banks_spans(0, 1, from, spans);
        counted = 0;
        foreach (bank1_reads[k]) begin
          if (banks_in_span(spans, banks_ps_cycle(bank1_reads[k].valid_ps))) counted++;
        end
        if ((counted >= 10 && programs >= 8) || programs >= 60) banks_stream_stop[0] = 1'b1;
      end
    end

    // RREADY low for stretches of up to 200 cycles
    if (r_stalls) begin
      while (!banks_stream_stop[0]) begin
        axi[0].r_ready_percent = 0;
        wait_cycles(1 + $urandom % 200);
        axi[0].r_ready_percent = 100;
        wait_cycles(1 + $urandom % 200);
      end
    end
  join
  axi[0].r_ready_percent = 100;
  axi[0].wait_idle();
  wait_quiet(0);
  cmd_log_on[0] = 1'b0;
  stream_reads = banks_stream_reads[0];
  read_reg(0, REG_PAUSE_COUNT, pause_after);

  // Conversions of the cycle of each event: the command log counts cycles from the start, and the
  // read times are in picoseconds of the same clock
  banks_spans(0, 1, from, spans);
  counted = 0;
  foreach (bank1_reads[k]) begin
    longint cycles;
    if (!banks_in_span(spans, banks_ps_cycle(bank1_reads[k].valid_ps))) continue;
    counted++;
    cycles = banks_cycles(bank1_reads[k].valid_ps, bank1_reads[k].first_beat_ps);
    if (cycles > worst) worst = cycles;
    if (!r_stalls && cycles > bound) begin
      report_error($sformatf("%s: bank-1 read of line 0x%04x: first beat %0d cycles after ARVALID, bound %0d",
                             label, bank1_reads[k].addr / 64, cycles, bound));
    end
  end
  foreach (spans[k]) lent += spans[k].lent;
  $display("%s: %0d programs, %0d bank-1 reads in program parts (of %0d), worst %0d cycles (bound %0d), %0d lent, PAUSE_COUNT up %0d, %0d bank-0 reads worst %0d cycles",
           label, programs, counted, bank1_reads.size(), worst, bound, lent,
           pause_after - pause_before, stream_reads.size(), banks_worst(stream_reads, 1'b0));
  if (counted < 10) report_error($sformatf("%s: only %0d bank-1 reads in program parts", label, counted));
  if (pause_after - pause_before != lent) begin
    report_error($sformatf("%s: PAUSE_COUNT up %0d, %0d reads lent at the port", label,
                           pause_after - pause_before, lent));
  end
  if (!r_stalls && banks_worst(stream_reads, 1'b0) > sense + 5) begin
    report_error($sformatf("%s: bank-0 first beat %0d cycles after the handshake, limit %0d", label,
                           banks_worst(stream_reads, 1'b0), sense + 5));
  end

  // With R held off, no job waits on R: each span within its own commands, its lent reads with
  // their holds, its grant waits and 16 cycles per command
  if (r_stalls) begin
    foreach (spans[k]) begin
      longint allowed = spans[k].senses * (sense + 1) + spans[k].kinds[PK_RESET] * (widths[PK_RESET] + 2) +
          spans[k].kinds[PK_SET] * (widths[PK_SET] + 2) + spans[k].kinds[PK_PSET] * (widths[PK_PSET] + 2) +
          spans[k].lent * (sense + 1 + (sense > 7 ? sense : 7)) + longint'(spans[k].grant_waits) +
          16 * (spans[k].senses + spans[k].pulses);
      if (longint'(spans[k].last - spans[k].first) > allowed) begin
        report_error($sformatf("%s: program part of row %0d took %0d cycles, allowed %0d", label,
                               spans[k].row, spans[k].last - spans[k].first, allowed));
      end
    end
  end
  foreach (txns[k]) begin
    if (txns[k].bresp != RESP_OKAY) begin
      report_error($sformatf("%s: %s ended with BRESP %0d", label, txns[k].describe(), txns[k].bresp));
    end
  end
endtask

task automatic test_rww_job_bank();
  int senses[3] = '{2, 8, 15};
  require_banks(2);
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  foreach (senses[n]) begin
    for (int widths = 0; widths < 2; widths++) begin
      rww_job_bank_setting(senses[n], widths == 0, 1, 1'b0);
      rww_job_bank_setting(senses[n], widths == 0, 4, 1'b0);
    end
  end
  rww_job_bank_setting(2, 1'b0, 4, 1'b1);
endtask

// rww_wrap: a wrap move of the job's bank (START 5, GAP 0) completes while reads of its lines on
// both sides of the wrap wait, beside a stream of the other bank
task automatic rww_wrap_run(input int inst, input int bank, input int pause_reads);
  int free_bank = 1 - bank;
  int start_reg = bank == 1 ? REG_START1 : REG_START;
  int gap_reg = bank == 1 ? REG_GAP1 : REG_GAP;
  int other_start_reg = bank == 1 ? REG_START : REG_START1;
  int other_gap_reg = bank == 1 ? REG_GAP : REG_GAP1;
  int watched[3];
  line_t data[3];
  int stream_lines[$];
  lzf_axi_txn stream_reads[$];
  lzf_axi_txn job_reads[$];
  lzf_axi_txn write_txn;
  banks_span_t spans[$];
  int other_start;
  int other_gap;
  int value;
  int seq_before;
  int move_row;
  longint unsigned from;
  longint unsigned move_preread = 0;
  longint unsigned move_last = 0;
  longint unsigned first_after = 0;
  int waited_through = 0;
  int lent_in_move = 0;
  int bad_rows = 0;
  bit move_done = 1'b0;
  string label = $sformatf("rww_wrap instance %0d bank %0d PAUSE_READS %0d", inst, bank, pause_reads);

  // Map with the wrap move due next: START 5 and GAP 0, written with HOST_EN clear
  host_enable(inst, 1'b0);
  wait_quiet(inst);
  read_reg(inst, other_start_reg, other_start);
  read_reg(inst, other_gap_reg, other_gap);

  // Writing START and GAP moves no data, so the lines this bank held under the old map are unknown
  begin
    int known_la;
    int unknown_lines[$];
    known_la = lzf_txn_next_line(inst, -1);
    while (known_la >= 0) begin
      if ((known_la >> 14) == bank) unknown_lines.push_back(known_la);
      known_la = lzf_txn_next_line(inst, known_la);
    end
    foreach (unknown_lines[k]) lzf_txn_mark_unknown(inst, unknown_lines[k], now_ps());
  end
  write_reg(inst, start_reg, 5);
  write_reg(inst, gap_reg, 0);
  gap_interval[inst] = 1;
  write_reg(inst, REG_WEAR, 1);
  write_reg(inst, REG_ARB, (pause_reads << 8) | 1);
  watched = '{bank_la(bank, 99), bank_la(bank, 100), bank_la(bank, 16378)};
  foreach (watched[k]) begin
    data[k] = random_line();
    preload_line(inst, watched[k], data[k]);
    banks_used_lines[inst][watched[k]] = 1;
  end
  if (bank_row(line_row(inst, watched[0])) != 105 || bank_row(line_row(inst, watched[1])) != 106 ||
      bank_row(line_row(inst, watched[2])) != 16384) begin
    report_error($sformatf("%s: lines 99, 100 and 16378 not in slots 105, 106 and 16384", label));
  end
  banks_clean_lines(inst, free_bank, 32, stream_lines);
  read_reg(inst, REG_MAP_SEQ, seq_before);
  host_enable(inst, 1'b1);
  axi[inst].r_ready_percent = 100;
  axi[inst].b_ready_percent = 100;
  cmd_log[inst].delete();
  cmd_log_on[inst] = 1'b1;
  from = cycle;

  banks_stream_stop[inst] = 1'b0;
  banks_stream_reads[inst].delete();
  fork
    banks_stream(inst, 3, stream_lines);
    begin
      int pulses_before = bank_pulses[inst][bank];
      wait_cycles(30);
      write_txn = write_line(inst, BANKS_WRITE_ID, banks_fresh_line(inst, bank), random_line());

      // From the write's first pulse, a read of each line open on its own ID until after the move
      while (bank_pulses[inst][bank] == pulses_before) @(posedge clk);
      for (int k = 0; k < 3; k++) begin
        fork
          automatic int n = k;
          while (!move_done) begin
            lzf_axi_txn txn = read_line(inst, n, watched[n]);
            job_reads.push_back(txn);
            axi[inst].wait_txn(txn);
          end
        join_none
      end
      do begin
        wait_cycles(20);
        read_reg(inst, REG_MAP_SEQ, value);
      end while (value == seq_before && cycle < from + 200000);
      wait_cycles(100);
      move_done = 1'b1;
      wait fork;
      banks_stream_stop[inst] = 1'b1;
    end
  join
  stream_reads = banks_stream_reads[inst];
  axi[inst].wait_idle();
  wait_quiet(inst);
  cmd_log_on[inst] = 1'b0;
  lzf_txn_gap_move_bank(inst, bank);
  if (value == seq_before) report_error($sformatf("%s: no map change from the move", label));

  // The move programs slot 0 of the bank, its last command ends its program part
  move_row = tb_row(bank, 0);
  banks_spans(inst, bank, from, spans);
  foreach (spans[k]) begin
    if (spans[k].row == 0) begin
      move_preread = spans[k].first;
      move_last = spans[k].last;
    end
  end
  if (move_last == 0) report_error($sformatf("%s: no program of slot 0 seen", label));

  // Senses of the job's bank: the rows of the watched lines under the map of their grant
  foreach (cmd_log[inst][k]) begin
    port_cmd_t cmd = cmd_log[inst][k];
    if (cmd.pulse || !stream_sense(inst, cmd.refs)) continue;
    if (cmd.bank == bank) begin
      bit early = cmd.cycle <= move_last;
      if (!(cmd.row == 105 || cmd.row == 106 || (early && cmd.row == 16384) ||
            (!early && cmd.row == 0))) begin
        bad_rows++;
        report_error($sformatf("%s: stream sense of row %0d at cycle %0d, %s the move's last command",
                               label, cmd.row, cmd.cycle, early ? "before" : "after"));
      end
      if (cmd.cycle > move_preread && cmd.cycle < move_last) lent_in_move++;
      if (cmd.cycle > move_last && first_after == 0) first_after = cmd.cycle;
    end
  end
  if (pause_reads == 0 && lent_in_move != 0) begin
    report_error($sformatf("%s: %0d reads of the job's bank sensed inside the move with PAUSE_READS 0",
                           label, lent_in_move));
  end

  // Reads accepted before the move's last command and sensed after it
  foreach (job_reads[k]) begin
    if (job_reads[k].done && banks_ps_cycle(job_reads[k].start_ps) < move_last &&
        banks_ps_cycle(job_reads[k].first_beat_ps) > move_last + sense_cycles[inst]) begin
      waited_through++;
    end
  end
  // With lending on, the reads of the job's bank are lent at the move's pause points and none need
  // reach its completion, so only the run with lending off must have one
  if (waited_through == 0 && pause_reads == 0) begin
    report_error($sformatf("%s: no read of the job's bank waited through the move's completion", label));
  end

  // Free-bank senses at every opening from the move's last verify to the first sense in the
  // job's bank after it, so free-bank reads were decided in the completion cycle
  begin
    longint last = -1;
    foreach (cmd_log[inst][k]) begin
      port_cmd_t cmd = cmd_log[inst][k];
      if (cmd.bank != free_bank || cmd.pulse || !stream_sense(inst, cmd.refs)) continue;
      if (cmd.cycle + sense_cycles[inst] + 1 < move_last) continue;
      if (first_after != 0 && cmd.cycle > first_after) break;
      if (first_after == 0 && cmd.cycle > move_last + 8 * (sense_cycles[inst] + 1)) break;
      if (last >= 0 && longint'(cmd.cycle) - last > sense_cycles[inst] + 1) begin
        report_error($sformatf("%s: free-bank senses at cycles %0d and %0d around the move's completion at %0d",
                               label, last, cmd.cycle, move_last));
      end
      last = longint'(cmd.cycle);
    end
  end

  // Map after the wrap: START 6 and GAP 16,384 in the job's bank, the other bank unchanged
  read_reg(inst, start_reg, value);
  if (value != 6) report_error($sformatf("%s: START of the bank reads %0d after the wrap, expected 6", label, value));
  read_reg(inst, gap_reg, value);
  if (value != 16384) report_error($sformatf("%s: GAP of the bank reads %0d after the wrap, expected 16384", label, value));
  read_reg(inst, other_start_reg, value);
  if (value != other_start) report_error($sformatf("%s: START of the other bank changed to %0d", label, value));
  read_reg(inst, other_gap_reg, value);
  if (value != other_gap) report_error($sformatf("%s: GAP of the other bank changed to %0d", label, value));
  if (bank_row(line_row(inst, watched[2])) != 0) report_error($sformatf("%s: line 16378 not in slot 0 in the model", label));
  scan_map(inst, label);
  $display("%s: %0d reads of the job's bank, %0d waited through the completion, %0d sensed inside the move, %0d free-bank reads, move %0d to %0d",
           label, job_reads.size(), waited_through, lent_in_move, stream_reads.size(), move_preread,
           move_last);
endtask

task automatic test_rww_wrap();
  require_banks(2);
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  fork
    rww_wrap_run(0, 1, 0);
    rww_wrap_run(1, 1, 4);
  join
  fork
    rww_wrap_run(0, 0, 0);
    rww_wrap_run(1, 0, 4);
  join
endtask

// rww_park: parked reads of the job's bank under a long bank-1 program

// A long program of a fresh bank-1 line (SET pulses of 200 cycles, a subblock flip); returns once
// its first pulse has been sent
task automatic park_long_program(input int inst, output lzf_axi_txn txn, output int row);
  banks_write_t w = banks_plan_write(inst, inst, 1, 1'b1, BANKS_FLIP);
  int pulses_before = bank_pulses[inst][1];
  row = bank_row(line_row(inst, w.la));
  txn = banks_issue(inst, BANKS_WRITE_ID, w);
  while (bank_pulses[inst][1] == pulses_before && !txn.done) @(posedge clk);
endtask

// First and last command of the program of a bank-1 row after a cycle
function automatic void park_job_window(input int inst, input int row, input longint unsigned from,
                                        output longint unsigned first, output longint unsigned last,
                                        output longint unsigned first_pulse);
  first = 0;
  last = 0;
  first_pulse = 0;
  foreach (cmd_log[inst][k]) begin
    port_cmd_t cmd = cmd_log[inst][k];
    if (cmd.cycle < from || cmd.bank != 1 || cmd.row != row) continue;
    if (!cmd.pulse && stream_sense(inst, cmd.refs)) continue;
    if (first == 0) first = cmd.cycle;
    if (cmd.pulse && first_pulse == 0) first_pulse = cmd.cycle;
    last = cmd.cycle;
  end
endfunction

// Bank-1 rows sensed with the read references after a cycle, in order
function automatic void park_read_senses(input int inst, input int bank, input longint unsigned from,
                                         output int rows[$], output longint unsigned cycles[$]);
  rows.delete();
  cycles.delete();
  foreach (cmd_log[inst][k]) begin
    if (cmd_log[inst][k].cycle <= from || cmd_log[inst][k].bank != bank || cmd_log[inst][k].pulse) continue;
    if (!stream_sense(inst, cmd_log[inst][k].refs)) continue;
    rows.push_back(cmd_log[inst][k].row);
    cycles.push_back(cmd_log[inst][k].cycle);
  end
endfunction

task automatic park_setup(input int inst, input int pause_reads);
  host_enable(inst, 1'b0);
  wait_quiet(inst);
  mac_set_timing(inst, 8, 4, 200, 8);
  write_reg(inst, REG_ARB, (pause_reads << 8) | 8);
  host_enable(inst, 1'b1);
  axi[inst].r_ready_percent = 100;
  axi[inst].b_ready_percent = 100;
  cmd_log[inst].delete();
  cmd_log_on[inst] = 1'b1;
endtask

// (a) Four reads parked, the fifth at the handshake holding the bank-0 reads behind it; then a
// fourth parked read that waits for a slot held by R
task automatic rww_park_a(input int inst);
  lzf_axi_txn job;
  lzf_axi_txn reads1[$];
  lzf_axi_txn reads0[$];
  int lines1[$];
  int lines0[$];
  int rows[$];
  longint unsigned cycles[$];
  int row;
  longint unsigned from;
  longint unsigned first;
  longint unsigned last;
  longint unsigned first_pulse;
  longint unsigned r_resumed;
  string label = $sformatf("rww_park (a) instance %0d", inst);
  park_setup(inst, 0);
  banks_clean_lines(inst, 1, 8, lines1);
  banks_clean_lines(inst, 0, 8, lines0);
  from = cycle;
  park_long_program(inst, job, row);
  for (int k = 0; k < 5; k++) reads1.push_back(read_line(inst, 1 + k, lines1[k]));
  for (int k = 0; k < 3; k++) reads0.push_back(read_line(inst, 0, lines0[k]));
  axi[inst].wait_idle();
  park_job_window(inst, row, from, first, last, first_pulse);
  for (int k = 0; k < 4; k++) begin
    if (banks_ps_cycle(reads1[k].start_ps) >= last) begin
      report_error($sformatf("%s: bank-1 read %0d accepted at cycle %0d, not before the job's last command at %0d",
                             label, k + 1, banks_ps_cycle(reads1[k].start_ps), last));
    end
  end
  if (banks_ps_cycle(reads1[4].start_ps) <= last) begin
    report_error($sformatf("%s: fifth bank-1 read accepted at cycle %0d, before the job's last command at %0d",
                           label, banks_ps_cycle(reads1[4].start_ps), last));
  end
  foreach (reads0[k]) begin
    if (reads0[k].start_ps < reads1[4].start_ps) begin
      report_error($sformatf("%s: bank-0 read accepted ahead of the fifth bank-1 read", label));
    end
  end

  // After the job: the parked reads sensed oldest first, then the fifth
  park_read_senses(inst, 1, last, rows, cycles);
  for (int k = 0; k < 5; k++) begin
    int want = bank_row(line_row(inst, lines1[k]));
    if (k >= rows.size() || rows[k] != want) begin
      report_error($sformatf("%s: sense %0d of bank 1 after the job is row %0d, expected %0d (read %0d)",
                             label, k, k < rows.size() ? rows[k] : -1, want, k + 1));
      break;
    end
  end

  // Eight slots in use: five bank-0 reads held in R, three bank-1 reads parked, and a fourth
  // bank-1 read waiting for a slot
  reads1.delete();
  reads0.delete();
  wait_quiet(inst);
  from = cycle;
  axi[inst].r_ready_percent = 0;
  park_long_program(inst, job, row);
  for (int k = 0; k < 5; k++) reads0.push_back(read_line(inst, 0, lines0[k]));
  wait_cycles(40);
  for (int k = 0; k < 4; k++) reads1.push_back(read_line(inst, 1 + k, lines1[4 + k]));
  wait_cycles(150);
  r_resumed = cycle;
  axi[inst].r_ready_percent = 100;
  axi[inst].wait_idle();
  park_job_window(inst, row, from, first, last, first_pulse);
  if (banks_ps_cycle(reads1[3].start_ps) < r_resumed) begin
    report_error($sformatf("%s: fourth bank-1 read accepted at cycle %0d with every slot in use (R released at %0d)",
                           label, banks_ps_cycle(reads1[3].start_ps), r_resumed));
  end
  if (banks_ps_cycle(reads1[3].start_ps) >= last) begin
    report_error($sformatf("%s: fourth bank-1 read accepted at cycle %0d, not parked before the job's last command at %0d",
                           label, banks_ps_cycle(reads1[3].start_ps), last));
  end
  if (last <= r_resumed) report_error($sformatf("%s: the job ended before R was released", label));
  $display("%s: job %0d to %0d, fourth read accepted at %0d after R resumed at %0d", label, first,
           last, banks_ps_cycle(reads1[3].start_ps), r_resumed);
  cmd_log_on[inst] = 1'b0;
endtask

// (b) R order of one ID across the banks
task automatic rww_park_b(input int inst);
  lzf_axi_txn job;
  lzf_axi_txn parked;
  lzf_axi_txn same_id;
  lzf_axi_txn other_id;
  int lines1[$];
  int lines0[$];
  int row;
  string label = $sformatf("rww_park (b) instance %0d", inst);
  park_setup(inst, 0);
  banks_clean_lines(inst, 1, 1, lines1);
  banks_clean_lines(inst, 0, 2, lines0);
  park_long_program(inst, job, row);
  parked = read_line(inst, 3, lines1[0]);
  same_id = read_line(inst, 3, lines0[0]);
  other_id = read_line(inst, 6, lines0[1]);
  axi[inst].wait_idle();
  if (same_id.first_beat_ps <= parked.done_ps) begin
    report_error($sformatf("%s: the ID 3 bank-0 burst came before the parked read's", label));
  end
  if (other_id.done_ps >= parked.first_beat_ps) begin
    report_error($sformatf("%s: the ID 6 bank-0 burst did not pass the parked read", label));
  end
  cmd_log_on[inst] = 1'b0;
endtask

// (c) A load of a line whose program J is in its fill read: parked and completed from J's entry
int park_from_entry;
int park_sensed_ahead;
int park_sensed_after;

task automatic rww_park_c_round(input int inst, input int pause_reads, input bit second_store,
                                input bit crowd, input bit uncorrectable);
  lzf_axi_txn store;
  lzf_axi_txn store2;
  lzf_axi_txn load;
  lzf_axi_txn others[$];
  lzf_axi_txn stream_reads[$];
  int lines1[$];
  int lines0[$];
  int la;
  int row;
  int offset;
  int offset2;
  int counters_before[5];
  int counters_after[5];
  int x_senses;
  int rows[$];
  longint unsigned cycles[$];
  longint unsigned from;
  longint unsigned first;
  longint unsigned last;
  longint unsigned first_pulse;
  longint unsigned fill_sense = 0;
  line_t data;
  line_t expected;
  longint unsigned beats[$];
  bit [7:0] strobes[$];
  string label = $sformatf("rww_park (c) instance %0d PAUSE_READS %0d%s%s%s", inst, pause_reads,
                           second_store ? ", second store" : "", crowd ? ", four loads behind" : "",
                           uncorrectable ? ", uncorrectable fill" : "");
  park_setup(inst, pause_reads);
  la = banks_fresh_line(inst, 1);
  row = bank_row(line_row(inst, la));
  data = random_line();
  preload_line(inst, la, data);
  if (uncorrectable) begin
    make_even_uncorrectable(inst, la);
    lzf_txn_mark_bad(inst, la, now_ps());
  end
  banks_clean_lines(inst, 1, 4, lines1);
  banks_clean_lines(inst, 0, 16, lines0);
  for (int k = 0; k < 4; k++) read_reg(inst, REG_CNT_CORR_ODD + 4 * k, counters_before[k]);
  read_reg(inst, REG_PAUSE_COUNT, counters_before[4]);
  from = cycle;

  // A 4-byte store, and in some rounds a second one to another word
  offset = 4 * ($urandom % 16);
  beats.push_back({$urandom, $urandom});
  strobes.push_back(8'h0f << (offset % 8));
  store = axi[inst].write(BANKS_WRITE_ID, la * 64 + offset, 0, 2, BURST_INCR, beats, strobes);
  expected = data;
  for (int b = 0; b < 4; b++) expected[8*(offset+b)+:8] = beats[0][8*((offset%8)+b)+:8];
  if (second_store) begin
    do offset2 = 4 * ($urandom % 16); while (offset2 == offset);
    beats.delete();
    strobes.delete();
    beats.push_back({$urandom, $urandom});
    strobes.push_back(8'h0f << (offset2 % 8));
    store2 = axi[inst].write(BANKS_WRITE_ID + 1, la * 64 + offset2, 0, 2, BURST_INCR, beats, strobes);
    for (int b = 0; b < 4; b++) expected[8*(offset2+b)+:8] = beats[0][8*((offset2%8)+b)+:8];
  end

  banks_stream_stop[inst] = 1'b0;
  banks_stream_reads[inst].delete();
  fork
    if (crowd) banks_stream(inst, 0, lines0);
    begin
      if (crowd) begin
        // The load at the fill sense, four loads of bank 1 right behind it
        while (fill_sense == 0 && cycle < from + 20000) begin
          @(posedge clk);
          foreach (cmd_log[inst][k]) begin
            if (cmd_log[inst][k].bank == 1 && cmd_log[inst][k].row == row && !cmd_log[inst][k].pulse &&
                stream_sense(inst, cmd_log[inst][k].refs)) begin
              fill_sense = cmd_log[inst][k].cycle;
            end
          end
        end
        if (fill_sense == 0) report_error($sformatf("%s: no fill sense of the line's row", label));
        load = read_line(inst, 1, la);
        for (int k = 0; k < 4; k++) others.push_back(read_line(inst, 2 + k, lines1[k]));
      end else begin
        while (store.w_sent == 0) @(posedge clk);
        wait_cycles($urandom % 10);
        load = read_line(inst, 1, la);
      end
      axi[inst].wait_txn(load);
      foreach (others[k]) axi[inst].wait_txn(others[k]);
      axi[inst].wait_txn(store);
      banks_stream_stop[inst] = 1'b1;
    end
  join
  axi[inst].wait_idle();
  wait_quiet(inst);
  cmd_log_on[inst] = 1'b0;
  park_job_window(inst, row, from, first, last, first_pulse);

  if (uncorrectable) begin
    if (store.bresp != RESP_SLVERR) report_error($sformatf("%s: store not SLVERR", label));
    check_all_slverr(load);
    // The fill read and the load's own sense after the program
    park_read_senses(inst, 1, from, rows, cycles);
    x_senses = 0;
    foreach (rows[k]) if (rows[k] == row) x_senses++;
    if (x_senses < 2) report_error($sformatf("%s: the load was not sensed after the failed program", label));
    return;
  end
  if (store.bresp != RESP_OKAY) report_error($sformatf("%s: store BRESP %0d", label, store.bresp));

  // Senses of X's row with the read references before the pre-read: the fill, and a load that
  // was sensed ahead of it
  park_read_senses(inst, 1, from, rows, cycles);
  x_senses = 0;
  foreach (rows[k]) if (rows[k] == row && (first == 0 || cycles[k] < first)) x_senses++;
  if (x_senses == 1) begin
    longint unsigned beat = banks_ps_cycle(load.first_beat_ps);
    park_from_entry++;
    if (first_pulse != 0 && beat >= first_pulse) begin
      report_error($sformatf("%s: load completed from the entry with its first beat at %0d, after the first pulse at %0d",
                             label, beat, first_pulse));
    end
    for (int k = 0; k < BEATS && k < load.data.size(); k++) begin
      if (load.data[k] != expected[64*k+:64]) begin
        report_error($sformatf("%s: load beat %0d is 0x%016x, expected 0x%016x from the entry", label,
                               k, load.data[k], expected[64*k+:64]));
        break;
      end
    end
  end else park_sensed_ahead++;
  for (int k = 0; k < 4; k++) read_reg(inst, REG_CNT_CORR_ODD + 4 * k, counters_after[k]);
  read_reg(inst, REG_PAUSE_COUNT, counters_after[4]);
  if (!crowd) begin
    for (int k = 0; k < 5; k++) begin
      if (counters_after[k] != counters_before[k]) begin
        report_error($sformatf("%s: counter %0d moved from %0d to %0d", label, k, counters_before[k],
                               counters_after[k]));
      end
    end
  end
  if (crowd && pause_reads == 0 && others.size() == 4 && first_pulse != 0 &&
      banks_ps_cycle(others[3].start_ps) >= first_pulse) begin
    report_error($sformatf("%s: fifth bank-1 load accepted at cycle %0d, after the program's first pulse at %0d",
                           label, banks_ps_cycle(others[3].start_ps), first_pulse));
  end
  $display("%s: %0d senses of the line before its pre-read, load first beat %0d, first pulse %0d", label,
           x_senses, banks_ps_cycle(load.first_beat_ps), first_pulse);
endtask

// (d) A load of X parked under an earlier program K, X's store queued behind K
task automatic rww_park_d_round(input int inst, input bit second_store);
  lzf_axi_txn job;
  lzf_axi_txn store;
  lzf_axi_txn store2;
  lzf_axi_txn load;
  longint unsigned beats[$];
  bit [7:0] strobes[$];
  int rows[$];
  longint unsigned cycles[$];
  int la;
  int row;
  int job_row;
  int x_senses = 0;
  longint unsigned from;
  string label = $sformatf("rww_park (d) instance %0d%s", inst, second_store ? ", second store" : "");
  park_setup(inst, 0);
  la = banks_fresh_line(inst, 1);
  row = bank_row(line_row(inst, la));
  preload_line(inst, la, random_line());
  from = cycle;
  park_long_program(inst, job, job_row);
  beats.push_back({$urandom, $urandom});
  strobes.push_back(8'hf0);
  store = axi[inst].write(BANKS_WRITE_ID + 1, la * 64 + 12, 0, 2, BURST_INCR, beats, strobes);
  wait_cycles(20);
  load = read_line(inst, 1, la);
  if (second_store) begin
    wait_cycles(30);
    beats[0] = {$urandom, $urandom};
    store2 = axi[inst].write(BANKS_WRITE_ID + 2, la * 64 + 32, 0, 2, BURST_INCR, beats, '{8'h0f});
  end
  axi[inst].wait_idle();
  wait_quiet(inst);
  cmd_log_on[inst] = 1'b0;
  park_read_senses(inst, 1, from, rows, cycles);
  foreach (rows[k]) if (rows[k] == row) x_senses++;
  if (x_senses >= 2) park_sensed_after++;
  else park_from_entry++;
  $display("%s: %0d senses of X's row", label, x_senses);
endtask

// (g) Four parked reads, then HOST_EN cleared
task automatic rww_park_g(input int inst);
  lzf_axi_txn job;
  lzf_axi_txn parked[$];
  lzf_axi_txn late;
  int lines1[$];
  int row;
  string label = $sformatf("rww_park (g) instance %0d", inst);
  park_setup(inst, 0);
  banks_clean_lines(inst, 1, 5, lines1);
  park_long_program(inst, job, row);
  for (int k = 0; k < 4; k++) parked.push_back(read_line(inst, 1 + k, lines1[k]));
  wait_cycles(40);
  host_enable(inst, 1'b0);
  late = read_line(inst, 5, lines1[4]);
  axi[inst].wait_idle();
  foreach (parked[k]) begin
    if (!parked[k].done || parked[k].resp.size() == 0 || parked[k].resp[0] != RESP_OKAY) begin
      report_error($sformatf("%s: parked read %0d did not return OKAY after HOST_EN was cleared", label, k));
    end
  end
  check_all_slverr(late);
  wait_quiet(inst);
  host_enable(inst, 1'b1);
  cmd_log_on[inst] = 1'b0;
endtask

task automatic test_rww_park();
  require_banks(2);
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  rww_park_a(0);
  rww_park_b(1);
  park_from_entry = 0;
  park_sensed_ahead = 0;
  for (int round = 0; round < 6; round++) rww_park_c_round(round % 2, 0, round >= 3, 1'b0, 1'b0);
  rww_park_c_round(0, 0, 1'b0, 1'b1, 1'b0);
  rww_park_c_round(1, 4, 1'b0, 1'b1, 1'b0);
  rww_park_c_round(0, 0, 1'b0, 1'b0, 1'b1);
  $display("rww_park (c): %0d loads completed from the entry, %0d sensed ahead of the fill",
           park_from_entry, park_sensed_ahead);
  if (park_from_entry == 0) report_error("rww_park (c): no load completed from the program's entry");
  park_from_entry = 0;
  park_sensed_after = 0;
  for (int round = 0; round < 6; round++) rww_park_d_round(round % 2, round % 2 == 1);
  $display("rww_park (d): %0d loads sensed after K, %0d completed from J's entry", park_sensed_after,
           park_from_entry);
  if (park_sensed_after + park_from_entry != 6) report_error("rww_park (d): a round without an outcome");
  rww_park_g(0);
  for (int i = 0; i < INSTANCES; i++) mac_set_timing(i, 8, 4, 24, 8);
endtask

`LZF_TOP_TEST(banks_perf_clean, test_banks_perf_clean())
`LZF_TOP_TEST(banks_perf_corrected, test_banks_perf_corrected())
`LZF_TOP_TEST(banks_error_rate, test_banks_error_rate())
`LZF_TOP_TEST(banks_idle_activity, test_banks_idle_activity())
`LZF_TOP_TEST(rww_latency, test_rww_latency())
`LZF_TOP_TEST(rww_progress, test_rww_progress())
`LZF_TOP_TEST(rww_job_bank, test_rww_job_bank())
`LZF_TOP_TEST(rww_wrap, test_rww_wrap())
`LZF_TOP_TEST(rww_park, test_rww_park())
