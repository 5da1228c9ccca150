// Top-level flip engine and retirement tests, included in tb_top

import "DPI-C" function void lzf_flip_expect(
  input bit [511:0] data,
  input int fmt,
  input bit [291:0] stuck,
  input bit [583:0] stuck_levels,
  output int flags,
  output int odd_bits,
  output int even_bits,
  output int ties
);

localparam int REG_RESID_STATUS = 'h418;
localparam int REG_RESID_POP = 'h41c;
localparam int REG_RESID_TOTAL_ODD = 'h420;
localparam int REG_RESID_TOTAL_EVEN = 'h424;
localparam int RETIRE_VALID = 32'h8000_0000;
localparam int STATUS_MAP_HOLD = 'h2;

// Stuck cells injected by these tests, per instance and row
cell_mask_t flip_stuck_mask[INSTANCES][int];
levels_t flip_stuck_levels[INSTANCES][int];
int flip_flag_checks;

function automatic void flip_stick(input int inst, input int row, input int cell_index,
                                   input int level);
  if (level < 0 || level > 3) report_error($sformatf("stuck level %0d out of range", level));
  if (inst == 0) g_inst[0].u_macro.set_stuck(row, cell_index, level);
  else g_inst[1].u_macro.set_stuck(row, cell_index, level);
  if (!flip_stuck_mask[inst].exists(row)) begin
    flip_stuck_mask[inst][row] = '0;
    flip_stuck_levels[inst][row] = '0;
  end
  flip_stuck_mask[inst][row][cell_index] = 1'b1;
  flip_stuck_levels[inst][row][2*cell_index+:2] = 2'(level);
  stuck_injected[inst] = 1'b1;
endfunction

function automatic void flip_release(input int inst, input int row);
  if (!flip_stuck_mask[inst].exists(row)) return;
  for (int cell_index = 0; cell_index < CELLS; cell_index++) begin
    if (!flip_stuck_mask[inst][row][cell_index]) continue;
    if (inst == 0) g_inst[0].u_macro.set_stuck(row, cell_index, -1);
    else g_inst[1].u_macro.set_stuck(row, cell_index, -1);
  end
  flip_stuck_mask[inst].delete(row);
  flip_stuck_levels[inst].delete(row);
endfunction

function automatic bit flip_is_stuck(input int inst, input int row, input int cell_index);
  return flip_stuck_mask[inst].exists(row) && flip_stuck_mask[inst][row][cell_index];
endfunction

// Flags and residual counts a program of data into the row must end with
function automatic void flip_expect(input int inst, input int row, input line_t data,
                                    input int fmt, output int flags, output int odd_bits,
                                    output int even_bits, output int ties);
  bit [291:0] mask = '0;
  bit [583:0] levels = '0;
  if (flip_stuck_mask[inst].exists(row)) begin
    mask = flip_stuck_mask[inst][row];
    levels = flip_stuck_levels[inst][row];
  end
  lzf_flip_expect(data, fmt, mask, levels, flags, odd_bits, even_bits, ties);
endfunction

function automatic bit within_code(input int fmt, input int odd_bits, input int even_bits);
  return odd_bits <= 1 && even_bits <= (fmt != 0 ? 4 : 2);
endfunction

