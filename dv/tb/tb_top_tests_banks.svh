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
//   banks_stream (saturating 64-byte reads, eight open, none issued while banks_stream_hold is
//   set), banks_clean_lines, banks_worst,
//   banks_spans (program parts of a bank's jobs from cmd_log, with their lent reads),
//   park_long_program (a bank-1 program with 200-cycle SET pulses, returned at its first pulse),
//   jb_jobs and jb_kind (program parts of bank-1 jobs and the kind of part a read arrives in).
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
bit banks_stream_hold[INSTANCES];
bit banks_stream_shallow[INSTANCES];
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
// banks_stream_stop, into banks_stream_reads. No new read is issued while banks_stream_hold is set,
// and with banks_stream_shallow none while another waits in the bus model's queue, so that a read
// issued by another process waits behind two of the stream's at most.
task automatic banks_stream(input int inst, input int id, input int lines[$]);
  lzf_axi_txn open[$];
  while (!banks_stream_stop[inst]) begin
    while (open.size() != 0 && (open[0].done || open[0].aborted)) void'(open.pop_front());
    if (open.size() >= 8 || banks_stream_hold[inst] ||
        (banks_stream_shallow[inst] && axi[inst].ar_queue.size() != 0)) begin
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

// rww_job_bank: reads of bank 1 while bank 1 runs host programs one at a time, beside a
// saturating stream of clean bank-0 reads, against the job-bank bound. Instance 1 programs lines
// of its own now and then against a budget of one full request, so that instance 0 waits for
// current.
int rww_job_bank_spares;

// Kinds of program part in which a read's ARVALID rises, told from the pins: the job's next
// command is a verify sense or a pulse, the budget model shows a request with no grant, or the
// job is between its first write and the verify pair that opens its rerun on a spare
localparam int JB_VERIFY = 0;
localparam int JB_BUILD = 1;
localparam int JB_CURRENT = 2;
localparam int JB_SPARE = 3;
localparam int JB_KINDS = 4;
localparam int JB_OUTSIDE = -1;

// What the reader aims at
localparam int JB_AIM_RANDOM = 4;
localparam int JB_AIM_BOOKED = 5;

function automatic string jb_kind_name(input int kind);
  case (kind)
    JB_VERIFY: return "before a verify sense";
    JB_BUILD: return "while pulses are built";
    JB_CURRENT: return "in a current wait";
    default: return "behind a rerun's pre-read";
  endcase
endfunction

// Current waits of instance 0
bit jb_log_on;
bit jb_waiting;
longint unsigned jb_wait_first[$];
longint unsigned jb_wait_last[$];

always @(posedge clk) begin
  bit waiting;
  waiting = jb_log_on && rst_n[0] === 1'b1 && cur_req_units[0] != 0 && cur_grant_units[0] == 0;
  if (waiting && !jb_waiting) begin
    jb_wait_first.push_back(cycle);
    jb_wait_last.push_back(cycle);
  end else if (waiting) begin
    jb_wait_last[$] = cycle;
  end
  jb_waiting = waiting;
end

// Program parts of the bank-1 jobs from the command log. A rerun on a spare belongs to the job
// before it, and the cycles from the first write's last command to the first command after the
// rerun's pre-read are kept apart: a read that arrives there waits for the pre-read pair and its
// evaluation.
typedef struct {
  longint unsigned first;
  longint unsigned last;
} jb_range_t;

typedef struct {
  jb_range_t windows[$];
  jb_range_t reruns[$];
  longint unsigned cycles[$];
  bit pulses[$];
} jb_jobs_t;

