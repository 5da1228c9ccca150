// Top-level tests of read retries from every read slot, included in tb_top

// slots_retry: a read that fails its first decode is placed behind 0 to 7 open reads, so that
// whichever slot the block gives it, every slot index sees a retry. Ladder step k raises r1 by k,
// and lines aged in the macro model decode first at step 1, 2, 3 or 8. A read stays open while
// it waits for an older read of its ID, so a round with the failing read behind others starts
// with a head read that climbs all eight steps, and the reads behind it on the head's ID stay
// open until the head completes. The failing read follows them on the same or another ID, and
// clean, corrected, line-buffer hit and more failing reads fill the round up. Holding RREADY low
// does not serve here, because a read that needs a sense is accepted only when R will be free
// when its data arrive.
typedef enum int {
  SLT_CLEAN,
  SLT_CORR,
  SLT_HIT,
  SLT_FAIL
} slt_kind_e;

typedef struct {
  slt_kind_e kind;
  int la;
  int id;
  int step;
  line_t data;
  bit target;
  lzf_axi_txn txn;
} slt_read_t;

typedef struct {
  int row;
  ref_set_t refs;
  longint at;
} slt_sense_t;

typedef struct {
  int la;
  int step;
  bit corrected;
  line_t data;
} slt_line_t;

localparam int SLT_POSITIONS = 8;
localparam int SLT_VARIANTS = 4;
localparam int SLT_HEAD_STEP = 8;
localparam int SLT_ROUND_LIMIT = 20000;

// Line sets, the same addresses on both controllers
int slt_clean_lines[INSTANCES][$];
int slt_corr_lines[INSTANCES][$];
int slt_hit_lines[INSTANCES][$];
slt_line_t slt_fail_lines[INSTANCES][$];
line_t slt_hit_data[INSTANCES][int];
lzf_axi_txn slt_hit_writes[INSTANCES][$];
int slt_map_seq[INSTANCES];

// Senses of each controller while a round runs
bit slt_log_on[INSTANCES];
slt_sense_t slt_senses[INSTANCES][$];

for (genvar i = 0; i < INSTANCES; i++) begin : g_slots_log
  always @(posedge clk) begin
    if (slt_log_on[i] && mac_cmd_valid[i] === 1'b1 && mac_ready[i] === 1'b1 &&
        mac_cmd_op[i] == MOP_SENSE) begin
      slt_senses[i].push_back('{row: int'(mac_cmd_row[i]), refs: mac_cmd_refs[i], at: now_ps()});
    end
  end
end

// Counts
int slt_rounds[INSTANCES];
int slt_reads[INSTANCES];
int slt_kinds[INSTANCES][4];
int slt_retries[INSTANCES];
int slt_open_at_ar[INSTANCES][SLT_POSITIONS];
int slt_open_at_retry[INSTANCES][SLT_POSITIONS + 1];
int slt_off_position[INSTANCES];
int slt_overtakes[INSTANCES];
int slt_most_open[INSTANCES];

// Macro model access by instance
function automatic void slt_set_age(input int inst, input int row, input real seconds);
  if (inst == 0) g_inst[0].u_macro.set_age(row, seconds);
  else g_inst[1].u_macro.set_age(row, seconds);
endfunction

function automatic levels_t slt_peek(input int inst, input int row, input ref_set_t refs);
  if (inst == 0) return g_inst[0].u_macro.peek_row(row, refs);
  return g_inst[1].u_macro.peek_row(row, refs);
endfunction

// Codes of ladder step k: r1 raised by k
function automatic ref_set_t slt_step_refs(input int step);
  ref_set_t refs = READ_REFS;
  refs.r1 = 6'(int'(READ_REFS.r1) + step);
  return refs;
endfunction

// Decode status of a line's row with the given codes, -1 for wrong data without UNCORR
function automatic int slt_status(input int inst, input int la, input ref_set_t refs,
                                  input line_t expected);
  line_t data;
  int odd_status;
  int even_status;
  int even_bits;
  bit fmt;
  bit [7:0] flags;
  lzf_ref_decode(slt_peek(inst, line_row(inst, la), refs), 1'(line_fmt(inst, la)), data,
                 odd_status, even_status, even_bits, fmt, flags);
  if (odd_status == REF_UNCORR || even_status == REF_UNCORR) return REF_UNCORR;
  if (data != expected) return -1;
  return (odd_status == REF_CORR || even_status == REF_CORR) ? REF_CORR : REF_CLEAN;
endfunction