// End-of-test scan: a row with injected stuck cells holds the flags that the
// rule gives for the line's data
function automatic void flip_scan_check(input int inst, input int la, input int row,
                                        input int fmt, input bit [511:0] expected,
                                        input bit [63:0] known, input bit [7:0] flags);
  int want;
  int odd_bits;
  int even_bits;
  int ties;
  if (!flip_stuck_mask[inst].exists(row) || known != '1) return;
  flip_expect(inst, row, expected, fmt, want, odd_bits, even_bits, ties);
  flip_flag_checks++;
  if (flags != 8'(want)) begin
    report_error($sformatf("instance %0d: line 0x%04x at row %0d stored with flags 0x%02x, expected 0x%02x",
                           inst, la, row, flags, want));
  end
endfunction

// Line stored as a program would leave it, with the flags of the rule
function automatic void flip_preload(input int inst, input int la, input line_t data);
  levels_t levels;
  int flags;
  int odd_bits;
  int even_bits;
  int ties;
  int row = line_row(inst, la);
  int fmt = line_fmt(inst, la);
  flip_expect(inst, row, data, fmt, flags, odd_bits, even_bits, ties);
  lzf_ref_encode(data, 8'(flags), 1'(fmt), levels);
  mac_poke(inst, row, levels);
  lzf_txn_preload(inst, la, data, fmt, now_ps());
endfunction

function automatic int unsigned cell_pulses(input int inst, input int row, input int cell_index);
  if (inst == 0) return g_inst[0].u_macro.pulses(row, cell_index);
  return g_inst[1].u_macro.pulses(row, cell_index);
endfunction

// Residual log entries: RESID_POP fields
typedef struct {
  int la;
  int flags;
  int odd_bits;
  int even_bits;
} resid_entry_t;

function automatic resid_entry_t resid_unpack(input int value);
  resid_entry_t entry;
  entry.la = value & 'h7fff;
  entry.flags = (value >> 16) & 'hff;
  entry.odd_bits = (value >> 24) & 'hf;
  entry.even_bits = (value >> 28) & 'hf;
  return entry;
endfunction

function automatic bit resid_equal(input resid_entry_t a, input resid_entry_t b);
  return a.la == b.la && a.flags == b.flags && a.odd_bits == b.odd_bits &&
         a.even_bits == b.even_bits;
endfunction

function automatic string resid_text(input resid_entry_t entry);
  return $sformatf("line 0x%04x flips 0x%02x odd %0d even %0d", entry.la, entry.flags,
                   entry.odd_bits, entry.even_bits);
endfunction

// Pops every entry of the residual log. During traffic a new entry can come
// in after the last pop, so the log is checked empty only when quiet.
task automatic resid_drain(input int inst, output resid_entry_t entries[$],
                           input bit quiet = 1'b1);
  int status;
  int value;
  entries.delete();
  read_reg(inst, REG_RESID_STATUS, status);
  if ((status & 'h100) != 0) report_error($sformatf("instance %0d: residual log overflow", inst));
  for (int k = 0; k < (status & 'hf); k++) begin
    read_reg(inst, REG_RESID_POP, value);
    entries.push_back(resid_unpack(value));
  end
  if (quiet) begin
    expect_reg(inst, REG_RESID_STATUS, 'h10f, 0, "residual log empty after its entries were popped");
  end
endtask

// Checks that need the RTL's map registers after a hardware change
task automatic expect_map(input int inst, input int spare_ptr, input int map_seq,
                          input string what);
  lzf_txn_map_hw_changed(inst);
  expect_reg(inst, REG_SPARE_PTR, -1, spare_ptr, {what, ": SPARE_PTR"});
  expect_reg(inst, REG_MAP_SEQ, -1, map_seq, {what, ": MAP_SEQ"});
endtask

task automatic expect_retire(input int inst, input int entry, input int value, input string what);
  lzf_txn_map_hw_changed(inst);
  expect_reg(inst, REG_RETIRE0 + 4 * entry, -1, value, $sformatf("%s: RETIRE%0d", what, entry));
endtask

function automatic int retire_value(input int spare, input int slot);
  return RETIRE_VALID | (spare << 16) | slot;
endfunction

// Spare rows that got a pulse
function automatic string pulsed_spares(input int inst);
  string text = "";
  foreach (row_pulses[inst][row]) if (row >= SPARE_BASE) text = {text, $sformatf(" %0d", row - SPARE_BASE)};
  return text;
endfunction

function automatic void expect_spare_pulses(input int inst, input int spares[$], input string what);
  foreach (row_pulses[inst][row]) begin
    if (row >= SPARE_BASE && !((row - SPARE_BASE) inside {spares})) begin
      report_error($sformatf("%s: pulse on spare %0d (spares pulsed:%s)", what, row - SPARE_BASE,
                             pulsed_spares(inst)));
    end
  end
  foreach (spares[k]) begin
    if (!row_pulses[inst].exists(SPARE_BASE + spares[k])) begin
      report_error($sformatf("%s: no pulse on spare %0d (spares pulsed:%s)", what, spares[k],
                             pulsed_spares(inst)));
    end
  end
endfunction

// Stuck cells with a wrong odd bit and a right even bit for the data, which
// no flip can help
function automatic void stick_wrong_odd(input int inst, input int row, input line_t data,
                                        input int fmt, input int count);
  levels_t target;
  int cell_index;
  lzf_ref_encode(data, 8'h00, 1'(fmt), target);
  for (int k = 0; k < count; k++) begin
    do cell_index = $urandom % DATA_CELLS; while (flip_is_stuck(inst, row, cell_index));
    flip_stick(inst, row, cell_index, int'(target[2*cell_index+:2] ^ 2'b11));
  end
endfunction

// Stuck data cells with right odd bits that leave exactly even_bits wrong
// even bits after the flips and none wrong odd bit
function automatic void stick_even_residual(input int inst, input int row, input line_t data,
                                            input int fmt, input int even_bits);
  levels_t target;
  bit [291:0] mask;
  bit [583:0] levels;
  int flags;
  int odd_seen;
  int even_seen;
  int ties;
  int cell_index;
  lzf_ref_encode(data, 8'h00, 1'(fmt), target);
  for (int attempt = 0; attempt < 10000; attempt++) begin
    mask = '0;
    levels = '0;
    for (int k = 0; k < even_bits + 3; k++) begin
      cell_index = 32 * ($urandom % 2) + $urandom % 32;
      mask[cell_index] = 1'b1;
      levels[2*cell_index+1] = target[2*cell_index+1];
      levels[2*cell_index] = target[2*cell_index+1] ^ 1'($urandom);
    end
    lzf_flip_expect(data, fmt, mask, levels, flags, odd_seen, even_seen, ties);
    if (odd_seen == 0 && even_seen == even_bits) begin
      for (int c = 0; c < CELLS; c++) if (mask[c]) flip_stick(inst, row, c, int'(levels[2*c+:2]));
      return;
    end
  end
  report_error($sformatf("no stuck-cell set found for %0d even residual bits", even_bits));
endfunction

task automatic wait_write(input int inst, input lzf_axi_txn txn, input int expected_resp,
                          input string what);
  axi[inst].wait_txn(txn);
  if (!txn.done) return;
  if (txn.bresp != expected_resp) begin
    report_error($sformatf("%s: B response %0d, expected %0d", what, txn.bresp, expected_resp));
  end
endtask

task automatic read_expect(input int inst, input int id, input int la, input line_t data,
                           input string what);
  lzf_axi_txn txn = read_line(inst, id, la);
  axi[inst].wait_txn(txn);
  expect_read(txn, data, what);
endtask

// Senses of one row so far
task automatic senses_of_row(input int inst, input int row, output int unsigned count);
  count = row_senses[inst].exists(row) ? row_senses[inst][row] : 0;
endtask

// Waits until the irq line rises, with a limit
task automatic wait_irq(input int inst, input int limit, input string what);
  int waited = 0;
  while (irq[inst] !== 1'b1 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (irq[inst] !== 1'b1) report_error($sformatf("%s: no interrupt in %0d cycles", what, limit));
endtask

// flip_visible_invisible: one visible and one invisible stuck cell in one even
// subblock. The visible cell has a wrong even bit, so the subblock is flipped,
// which fixes it and turns the invisible one wrong: one residual even bit,
// within RETIRE_EVEN. The new data equal the preloaded line inside the
// subblock, so its good cells are pulsed only by the second write.
task automatic flip_visible_invisible(input int inst, input int la, input int subblock);
  line_t old_data = random_line();
  line_t data = random_line();
  line_t decoded;
  levels_t target;
  levels_t levels;
  lzf_axi_txn txn;
  int row = line_row(inst, la);
  int fmt = line_fmt(inst, la);
  int visible;
  int invisible;
  int flags;
  int odd_bits;
  int even_bits;
  int ties;
  int odd_status;
  int even_status;
  int even_corrected;
  int unpulsed = 0;
  bit decoded_fmt;
  bit [7:0] decoded_flags;
  resid_entry_t entries[$];
  string what = $sformatf("instance %0d flip_visible_invisible", inst);

  data[64*subblock+:64] = old_data[64*subblock+:64];
  preload_line(inst, la, old_data);
  lzf_ref_encode(data, 8'h00, 1'(fmt), target);
  visible = 32 * subblock + $urandom % 32;
  do invisible = 32 * subblock + $urandom % 32; while (invisible == visible);
  flip_stick(inst, row, visible, int'(target[2*visible+:2] ^ 2'b01));
  flip_stick(inst, row, invisible, int'(target[2*invisible+:2]));

  // The rule, worked by hand: one wrong even bit against none after the flip
  flip_expect(inst, row, data, fmt, flags, odd_bits, even_bits, ties);
  if (flags != 1 << subblock || odd_bits != 0 || even_bits != 1) begin
    report_error($sformatf("%s: flip model gives flags 0x%02x odd %0d even %0d", what, flags,
                           odd_bits, even_bits));
  end

  write_reg(inst, REG_IRQ_ENABLE, 'h1ff);
  txn = write_line(inst, 0, la, data);
  wait_write(inst, txn, RESP_OKAY, what);
  wait_quiet(inst);

  // Flags and data as stored, through the reference decoder
  levels = mac_peek(inst, row);
  lzf_ref_decode(levels, 1'(fmt), decoded, odd_status, even_status, even_corrected, decoded_fmt,
                 decoded_flags);
  if (decoded_flags != 8'(flags)) begin
    report_error($sformatf("%s: row %0d stored with flags 0x%02x, expected 0x%02x", what, row,
                           decoded_flags, flags));
  end
  if (odd_status != REF_CLEAN || even_status != REF_CORR || even_corrected != 1 ||
      decoded != data) begin
    report_error($sformatf("%s: row %0d decodes with status %0d/%0d, %0d even bits, data %s", what,
                           row, odd_status, even_status, even_corrected,
                           decoded == data ? "right" : "wrong"));
  end

  // Second write: every good cell of the subblock was pulsed
  for (int c = 32 * subblock; c < 32 * subblock + 32; c++) begin
    if (c != visible && c != invisible && cell_pulses(inst, row, c) == 0) unpulsed++;
  end
  if (unpulsed != 0) begin
    report_error($sformatf("%s: %0d good cells of subblock %0d never pulsed, so no second write",
                           what, unpulsed, subblock));
  end

  // Residual log, totals and the RESIDUAL cause
  expect_reg(inst, REG_RESID_STATUS, 'h10f, 1, {what, ": RESID_STATUS"});
  resid_drain(inst, entries);
  if (entries.size() != 1 || entries[0].la != la || entries[0].flags != flags ||
      entries[0].odd_bits != 0 || entries[0].even_bits != 1) begin
    report_error($sformatf("%s: %0d residual log entries, first %s, expected line 0x%04x flips 0x%02x odd 0 even 1",
                           what, entries.size(), entries.size() ? resid_text(entries[0]) : "none",
                           la, flags));
  end
  expect_reg(inst, REG_RESID_POP, -1, 0, {what, ": RESID_POP of the empty log"});
  expect_reg(inst, REG_RESID_TOTAL_ODD, -1, 0, {what, ": RESID_TOTAL_ODD"});
  expect_reg(inst, REG_RESID_TOTAL_EVEN, -1, 1, {what, ": RESID_TOTAL_EVEN"});
  expect_reg(inst, REG_IRQ_STATUS, 'h1ff, 1 << IRQ_RESIDUAL, {what, ": RESIDUAL alone"});
  expect_reg(inst, REG_MAP_SEQ, -1, 0, {what, ": MAP_SEQ"});
  expect_reg(inst, REG_SPARE_PTR, -1, 0, {what, ": SPARE_PTR"});
  if (irq[inst] !== 1'b1) report_error({what, ": irq low with RESIDUAL set and enabled"});
  write_reg(inst, REG_IRQ_STATUS, 1 << IRQ_RESIDUAL);
  expect_reg(inst, REG_IRQ_STATUS, 'h1ff, 0, {what, ": RESIDUAL cleared"});
  if (irq[inst] !== 1'b0) report_error({what, ": irq high after the cause was cleared"});

  // Every later read returns the data
  read_expect(inst, 1, la, data, {what, ": whole-line read"});
  for (int k = 0; k < 12; k++) begin
    txn = random_read(inst, 2 + k % 4, la, k % 3 == 0);
    axi[inst].wait_txn(txn);
    expect_read(txn, data, {what, ": random read"});
  end
  wait_cycles(2000);
  read_expect(inst, 3, la, data, {what, ": read 2,000 cycles later"});
endtask

task automatic test_flip_visible_invisible();
  // Instance 1 writes its line into a t=4 region
  write_reg(1, REG_REGION0 + 4 * 2, 1);
  bring_up(0);
  bring_up(1);
  fork
    flip_visible_invisible(0, 'h123, $urandom % 8);
    flip_visible_invisible(1, 'h8a5, $urandom % 8);
  join
endtask

// flip_random: rows with random stuck-cell maps (one to four stuck cells in
// some subblocks, at every level, and some in the check and pad cells) under
// random traffic. The data written keep the odd bit of most stuck data cells
// right, and are drawn again until the program stays within the code, so
// every write is acknowledged OKAY and the reference model knows every line.
// The residual log is popped during the traffic and matched per line.
typedef struct {
  lzf_axi_txn txn;
  int la;
  line_t data;
  int flags;
  int odd_bits;
  int even_bits;
  int ties;
} flip_program_t;

cell_mask_t flip_forced[INSTANCES][int];
line_t flip_shadow[INSTANCES][int];
bit flip_open[INSTANCES][int];
flip_program_t flip_pending[INSTANCES][$];
resid_entry_t flip_resid_expected[INSTANCES][$];
longint flip_total_odd[INSTANCES];
longint flip_total_even[INSTANCES];
int flip_programs[INSTANCES];
int flip_flipped[INSTANCES];
int flip_tied[INSTANCES];
int flip_residual_programs[INSTANCES];
int flip_resid_matched[INSTANCES];
bit flip_stop[INSTANCES];

function automatic line_t flip_constrained_line(input int inst, input int row);
  line_t data = random_line();
  if (flip_forced[inst].exists(row)) begin
    for (int c = 0; c < DATA_CELLS; c++) begin
      if (flip_forced[inst][row][c]) data[2*c+1] = flip_stuck_levels[inst][row][2*c+1];
    end
  end
  return data;
endfunction

// A random stuck-cell map for a row and line data that fit it
function automatic bit flip_random_map(input int inst, input int row, input int fmt,
                                       output line_t data);
  int flags;
  int odd_bits;
  int even_bits;
  int ties;
  int cell_index;
  int stuck_cells[$];
  for (int attempt = 0; attempt < 30; attempt++) begin
    flip_release(inst, row);
    flip_forced[inst][row] = '0;
    stuck_cells.delete();
    for (int subblock = 0; subblock < 8; subblock++) begin
      if ($urandom % 100 >= 60) continue;
      for (int k = 0; k <= $urandom % 4; k++) begin
        cell_index = 32 * subblock + $urandom % 32;
        if (flip_is_stuck(inst, row, cell_index)) continue;
        flip_stick(inst, row, cell_index, $urandom % 4);
        flip_forced[inst][row][cell_index] = 1'b1;
        stuck_cells.push_back(cell_index);
      end
    end

    // Up to two data cells whose odd bit the data do not follow, and a
    // stuck cell among the flags, format, check and pad cells
    for (int k = $urandom % 3; k > 0 && stuck_cells.size() > 0; k--) begin
      flip_forced[inst][row][stuck_cells[$urandom%stuck_cells.size()]] = 1'b0;
    end
    if ($urandom % 2 == 0) begin
      cell_index = DATA_CELLS + $urandom % (CELLS - DATA_CELLS);
      flip_stick(inst, row, cell_index, $urandom % 4);
    end
    if (!flip_stuck_mask[inst].exists(row)) continue;

    for (int tries = 0; tries < 500; tries++) begin
      data = flip_constrained_line(inst, row);
      flip_expect(inst, row, data, fmt, flags, odd_bits, even_bits, ties);
      if (within_code(fmt, odd_bits, even_bits)) return 1'b1;
    end
  end
  flip_release(inst, row);
  flip_forced[inst].delete(row);
  return 1'b0;
endfunction

// One write to a line with no write open: a random burst whose merged line
// stays within the code
task automatic flip_write(input int inst, input int la);
  int addr;
  int len;
  int size;
  int burst;
  int low;
  int high;
  int flags;
  int odd_bits;
  int even_bits;
  int ties;
  int row = line_row(inst, la);
  int fmt = line_fmt(inst, la);
  bit full = $urandom % 3 == 0;
  bit [7:0] strobes[$];
  lzf_axi_txn probe = new();
  lzf_axi_txn txn;
  line_t data;
  line_t merged;
  flip_program_t job;

  lzf_axi_master::random_burst(la, full, addr, len, size, burst);
  lzf_axi_master::random_strobes(addr, len, size, burst, !full && ($urandom % 4 == 0), strobes);
  probe.addr = addr;
  probe.len = len;
  probe.size = size;
  probe.burst = burst;
  probe.strb = strobes;
  for (int tries = 0; tries < 500; tries++) begin
    data = flip_constrained_line(inst, row);
    probe.data.delete();
    for (int beat = 0; beat <= len; beat++) begin
      void'(lzf_txn_beat_range(addr, len, size, burst, beat, low, high));
      probe.data.push_back(data[64*(low/8)+:64]);
    end
    merged = apply_write(flip_shadow[inst][la], probe);
    flip_expect(inst, row, merged, fmt, flags, odd_bits, even_bits, ties);
    if (!within_code(fmt, odd_bits, even_bits)) continue;

    txn = axi[inst].write(random_id(), addr, len, size, burst, probe.data, strobes);
    if ($urandom % 3 == 0) txn.w_delay = $urandom % 12;
    if ($urandom % 3 == 0) txn.w_early = 1'b1;
    if ($urandom % 4 == 0) txn.w_gap = 1 + $urandom % 3;
    job.txn = txn;
    job.la = la;
    job.data = merged;
    job.flags = flags;
    job.odd_bits = odd_bits;
    job.even_bits = even_bits;
    job.ties = ties;
    flip_pending[inst].push_back(job);
    flip_open[inst][la] = 1'b1;
    if (odd_bits + even_bits > 0) begin
      resid_entry_t entry;
      entry.la = la;
      entry.flags = flags;
      entry.odd_bits = odd_bits;
      entry.even_bits = even_bits;
      flip_resid_expected[inst].push_back(entry);
    end
    return;
  end
endtask

// Writes that completed: the line holds the merged data from now on
function automatic void flip_collect(input int inst);
  for (int k = flip_pending[inst].size() - 1; k >= 0; k--) begin
    flip_program_t job = flip_pending[inst][k];
    if (!job.txn.done && !job.txn.aborted) continue;
    if (job.txn.done && job.txn.bresp == RESP_OKAY) begin
      flip_shadow[inst][job.la] = job.data;
      flip_total_odd[inst] += job.odd_bits;
      flip_total_even[inst] += job.even_bits;
      flip_programs[inst]++;
      if (job.odd_bits + job.even_bits > 0) flip_residual_programs[inst]++;
      if (job.flags != 0) flip_flipped[inst]++;
      if (job.ties != 0) flip_tied[inst]++;
    end
    flip_open[inst][job.la] = 1'b0;
    flip_pending[inst].delete(k);
  end
endfunction

// Each popped entry is the oldest expected one of its line
task automatic flip_match_resid(input int inst, input bit quiet);
  resid_entry_t entries[$];
  bit found;
  resid_drain(inst, entries, quiet);
  foreach (entries[k]) begin
    found = 1'b0;
    foreach (flip_resid_expected[inst][m]) begin
      if (flip_resid_expected[inst][m].la != entries[k].la) continue;
      found = 1'b1;
      if (!resid_equal(flip_resid_expected[inst][m], entries[k])) begin
        report_error($sformatf("instance %0d: residual log entry %s, expected %s", inst,
                               resid_text(entries[k]), resid_text(flip_resid_expected[inst][m])));
      end
      flip_resid_expected[inst].delete(m);
      break;
    end
    if (!found) begin
      report_error($sformatf("instance %0d: residual log entry %s for no program with residuals",
                             inst, resid_text(entries[k])));
    end else begin
      flip_resid_matched[inst]++;
    end
  end
endtask

task automatic flip_resid_poller(input int inst);
  while (!flip_stop[inst]) begin
    wait_cycles(150);
    flip_match_resid(inst, 1'b0);
  end
endtask

task automatic flip_random_instance(input int inst, input int ops);
  int lines[$];
  int la;
  int row;
  int fmt;
  int value;
  int stuck_rows = 0;
  line_t data;
  lzf_axi_txn txn;

  // Limits at what the code corrects, so no program retires its row
  write_reg(inst, REG_PV_LIMITS, 'h0844 | (1 << 12) | (4 << 16));
  write_reg(inst, REG_REGION0 + 4 * 1, 1);
  write_reg(inst, REG_IRQ_ENABLE, 'h1ff);
  for (int k = 0; k < 12; k++) begin
    la = (k % 2 == 0 ? 'h100 : 'h500) + 17 * k + inst;
    lines.push_back(la);
    row = line_row(inst, la);
    fmt = line_fmt(inst, la);
    data = random_line();
    if (k % 4 != 3) begin
      if (flip_random_map(inst, row, fmt, data)) stuck_rows++;
      else data = random_line();
    end
    flip_shadow[inst][la] = data;
    flip_open[inst][la] = 1'b0;
    flip_preload(inst, la, data);
  end
  $display("instance %0d: %0d of %0d lines on rows with stuck cells", inst, stuck_rows,
           lines.size());
  bring_up(inst);
  axi[inst].r_ready_percent = 80;
  axi[inst].b_ready_percent = 80;

  fork
    flip_resid_poller(inst);
    begin
      for (int op = 0; op < ops; op++) begin
        while (axi[inst].outstanding >= 8) @(posedge clk);
        flip_collect(inst);
        la = lines[$urandom%lines.size()];
        if ($urandom % 100 < 50 || flip_open[inst][la]) begin
          txn = random_read(inst, random_id(), la, $urandom % 3 == 0);
        end else begin
          flip_write(inst, la);
        end
        if ($urandom % 4 == 0) wait_cycles($urandom % 20);
      end
      axi[inst].wait_idle();
      flip_stop[inst] = 1'b1;
    end
  join
  flip_collect(inst);
  wait_quiet(inst);
  flip_match_resid(inst, 1'b1);

  foreach (flip_resid_expected[inst][m]) begin
    report_error($sformatf("instance %0d: no residual log entry for %s", inst,
                           resid_text(flip_resid_expected[inst][m])));
  end
  expect_reg(inst, REG_RESID_TOTAL_ODD, -1, int'(flip_total_odd[inst]), "RESID_TOTAL_ODD");
  expect_reg(inst, REG_RESID_TOTAL_EVEN, -1, int'(flip_total_even[inst]), "RESID_TOTAL_EVEN");
  expect_reg(inst, REG_IRQ_STATUS, 'h1ff, flip_residual_programs[inst] != 0 ? 1 << IRQ_RESIDUAL : 0,
             "causes after the traffic");
  expect_reg(inst, REG_MAP_SEQ, -1, 0, "MAP_SEQ after the traffic");
  $display("instance %0d: %0d programs, %0d with flips, %0d with a tied subblock, %0d with residuals (%0d odd, %0d even bits), %0d log entries matched",
           inst, flip_programs[inst], flip_flipped[inst], flip_tied[inst],
           flip_residual_programs[inst], flip_total_odd[inst], flip_total_even[inst],
           flip_resid_matched[inst]);
  if (flip_flipped[inst] == 0) report_error($sformatf("instance %0d: no program flipped", inst));
endtask

task automatic test_flip_random();
  int ops = 300;
  void'($value$plusargs("OPS=%d", ops));
  // A partial-SET overshoot that happens twice leaves a good cell off target,
  // which would count as stuck, so overshoot is off here
  g_inst[0].u_macro.set_overshoot(0.0);
  g_inst[1].u_macro.set_overshoot(0.0);
  fork
    flip_random_instance(0, ops);
    flip_random_instance(1, ops);
  join
endtask

// Residual log of a job: one entry when its last program, on the row given,
// ended with residual stuck cells, none otherwise. RESIDUAL follows the
// entry, and the totals add the counts of every entry so far.
longint resid_sum_odd[INSTANCES];
longint resid_sum_even[INSTANCES];

task automatic expect_resid(input int inst, input int la, input int row, input line_t data,
                            input int fmt, input string what);
  resid_entry_t entries[$];
  resid_entry_t want;
  int causes;
  int ties;
  want.la = la;
  flip_expect(inst, row, data, fmt, want.flags, want.odd_bits, want.even_bits, ties);
  read_reg(inst, REG_IRQ_STATUS, causes);
  resid_drain(inst, entries);
  if (want.odd_bits + want.even_bits == 0) begin
    if (entries.size() != 0) begin
      report_error($sformatf("%s: residual log entry %s after a last program with none", what,
                             resid_text(entries[0])));
    end
  end else if (entries.size() != 1 || !resid_equal(entries[0], want)) begin
    report_error($sformatf("%s: %0d residual log entries, first %s, expected %s", what,
                           entries.size(), entries.size() ? resid_text(entries[0]) : "none",
                           resid_text(want)));
  end
  if (((causes >> IRQ_RESIDUAL) & 1) != (want.odd_bits + want.even_bits != 0)) begin
    report_error($sformatf("%s: RESIDUAL cause %0d, expected %0d", what,
                           (causes >> IRQ_RESIDUAL) & 1, want.odd_bits + want.even_bits != 0));
  end
  resid_sum_odd[inst] += want.odd_bits;
  resid_sum_even[inst] += want.even_bits;
  expect_reg(inst, REG_RESID_TOTAL_ODD, -1, int'(resid_sum_odd[inst]), {what, ": RESID_TOTAL_ODD"});
  expect_reg(inst, REG_RESID_TOTAL_EVEN, -1, int'(resid_sum_even[inst]),
             {what, ": RESID_TOTAL_EVEN"});
endtask

// retire_spare: one stuck cell with a wrong odd bit is over RETIRE_ODD 0, so
// the program claims spare 0 and reruns there
task automatic test_retire_spare();
  int la = 'h540;
  int slot = 'h540;
  int spare_row = SPARE_BASE;
  line_t data = random_line();
  line_t data2 = random_line();
  lzf_axi_txn txn;
  bit seen;
  int unsigned spare_senses;
  int unsigned slot_senses;
  int unsigned slot_pulses;
  int unsigned after;
  string what = "retire_spare";

  bring_up(0);
  write_reg(0, REG_IRQ_ENABLE, 'h1ff);
  preload_line(0, la, random_line());
  stick_wrong_odd(0, slot, data, 0, 1);
  txn = write_line(0, 0, la, data);

  // The map changes only when the job completes
  wait_row_pulse(0, spare_row, txn, seen);
  if (!seen) report_error({what, ": no pulse on spare 0 before B"});
  else begin
    expect_reg(0, REG_MAP_SEQ, -1, 0, {what, ": MAP_SEQ during the rerun"});
    expect_reg(0, REG_RETIRE0, -1, 0, {what, ": RETIRE0 during the rerun"});
  end
  wait_write(0, txn, RESP_OKAY, what);
  wait_quiet(0);
  expect_map(0, 1, 1, what);
  expect_retire(0, 0, retire_value(0, slot), what);
  expect_retire(0, 1, 0, what);
  expect_reg(0, REG_IRQ_STATUS, 'hff, (1 << IRQ_MAP_CHANGE) | (1 << IRQ_RETIRE),
             {what, ": MAP_CHANGE and RETIRE"});
  if (irq[0] !== 1'b1) report_error({what, ": irq low with causes enabled"});
  expect_spare_pulses(0, '{0}, what);
  expect_resid(0, la, spare_row, data, 0, what);
  write_reg(0, REG_IRQ_STATUS, 'h1ff);

  // Later reads of the line sense the spare
  senses_of_row(0, spare_row, spare_senses);
  senses_of_row(0, slot, slot_senses);
  read_expect(0, 1, la, data, {what, ": read after the retirement"});
  senses_of_row(0, spare_row, after);
  if (after == spare_senses) report_error({what, ": the read did not sense spare 0"});
  senses_of_row(0, slot, after);
  if (after != slot_senses) report_error({what, ": the read sensed the retired slot"});

  // A later program goes to the spare, with no new retirement
  slot_pulses = row_pulses[0][slot];
  txn = write_line(0, 2, la, data2);
  wait_write(0, txn, RESP_OKAY, {what, ": second write"});
  wait_quiet(0);
  if (row_pulses[0][slot] != slot_pulses) report_error({what, ": second write pulsed the retired slot"});
  expect_map(0, 1, 1, {what, ": second write"});
  expect_reg(0, REG_IRQ_STATUS, 'h1ff, 0, {what, ": no cause after the second write"});
  read_expect(0, 3, la, data2, {what, ": read after the second write"});
endtask

// retire_rerun_twice: stuck cells in the first spare too, so the job reruns a
// second time; stuck cells in both spares, so it ends over the limit after two
// reruns; and a retired slot whose spare fails, retired again in place
task automatic test_retire_rerun_twice();
  int la_a = 'h540;
  int la_b = 'h560;
  line_t data_a = random_line();
  line_t data_b = random_line();
  line_t data_a2 = random_line();
  lzf_axi_txn txn;
  string what;

  bring_up(0);
  write_reg(0, REG_IRQ_ENABLE, 'h1ff);

  what = "rerun on spare 1";
  stick_wrong_odd(0, la_a, data_a, 0, 1);
  stick_wrong_odd(0, SPARE_BASE + 0, data_a, 0, 1);
  txn = write_line(0, 0, la_a, data_a);
  wait_write(0, txn, RESP_OKAY, what);
  wait_quiet(0);
  expect_map(0, 2, 1, what);
  expect_retire(0, 0, retire_value(1, la_a), what);
  expect_retire(0, 1, 0, what);
  expect_reg(0, REG_IRQ_STATUS, 'hff, (1 << IRQ_MAP_CHANGE) | (1 << IRQ_RETIRE), {what, ": causes"});
  expect_spare_pulses(0, '{0, 1}, what);
  expect_resid(0, la_a, SPARE_BASE + 1, data_a, 0, what);
  write_reg(0, REG_IRQ_STATUS, 'h1ff);
  read_expect(0, 1, la_a, data_a, what);

  what = "two failed reruns";
  stick_wrong_odd(0, la_b, data_b, 0, 1);
  stick_wrong_odd(0, SPARE_BASE + 2, data_b, 0, 1);
  stick_wrong_odd(0, SPARE_BASE + 3, data_b, 0, 1);
  txn = write_line(0, 2, la_b, data_b);
  wait_write(0, txn, RESP_OKAY, what);
  wait_quiet(0);
  expect_map(0, 4, 2, what);
  expect_retire(0, 0, retire_value(1, la_a), what);
  expect_retire(0, 1, retire_value(3, la_b), what);
  expect_reg(0, REG_IRQ_STATUS, 'hff,
             (1 << IRQ_MAP_CHANGE) | (1 << IRQ_RETIRE) | (1 << IRQ_WRITE_FAIL), {what, ": causes"});
  expect_spare_pulses(0, '{0, 1, 2, 3}, what);
  expect_resid(0, la_b, SPARE_BASE + 3, data_b, 0, what);
  write_reg(0, REG_IRQ_STATUS, 'h1ff);
  read_expect(0, 3, la_b, data_b, what);

  what = "retired slot retired again";
  stick_wrong_odd(0, SPARE_BASE + 1, data_a2, 0, 1);
  txn = write_line(0, 4, la_a, data_a2);
  wait_write(0, txn, RESP_OKAY, what);
  wait_quiet(0);
  expect_map(0, 5, 3, what);
  expect_retire(0, 0, retire_value(4, la_a), what);
  expect_retire(0, 1, retire_value(3, la_b), what);
  expect_retire(0, 2, 0, what);
  expect_reg(0, REG_IRQ_STATUS, 'hff, (1 << IRQ_MAP_CHANGE) | (1 << IRQ_RETIRE), {what, ": causes"});
  expect_spare_pulses(0, '{0, 1, 2, 3, 4}, what);
  expect_resid(0, la_a, SPARE_BASE + 4, data_a2, 0, what);
  write_reg(0, REG_IRQ_STATUS, 'h1ff);
  read_expect(0, 5, la_a, data_a2, what);
  read_expect(0, 6, la_b, data_b, what);
endtask

// retire_spares_exhausted: a full table restored with SPARE_PTR 64. Programs
// over the limit claim no spare and set WRITE_FAIL, with B SLVERR only past
// what the code corrects. Then one spare is freed and SPARE_PTR set to it:
// the program claims it, fails again there and ends over the limit.
task automatic exhausted_case(input int la, input int row, input int expected_resp,
                              input line_t data, input string what);
  lzf_axi_txn txn;
  if (expected_resp == RESP_SLVERR) lzf_txn_allow_program_fail(0, la, 1);
  txn = write_line(0, 0, la, data);
  wait_write(0, txn, expected_resp, what);
  wait_quiet(0);
  expect_reg(0, REG_IRQ_STATUS, 'hff, 1 << IRQ_WRITE_FAIL, {what, ": WRITE_FAIL alone"});
  expect_resid(0, la, row, data, 0, what);
  expect_reg(0, REG_SPARE_PTR, -1, 64, {what, ": SPARE_PTR"});
  expect_reg(0, REG_MAP_SEQ, -1, 0, {what, ": MAP_SEQ"});
  write_reg(0, REG_IRQ_STATUS, 'h1ff);

  // Past the code the row may decode as uncorrectable or miscorrect; the
  // read returns what the reference decoder makes of it
  txn = read_line(0, 1, la);
  axi[0].wait_txn(txn);
  if (expected_resp == RESP_SLVERR) begin
    line_t decoded;
    int odd_status;
    int even_status;
    int even_bits;
    bit decoded_fmt;
    bit [7:0] flags;
    lzf_ref_decode(mac_peek(0, row), 1'b0, decoded, odd_status, even_status, even_bits,
                   decoded_fmt, flags);
    if (odd_status == REF_UNCORR || even_status == REF_UNCORR) check_all_slverr(txn);
    else expect_read(txn, decoded, {what, ": miscorrected line"});
  end else begin
    expect_read(txn, data, what);
  end
  write_reg(0, REG_IRQ_STATUS, 'h1ff);
endtask

task automatic test_retire_spares_exhausted();
  int retired_base = 'h2000;
  line_t data;
  lzf_axi_txn txn;
  int spare_pulses = 0;
  string what;

  write_reg(0, REG_SPARE_PTR, 64);
  for (int k = 0; k < 64; k++) write_reg(0, REG_RETIRE0 + 4 * k, retire_value(k, retired_base + k));
  bring_up(0);
  write_reg(0, REG_IRQ_ENABLE, 'h1ff);

  data = random_line();
  stick_wrong_odd(0, 'h540, data, 0, 1);
  exhausted_case('h540, 'h540, RESP_OKAY, data, "one odd bit, no spare");
  data = random_line();
  stick_wrong_odd(0, 'h541, data, 0, 2);
  exhausted_case('h541, 'h541, RESP_SLVERR, data, "two odd bits, no spare");
  data = random_line();
  stick_even_residual(0, 'h542, data, 0, 2);
  exhausted_case('h542, 'h542, RESP_OKAY, data, "two even bits at t=2, no spare");
  data = random_line();
  stick_even_residual(0, 'h543, data, 0, 3);
  exhausted_case('h543, 'h543, RESP_SLVERR, data, "three even bits at t=2, no spare");

  // A retired slot whose spare fails keeps its entry
  data = random_line();
  stick_wrong_odd(0, SPARE_BASE + 5, data, 0, 1);
  exhausted_case(retired_base + 5, SPARE_BASE + 5, RESP_OKAY, data, "retired slot, spare fails");
  foreach (row_pulses[0][row]) if (row >= SPARE_BASE && row != SPARE_BASE + 5) spare_pulses++;
  if (spare_pulses != 0) report_error($sformatf("pulses on %0d spare rows with no spare left", spare_pulses));
  for (int k = 0; k < 64; k++) begin
    expect_reg(0, REG_RETIRE0 + 4 * k, -1, retire_value(k, retired_base + k), "table after the failed programs");
  end

  // One spare freed: entries 10 and 63 cleared, SPARE_PTR 63
  what = "last spare fails too";
  wait_quiet(0);
  host_enable(0, 1'b0);
  write_reg(0, REG_RETIRE0 + 4 * 10, 0);
  write_reg(0, REG_RETIRE0 + 4 * 63, 0);
  write_reg(0, REG_SPARE_PTR, 62);
  write_reg(0, REG_SPARE_PTR, 63);
  host_enable(0, 1'b1);
  data = random_line();
  stick_wrong_odd(0, 'h560, data, 0, 1);
  stick_wrong_odd(0, SPARE_BASE + 63, data, 0, 1);
  txn = write_line(0, 2, 'h560, data);
  wait_write(0, txn, RESP_OKAY, what);
  wait_quiet(0);
  expect_map(0, 64, 1, what);
  expect_retire(0, 10, retire_value(63, 'h560), what);
  expect_retire(0, 63, 0, what);
  expect_reg(0, REG_IRQ_STATUS, 'hff,
             (1 << IRQ_MAP_CHANGE) | (1 << IRQ_RETIRE) | (1 << IRQ_WRITE_FAIL), {what, ": causes"});
  expect_resid(0, 'h560, SPARE_BASE + 63, data, 0, what);
  read_expect(0, 3, 'h560, data, what);
endtask

// retire_b_hold: with MAP_SYNC, B of a program that retired its slot waits
// until MAP_ACK covers the change, and the line reads its new data meanwhile
task automatic test_retire_b_hold();
  int la_a = 'h540;
  int la_b = 'h700;
  int la_c = 'h580;
  line_t data_a = random_line();
  line_t data_b = random_line();
  line_t data_c = random_line();
  lzf_axi_txn write_a;
  lzf_axi_txn write_c;
  lzf_axi_txn txn;
  longint ack_ps;
  int value;
  string what = "retire_b_hold";

  map_sync[0] = 1'b1;
  bring_up(0);
  write_reg(0, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  preload_line(0, la_b, data_b);
  preload_line(0, la_c, random_line());
  stick_wrong_odd(0, la_a, data_a, 0, 1);
  write_a = write_line(0, 0, la_a, data_a);
  wait_irq(0, 30000, {what, ": map change"});
  lzf_txn_map_hw_changed(0);
  expect_reg(0, REG_MAP_SEQ, -1, 1, {what, ": MAP_SEQ"});
  expect_reg(0, REG_STATUS, STATUS_MAP_HOLD, STATUS_MAP_HOLD, {what, ": MAP_HOLD"});
  wait_cycles(1000);
  if (write_a.done) report_error({what, ": B before MAP_ACK covers the retirement"});

  // Reads during the hold: the held line from its entry, another from the array
  read_expect(0, 1, la_a, data_a, {what, ": whole-line read of the held line"});
  for (int k = 0; k < 6; k++) begin
    txn = random_read(0, 2 + k, la_a, 1'b0);
    axi[0].wait_txn(txn);
    expect_read(txn, data_a, {what, ": narrow read of the held line"});
  end
  read_expect(0, 8, la_b, data_b, {what, ": read of another line"});

  // A new program waits
  write_c = write_line(0, 9, la_c, data_c);
  wait_cycles(1500);
  if (row_pulses[0].exists(la_c)) report_error({what, ": a program started during the hold"});
  if (write_a.done || write_c.done) report_error({what, ": B during the hold"});

  // MAP_ACK 0x8001 is 32,768 past change 1, which does not cover it
  write_reg(0, REG_MAP_ACK, 'h8001);
  wait_cycles(1000);
  if (write_a.done) report_error({what, ": B with MAP_ACK 0x8001, which does not cover change 1"});
  expect_reg(0, REG_STATUS, STATUS_MAP_HOLD, STATUS_MAP_HOLD, {what, ": MAP_HOLD with MAP_ACK 0x8001"});
  read_expect(0, 10, la_a, data_a, {what, ": read with MAP_ACK 0x8001"});

  // Software saves the map and acknowledges
  save_map(0);
  if (saved_map[0][REG_RETIRE0] != retire_value(0, la_a) || saved_map[0][REG_SPARE_PTR] != 1) begin
    report_error($sformatf("%s: saved RETIRE0 0x%08x and SPARE_PTR %0d", what,
                           saved_map[0][REG_RETIRE0], saved_map[0][REG_SPARE_PTR]));
  end
  write_reg(0, REG_IRQ_STATUS, 1 << IRQ_MAP_CHANGE);
  write_reg(0, REG_MAP_ACK, 1);
  ack_ps = now_ps();
  wait_write(0, write_a, RESP_OKAY, {what, ": held write"});
  wait_write(0, write_c, RESP_OKAY, {what, ": write behind the hold"});
  if (write_a.done && write_a.done_ps < ack_ps) report_error({what, ": B before MAP_ACK"});
  wait_quiet(0);
  expect_reg(0, REG_STATUS, STATUS_MAP_HOLD, 0, {what, ": MAP_HOLD after MAP_ACK"});
  expect_map(0, 1, 1, what);
  expect_resid(0, la_a, SPARE_BASE, data_a, 0, what);
  read_expect(0, 11, la_a, data_a, {what, ": read after the release"});
  read_expect(0, 12, la_c, data_c, {what, ": read of the held program's line"});
endtask

// retire_reset: a retirement that software saved and acknowledged, then one
// that it did not save, then a reset. The saved map is restored: the first
// line reads its data from its spare, and the second, never acknowledged,
// retires again to the same spare on its next write.
task automatic test_retire_reset();
  int la_a = 'h540;
  int la_b = 'h560;
  line_t data_a = random_line();
  line_t data_b = random_line();
  line_t data_b2 = random_line();
  lzf_axi_txn write_a;
  lzf_axi_txn write_b;
  lzf_axi_txn txn;
  int unsigned spare_senses;
  int unsigned after;
  int seq;
  string what = "retire_reset";

  map_sync[0] = 1'b1;
  bring_up(0);
  write_reg(0, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  preload_line(0, la_b, random_line());

  // Saved and acknowledged
  stick_wrong_odd(0, la_a, data_a, 0, 1);
  write_a = write_line(0, 0, la_a, data_a);
  wait_irq(0, 30000, {what, ": first retirement"});
  save_map(0);
  read_reg(0, REG_MAP_SEQ, seq);
  write_reg(0, REG_IRQ_STATUS, 1 << IRQ_MAP_CHANGE);
  write_reg(0, REG_MAP_ACK, seq);
  wait_write(0, write_a, RESP_OKAY, {what, ": saved retirement"});

  // Not saved: B stays held
  stick_wrong_odd(0, la_b, data_b, 0, 1);
  write_b = write_line(0, 1, la_b, data_b);
  wait_irq(0, 30000, {what, ": second retirement"});
  expect_reg(0, REG_MAP_SEQ, -1, 2, {what, ": MAP_SEQ after the second retirement"});
  wait_cycles(200);
  if (write_b.done) report_error({what, ": B of the unsaved retirement before MAP_ACK"});

  set_abort_allowed(0, 1'b1);
  reset_assert(0);
  wait_cycles(6);
  reset_release(0);
  wait_cycles(40);
  set_abort_allowed(0, 1'b0);
  if (write_b.done) report_error({what, ": B of the write cut by the reset"});

  // Restore: SPARE_PTR before the entries
  restore_map(0);
  bring_up(0);
  write_reg(0, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  expect_reg(0, REG_SPARE_PTR, -1, 1, {what, ": restored SPARE_PTR"});
  expect_reg(0, REG_RETIRE0, -1, retire_value(0, la_a), {what, ": restored RETIRE0"});
  expect_reg(0, REG_RETIRE0 + 4, -1, 0, {what, ": RETIRE1 after the restore"});
  senses_of_row(0, SPARE_BASE, spare_senses);
  read_expect(0, 2, la_a, data_a, {what, ": acknowledged write after the reset"});
  senses_of_row(0, SPARE_BASE, after);
  if (after == spare_senses) report_error({what, ": the read did not sense spare 0"});
  txn = read_line(0, 3, la_b);
  axi[0].wait_txn(txn);

  // The unsaved retirement is made again, to spare 1
  stick_wrong_odd(0, la_b, data_b2, 0, 1);
  write_b = write_line(0, 4, la_b, data_b2);
  wait_irq(0, 30000, {what, ": retirement after the reset"});
  save_map(0);
  read_reg(0, REG_MAP_SEQ, seq);
  write_reg(0, REG_IRQ_STATUS, 1 << IRQ_MAP_CHANGE);
  write_reg(0, REG_MAP_ACK, seq);
  wait_write(0, write_b, RESP_OKAY, {what, ": write after the reset"});
  wait_quiet(0);
  expect_map(0, 2, 1, {what, ": after the reset"});
  expect_retire(0, 0, retire_value(0, la_a), what);
  expect_retire(0, 1, retire_value(1, la_b), what);
  read_expect(0, 5, la_b, data_b2, {what, ": line retired again"});
  read_expect(0, 6, la_a, data_a, {what, ": first line at the end"});
endtask

// spare_ptr_restore_refused: the APB rules that keep SPARE_PTR above every
// valid entry's spare
task automatic map_write_expect(input int inst, input int addr, input int value, input int strb,
                                input bit refused, input string what);
  int rdata;
  bit slverr;
  bit model;
  apb[inst].transfer(1'b1, addr, value, strb, rdata, slverr);
  model = lzf_txn_apb_write(inst, addr, value, strb) != 0;
  if (slverr != refused || model != refused) begin
    report_error($sformatf("%s: write 0x%08x to 0x%03x strobes %b got PSLVERR %0d, expected %0d (model %0d)",
                           what, value, addr, 4'(strb), slverr, refused, model));
  end
endtask

task automatic test_spare_ptr_restore_refused();
  int retire1 = REG_RETIRE0 + 4;
  line_t data = random_line();
  int unsigned senses_before;
  int unsigned after;

  // Entries before SPARE_PTR, in the old restore order: refused
  map_write_expect(0, REG_RETIRE0, retire_value(1, 100), 'hf, 1'b1, "entry before SPARE_PTR");
  map_write_expect(0, REG_RETIRE0, retire_value(0, 100), 'hf, 1'b1, "spare 0 with SPARE_PTR 0");
  expect_reg(0, REG_RETIRE0, -1, 0, "RETIRE0 after refused writes");

  // SPARE_PTR first, then entries in any order
  map_write_expect(0, REG_SPARE_PTR, 3, 'hf, 1'b0, "SPARE_PTR 3");
  map_write_expect(0, REG_RETIRE0, retire_value(1, 100), 'hf, 1'b0, "spare 1 below SPARE_PTR 3");
  map_write_expect(0, retire1, retire_value(2, 100), 'hf, 1'b1, "slot of another entry");
  map_write_expect(0, retire1, retire_value(1, 200), 'hf, 1'b1, "spare of another entry");
  map_write_expect(0, retire1, retire_value(3, 200), 'hf, 1'b1, "spare at SPARE_PTR");
  map_write_expect(0, retire1, retire_value(63, 200), 'hf, 1'b1, "spare above SPARE_PTR");
  map_write_expect(0, retire1, (1 << 16) | 100, 'hf, 1'b0, "duplicate with VALID clear");
  map_write_expect(0, retire1, RETIRE_VALID, 'h8, 1'b1, "VALID strobed in over a duplicate");
  map_write_expect(0, retire1, retire_value(2, 200), 'hf, 1'b0, "spare 2, slot 200");
  expect_reg(0, retire1, -1, retire_value(2, 200), "RETIRE1");

  // SPARE_PTR at or below a valid entry's spare: refused
  map_write_expect(0, REG_SPARE_PTR, 2, 'hf, 1'b1, "SPARE_PTR at a valid spare");
  map_write_expect(0, REG_SPARE_PTR, 1, 'hf, 1'b1, "SPARE_PTR at another valid spare");
  map_write_expect(0, REG_SPARE_PTR, 0, 'hf, 1'b1, "SPARE_PTR 0");
  expect_reg(0, REG_SPARE_PTR, -1, 3, "SPARE_PTR after refused writes");
  map_write_expect(0, REG_SPARE_PTR, 64, 'hf, 1'b0, "SPARE_PTR 64");
  map_write_expect(0, REG_SPARE_PTR, 3, 'hf, 1'b0, "SPARE_PTR back to 3");

  // An entry's own old value does not count
  map_write_expect(0, REG_RETIRE0, retire_value(1, 100), 'hf, 1'b0, "entry rewritten with its value");
  map_write_expect(0, REG_RETIRE0, retire_value(1, 300), 'hf, 1'b0, "entry moved, keeping its spare");
  map_write_expect(0, REG_RETIRE0, 2 << 16, 'h4, 1'b1, "spare byte strobed to another entry's spare");
  map_write_expect(0, REG_RETIRE0 + 8, retire_value(0, 400), 'hf, 1'b0, "spare 0, slot 400");
  expect_reg(0, REG_RETIRE0, -1, retire_value(1, 300), "RETIRE0");
  expect_reg(0, REG_RETIRE0 + 8, -1, retire_value(0, 400), "RETIRE2");

  // Map writes while HOST_EN is set: refused whatever the value
  bring_up(0);
  map_write_expect(0, REG_SPARE_PTR, 10, 'hf, 1'b1, "SPARE_PTR with HOST_EN set");
  map_write_expect(0, REG_RETIRE0 + 12, retire_value(2, 500), 'hf, 1'b1, "RETIRE3 with HOST_EN set");

  // The line of slot 300 lives on spare 1
  preload_line(0, 300, data);
  senses_of_row(0, SPARE_BASE + 1, senses_before);
  read_expect(0, 0, 300, data, "line of a restored entry");
  senses_of_row(0, SPARE_BASE + 1, after);
  if (after == senses_before) report_error("the read of slot 300 did not sense spare 1");

  // Reset, then the restore order software uses: SPARE_PTR first
  wait_quiet(0);
  save_map(0);
  reset_assert(0);
  wait_cycles(5);
  reset_release(0);
  wait_cycles(10);
  restore_map(0);
  expect_reg(0, REG_SPARE_PTR, -1, 3, "restored SPARE_PTR");
  expect_reg(0, REG_RETIRE0, -1, retire_value(1, 300), "restored RETIRE0");
  expect_reg(0, retire1, -1, retire_value(2, 200), "restored RETIRE1");
  expect_reg(0, REG_RETIRE0 + 8, -1, retire_value(0, 400), "restored RETIRE2");
  bring_up(0);
  read_expect(0, 1, 300, data, "line of a restored entry after the reset");
endtask

`LZF_TOP_TEST(flip_visible_invisible, test_flip_visible_invisible())
`LZF_TOP_TEST(flip_random, test_flip_random())
`LZF_TOP_TEST(retire_spare, test_retire_spare())
`LZF_TOP_TEST(retire_rerun_twice, test_retire_rerun_twice())
`LZF_TOP_TEST(retire_spares_exhausted, test_retire_spares_exhausted())
`LZF_TOP_TEST(retire_b_hold, test_retire_b_hold())
`LZF_TOP_TEST(retire_reset, test_retire_reset())
`LZF_TOP_TEST(spare_ptr_restore_refused, test_spare_ptr_restore_refused())