function automatic void jb_jobs(input longint unsigned from, output jb_jobs_t jobs);
  int row = -1;
  int spare_commands = 0;
  foreach (cmd_log[0][k]) begin
    port_cmd_t cmd = cmd_log[0][k];
    if (cmd.cycle < from || cmd.bank != 1) continue;
    if (!cmd.pulse && stream_sense(0, cmd.refs)) continue;
    if (cmd.row != row) begin
      if (cmd.row >= BANKS_SPARE_ROW && jobs.windows.size() != 0) begin
        jobs.reruns.push_back('{first: jobs.windows[$].last, last: cmd.cycle});
        spare_commands = 0;
      end else begin
        jobs.windows.push_back('{first: cmd.cycle, last: cmd.cycle});
      end
      row = cmd.row;
    end
    if (row >= BANKS_SPARE_ROW && jobs.reruns.size() != 0 && spare_commands++ == 2) begin
      jobs.reruns[$].last = cmd.cycle - 1;
    end
    jobs.windows[$].last = cmd.cycle;
    jobs.cycles.push_back(cmd.cycle);
    jobs.pulses.push_back(cmd.pulse);
  end
endfunction

function automatic int jb_kind(input jb_jobs_t jobs, input longint unsigned rise);
  bit in_window = 1'b0;
  foreach (jobs.windows[k]) begin
    if (rise >= jobs.windows[k].first && rise <= jobs.windows[k].last) in_window = 1'b1;
  end
  if (!in_window) return JB_OUTSIDE;
  foreach (jobs.reruns[k]) begin
    if (rise > jobs.reruns[k].first && rise <= jobs.reruns[k].last) return JB_SPARE;
  end
  foreach (jb_wait_first[k]) begin
    if (rise >= jb_wait_first[k] && rise <= jb_wait_last[k]) return JB_CURRENT;
  end
  foreach (jobs.cycles[k]) begin
    if (jobs.cycles[k] > rise) return jobs.pulses[k] ? JB_BUILD : JB_VERIFY;
  end
  return JB_VERIFY;
endfunction

// Reads of a setting by kind, with the worst first beat from ARVALID rising
function automatic int jb_tally(input longint unsigned from, input lzf_axi_txn reads[$],
                                output int counts[JB_KINDS], output longint worst[JB_KINDS]);
  jb_jobs_t jobs;
  int total = 0;
  jb_jobs(from, jobs);
  for (int kind = 0; kind < JB_KINDS; kind++) begin
    counts[kind] = 0;
    worst[kind] = 0;
  end
  foreach (reads[k]) begin
    int kind;
    longint cycles;
    if (!reads[k].done) continue;
    kind = jb_kind(jobs, banks_ps_cycle(reads[k].valid_ps));
    if (kind == JB_OUTSIDE) continue;
    cycles = banks_cycles(reads[k].valid_ps, reads[k].first_beat_ps);
    counts[kind]++;
    total++;
    if (cycles > worst[kind]) worst[kind] = cycles;
  end
  return total;
endfunction

// Shared by the processes of a setting
bit jb_spare_running;
bit jb_spare_aimed;
bit jb_spare_seen;
int jb_programs;

bit jb_aim_spares;

// A rerun program has started and no read has been aimed at it yet
function automatic bit jb_spare_due();
  return jb_aim_spares && jb_spare_running && !jb_spare_aimed;
endfunction

function automatic bit jb_taken(input int bank);
  return port_cmd_valid[0][bank] === 1'b1 && port_ready[0][bank] === 1'b1 &&
      port_power_down[0][bank] !== 1'b1;
endfunction

// Waits for what the reader aims at, at most limit cycles
task automatic jb_aim(input int aim, input int sense, input int w_max, input int limit);
  int waited = 0;
  case (aim)
    JB_VERIFY: begin
      // A pulse taken, then a random point of the pulse
      do begin
        @(posedge clk);
        waited++;
      end while (!(jb_taken(1) && port_cmd_op[0][1] == MOP_PULSE) && waited < limit && !jb_spare_due());
      if (!jb_spare_due()) wait_cycles($urandom % (w_max + 1));
    end
    JB_BUILD: begin
      // The second sense of a verify pair, then its evaluation
      do begin
        @(posedge clk);
        waited++;
      end while (!(jb_taken(1) && port_cmd_op[0][1] == MOP_SENSE &&
                   port_cmd_refs[0][1] == verify_hi[0]) && waited < limit && !jb_spare_due());
      if (!jb_spare_due()) wait_cycles(sense + $urandom % 4);
    end
    JB_CURRENT: begin
      do begin
        @(posedge clk);
        waited++;
      end while (!(cur_req_units[0] != 0 && cur_grant_units[0] == 0) && waited < limit && !jb_spare_due());
    end
    JB_SPARE: begin
      // The first command on a spare row opens the rerun's pre-read. After each verify pair the
      // job may be at the end of its first write, so the stream's ARs are let drain for a while,
      // and the read then reaches the AR channel within a few cycles of that command.
      bit seen = 1'b0;
      do begin
        @(posedge clk);
        waited++;
        seen = jb_taken(1) && int'(port_cmd_row[0][1]) >= BANKS_SPARE_ROW;
        if (!seen && jb_taken(1) && port_cmd_op[0][1] == MOP_SENSE &&
            port_cmd_refs[0][1] == verify_hi[0]) begin
          int drained = 0;
          banks_stream_hold[0] = 1'b1;
          while (drained < 2 * sense + 24 && !seen) begin
            @(posedge clk);
            drained++;
            seen = jb_taken(1) && int'(port_cmd_row[0][1]) >= BANKS_SPARE_ROW;
          end
          if (!seen) banks_stream_hold[0] = 1'b0;
        end
      end while (!seen && waited < limit && jb_spare_running);
    end
    JB_AIM_BOOKED: begin
      // A command of the job, then the next bank-0 read sensed, whose burst R has just booked
      do begin
        @(posedge clk);
        waited++;
      end while (!(jb_taken(1) && (port_cmd_op[0][1] == MOP_PULSE ||
                                   !stream_sense(0, port_cmd_refs[0][1]))) && waited < limit && !jb_spare_due());
      do begin
        @(posedge clk);
        waited++;
      end while (!(jb_taken(0) && port_cmd_op[0][0] == MOP_SENSE &&
                   stream_sense(0, port_cmd_refs[0][0])) && waited < limit && !jb_spare_due());
    end
    default: begin
      int pause = $urandom % (2 * sense + 40);
      while (waited < pause && !jb_spare_due()) begin
        @(posedge clk);
        waited++;
      end
    end
  endcase
endtask

// Five reads of bank 1 while the job starts a verify pair, so that four are parked when the fifth
// arrives. The bound of the job's bank holds only while no other read of that bank waits, so it
// covers the first of them alone. For the fifth the specification promises that it waits at the
// handshake, holding the ARs behind it, until a parked read is granted and frees a place, and that
// the parked reads are granted oldest first. Its first beat is checked against a bound of our
// own: the first read's bound, then for each read ahead of it one command of the job (the first
// term), the hold and the lent sense.
int jb_park_reached;

task automatic jb_park_five(input string label, input int sense, input int bound, input int term,
                            input int hold, input int read_lines[$]);
  lzf_axi_txn reads[$];
  int lines[$];
  longint unsigned senses[5];
  longint unsigned rise[5];
  longint unsigned accepted[5];
  longint unsigned from;
  longint queue_bound = bound + 4 * (term + hold + sense + 1);
  int waited = 0;
  bit reached;
  lines = read_lines;
  lines.shuffle();
  banks_stream_hold[0] = 1'b1;
  while (axi[0].ar_queue.size() != 0) @(posedge clk);
  do begin
    @(posedge clk);
    waited++;
  end while (!(jb_taken(1) && port_cmd_op[0][1] == MOP_SENSE &&
               port_cmd_refs[0][1] == verify_lo[0]) && waited < 20000);
  from = cycle;
  for (int k = 0; k < 5; k++) reads.push_back(read_line(0, 1 + k, lines[k]));
  while (reads[4].handle < 0 && !reads[4].aborted) @(posedge clk);
  banks_stream_hold[0] = 1'b0;
  foreach (reads[k]) axi[0].wait_txn(reads[k]);

  for (int k = 0; k < 5; k++) begin
    int row = bank_row(line_row(0, lines[k]));
    senses[k] = 0;
    rise[k] = banks_ps_cycle(reads[k].valid_ps);
    accepted[k] = banks_ps_cycle(reads[k].start_ps);
    foreach (cmd_log[0][n]) begin
      port_cmd_t cmd = cmd_log[0][n];
      if (cmd.cycle > from && cmd.bank == 1 && !cmd.pulse && cmd.row == row &&
          stream_sense(0, cmd.refs)) begin
        senses[k] = cmd.cycle;
        break;
      end
    end
  end
  reached = senses[0] > rise[4] + 1;
  $display("%s: five reads of bank 1 at a verify pair, four parked when the fifth rose: %0s; first beats %0d %0d %0d %0d %0d cycles after ARVALID, fifth accepted %0d cycles after it rose, queue bound %0d",
           label, reached ? "yes" : "no",
           banks_cycles(reads[0].valid_ps, reads[0].first_beat_ps),
           banks_cycles(reads[1].valid_ps, reads[1].first_beat_ps),
           banks_cycles(reads[2].valid_ps, reads[2].first_beat_ps),
           banks_cycles(reads[3].valid_ps, reads[3].first_beat_ps),
           banks_cycles(reads[4].valid_ps, reads[4].first_beat_ps), accepted[4] - rise[4],
           queue_bound);
  if (banks_cycles(reads[0].valid_ps, reads[0].first_beat_ps) > bound) begin
    report_error($sformatf("%s: first of the five reads: first beat %0d cycles after ARVALID, bound %0d",
                           label, banks_cycles(reads[0].valid_ps, reads[0].first_beat_ps), bound));
  end
  if (!reached) return;
  jb_park_reached++;
  cover_hit("banks.park_limit");
  for (int k = 1; k < 5; k++) begin
    if (senses[k] <= senses[k-1]) begin
      report_error($sformatf("%s: read %0d of the five sensed at %0d, not after read %0d at %0d",
                             label, k + 1, senses[k], k, senses[k-1]));
    end
  end
  if (accepted[4] + 1 < senses[0]) begin
    report_error($sformatf("%s: fifth read accepted at %0d with four parked, before the first of them was granted (sensed at %0d)",
                           label, accepted[4], senses[0]));
  end
  if (banks_cycles(reads[0].valid_ps, reads[4].first_beat_ps) > queue_bound) begin
    report_error($sformatf("%s: fifth read: first beat %0d cycles after the first read's ARVALID, queue bound %0d",
                           label, banks_cycles(reads[0].valid_ps, reads[4].first_beat_ps), queue_bound));
  end
endtask

task automatic rww_job_bank_setting(input int sense, input bit unit_widths, input int pause_reads,
                                    input bit r_stalls);
  lzf_axi_txn stream_reads[$];
  lzf_axi_txn bank1_reads[$];
  lzf_axi_txn booked_reads[$];
  lzf_axi_txn txns[$];
  banks_span_t spans[$];
  jb_jobs_t jobs;
  int read_lines[$];
  int stream_lines[$];
  int widths[3];
  int counts[JB_KINDS];
  longint worst_kind[JB_KINDS];
  int w_max;
  int term;
  int hold;
  int bound;
  int counted = 0;
  int lent = 0;
  int pause_before;
  int pause_after;
  int park_tries = 0;
  int reached_before = jb_park_reached;
  longint worst = 0;
  longint worst_booked = 0;
  int over = 0;
  int over_index = 0;
  int over_kind = 0;
  longint over_worst = 0;
  int booked_counted = 0;
  longint from;
  string kinds_text = "";
  string label = $sformatf("rww_job_bank tSENSE %0d W %0d PAUSE_READS %0d%s", sense,
                           unit_widths ? 1 : 24, pause_reads, r_stalls ? " RREADY stalls" : "");

  widths = unit_widths ? '{1, 1, 1} : '{4, 24, 8};
  w_max = unit_widths ? 1 : 24;
  term = (sense + w_max + 2 > 3 * sense + 16) ? sense + w_max + 2 : 3 * sense + 16;
  hold = sense > 7 ? sense : 7;
  bound = term + hold + sense + 5;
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
  if (!r_stalls) set_budget(128);
  cmd_log[0].delete();
  cmd_log_on[0] = 1'b1;
  jb_wait_first.delete();
  jb_wait_last.delete();
  jb_log_on = 1'b1;
  from = cycle;
  jb_programs = 0;
  jb_spare_running = 1'b0;
  jb_spare_seen = 1'b0;
  jb_aim_spares = !r_stalls;

  banks_stream_stop[0] = 1'b0;
  banks_stream_hold[0] = 1'b0;
  banks_stream_shallow[0] = 1'b1;
  banks_stream_reads[0].delete();
  fork
    banks_stream(0, 0, stream_lines);

    // Host programs of bank 1, one at a time, two in ten rerunning on a spare
    begin
      while (!banks_stream_stop[0]) begin
        int kind = BANKS_CLEAN;
        bit whole = $urandom % 2 == 0;
        banks_write_t w;
        if ((jb_programs == 2 || jb_programs == 7 ||
             ((jb_programs == 12 || jb_programs == 17) && !jb_spare_seen)) &&
            rww_job_bank_spares < 30) begin
          kind = BANKS_SPARE;
          rww_job_bank_spares++;
        end else if (jb_programs % 4 == 0) kind = BANKS_FLIP;
        if (kind != BANKS_CLEAN) whole = 1'b1;
        w = banks_plan_write(0, 0, 1, whole, kind);
        jb_spare_aimed = 1'b0;
        jb_spare_running = kind == BANKS_SPARE;
        txns.push_back(banks_issue(0, BANKS_WRITE_ID, w));
        axi[0].wait_txn(txns[$]);
        jb_spare_running = 1'b0;
        jb_programs++;
      end
    end

    // Programs of instance 1 now and then, which hold the budget
    if (!r_stalls) begin
      while (!banks_stream_stop[0]) begin
        lzf_axi_txn hog = banks_issue(1, BANKS_WRITE_ID, banks_plan_write(1, 1, 0, 1'b1, BANKS_CLEAN));
        axi[1].wait_txn(hog);
        wait_cycles($urandom % 400);
      end
    end

    // Single reads of bank 1 on ID 1, in turn at random times and aimed at each kind of program
    // part, and five at once twice per setting
    begin
      int aims[6] = '{JB_AIM_RANDOM, JB_VERIFY, JB_BUILD, JB_CURRENT, JB_AIM_BOOKED, JB_AIM_RANDOM};
      int turn = 0;
      while (!banks_stream_stop[0]) begin
        int aim = JB_AIM_RANDOM;
        lzf_axi_txn txn;
        if (!r_stalls) begin
          aim = aims[turn % 6];
          turn++;
        end
        if (!r_stalls && park_tries < 2 && jb_programs >= 4 + 6 * park_tries) begin
          jb_park_five(label, sense, bound, term, hold, read_lines);
          park_tries++;
          continue;
        end
        if (jb_spare_due()) begin
          aim = JB_SPARE;
          jb_spare_aimed = 1'b1;
        end
        jb_aim(aim, sense, w_max, 20000);
        txn = read_line(0, 1, read_lines[$urandom%read_lines.size()]);
        banks_stream_hold[0] = 1'b0;
        bank1_reads.push_back(txn);
        if (aim == JB_AIM_BOOKED) booked_reads.push_back(txn);
        axi[0].wait_txn(txn);
        counted = jb_tally(from, bank1_reads, counts, worst_kind);
        jb_spare_seen = counts[JB_SPARE] != 0;
        if (r_stalls) begin
          if ((counted >= 10 && jb_programs >= 8) || jb_programs >= 60) banks_stream_stop[0] = 1'b1;
        end else if ((counted >= 30 && jb_programs >= 20 && park_tries >= 2 && counts[JB_VERIFY] != 0 &&
                      counts[JB_BUILD] != 0 && counts[JB_CURRENT] != 0 && counts[JB_SPARE] != 0) ||
                     jb_programs >= 60) begin
          banks_stream_stop[0] = 1'b1;
        end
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
  banks_stream_shallow[0] = 1'b0;
  axi[0].wait_idle();
  axi[1].wait_idle();
  wait_quiet(0);
  wait_quiet(1);
  set_budget(200);
  cmd_log_on[0] = 1'b0;
  jb_log_on = 1'b0;
  stream_reads = banks_stream_reads[0];
  read_reg(0, REG_PAUSE_COUNT, pause_after);

  // Conversions of the cycle of each event: the command log counts cycles from the start, and the
  // read times are in picoseconds of the same clock
  banks_spans(0, 1, from, spans);
  jb_jobs(from, jobs);
  counted = 0;
  foreach (bank1_reads[k]) begin
    longint cycles;
    int kind = jb_kind(jobs, banks_ps_cycle(bank1_reads[k].valid_ps));
    if (kind == JB_OUTSIDE) continue;
    counted++;
    cycles = banks_cycles(bank1_reads[k].valid_ps, bank1_reads[k].first_beat_ps);
    if (cycles > worst) worst = cycles;
    if (!r_stalls && cycles > bound) begin
      over++;
      if (cycles > over_worst) begin
        over_worst = cycles;
        over_index = k;
        over_kind = kind;
      end
    end
  end

  // The worst read over the bound, with what the job did before its sense
  if (over != 0) begin
    lzf_axi_txn txn = bank1_reads[over_index];
    longint unsigned rise = banks_ps_cycle(txn.valid_ps);
    int row = bank_row(line_row(0, txn.addr / 64));
    longint unsigned sensed = 0;
    longint unsigned job_last = 0;
    int job_commands = 0;
    int free_reads = 0;
    foreach (cmd_log[0][n]) begin
      port_cmd_t cmd = cmd_log[0][n];
      if (cmd.cycle <= rise || sensed != 0) continue;
      if (cmd.bank == 1 && !cmd.pulse && stream_sense(0, cmd.refs) && cmd.row == row) sensed = cmd.cycle;
      else if (cmd.bank == 1 && (cmd.pulse || !stream_sense(0, cmd.refs))) begin
        job_commands++;
        job_last = cmd.cycle;
        free_reads = 0;
      end else if (cmd.bank == 0 && !cmd.pulse && stream_sense(0, cmd.refs)) free_reads++;
    end
    report_error($sformatf("%s: %0d bank-1 reads over the bound of %0d cycles; the worst, of line 0x%04x (row %0d), ARVALID %s at cycle %0d, accepted at %0d, sensed at %0d after %0d job commands (the last at %0d) and %0d bank-0 senses since, first beat %0d cycles after ARVALID",
                           label, over, bound, txn.addr / 64, row, jb_kind_name(over_kind), rise,
                           banks_ps_cycle(txn.start_ps), sensed, job_commands, job_last, free_reads,
                           over_worst));
  end
  foreach (booked_reads[k]) begin
    longint cycles;
    if (jb_kind(jobs, banks_ps_cycle(booked_reads[k].valid_ps)) == JB_OUTSIDE) continue;
    booked_counted++;
    cycles = banks_cycles(booked_reads[k].valid_ps, booked_reads[k].first_beat_ps);
    if (cycles > worst_booked) worst_booked = cycles;
  end
  void'(jb_tally(from, bank1_reads, counts, worst_kind));
  for (int kind = 0; kind < JB_KINDS; kind++) begin
    kinds_text = {kinds_text, $sformatf("%s%s %0d (worst %0d)", kind == 0 ? "" : ", ",
                                        jb_kind_name(kind), counts[kind], worst_kind[kind])};
  end
  foreach (spans[k]) lent += spans[k].lent;
  $display("%s: %0d programs (%0d reruns on a spare), %0d bank-1 reads in program parts (of %0d): %s; worst %0d cycles (bound %0d); %0d read just after a bank-0 read booked R, worst %0d; %0d lent, PAUSE_COUNT up %0d, %0d current waits, %0d bank-0 reads worst %0d cycles",
           label, jb_programs, jobs.reruns.size(), counted, bank1_reads.size(), kinds_text, worst, bound, booked_counted,
           worst_booked, lent, pause_after - pause_before, jb_wait_first.size(), stream_reads.size(),
           banks_worst(stream_reads, 1'b0));
  if (counted >= 1 && !r_stalls) cover_hit("banks.job_bank_bound");
  if (lent >= 1 && !r_stalls) cover_hit("banks.lent_beside_stream");
  if (!r_stalls) begin
    if (jb_programs < 20) report_error($sformatf("%s: only %0d programs", label, jb_programs));
    if (counted < 30) report_error($sformatf("%s: only %0d bank-1 reads in program parts", label, counted));
    for (int kind = 0; kind < JB_KINDS; kind++) begin
      if (counts[kind] == 0) begin
        report_error($sformatf("%s: corner not reached: no bank-1 read %s", label, jb_kind_name(kind)));
      end
    end
    if (booked_counted == 0) report_error($sformatf("%s: corner not reached: no read just after a bank-0 read booked R", label));
  end else if (counted < 10) begin
    report_error($sformatf("%s: only %0d bank-1 reads in program parts", label, counted));
  end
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
  if (timeout_cycles < 6_000_000) timeout_cycles = 6_000_000;
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  jb_park_reached = 0;
  foreach (senses[n]) begin
    for (int widths = 0; widths < 2; widths++) begin
      rww_job_bank_setting(senses[n], widths == 0, 1, 1'b0);
      rww_job_bank_setting(senses[n], widths == 0, 4, 1'b0);
    end
  end
  $display("rww_job_bank: the fifth of five reads arrived with four parked in %0d of 24 tries",
           jb_park_reached);
  if (jb_park_reached == 0) report_error("rww_job_bank: corner not reached: no read arrived with four parked");
  rww_job_bank_setting(2, 1'b0, 4, 1'b1);
endtask

// rww_wrap: a wrap move of the job's bank (START 5, GAP 0) completes while reads of its lines on
// both sides of the wrap wait, beside a stream of the other bank
// State that rww_wrap shares with the read loops it forks. It is kept outside the task, because
// under Verilator the condition of a while loop in a process forked with join_none never sees a
// later write by the forking task to one of its own variables, so the loops would not stop.
bit rww_wrap_move_done[INSTANCES];
int rww_wrap_loops_done[INSTANCES];
lzf_axi_txn rww_wrap_reads[INSTANCES][$];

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
      rww_wrap_move_done[inst] = 1'b0;
      rww_wrap_loops_done[inst] = 0;
      rww_wrap_reads[inst].delete();
      for (int k = 0; k < 3; k++) begin
        fork
          automatic int n = k;
          automatic int la = watched[k];
          begin
            while (!rww_wrap_move_done[inst]) begin
              lzf_axi_txn txn = read_line(inst, n, la);
              rww_wrap_reads[inst].push_back(txn);
              axi[inst].wait_txn(txn);
            end
            rww_wrap_loops_done[inst]++;
          end
        join_none
      end
      do begin
        wait_cycles(20);
        read_reg(inst, REG_MAP_SEQ, value);
      end while (value == seq_before && cycle < from + 200000);
      wait_cycles(100);
      rww_wrap_move_done[inst] = 1'b1;

      // The three read loops are counted out, which waits for exactly these processes
      wait (rww_wrap_loops_done[inst] == 3);
      job_reads = rww_wrap_reads[inst];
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
  end else begin
    cover_hit("banks.park_limit");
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
  else cover_hit("banks.slots_full");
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
  end else begin
    cover_hit("banks.same_id_after_parked");
  end
  if (other_id.done_ps >= parked.first_beat_ps) begin
    report_error($sformatf("%s: the ID 6 bank-0 burst did not pass the parked read", label));
  end else begin
    cover_hit("banks.passes_parked");
  end
  cmd_log_on[inst] = 1'b0;
endtask

// (c) A load of a line whose program J is in its fill read: parked and completed from J's entry
int park_from_entry;
int park_sensed_ahead;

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
  longint unsigned fill_last = 0;
  int pulses_before;
  lzf_axi_txn hit;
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
  pulses_before = bank_pulses[inst][1];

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

  // The stream keeps no AR queued in the bus model, so that the load of X reaches the AR channel
  // while the fill read is in flight
  banks_stream_stop[inst] = 1'b0;
  banks_stream_hold[inst] = crowd;
  banks_stream_shallow[inst] = crowd;
  banks_stream_reads[inst].delete();
  fork
    if (crowd) banks_stream(inst, 0, lines0);
    begin
      if (crowd) begin
        // The load at the fill sense, four loads of bank 1 right behind it. The stream starts
        // once the load of X is taken, so that no bank-0 AR waits ahead of it and it reaches the
        // AR channel while the fill read is in flight. The bank-0 reads then queue behind the
        // fifth load, which holds the AR channel until the load of X leaves its park place.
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
        while (load.start_ps == 0 && !load.aborted) @(posedge clk);
        banks_stream_hold[inst] = 1'b0;
      end else begin
        while (store.w_sent == 0) @(posedge clk);
        wait_cycles($urandom % 10);
        load = read_line(inst, 1, la);
      end
      axi[inst].wait_txn(load);
      foreach (others[k]) axi[inst].wait_txn(others[k]);

      // A line-buffer hit of X once J pulses, whose latency times the load from the entry
      if (!crowd && !uncorrectable) begin
        while (bank_pulses[inst][1] == pulses_before && !store.done) @(posedge clk);
        hit = read_line(inst, 1, la);
        axi[inst].wait_txn(hit);
      end
      axi[inst].wait_txn(store);
      banks_stream_stop[inst] = 1'b1;
    end
  join
  axi[inst].wait_idle();
  wait_quiet(inst);
  banks_stream_shallow[inst] = 1'b0;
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
    else cover_hit("banks.fill_fail_parked");
    return;
  end
  if (store.bresp != RESP_OKAY) report_error($sformatf("%s: store BRESP %0d", label, store.bresp));

  // Senses of X's row with the read references before the pre-read: the fill, and a load that
  // was sensed ahead of it
  park_read_senses(inst, 1, from, rows, cycles);
  x_senses = 0;
  foreach (rows[k]) begin
    if (rows[k] == row && (first == 0 || cycles[k] < first)) begin
      x_senses++;
      fill_last = cycles[k];
    end
  end
  if (x_senses == 1) begin
    longint unsigned beat = banks_ps_cycle(load.first_beat_ps);
    longint unsigned accepted = banks_ps_cycle(load.start_ps);
    park_from_entry++;
    if (second_store) cover_hit("banks.fill_merge_younger");
    else cover_hit("banks.fill_merge_read");

    // The load completes in the first cycle m in which J's entry is full, like a line-buffer hit
    // accepted in m (Reads of a line under a job with two banks). A hit of X accepted while J
    // pulses gives the hit's latency L, so m is the load's first beat less L. The entry is full
    // only after the levels of the last fill sense have returned, and it is full once the program
    // part begins (Reads of the job's own line), so m lies after that sense's levels and no later
    // than J's pre-read.
    if (!crowd) begin
      longint latency;
      longint unsigned merge;
      if (!hit.done || hit.done_ps >= store.done_ps || banks_ps_cycle(hit.start_ps) <= first) begin
        report_error($sformatf("%s: the hit of X that times the load was not accepted while J ran", label));
      end else begin
        latency = banks_cycles(hit.start_ps, hit.first_beat_ps);
        merge = beat - latency;
        $display("%s: line-buffer hit latency %0d, entry full at %0d: %0d cycles after the fill sense at %0d, %0d before the pre-read at %0d",
                 label, latency, merge, merge - fill_last, fill_last, longint'(first) - longint'(merge), first);
        if (accepted <= fill_last + sense_cycles[inst] && (merge <= fill_last + sense_cycles[inst] || merge > first)) begin
          report_error($sformatf("%s: load completed from the entry as a hit accepted at %0d, outside the cycles after the fill's levels (%0d) up to the pre-read (%0d)",
                                 label, merge, fill_last + sense_cycles[inst], first));
        end
      end
    end

    // The round times the load from the entry only if X's AR was taken before the pre-read
    if (crowd && banks_ps_cycle(load.start_ps) >= first) begin
      report_error($sformatf("%s: the load of X was accepted at %0d, after the pre-read at %0d, so the round does not test a parked load",
                             label, banks_ps_cycle(load.start_ps), first));
    end

    // The fifth load waits at the handshake until the load of X frees its place, in cycle m or
    // the one after it (Parked reads)
    if (crowd && others.size() == 4) begin
      longint unsigned fifth = banks_ps_cycle(others[3].start_ps);
      $display("%s: load of X rose at %0d and was accepted at %0d, fifth load accepted at %0d, fill sense at %0d, pre-read at %0d",
               label, banks_ps_cycle(load.valid_ps), banks_ps_cycle(load.start_ps), fifth, fill_last, first);
      if (fifth <= fill_last + sense_cycles[inst] || fifth > first + 1) begin
        report_error($sformatf("%s: fifth load accepted at %0d, not in the cycle after the load of X completed from the entry (after %0d, by %0d)",
                               label, fifth, fill_last + sense_cycles[inst], first + 1));
      end
    end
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

// (c) with a fill read that needs a ladder step. X is aged so that the fill's sense with the read
// references is uncorrectable and the sense with r1 raised by 5 (LADDER0 5 << 8) decodes it. The
// load of X comes load_delay cycles after fill sense load_step (0 or 1), beside a bank-0 stream.
task automatic rww_park_c_ladder(input int inst, input int load_step, input int load_delay);
  lzf_axi_txn store;
  lzf_axi_txn load;
  lzf_axi_txn stream_reads[$];
  int lines0[$];
  int la;
  int row;
  int offset;
  int index = 0;
  int counters_before[5];
  int counters_after[5];
  int stream_during = 0;
  int late_stream = 0;
  longint unsigned senses[$];
  ref_set_t sense_refs[$];
  longint unsigned from;
  longint unsigned first;
  longint unsigned last;
  longint unsigned first_pulse;
  longint unsigned accepted;
  longint unsigned beat;
  longint unsigned step1_levels;
  longint unsigned merge = 0;
  longint latency;
  int pulses_before;
  lzf_axi_txn hit;
  line_t data;
  line_t expected;
  longint unsigned beats[$];
  bit [7:0] strobes[$];
  string label = $sformatf("rww_park (c) instance %0d, fill with a ladder step, load %0d cycles after fill sense %0d",
                           inst, load_delay, load_step);
  park_setup(inst, 0);
  host_enable(inst, 1'b0);
  wait_quiet(inst);
  write_reg(inst, REG_LADDER_STEPS, 1);
  write_reg(inst, REG_LADDER0, 5 << 8);
  host_enable(inst, 1'b1);
  la = banks_fresh_line(inst, 1);
  row = bank_row(line_row(inst, la));
  mac_set_drift(inst, 0.11, 0.0, 1.0);
  if (!b2_aged_line(inst, la, data)) report_error({label, ": set-up: no aged line"});
  mac_set_drift(inst, 0.11, 0.4, 1.0);
  banks_clean_lines(inst, 0, 16, lines0);
  for (int k = 0; k < 4; k++) read_reg(inst, REG_CNT_CORR_ODD + 4 * k, counters_before[k]);
  read_reg(inst, REG_PAUSE_COUNT, counters_before[4]);
  cmd_log[inst].delete();
  from = cycle;
  pulses_before = bank_pulses[inst][1];

  offset = 4 * ($urandom % 16);
  beats.push_back({$urandom, $urandom});
  strobes.push_back(8'h0f << (offset % 8));
  expected = data;
  for (int b = 0; b < 4; b++) expected[8*(offset+b)+:8] = beats[0][8*((offset%8)+b)+:8];

  // The stream is held from before the store to the load's first beat, so that no bank-0 AR
  // waits ahead of the load in the bus model and R is idle when the load completes. One bank-0 AR
  // is let through at the first fill sense to take the opening between the fill's senses.
  banks_stream_stop[inst] = 1'b0;
  banks_stream_hold[inst] = 1'b0;
  banks_stream_shallow[inst] = 1'b1;
  banks_stream_reads[inst].delete();
  fork
    banks_stream(inst, 0, lines0);
    begin
      wait_cycles(40);
      banks_stream_hold[inst] = 1'b1;
      wait_cycles(2 * sense_cycles[inst] + 4);
      store = axi[inst].write(BANKS_WRITE_ID, la * 64 + offset, 0, 2, BURST_INCR, beats, strobes);
      while (senses.size() <= load_step && cycle < from + 20000) begin
        @(posedge clk);
        for (; index < cmd_log[inst].size(); index++) begin
          port_cmd_t cmd = cmd_log[inst][index];
          if (cmd.bank == 1 && cmd.row == row && !cmd.pulse && stream_sense(inst, cmd.refs)) begin
            senses.push_back(cmd.cycle);
            if (senses.size() == 1) begin
              int issued = banks_stream_reads[inst].size();
              if (load_step == 0 && load_delay == 0) load = read_line(inst, 1, la);
              banks_stream_hold[inst] = 1'b0;
              while (banks_stream_reads[inst].size() == issued) @(posedge clk);
              banks_stream_hold[inst] = 1'b1;
            end
          end
        end
      end
      if (senses.size() <= load_step) begin
        report_error($sformatf("%s: no fill sense %0d of the line's row", label, load_step));
      end
      if (load == null) begin
        wait_cycles(load_delay);
        load = read_line(inst, 1, la);
      end
      axi[inst].wait_txn(load);
      banks_stream_hold[inst] = 1'b0;
      while (bank_pulses[inst][1] == pulses_before && !store.done) @(posedge clk);
      banks_stream_stop[inst] = 1'b1;
    end
  join

  // A line-buffer hit of X while J pulses and R is idle, whose latency times the load
  hit = read_line(inst, 1, la);
  axi[inst].wait_txn(hit);
  axi[inst].wait_txn(store);
  stream_reads = banks_stream_reads[inst];
  axi[inst].wait_idle();
  wait_quiet(inst);
  banks_stream_shallow[inst] = 1'b0;
  cmd_log_on[inst] = 1'b0;
  park_job_window(inst, row, from, first, last, first_pulse);
  host_enable(inst, 1'b0);
  wait_quiet(inst);
  write_reg(inst, REG_LADDER_STEPS, 0);
  host_enable(inst, 1'b1);

  // The fill's senses of X's row before the pre-read: step 0, then step 1, and no sense of the load
  senses.delete();
  foreach (cmd_log[inst][k]) begin
    port_cmd_t cmd = cmd_log[inst][k];
    if (cmd.bank != 1 || cmd.row != row || cmd.pulse || !stream_sense(inst, cmd.refs)) continue;
    if (first != 0 && cmd.cycle >= first) continue;
    senses.push_back(cmd.cycle);
    sense_refs.push_back(cmd.refs);
  end
  if (first == 0 || first_pulse == 0) begin
    report_error($sformatf("%s: no program of X seen", label));
    return;
  end
  if (senses.size() < 2 || sense_refs[0] != READ_REFS || sense_refs[1] != B2_STEP1_REFS) begin
    report_error($sformatf("%s: corner not reached: %0d senses of X's row before the pre-read, expected step 0 then step 1",
                           label, senses.size()));
    return;
  end
  if (senses.size() > 2) begin
    report_error($sformatf("%s: X's row sensed %0d times before the pre-read, expected the fill's two (the load was sensed)",
                           label, senses.size()));
  end
  step1_levels = senses[1] + sense_cycles[inst];
  accepted = banks_ps_cycle(load.start_ps);
  beat = banks_ps_cycle(load.first_beat_ps);

  // Parked during the fill: taken after the step-0 sense and before step 1's levels, so that
  // the job's entry was still partial
  if (accepted <= senses[0] || accepted > step1_levels) begin
    report_error($sformatf("%s: the load of X was accepted at %0d, not between the fill's first sense at %0d and step 1's levels at %0d, so the round does not test a parked load",
                           label, accepted, senses[0], step1_levels));
  end

  // Completed from the entry in cycle m, after step 1's levels and no later than the pre-read,
  // with m the load's first beat less the hit's latency
  if (!hit.done || hit.done_ps >= store.done_ps || banks_ps_cycle(hit.start_ps) <= first) begin
    report_error($sformatf("%s: the hit of X that times the load was not accepted while J ran", label));
  end else begin
    latency = banks_cycles(hit.start_ps, hit.first_beat_ps);
    merge = beat - latency;
    if (merge <= step1_levels || merge > first) begin
      report_error($sformatf("%s: load completed from the entry as a hit accepted at %0d, outside the cycles after step 1's levels (%0d) up to the pre-read (%0d)",
                             label, merge, step1_levels, first));
    end
  end
  if (beat >= first_pulse) begin
    report_error($sformatf("%s: load first beat at %0d, after J's first pulse at %0d", label, beat,
                           first_pulse));
  end
  expect_read(load, expected, {label, ": load of X from the entry"});
  if (store.bresp != RESP_OKAY) report_error($sformatf("%s: store BRESP %0d", label, store.bresp));
  if (senses.size() == 2 && accepted > senses[0] && accepted <= step1_levels && merge > step1_levels &&
      merge <= first && beat < first_pulse) begin
    park_from_entry++;
    cover_hit("banks.fill_merge_read");
  end

  // Bank-0 reads sensed between the fill's two senses. A bank-0 read accepted after both the
  // load and the pre-read, so after the load completed from the entry like a hit, has its first
  // beat tSENSE + 5 cycles after its handshake.
  foreach (cmd_log[inst][k]) begin
    port_cmd_t cmd = cmd_log[inst][k];
    if (cmd.bank == 0 && !cmd.pulse && stream_sense(inst, cmd.refs) && cmd.cycle > senses[0] &&
        cmd.cycle < senses[1]) begin
      stream_during++;
    end
  end
  foreach (stream_reads[k]) begin
    longint unsigned taken = banks_ps_cycle(stream_reads[k].start_ps);
    if (!stream_reads[k].done || taken <= first || taken <= accepted) continue;
    if (banks_cycles(stream_reads[k].start_ps, stream_reads[k].first_beat_ps) > sense_cycles[inst] + 5) begin
      late_stream++;
    end
  end
  if (stream_during == 0) begin
    report_error($sformatf("%s: no bank-0 read sensed between the fill's senses at %0d and %0d", label,
                           senses[0], senses[1]));
  end
  if (late_stream != 0) begin
    report_error($sformatf("%s: %0d bank-0 reads accepted after the load and the pre-read with a first beat later than tSENSE + 5",
                           label, late_stream));
  end

  // Neither the fill nor the load counts, and nothing was lent
  for (int k = 0; k < 4; k++) read_reg(inst, REG_CNT_CORR_ODD + 4 * k, counters_after[k]);
  read_reg(inst, REG_PAUSE_COUNT, counters_after[4]);
  for (int k = 0; k < 5; k++) begin
    if (counters_after[k] != counters_before[k]) begin
      report_error($sformatf("%s: counter %0d moved from %0d to %0d", label, k, counters_before[k],
                             counters_after[k]));
    end
  end
  $display("%s: fill senses at %0d and %0d, load raised at %0d and accepted at %0d, first beat %0d, hit latency %0d, entry full at %0d, pre-read %0d, first pulse %0d, %0d bank-0 reads sensed between the fill's senses",
           label, senses[0], senses[1], banks_ps_cycle(load.valid_ps), accepted, beat, latency, merge,
           first, first_pulse, stream_during);
endtask

// (d) A load of X parked under an earlier program K, X's store queued behind K, with READ_RUN_LIMIT
// 2 and up to three parked loads of other bank-1 lines ahead of it. After K two reads may pass J,
// the ready program of X, so with fewer than two ahead the load of X is sensed after K, and with
// two or more J goes first and the load completes from J's entry.
localparam int PARK_D_RUN_LIMIT = 2;
int park_d_sensed;
int park_d_from_entry;

task automatic rww_park_d_round(input int inst, input bit second_store, input int ahead);
  lzf_axi_txn job;
  lzf_axi_txn store;
  lzf_axi_txn store2;
  lzf_axi_txn load;
  lzf_axi_txn others[$];
  longint unsigned beats[$];
  bit [7:0] strobes[$];
  int lines1[$];
  int rows[$];
  longint unsigned cycles[$];
  longint unsigned x_cycles[$];
  int la;
  int row;
  int job_row;
  longint unsigned from;
  longint unsigned job_first;
  longint unsigned job_last;
  longint unsigned job_pulse;
  longint unsigned first;
  longint unsigned last;
  longint unsigned first_pulse;
  longint unsigned beat;
  bit from_entry_expected = ahead >= PARK_D_RUN_LIMIT;
  line_t expected;
  string label = $sformatf("rww_park (d) instance %0d, %0d loads ahead%s", inst, ahead,
                           second_store ? ", second store" : "");
  park_setup(inst, 0);
  write_reg(inst, REG_ARB, PARK_D_RUN_LIMIT);
  la = banks_fresh_line(inst, 1);
  row = bank_row(line_row(inst, la));
  expected = random_line();
  preload_line(inst, la, expected);
  banks_clean_lines(inst, 1, ahead, lines1);
  from = cycle;
  park_long_program(inst, job, job_row);
  for (int k = 0; k < ahead; k++) others.push_back(read_line(inst, 2 + k, lines1[k]));
  beats.push_back({$urandom, $urandom});
  strobes.push_back(8'hf0);
  store = axi[inst].write(BANKS_WRITE_ID + 1, la * 64 + 12, 0, 2, BURST_INCR, beats, strobes);
  expected[8*12+:32] = beats[0][63:32];
  wait_cycles(20);
  load = read_line(inst, 1, la);
  if (second_store) begin
    wait_cycles(30);
    beats[0] = {$urandom, $urandom};
    store2 = axi[inst].write(BANKS_WRITE_ID + 2, la * 64 + 32, 0, 2, BURST_INCR, beats, '{8'h0f});
    expected[8*32+:32] = beats[0][31:0];
  end
  axi[inst].wait_idle();
  wait_quiet(inst);
  cmd_log_on[inst] = 1'b0;
  park_job_window(inst, job_row, from, job_first, job_last, job_pulse);
  park_job_window(inst, row, from, first, last, first_pulse);
  park_read_senses(inst, 1, from, rows, cycles);
  foreach (rows[k]) if (rows[k] == row && (first == 0 || cycles[k] < first)) x_cycles.push_back(cycles[k]);
  if (job_last == 0 || first == 0 || first_pulse == 0) begin
    report_error($sformatf("%s: no program of K or of X seen", label));
    return;
  end
  if (banks_ps_cycle(load.start_ps) >= job_last) begin
    report_error($sformatf("%s: the load of X was accepted at %0d, not parked before K's last command at %0d",
                           label, banks_ps_cycle(load.start_ps), job_last));
  end
  foreach (x_cycles[k]) begin
    if (x_cycles[k] <= job_last) begin
      report_error($sformatf("%s: X's row sensed at %0d, before K's last command at %0d", label,
                             x_cycles[k], job_last));
    end
  end

  // Two senses of X's row before J's pre-read: the load's after K, then J's fill. One: the fill
  // alone, and the load completed from J's entry by the rule of (c).
  beat = banks_ps_cycle(load.first_beat_ps);
  if (x_cycles.size() == 2) begin
    park_d_sensed++;
  end else if (x_cycles.size() == 1) begin
    park_d_from_entry++;
    if (beat <= x_cycles[0] + sense_cycles[inst] || beat >= first_pulse) begin
      report_error($sformatf("%s: load completed from J's entry with its first beat at %0d, not after the fill's levels at %0d and before J's first pulse at %0d",
                             label, beat, x_cycles[0] + sense_cycles[inst], first_pulse));
    end
    if (second_store) cover_hit("banks.fill_merge_younger");
    else cover_hit("banks.fill_merge_read");
  end else begin
    report_error($sformatf("%s: X's row sensed %0d times before J's pre-read, expected the load's and the fill's or the fill's alone",
                           label, x_cycles.size()));
  end
  if (x_cycles.size() == 2 && from_entry_expected) begin
    report_error($sformatf("%s: the load of X was sensed at %0d after %0d reads had passed J, READ_RUN_LIMIT %0d",
                           label, x_cycles[0], ahead, PARK_D_RUN_LIMIT));
  end
  if (x_cycles.size() == 1 && !from_entry_expected) begin
    report_error($sformatf("%s: J was granted ahead of the load of X with %0d reads passed, READ_RUN_LIMIT %0d",
                           label, ahead, PARK_D_RUN_LIMIT));
  end
  expect_read(load, expected, {label, ": load of X"});
  if (store.bresp != RESP_OKAY) report_error($sformatf("%s: store BRESP %0d", label, store.bresp));
  if (second_store && store2.bresp != RESP_OKAY) begin
    report_error($sformatf("%s: second store BRESP %0d", label, store2.bresp));
  end
  $display("%s: K's last command at %0d, load accepted at %0d, %0d senses of X's row before J's pre-read at %0d, load first beat %0d",
           label, job_last, banks_ps_cycle(load.start_ps), x_cycles.size(), first, beat);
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
    end else begin
      cover_hit("banks.parked_host_en_clear");
    end
  end
  check_all_slverr(late);
  wait_quiet(inst);
  host_enable(inst, 1'b1);
  cmd_log_on[inst] = 1'b0;
endtask

// (e) A read of a restore's line with parked reads behind it. Software writes a REWRITE record of
// bank 1 with HOST_EN clear, as after a reset, with the saved line in bank 1's gap row and other
// levels in slot S, so that the restore pulses. At the restore's pre-read come a read of S's line,
// three reads of other bank-1 lines and a bank-0 stream.
task automatic rww_park_e(input int inst);
  lzf_axi_txn held;
  lzf_axi_txn others[$];
  lzf_axi_txn stream_reads[$];
  int lines1[$];
  int lines0[$];
  int rows[$];
  longint unsigned cycles[$];
  int la;
  int slot;
  int gap_row;
  int fmt;
  int seq_before;
  int seq_after;
  int index = 0;
  int bank0_accepted = 0;
  longint unsigned from;
  longint unsigned preread = 0;
  longint unsigned first = 0;
  longint unsigned last = 0;
  longint unsigned held_sense = 0;
  longint unsigned other_senses[3];
  line_t data;
  levels_t levels;
  string label = $sformatf("rww_park (e) instance %0d", inst);
  park_setup(inst, 4);
  banks_clean_lines(inst, 1, 3, lines1);
  banks_clean_lines(inst, 0, 16, lines0);
  la = banks_fresh_line(inst, 1);
  host_enable(inst, 1'b0);
  wait_quiet(inst);
  data = random_line();
  preload_line(inst, la, data);
  fmt = line_fmt(inst, la);
  slot = bank_row(line_row(inst, la));
  gap_row = lzf_txn_slot_row_bank(inst, 1, b2_model_reg(inst, B2_REG_GAP1));
  lzf_ref_encode(data, 8'h00, 1'(fmt), levels);
  mac_poke(inst, tb_row(1, gap_row), levels);
  lzf_ref_encode(random_line(), 8'h00, 1'(fmt), levels);
  mac_poke(inst, tb_row(1, slot), levels);
  read_reg(inst, REG_MAP_SEQ, seq_before);
  write_reg(inst, REG_REWRITE, B2_REWRITE_VALID | B2_REWRITE_BANK | slot);
  cmd_log[inst].delete();
  from = cycle;
  host_enable(inst, 1'b1);

  // The restore's pre-read
  while (preread == 0 && cycle < from + 20000) begin
    @(posedge clk);
    for (; index < cmd_log[inst].size(); index++) begin
      port_cmd_t cmd = cmd_log[inst][index];
      if (cmd.bank == 1 && cmd.row == slot && !cmd.pulse && cmd.refs == verify_lo[inst]) begin
        preread = cmd.cycle;
        break;
      end
    end
  end
  if (preread == 0) begin
    report_error($sformatf("%s: no pre-read of slot %0d", label, slot));
    return;
  end
  held = read_line(inst, 1, la);
  for (int k = 0; k < 3; k++) others.push_back(read_line(inst, 2 + k, lines1[k]));
  banks_stream_stop[inst] = 1'b0;
  banks_stream_hold[inst] = 1'b0;
  banks_stream_reads[inst].delete();
  fork
    banks_stream(inst, 0, lines0);
    begin
      axi[inst].wait_txn(held);
      foreach (others[k]) axi[inst].wait_txn(others[k]);
      banks_stream_stop[inst] = 1'b1;
    end
  join
  stream_reads = banks_stream_reads[inst];
  axi[inst].wait_idle();
  wait_quiet(inst);
  cmd_log_on[inst] = 1'b0;

  // The restore's commands on slot S, and the reads of bank 1 sensed around them
  foreach (cmd_log[inst][k]) begin
    port_cmd_t cmd = cmd_log[inst][k];
    if (cmd.bank != 1 || cmd.row != slot || (!cmd.pulse && stream_sense(inst, cmd.refs))) continue;
    if (first == 0) first = cmd.cycle;
    last = cmd.cycle;
  end
  park_read_senses(inst, 1, from, rows, cycles);
  foreach (other_senses[k]) other_senses[k] = 0;
  foreach (rows[k]) begin
    if (rows[k] == slot && cycles[k] > first && cycles[k] < last) begin
      report_error($sformatf("%s: slot %0d sensed at %0d, inside the restore (%0d to %0d)", label,
                             slot, cycles[k], first, last));
    end
    if (rows[k] == slot && cycles[k] > last && held_sense == 0) begin
      held_sense = cycles[k];
      if (cmd_log_refs(inst, 1, slot, cycles[k]) != READ_REFS) begin
        report_error($sformatf("%s: the held read sensed slot %0d with other references than step 0",
                               label, slot));
      end
    end
    for (int n = 0; n < 3; n++) begin
      if (rows[k] == bank_row(line_row(inst, lines1[n])) && other_senses[n] == 0) begin
        other_senses[n] = cycles[k];
      end
    end
  end
  if (held_sense == 0) report_error($sformatf("%s: the held read was not sensed after the restore", label));
  if (banks_ps_cycle(held.start_ps) >= last) begin
    report_error($sformatf("%s: the read of S's line was accepted at %0d, not parked before the restore's last command at %0d",
                           label, banks_ps_cycle(held.start_ps), last));
  end
  expect_read(held, data, {label, ": read of the restore's line"});
  for (int n = 0; n < 3; n++) begin
    if (other_senses[n] <= first || other_senses[n] >= last) begin
      report_error($sformatf("%s: bank-1 read %0d behind the held one sensed at %0d, not lent inside the restore (%0d to %0d)",
                             label, n + 1, other_senses[n], first, last));
    end
    if (n > 0 && other_senses[n] <= other_senses[n-1]) begin
      report_error($sformatf("%s: bank-1 read %0d lent at %0d, before read %0d at %0d", label, n + 1,
                             other_senses[n], n, other_senses[n-1]));
    end
  end
  foreach (stream_reads[k]) begin
    if (banks_ps_cycle(stream_reads[k].start_ps) < last) bank0_accepted++;
  end
  if (bank0_accepted == 0) report_error($sformatf("%s: no bank-0 read accepted during the restore", label));
  if (banks_worst(stream_reads, 1'b0) > sense_cycles[inst] + 5) begin
    report_error($sformatf("%s: bank-0 first beat %0d cycles after the handshake, limit %0d", label,
                           banks_worst(stream_reads, 1'b0), sense_cycles[inst] + 5));
  end
  b2_expect(inst, REG_REWRITE, B2_REWRITE_VALID, 0, {label, ": REWRITE.VALID after the restore"});
  read_reg(inst, REG_MAP_SEQ, seq_after);
  if (((seq_after - seq_before) & 'hffff) != 1) begin
    report_error($sformatf("%s: MAP_SEQ from %0d to %0d, expected one change", label, seq_before, seq_after));
  end
  b2_adopt_map(inst);
  if (held_sense != 0 && other_senses[0] > first && other_senses[0] < last) cover_hit("banks.restore_line_parked");
  $display("%s: restore of slot %0d from %0d to %0d, reads behind the held one lent at %0d %0d %0d, held read sensed at %0d, %0d bank-0 reads accepted during the restore",
           label, slot, first, last, other_senses[0], other_senses[1], other_senses[2], held_sense,
           bank0_accepted);
endtask

// References of the sense of a bank row taken in a cycle
function automatic ref_set_t cmd_log_refs(input int inst, input int bank, input int row,
                                          input longint unsigned at);
  foreach (cmd_log[inst][k]) begin
    if (cmd_log[inst][k].cycle == at && cmd_log[inst][k].bank == bank && cmd_log[inst][k].row == row &&
        !cmd_log[inst][k].pulse) begin
      return cmd_log[inst][k].refs;
    end
  end
  return '{r2: 6'd0, r1: 6'd0, r0: 6'd0};
endfunction

// (f) A retry of bank-1 line X pending when X's program starts, and a retry of an aged bank-1 line
// Y due behind it. X has two odd-bit errors, and its write arrives two cycles after its handshake,
// so that X's program is granted while X's decode is still running at tSENSE 15. Y's first sense
// fails and its sense with r1 raised by 5 decodes it.
task automatic rww_park_f(input int inst);
  lzf_axi_txn read_x;
  lzf_axi_txn read_y;
  lzf_axi_txn write_x;
  int x;
  int y;
  int row_x;
  int row_y;
  int ahead = 0;
  int during = 0;
  longint unsigned from;
  longint unsigned first = 0;
  longint unsigned last = 0;
  longint unsigned y_step1 = 0;
  longint unsigned x_after = 0;
  ref_set_t x_after_refs;
  line_t data_x = random_line();
  line_t data_y;
  string label = $sformatf("rww_park (f) instance %0d", inst);
  park_setup(inst, 4);
  host_enable(inst, 1'b0);
  wait_quiet(inst);
  mac_set_timing(inst, 15, 4, 24, 8);
  write_reg(inst, REG_LADDER_STEPS, 1);
  write_reg(inst, REG_LADDER0, 5 << 8);
  mac_set_drift(inst, 0.11, 0.0, 1.0);
  host_enable(inst, 1'b1);
  x = banks_fresh_line(inst, 1);
  y = banks_fresh_line(inst, 1);
  row_x = bank_row(line_row(inst, x));
  row_y = bank_row(line_row(inst, y));
  preload_line(inst, x, random_line());
  damage_line(inst, x, 2, 0);
  lzf_txn_mark_bad(inst, x, now_ps());
  if (!b2_aged_line(inst, y, data_y)) report_error({label, ": set-up: no aged line"});
  cmd_log[inst].delete();
  from = cycle;
  read_x = read_line(inst, 1, x);
  read_y = read_line(inst, 2, y);
  while (read_x.handle < 0) @(posedge clk);
  wait_cycles(2);
  write_x = write_line(inst, BANKS_WRITE_ID, x, data_x);
  write_x.w_early = 1'b1;
  axi[inst].wait_idle();
  wait_quiet(inst);
  cmd_log_on[inst] = 1'b0;

  foreach (cmd_log[inst][k]) begin
    port_cmd_t cmd = cmd_log[inst][k];
    if (cmd.bank != 1 || cmd.row != row_x || (!cmd.pulse && stream_sense(inst, cmd.refs))) continue;
    if (first == 0) first = cmd.cycle;
    last = cmd.cycle;
  end
  foreach (cmd_log[inst][k]) begin
    port_cmd_t cmd = cmd_log[inst][k];
    if (cmd.bank != 1 || cmd.pulse || !stream_sense(inst, cmd.refs)) continue;
    if (cmd.row == row_x) begin
      if (cmd.cycle < first) ahead++;
      else if (cmd.cycle < last) during++;
      else if (x_after == 0) begin
        x_after = cmd.cycle;
        x_after_refs = cmd.refs;
      end
    end
    if (cmd.row == row_y && cmd.refs == B2_STEP1_REFS && cmd.cycle > first && cmd.cycle < last) begin
      y_step1 = cmd.cycle;
    end
  end
  if (first == 0) begin
    report_error({label, ": no program of X seen"});
    return;
  end
  if (ahead != 1) begin
    report_error($sformatf("%s: corner not reached: X's row sensed %0d times before its program, expected the first attempt alone",
                           label, ahead));
  end
  if (during != 0) report_error($sformatf("%s: X's row sensed %0d times inside its program", label, during));
  if (x_after == 0) report_error({label, ": no retry of X after its program"});
  else if (x_after_refs != READ_REFS) report_error({label, ": X's retry after the program not at step 0"});
  if (y_step1 == 0) begin
    report_error($sformatf("%s: Y's step-1 sense not lent inside X's program (%0d to %0d)", label,
                           first, last));
  end else if (ahead == 1) begin
    cover_hit("banks.retry_passes_held_retry");
  end
  expect_read(read_x, data_x, {label, ": read of X"});
  expect_read(read_y, data_y, {label, ": read of Y"});
  if (write_x.bresp != RESP_OKAY) report_error($sformatf("%s: write of X BRESP %0d", label, write_x.bresp));
  $display("%s: X's program from %0d to %0d, X sensed %0d times before it and again at %0d, Y's step 1 lent at %0d",
           label, first, last, ahead, x_after, y_step1);

  // Y back to a fresh row, so that the end-of-test scan reads it at step 0
  preload_line(inst, y, data_y);
  mac_set_age(inst, line_row(inst, y), 0.0);
  host_enable(inst, 1'b0);
  wait_quiet(inst);
  write_reg(inst, REG_LADDER_STEPS, 0);
  host_enable(inst, 1'b1);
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
  rww_park_c_ladder(0, 0, 0);
  rww_park_c_ladder(1, 0, 7);
  rww_park_c_ladder(0, 1, 0);
  rww_park_c_ladder(1, 1, 3);
  rww_park_c_round(0, 0, 1'b0, 1'b0, 1'b1);
  $display("rww_park (c): %0d loads completed from the entry, %0d sensed ahead of the fill",
           park_from_entry, park_sensed_ahead);
  if (park_from_entry == 0) report_error("rww_park (c): no load completed from the program's entry");
  park_d_sensed = 0;
  park_d_from_entry = 0;
  for (int round = 0; round < 8; round++) rww_park_d_round(round % 2, round >= 4, round % 4);
  $display("rww_park (d): %0d loads sensed after K, %0d completed from J's entry", park_d_sensed,
           park_d_from_entry);
  if (park_d_sensed == 0) report_error("rww_park (d): no load sensed after K");
  if (park_d_from_entry == 0) report_error("rww_park (d): no load completed from J's entry");
  rww_park_e(1);
  rww_park_f(0);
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