// Age at which a preloaded level-10 cell (15 kOhm, drift exponent 0.11) sits at the geometric
// middle between the r1 thresholds of steps k-1 and k, so the line reads wrong up to step k-1
function automatic real slt_age_for_step(input int step);
  real code = real'(READ_REFS.r1) + real'(step) - 0.5;
  real ohm = 10.0 ** (3.0 + 4.0 * code / 63.0);
  return (ohm / 15.0e3) ** (1.0 / 0.11);
endfunction

// An aged line that is uncorrectable at steps 0 to step-1 and decodes at step, clean or with
// one odd error corrected. Data are drawn again while a wrong step miscorrects.
task automatic slt_make_fail_line(input int inst, input int la, input int step,
                                  input bit corrected);
  slt_line_t line;
  int draws = 0;
  bit holds;
  line.la = la;
  line.step = step;
  line.corrected = corrected;
  do begin
    line.data = random_line();
    preload_line(inst, la, line.data);
    if (corrected) damage_line(inst, la, 1, 0);
    slt_set_age(inst, line_row(inst, la), slt_age_for_step(step));
    holds = slt_status(inst, la, slt_step_refs(step), line.data) ==
        (corrected ? REF_CORR : REF_CLEAN);
    for (int k = 0; k < step; k++) holds &= slt_status(inst, la, slt_step_refs(k), line.data) == REF_UNCORR;
    draws++;
  end while (!holds && draws < 40);
  if (!holds) begin
    report_error($sformatf("instance %0d: set-up: no line 0x%04x that decodes first at step %0d",
                           inst, la, step));
  end
  slt_fail_lines[inst].push_back(line);
endtask

task automatic slt_setup(input int inst);
  int value;
  map_sync[inst] = 1'b1;
  bring_up(inst);
  write_reg(inst, REG_LADDER_STEPS, SLT_HEAD_STEP);
  for (int k = 0; k < SLT_HEAD_STEP; k++) write_reg(inst, REG_LADDER0 + 4 * k, (k + 1) << 8);

  // Uniform drift, so that the age alone sets the step at which a line decodes
  if (inst == 0) g_inst[0].u_macro.set_drift(0.11, 0.0, 1.0);
  else g_inst[1].u_macro.set_drift(0.11, 0.0, 1.0);

  // Clean and corrected lines over several regions
  for (int k = 0; k < 16; k++) begin
    slt_clean_lines[inst].push_back('h1200 + 37 * k);
    preload_line(inst, slt_clean_lines[inst][k], random_line());
  end
  for (int k = 0; k < 8; k++) begin
    line_t data = random_line();
    slt_corr_lines[inst].push_back('h2400 + 41 * k);
    preload_line(inst, slt_corr_lines[inst][k], data);
    damage_line(inst, slt_corr_lines[inst][k], 1, 2);
    if (slt_status(inst, slt_corr_lines[inst][k], READ_REFS, data) != REF_CORR) begin
      report_error($sformatf("instance %0d: set-up: line 0x%04x does not decode corrected", inst,
                             slt_corr_lines[inst][k]));
    end
  end

  // Failing lines: steps 1 to 3 clean and corrected, and two head lines that need every step
  for (int step = 1; step <= 3; step++) begin
    slt_make_fail_line(inst, 'h4800 + 8 * step, step, 1'b0);
    slt_make_fail_line(inst, 'h4801 + 8 * step, step, 1'b1);
  end
  slt_make_fail_line(inst, 'h4840, SLT_HEAD_STEP, 1'b0);
  slt_make_fail_line(inst, 'h4841, SLT_HEAD_STEP, 1'b1);

  // Line-buffer hits: four whole-line writes whose programs are held, so their full entries
  // serve every read of their lines at acceptance
  read_reg(inst, REG_MAP_SEQ, value);
  slt_map_seq[inst] = value;
  write_reg(inst, REG_MAP_ACK, (value + 1) & 'hffff);
  for (int k = 0; k < 4; k++) begin
    int la = 'h3600 + k;
    slt_hit_lines[inst].push_back(la);
    preload_line(inst, la, random_line());
    slt_hit_data[inst][la] = random_line();
    slt_hit_writes[inst].push_back(write_line(inst, k, la, slt_hit_data[inst][la]));
  end
  wait_all_w(slt_hit_writes[inst]);
  wait_cycles(4);
endtask

// Line of a kind not yet used in the round
function automatic int slt_pick(input int pool[$], ref int used[int]);
  int la;
  int tries = 0;
  do begin
    la = pool[$urandom%pool.size()];
    tries++;
  end while (used.exists(la) && tries < 200);
  if (used.exists(la)) return -1;
  used[la] = 1;
  return la;
endfunction

function automatic int slt_pick_fail(input int inst, input int low_step, input int high_step,
                                     input int corrected, ref int used[int]);
  int candidates[$];
  foreach (slt_fail_lines[inst][k]) begin
    if (used.exists(slt_fail_lines[inst][k].la)) continue;
    if (slt_fail_lines[inst][k].step < low_step || slt_fail_lines[inst][k].step > high_step) continue;
    if (corrected >= 0 && int'(slt_fail_lines[inst][k].corrected) != corrected) continue;
    candidates.push_back(k);
  end
  if (candidates.size() == 0) return -1;
  candidates.shuffle();
  used[slt_fail_lines[inst][candidates[0]].la] = 1;
  return candidates[0];
endfunction

function automatic slt_read_t slt_fail_read(input int inst, input int index, input int id,
                                            input bit target);
  slt_read_t read;
  read.kind = SLT_FAIL;
  read.la = slt_fail_lines[inst][index].la;
  read.step = slt_fail_lines[inst][index].step;
  read.data = slt_fail_lines[inst][index].data;
  read.id = id;
  read.target = target;
  return read;
endfunction

// A hit, corrected or clean read of a line not yet used in the round. When the lines of its
// kind are used up it falls back to the next kind of that list.
function automatic slt_read_t slt_plain_read(input int inst, input slt_kind_e kind, input int id,
                                             ref int used[int]);
  slt_read_t read;
  read.kind = kind;
  read.id = id;
  read.step = 0;
  read.la = -1;
  if (read.kind == SLT_HIT) begin
    read.la = slt_pick(slt_hit_lines[inst], used);
    if (read.la < 0) read.kind = SLT_CORR;
  end
  if (read.kind == SLT_CORR) begin
    read.la = slt_pick(slt_corr_lines[inst], used);
    if (read.la < 0) read.kind = SLT_CLEAN;
  end
  if (read.kind == SLT_CLEAN) read.la = slt_pick(slt_clean_lines[inst], used);
  return read;
endfunction

function automatic slt_kind_e slt_random_kind();
  case ($urandom % 3)
    0: return SLT_CLEAN;
    1: return SLT_CORR;
    default: return SLT_HIT;
  endcase
endfunction

// A one-beat read of any size. The reads behind the head are one beat long to keep the R beats
// queued ahead of the next sensed read short, so that it is accepted while the head still runs.
function automatic lzf_axi_txn slt_beat_read(input int inst, input int id, input int la);
  int size = $urandom % 4;
  int offset = (1 << size) * ($urandom % (64 >> size));
  return axi[inst].read(id, la * 64 + offset, 0, size, BURST_INCR);
endfunction

// Reads open at a time: accepted before it and not yet complete
function automatic int slt_open_at(input slt_read_t reads[$], input longint at);
  int open = 0;
  foreach (reads[k]) begin
    if (reads[k].txn.done && reads[k].txn.start_ps < at && reads[k].txn.done_ps > at) open++;
  end
  return open;
endfunction

// One round: the failing read at the given position, 8 to 10 reads in all
task automatic slt_round(input int inst, input int position, input int variant);
  slt_read_t reads[$];
  int used[int];
  int head_id = $urandom % IDS;
  int other_id = (head_id + 1 + $urandom % (IDS - 1)) % IDS;
  int target_id = (variant % 2 == 0) ? head_id : other_id;
  int extra_fail = -1;
  int total = SLT_POSITIONS + (variant == 3 ? 2 : 0);
  int index;
  string what;

  // Head and the reads behind it on its ID
  if (position == 0) begin
    index = slt_pick_fail(inst, 1, SLT_HEAD_STEP, variant % 2, used);
    reads.push_back(slt_fail_read(inst, index, head_id, 1'b1));
  end else begin
    index = slt_pick_fail(inst, SLT_HEAD_STEP, SLT_HEAD_STEP, -1, used);
    reads.push_back(slt_fail_read(inst, index, head_id, 1'b0));
    for (int k = 1; k < position; k++) begin
      slt_kind_e kind;
      case (variant)
        0: kind = SLT_CLEAN;
        1: kind = SLT_HIT;
        default: kind = slt_random_kind();
      endcase
      reads.push_back(slt_plain_read(inst, kind, head_id, used));
    end
    index = slt_pick_fail(inst, 1, 3, variant % 2, used);
    reads.push_back(slt_fail_read(inst, index, target_id, 1'b1));
  end

  // The rest of the round, with one more failing read in variant 2
  if (variant == 2 && position + 1 < total) extra_fail = position + 1 + $urandom % (total - position - 1);
  for (int k = position + 1; k < total; k++) begin
    int id;
    case ($urandom % 3)
      0: id = head_id;
      1: id = other_id;
      default: id = $urandom % IDS;
    endcase
    index = k == extra_fail ? slt_pick_fail(inst, 1, 3, -1, used) : -1;
    if (index >= 0) reads.push_back(slt_fail_read(inst, index, id, 1'b0));
    else reads.push_back(slt_plain_read(inst, slt_random_kind(), id, used));
  end

  // Issue in order, with R backpressure in some rounds
  axi[inst].r_ready_percent = ($urandom % 3 == 0) ? 50 : 100;
  slt_senses[inst].delete();
  slt_log_on[inst] = 1'b1;
  foreach (reads[k]) begin
    if (k > 0 && k < position) reads[k].txn = slt_beat_read(inst, reads[k].id, reads[k].la);
    else reads[k].txn = random_read(inst, reads[k].id, reads[k].la, $urandom % 4 != 0);
  end
  foreach (reads[k]) axi[inst].wait_txn(reads[k].txn, SLT_ROUND_LIMIT);
  slt_log_on[inst] = 1'b0;
  axi[inst].r_ready_percent = 100;
  what = $sformatf("slots_retry: instance %0d position %0d variant %0d", inst, position, variant);
  slt_check_round(inst, position, reads, what);
  slt_rounds[inst]++;
endtask

task automatic slt_check_round(input int inst, input int position, input slt_read_t reads[$],
                               input string what);
  foreach (reads[k]) begin
    if (!reads[k].txn.done) begin
      report_error($sformatf("%s: read %0d (%s) did not complete", what, k, reads[k].txn.describe()));
      return;
    end
  end

  foreach (reads[k]) begin
    slt_sense_t senses[$];
    int row = line_row(inst, reads[k].la);
    int open = slt_open_at(reads, reads[k].txn.start_ps);
    string text = $sformatf("%s: read %0d (%s, line 0x%04x)", what, k, reads[k].txn.describe(),
                            reads[k].la);
    slt_reads[inst]++;
    slt_kinds[inst][reads[k].kind]++;
    if (open + 1 > slt_most_open[inst]) slt_most_open[inst] = open + 1;
    foreach (slt_senses[inst][n]) if (slt_senses[inst][n].row == row) senses.push_back(slt_senses[inst][n]);

    // Senses of the row: none for a hit, one at step 0 for a line that decodes, and steps 0 to
    // the line's step in order for a failing line, all while the read is open
    if (senses.size() != (reads[k].kind == SLT_HIT ? 0 : reads[k].step + 1)) begin
      report_error($sformatf("%s: %0d senses of row %0d, expected %0d", text, senses.size(), row,
                             reads[k].kind == SLT_HIT ? 0 : reads[k].step + 1));
      continue;
    end
    foreach (senses[n]) begin
      if (senses[n].refs != slt_step_refs(n)) begin
        report_error($sformatf("%s: sense %0d with codes %s, expected step %0d (%s)", text, n,
                               refs_text(senses[n].refs), n, refs_text(slt_step_refs(n))));
      end
      if (senses[n].at <= reads[k].txn.start_ps || senses[n].at >= reads[k].txn.done_ps) begin
        report_error($sformatf("%s: sense %0d outside the read", text, n));
      end
    end
    if (reads[k].kind != SLT_FAIL) continue;

    // A failing line returns its data OKAY from the step where it decodes
    expect_read(reads[k].txn, reads[k].data, text);
    slt_retries[inst] += reads[k].step;
    if (open < SLT_POSITIONS) slt_open_at_ar[inst][open]++;
    if (slt_open_at(reads, senses[1].at) <= SLT_POSITIONS) begin
      slt_open_at_retry[inst][slt_open_at(reads, senses[1].at)]++;
    end
    if (reads[k].target && open != position) begin
      slt_off_position[inst]++;
      report_error($sformatf("%s: the failing read found %0d reads open at its AR, not %0d",
                             what, open, position));
    end
  end

  // The bus model gives each R burst to the oldest open read of its ID, and the reads of a
  // round have distinct lines and lengths, so a burst out of AR order fails in the scoreboard.
  // Pairs of reads of different IDs that completed out of AR order are counted.
  foreach (reads[a]) begin
    for (int b = a + 1; b < reads.size(); b++) begin
      if (reads[b].id != reads[a].id && reads[b].txn.done_ps < reads[a].txn.done_ps) begin
        slt_overtakes[inst]++;
      end
    end
  end
endtask

// Programs of the held entries, then the aged lines written afresh and read once at step 0
task automatic slt_finish(input int inst);
  lzf_axi_txn writes[$];
  write_reg(inst, REG_MAP_ACK, slt_map_seq[inst]);
  foreach (slt_hit_writes[inst][k]) begin
    axi[inst].wait_txn(slt_hit_writes[inst][k]);
    if (slt_hit_writes[inst][k].bresp != RESP_OKAY) begin
      report_error($sformatf("slots_retry: instance %0d: held write %0d not OKAY", inst, k));
    end
  end
  foreach (slt_hit_lines[inst][k]) begin
    read_expect(inst, 4, slt_hit_lines[inst][k], slt_hit_data[inst][slt_hit_lines[inst][k]],
                "slots_retry: line-buffer line after its program");
  end
  foreach (slt_fail_lines[inst][k]) begin
    slt_fail_lines[inst][k].data = random_line();
    writes.push_back(write_line(inst, k % 4, slt_fail_lines[inst][k].la,
                                slt_fail_lines[inst][k].data));
  end
  foreach (writes[k]) begin
    axi[inst].wait_txn(writes[k]);
    if (writes[k].bresp != RESP_OKAY) report_error($sformatf("slots_retry: instance %0d: rewrite not OKAY", inst));
  end
  slt_senses[inst].delete();
  slt_log_on[inst] = 1'b1;
  foreach (slt_fail_lines[inst][k]) begin
    read_expect(inst, 5, slt_fail_lines[inst][k].la, slt_fail_lines[inst][k].data,
                "slots_retry: aged line after its rewrite");
  end
  slt_log_on[inst] = 1'b0;
  if (slt_senses[inst].size() != slt_fail_lines[inst].size()) begin
    report_error($sformatf("slots_retry: instance %0d: %0d senses for %0d reads of rewritten lines",
                           inst, slt_senses[inst].size(), slt_fail_lines[inst].size()));
  end
endtask

task automatic slt_instance(input int inst);
  int order[$];
  slt_setup(inst);
  for (int k = 0; k < SLT_POSITIONS * SLT_VARIANTS; k++) order.push_back(k);
  order.shuffle();
  foreach (order[k]) slt_round(inst, order[k] % SLT_POSITIONS, order[k] / SLT_POSITIONS);
  slt_finish(inst);
endtask

task automatic test_slots_retry();
  fork
    slt_instance(0);
    slt_instance(1);
  join
  for (int i = 0; i < INSTANCES; i++) begin
    string at_ar = "";
    string at_retry = "";
    int upper = 0;
    for (int n = 0; n < SLT_POSITIONS; n++) begin
      at_ar = {at_ar, $sformatf(" %0d", slt_open_at_ar[i][n])};
      if (n >= 4) upper += slt_open_at_ar[i][n];
    end
    for (int n = 0; n <= SLT_POSITIONS; n++) at_retry = {at_retry, $sformatf(" %0d", slt_open_at_retry[i][n])};
    $display("slots_retry: instance %0d: %0d rounds, %0d reads (%0d clean, %0d corrected, %0d line-buffer hits, %0d failing), %0d retries",
             i, slt_rounds[i], slt_reads[i], slt_kinds[i][SLT_CLEAN], slt_kinds[i][SLT_CORR],
             slt_kinds[i][SLT_HIT], slt_kinds[i][SLT_FAIL], slt_retries[i]);
    $display("slots_retry: instance %0d: failing reads by reads open at their AR (0 to 7):%s, %0d behind four or more",
             i, at_ar, upper);
    $display("slots_retry: instance %0d: failing reads by reads open at their first retry, itself included (0 to 8):%s",
             i, at_retry);
    $display("slots_retry: instance %0d: %0d rounds off their position, %0d pairs of reads of two IDs completed out of AR order, at most %0d reads open",
             i, slt_off_position[i], slt_overtakes[i], slt_most_open[i]);
    for (int n = 0; n < SLT_POSITIONS; n++) begin
      if (slt_open_at_ar[i][n] == 0) begin
        report_error($sformatf("slots_retry: instance %0d: no failing read behind %0d open reads", i, n));
      end
    end
    if (slt_most_open[i] < SLT_POSITIONS) begin
      report_error($sformatf("slots_retry: instance %0d: at most %0d reads open", i, slt_most_open[i]));
    end
  end
endtask

`LZF_TOP_TEST(slots_retry, test_slots_retry())
