// Top-level tests of the two-bank configuration, second set, included in tb_top

localparam int B2_REG_VERSION = 'h01c;
localparam int B2_REG_START1 = 'h110;
localparam int B2_REG_GAP1 = 'h114;
localparam int B2_REG_SPARE_PTR1 = 'h118;
localparam int B2_LINES = 16384;
localparam int B2_SPARE_ROW = 16385;
localparam int B2_SPARES = 32;
localparam int B2_DUAL_BANK = 32'h0001_0000;
localparam int B2_RETIRE_BANK = 32'h0100_0000;
localparam int B2_REWRITE_VALID = 32'h8000_0000;
localparam int B2_REWRITE_BANK = 32'h0001_0000;
localparam int B2_CTRL_SLEEP_EN = 'h8;
localparam int B2_CTRL_PD_EN = 'h10;
localparam int B2_STATUS_BUSY = 'h1;
localparam int B2_STATUS_PAUSED = 'h4;
localparam int B2_LIMIT = 60000;

// Free-bank read pool and the lines that the tests program, as line numbers within a bank
localparam int B2_POOL = 'h2000;
localparam int B2_POOL_LINES = 64;
localparam int B2_WRITES = 'h1000;

// Map registers of a bank

function automatic int b2_start_reg(input int bank);
  return bank == 0 ? REG_START : B2_REG_START1;
endfunction

function automatic int b2_gap_reg(input int bank);
  return bank == 0 ? REG_GAP : B2_REG_GAP1;
endfunction

function automatic int b2_spare_reg(input int bank);
  return bank == 0 ? REG_SPARE_PTR : B2_REG_SPARE_PTR1;
endfunction

function automatic int b2_retire(input int bank, input int spare, input int slot);
  return RETIRE_VALID | (bank << 24) | (spare << 16) | slot;
endfunction

function automatic int b2_model_reg(input int inst, input int addr);
  int value;
  int mask;
  void'(lzf_txn_apb_read(inst, addr, value, mask));
  return value;
endfunction

function automatic int b2_cycles(input longint ps);
  return int'(ps / longint'(CLK_PERIOD * 1000.0));
endfunction

// Cycle counter value at the edge of a bus-model time stamp
longint b2_ps_base;
bit b2_ps_known;
always @(posedge clk) begin
  if (!b2_ps_known) begin
    b2_ps_base = now_ps() - longint'(cycle) * longint'(CLK_PERIOD * 1000.0);
    b2_ps_known = 1'b1;
  end
end

function automatic longint unsigned b2_cycle_of(input longint ps);
  return longint'((ps - b2_ps_base) / longint'(CLK_PERIOD * 1000.0));
endfunction

// Read the live map of both banks into the model after hardware changes
task automatic b2_adopt_map(input int inst);
  int value;
  int addrs[$];
  lzf_txn_map_hw_changed(inst);
  for (int addr = REG_START; addr <= B2_REG_SPARE_PTR1; addr += 4) addrs.push_back(addr);
  for (int k = 0; k < 32; k++) addrs.push_back(REG_REGION0 + 4 * k);
  for (int k = 0; k < 64; k++) addrs.push_back(REG_RETIRE0 + 4 * k);
  foreach (addrs[k]) begin
    b2_rd(inst, addrs[k], value);
    lzf_txn_map_adopt(inst, addrs[k], value);
  end
endtask

// Backdoor of one bank's model with any references
function automatic levels_t b2_peek(input int inst, input int trow, input ref_set_t refs);
  int bank = row_bank(trow);
  int row = bank_row(trow);
  if (inst == 0 && bank == 0) return g_inst[0].u_macro.peek_row(row, refs);
  if (inst == 0) return g_inst[0].u_macro1.peek_row(row, refs);
  if (bank == 0) return g_inst[1].u_macro.peek_row(row, refs);
  return g_inst[1].u_macro1.peek_row(row, refs);
endfunction

// Stuck cells, kept where the flip checks of the end-of-test scan find them
function automatic void b2_stick(input int inst, input int trow, input int cell_index,
                                 input int level);
  mac_set_stuck(inst, trow, cell_index, level);
  if (!flip_stuck_mask[inst].exists(trow)) begin
    flip_stuck_mask[inst][trow] = '0;
    flip_stuck_levels[inst][trow] = '0;
  end
  flip_stuck_mask[inst][trow][cell_index] = 1'b1;
  flip_stuck_levels[inst][trow][2*cell_index+:2] = 2'(level);
  stuck_injected[inst] = 1'b1;
endfunction

function automatic void b2_unstick(input int inst, input int trow);
  if (!flip_stuck_mask[inst].exists(trow)) return;
  for (int cell_index = 0; cell_index < CELLS; cell_index++) begin
    if (flip_stuck_mask[inst][trow][cell_index]) mac_set_stuck(inst, trow, cell_index, -1);
  end
  flip_stuck_mask[inst].delete(trow);
  flip_stuck_levels[inst].delete(trow);
endfunction

// Stuck cells whose odd bit is wrong for the data, which no flip helps
function automatic void b2_stick_odd(input int inst, input int trow, input line_t data,
                                     input int fmt, input int count);
  levels_t target;
  int cell_index;
  lzf_ref_encode(data, 8'h00, 1'(fmt), target);
  for (int k = 0; k < count; k++) begin
    do cell_index = $urandom % DATA_CELLS;
    while (flip_stuck_mask[inst].exists(trow) && flip_stuck_mask[inst][trow][cell_index]);
    b2_stick(inst, trow, cell_index, int'(target[2*cell_index+:2] ^ 2'b11));
  end
endfunction

// A stuck cell with a wrong even bit in one subblock, so that the subblock is flipped and a
// second write follows that leaves no residual
function automatic bit b2_stick_flip(input int inst, input int la, input line_t data,
                                     input int subblock);
  levels_t target;
  int flags;
  int odd_bits;
  int even_bits;
  int ties;
  int trow = line_row(inst, la);
  int fmt = line_fmt(inst, la);
  lzf_ref_encode(data, 8'h00, 1'(fmt), target);
  for (int attempt = 0; attempt < 32; attempt++) begin
    int cell_index = 32 * subblock + $urandom % 32;
    b2_stick(inst, trow, cell_index, int'(target[2*cell_index+:2] ^ 2'b01));
    flip_expect(inst, trow, data, fmt, flags, odd_bits, even_bits, ties);
    if (flags[subblock] && odd_bits == 0 && even_bits == 0) return 1'b1;
    b2_unstick(inst, trow);
  end
  return 1'b0;
endfunction

// Macro commands taken, both banks, while enabled

typedef struct {
  longint unsigned cycle;
  int bank;
  bit pulse;
  bit stream;
  bit verify_lo;
  bit verify_hi;
  int row;
  ref_set_t refs;
  pulse_kind_e kind;
} b2_cmd_t;

b2_cmd_t b2_log[INSTANCES][$];
bit b2_log_on[INSTANCES];

always @(posedge clk) begin
  for (int i = 0; i < INSTANCES; i++) begin
    for (int b = 0; b < 2; b++) begin
      if (b2_log_on[i] && port_cmd_valid[i][b] === 1'b1 && port_ready[i][b] === 1'b1) begin
        b2_cmd_t entry;
        entry.cycle = cycle;
        entry.bank = b;
        entry.pulse = port_cmd_op[i][b] == MOP_PULSE;
        entry.row = int'(port_cmd_row[i][b]);
        entry.refs = port_cmd_refs[i][b];
        entry.kind = pulse_kind_e'(port_cmd_kind[i][b]);
        entry.verify_lo = !entry.pulse && entry.refs == VERIFY_LO_RESET;
        entry.verify_hi = !entry.pulse && entry.refs == VERIFY_HI_RESET;
        entry.stream = !entry.pulse && !entry.verify_lo && !entry.verify_hi;
        b2_log[i].push_back(entry);
      end
    end
  end
end

// Free-bank read stream: two ARs waiting at all times on one ID
bit b2_stream_on[INSTANCES];
int b2_stream_lines[INSTANCES][$];
lzf_axi_txn b2_stream_reads[INSTANCES][$];

task automatic b2_pool(input int inst, input int bank);
  b2_stream_lines[inst].delete();
  for (int k = 0; k < B2_POOL_LINES; k++) begin
    int la = bank_la(bank, B2_POOL + k);
    preload_line(inst, la, random_line());
    b2_stream_lines[inst].push_back(la);
  end
endtask

task automatic b2_stream(input int inst, input int id);
  while (b2_stream_on[inst]) begin
    if (axi[inst].ar_queue.size() < 2) begin
      b2_stream_reads[inst].push_back(read_line(
          inst, id, b2_stream_lines[inst][$urandom%b2_stream_lines[inst].size()]));
    end
    @(posedge clk);
  end
endtask

task automatic b2_stream_start(input int inst, input int id);
  b2_stream_on[inst] = 1'b1;
  fork
    b2_stream(inst, id);
  join_none
endtask

// Every completed stream read has its first beat within tSENSE + 5 of its handshake
function automatic int b2_stream_latency(input int inst, input int sense, input string what);
  int worst = 0;
  int count = 0;
  foreach (b2_stream_reads[inst][k]) begin
    lzf_axi_txn txn = b2_stream_reads[inst][k];
    int latency;
    if (!txn.done || txn.aborted) continue;
    latency = b2_cycles(txn.first_beat_ps - txn.start_ps);
    count++;
    if (latency > worst) worst = latency;
    if (latency > sense + 5) begin
      report_error($sformatf("%s: free-bank read %s first beat %0d cycles after its handshake, limit %0d",
                             what, txn.describe(), latency, sense + 5));
    end
  end
  $display("%s: %0d free-bank reads, first beat at most %0d cycles after the handshake (limit %0d)",
           what, count, worst, sense + 5);
  return count;
endfunction

// Gaps between the free-bank stream senses from one cycle to another: one opening per sense,
// and one more for every stream sense of the other bank between two of them. With the stream
// saturated, clean lines and R free, every opening is taken, so two free-bank senses with n
// job-bank senses between them are at most (n + 1) (tSENSE + 1) cycles apart. The port monitor
// keeps every two stream senses at least tSENSE + 1 apart, so together the checks hold each
// stream sense exactly tSENSE + 1 cycles after the one before: a source sense or ladder step of
// the job takes the next opening, which is the free-bank read in flight (tSENSE cycles) and no
// more, and the free-bank stream goes on at the opening after it.
function automatic int b2_stream_gaps(input int inst, input int free_bank, input int sense,
                                      input longint unsigned from, input longint unsigned to,
                                      input string what);
  longint unsigned previous = 0;
  bit have_previous = 1'b0;
  int others = 0;
  int worst = 0;
  int errors_seen = 0;
  foreach (b2_log[inst][k]) begin
    b2_cmd_t entry = b2_log[inst][k];
    if (entry.cycle < from || entry.cycle > to || !entry.stream) continue;
    if (entry.bank != free_bank) begin
      others++;
      continue;
    end
    if (have_previous) begin
      int gap = int'(entry.cycle - previous);
      if (gap > worst && others == 0) worst = gap;
      if (gap > (others + 1) * (sense + 1) && errors_seen++ < 5) begin
        report_error($sformatf("%s: free-bank senses at cycles %0d and %0d are %0d cycles apart with %0d job-bank senses between, limit %0d",
                               what, previous, entry.cycle, gap, others,
                               (others + 1) * (sense + 1)));
      end
    end
    previous = entry.cycle;
    have_previous = 1'b1;
    others = 0;
  end
  return worst;
endfunction

// Job windows and what the port shows in them

typedef enum int {
  B2_SOURCE,
  B2_PREREAD,
  B2_SET,
  B2_RESET,
  B2_PSET,
  B2_SECOND,
  B2_SPARE,
  B2_PHASES
} b2_phase_e;

typedef struct {
  string name;
  int bank;
  longint unsigned begin_cycle;
  longint unsigned end_cycle;
  int source_row;
  bit need_source;
  bit need_second;
  bit need_spare;
} b2_job_t;

typedef struct {
  int free_reads[B2_PHASES];
  bit job_has[B2_PHASES];
  int source_senses;
  int lent;
  int job_commands;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
} b2_span_t;

function automatic string b2_phase_name(input int phase);
  case (phase)
    B2_SOURCE: return "source";
    B2_PREREAD: return "pre-read";
    B2_SET: return "SET";
    B2_RESET: return "RESET";
    B2_PSET: return "partial-SET";
    B2_SECOND: return "second write";
    default: return "spare rerun";
  endcase
endfunction

// Walk the log through one job window. A stream sense of the job's bank on the source row
// before the pre-read is a source sense, any other before it is a read that the job had not
// yet started for, and one between two commands of the program part is a lent read. Reads of
// the other bank are counted in the phase the job is in.
function automatic void b2_span(input int inst, input b2_job_t job, output b2_span_t span,
                                input string what);
  int last = -1;
  int phase = -1;
  bit in_pair = 1'b0;
  bit late = 1'b0;
  bit second = 1'b0;
  bit spare = 1'b0;
  int program_row = -1;
  foreach (span.free_reads[p]) begin
    span.free_reads[p] = 0;
    span.job_has[p] = 1'b0;
  end
  span.source_senses = 0;
  span.lent = 0;
  span.job_commands = 0;
  span.first_cycle = 0;
  span.last_cycle = 0;
  foreach (b2_log[inst][k]) begin
    b2_cmd_t entry = b2_log[inst][k];
    if (entry.cycle < job.begin_cycle || entry.cycle > job.end_cycle) continue;
    if (entry.bank == job.bank && !entry.stream) last = k;
  end
  foreach (b2_log[inst][k]) begin
    b2_cmd_t entry = b2_log[inst][k];
    if (entry.cycle < job.begin_cycle || entry.cycle > job.end_cycle || k > last) continue;
    if (entry.bank == job.bank) begin
      if (entry.stream) begin
        if (phase < B2_PREREAD) begin
          if (entry.row == job.source_row) begin
            if (phase < 0) span.first_cycle = entry.cycle;
            phase = B2_SOURCE;
            span.source_senses++;
            span.job_has[B2_SOURCE] = 1'b1;
          end else if (phase == B2_SOURCE) begin
            report_error($sformatf("%s: read of row %0d sensed in the job's bank at cycle %0d, in the job's source part",
                                   what, entry.row, entry.cycle));
          end
        end else begin
          if (in_pair) begin
            report_error($sformatf("%s: read of row %0d sensed inside a verify pair at cycle %0d",
                                   what, entry.row, entry.cycle));
          end
          span.lent++;
        end
        continue;
      end
      span.job_commands++;
      span.last_cycle = entry.cycle;
      if (phase < 0) span.first_cycle = entry.cycle;
      if (entry.row != program_row) begin
        program_row = entry.row;
        spare = entry.row >= B2_SPARE_ROW;
        late = 1'b0;
        second = 1'b0;
        if (!entry.verify_lo) begin
          report_error($sformatf("%s: the write of row %0d begins with no pre-read", what,
                                 entry.row));
        end
        phase = B2_PREREAD;
      end
      if (entry.verify_lo) begin
        if (in_pair) report_error($sformatf("%s: two VERIFY_LO senses in a row", what));
        in_pair = 1'b1;
      end else if (entry.verify_hi) begin
        in_pair = 1'b0;
      end else begin
        if (entry.kind == PK_SET && late) second = 1'b1;
        if (entry.kind != PK_SET) late = 1'b1;
        phase = entry.kind == PK_SET ? B2_SET : entry.kind == PK_RESET ? B2_RESET : B2_PSET;
      end
      span.job_has[phase] = 1'b1;
      if (second) span.job_has[B2_SECOND] = 1'b1;
      if (spare) span.job_has[B2_SPARE] = 1'b1;
    end else if (entry.stream && phase >= 0) begin
      span.free_reads[phase]++;
      if (second && phase != B2_SOURCE) span.free_reads[B2_SECOND]++;
      if (spare && phase != B2_SOURCE) span.free_reads[B2_SPARE]++;
    end
  end
endfunction

// Free-bank reads in every phase that the job went through
function automatic void b2_check_phases(input b2_job_t job, input b2_span_t span,
                                        input string what);
  string text = "";
  if (span.job_commands == 0) begin
    report_error($sformatf("%s: %s: no command of the job in bank %0d", what, job.name, job.bank));
    return;
  end
  if (job.need_source && !span.job_has[B2_SOURCE]) begin
    report_error($sformatf("%s: %s: no source sense of row %0d", what, job.name, job.source_row));
  end
  if (job.need_second && !span.job_has[B2_SECOND]) begin
    report_error($sformatf("%s: %s: corner not reached: no second write", what, job.name));
  end
  if (job.need_spare && !span.job_has[B2_SPARE]) begin
    report_error($sformatf("%s: %s: corner not reached: no rerun on a spare", what, job.name));
  end
  for (int p = 0; p < B2_PHASES; p++) begin
    if (!span.job_has[p]) continue;
    text = {text, $sformatf(" %s %0d", b2_phase_name(p), span.free_reads[p])};

    // The stream starts at the patrol's source sense, so the save's source part may pass
    // before the first free-bank read is sensed
    if (p == B2_SOURCE && job.name == "patrol save") continue;
    if (span.free_reads[p] == 0) begin
      report_error($sformatf("%s: %s: no free-bank read in its %s", what, job.name,
                             b2_phase_name(p)));
    end
  end
  $display("%s: %s, %0d job commands, %0d source senses, %0d lent; free-bank reads:%s", what,
           job.name, span.job_commands, span.source_senses, span.lent, text);
endfunction

// Register access of these tests, one access at a time per controller across their threads
// A flag per controller rather than a semaphore, which Verilator does not take at module scope
bit b2_apb_busy[INSTANCES];

task automatic b2_apb_get(input int inst);
  while (b2_apb_busy[inst]) @(b2_apb_busy[inst]);
  b2_apb_busy[inst] = 1'b1;
endtask

task automatic b2_apb_put(input int inst);
  b2_apb_busy[inst] = 1'b0;
endtask

task automatic b2_rd(input int inst, input int addr, output int value);
  b2_apb_get(inst);
  read_reg(inst, addr, value);
  b2_apb_put(inst);
endtask

task automatic b2_wr(input int inst, input int addr, input int value);
  b2_apb_get(inst);
  write_reg(inst, addr, value);
  b2_apb_put(inst);
endtask

// STATUS.BUSY clear once the bus model has nothing open, through the shared register port
task automatic b2_wait_quiet(input int inst, input int limit = 100000);
  int value;
  int polls = 0;
  axi[inst].wait_idle(limit);
  do begin
    b2_rd(inst, REG_STATUS, value);
    polls++;
  end while ((value & 1) != 0 && polls < limit / 4);
  if ((value & 1) != 0) report_error($sformatf("instance %0d: STATUS.BUSY stays set", inst));
endtask

task automatic b2_scrub(input int inst, input int idle, input int refresh_bits);
  b2_wr(inst, MAINT_REG_SCRUB, (3 << 24) | (3 << 20) | (refresh_bits << 16) | idle);
endtask

task automatic b2_expect(input int inst, input int addr, input int mask, input int value,
                         input string what);
  int seen;

  // The test gives the value of a map register here, so the model's copy is not compared
  if (addr >= REG_START && addr < 'h400) lzf_txn_map_hw_changed(inst);
  b2_rd(inst, addr, seen);
  if ((seen & mask) != (value & mask)) begin
    report_error($sformatf("instance %0d: %s: register 0x%03x reads 0x%08x, expected 0x%08x under 0x%08x",
                           inst, what, addr, seen, value, mask));
  end
endtask

function automatic int b2_ctrl(input int inst, input bit host_en, input bit scrub_pause);
  return (host_en ? CTRL_HOST_EN : 0) | (map_sync[inst] ? CTRL_MAP_SYNC : 0) |
      (scrub_pause ? CTRL_SCRUB_PAUSE : 0);
endfunction

// MAP_SEQ reaches a value; the cycle in which it was seen, 0 when not within the limit
task automatic b2_wait_seq(input int inst, input int target, input int limit,
                           output longint unsigned seen_cycle, input string what);
  int value;
  longint unsigned since = cycle;
  seen_cycle = 0;
  do begin
    b2_rd(inst, REG_MAP_SEQ, value);
    if ((value & 'hffff) == (target & 'hffff)) begin
      seen_cycle = cycle;
      return;
    end
    wait_cycles(4);
  end while (cycle - since < limit);
  report_error($sformatf("instance %0d: %s: MAP_SEQ 0x%04x, expected 0x%04x within %0d cycles",
                         inst, what, value, target, limit));
endtask

// First stream sense of a bank row from a cycle on; 0 when not within the limit
task automatic b2_wait_sense(input int inst, input int bank, input int row,
                             input longint unsigned from, input int limit,
                             output longint unsigned seen_cycle);
  int index = 0;
  longint unsigned since = cycle;
  seen_cycle = 0;
  while (cycle - since < limit) begin
    for (; index < b2_log[inst].size(); index++) begin
      b2_cmd_t entry = b2_log[inst][index];
      if (entry.cycle >= from && entry.stream && entry.bank == bank && entry.row == row) begin
        seen_cycle = entry.cycle;
        return;
      end
    end
    @(posedge clk);
  end
endtask

// Whether a line's row decodes to its data with the given references, or is uncorrectable
function automatic bit b2_decodes(input int inst, input int la, input ref_set_t refs,
                                  input line_t expected, input bit good);
  line_t data;
  int odd_status;
  int even_status;
  int even_bits;
  bit fmt;
  bit [7:0] flags;
  bit uncorrectable;
  lzf_ref_decode(b2_peek(inst, line_row(inst, la), refs), 1'(line_fmt(inst, la)), data,
                 odd_status, even_status, even_bits, fmt, flags);
  uncorrectable = odd_status == REF_UNCORR || even_status == REF_UNCORR;
  return good ? !uncorrectable && data == expected : uncorrectable;
endfunction

// A line aged so that its first sense is uncorrectable and the sense with r1 raised by 5
// (LADDER0 5 << 8) decodes it
localparam ref_set_t B2_STEP1_REFS = '{r2: 6'd40, r1: 6'd27, r0: 6'd17};

function automatic bit b2_aged_line(input int inst, input int la, output line_t data);
  for (int draw = 0; draw < 40; draw++) begin
    data = random_line();
    preload_line(inst, la, data);
    mac_set_age(inst, line_row(inst, la), 1000.0);
    if (b2_decodes(inst, la, READ_REFS, data, 1'b0) && b2_decodes(inst, la, B2_STEP1_REFS, data,
                                                                   1'b1)) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Lowest retirement entry that is not valid, from the model's copy of the table
function automatic int b2_free_entry(input int inst);
  for (int k = 0; k < 64; k++) begin
    if ((b2_model_reg(inst, REG_RETIRE0 + 4 * k) & RETIRE_VALID) == 0) return k;
  end
  return -1;
endfunction

// rww_phases: bank J runs a whole-line program, a partial program whose fill read needs a
// ladder step, a program whose stuck cell flips subblock 2, one that reruns on a spare, the gap
// move that the fifth program makes due, and a patrol save with its restore, while a stream of
// clean reads of the other bank runs. The first pass has no read of bank J; the second adds
// single reads of bank J at random times, among them reads of the moving and of the saved line.
// Instance 0 has bank 1 as its job's bank and instance 1 bank 0.

b2_job_t b2_jobs[INSTANCES][$];
int b2_done_lines[INSTANCES][$];
int b2_paused_seen[INSTANCES];
bit b2_poll_on[INSTANCES];
bit b2_reader_on[INSTANCES];
longint unsigned b2_stream_from[INSTANCES][$];
longint unsigned b2_stream_to[INSTANCES][$];

task automatic b2_status_poller(input int inst);
  int value;
  while (b2_poll_on[inst]) begin
    b2_rd(inst, REG_STATUS, value);
    if ((value & B2_STATUS_PAUSED) != 0) b2_paused_seen[inst]++;
    wait_cycles(20 + $urandom % 20);
  end
endtask

task automatic b2_reader(input int inst, input int id);
  lzf_axi_txn txn;
  while (b2_reader_on[inst]) begin
    wait_cycles($urandom % 80);
    if (!b2_reader_on[inst] || b2_done_lines[inst].size() == 0) continue;
    txn = read_line(inst, id, b2_done_lines[inst][$urandom%b2_done_lines[inst].size()]);
    axi[inst].wait_txn(txn);
  end
endtask

task automatic b2_stream_stop(input int inst);
  b2_stream_on[inst] = 1'b0;
  b2_stream_to[inst].push_back(cycle);
  axi[inst].wait_idle();
endtask

task automatic b2_stream_go(input int inst);
  b2_stream_from[inst].push_back(cycle + 20);
  b2_stream_start(inst, 0);
endtask

function automatic b2_job_t b2_job(input string name, input int bank, input longint unsigned begin_cycle,
                                  input longint unsigned end_cycle, input int source_row,
                                  input bit need_source, input bit need_second,
                                  input bit need_spare);
  b2_job_t job;
  job.name = name;
  job.bank = bank;
  job.begin_cycle = begin_cycle;
  job.end_cycle = end_cycle;
  job.source_row = source_row;
  job.need_source = need_source;
  job.need_second = need_second;
  job.need_spare = need_spare;
  return job;
endfunction

task automatic b2_phase_write(input int inst, input int bank, input string name,
                              input lzf_axi_txn txn, input int la, input int source_row,
                              input bit need_source, input bit need_second, input bit need_spare,
                              input string what);
  wait_write(inst, txn, RESP_OKAY, $sformatf("%s: %s", what, name));
  if (!txn.done) return;
  b2_jobs[inst].push_back(b2_job(name, bank, b2_cycle_of(txn.start_ps), b2_cycle_of(txn.done_ps),
                                 source_row, need_source, need_second, need_spare));
  b2_done_lines[inst].push_back(la);
endtask

task automatic b2_phases_pass(input int inst, input int bank, input int pass);
  string what = $sformatf("rww_phases instance %0d pass %0d", inst, pass);
  int base = B2_WRITES + 8 * pass;
  int slot = pass == 0 ? 3 : 5;
  int la;
  int fmt;
  int trow;
  int value;
  int spare_ptr;
  int entry;
  int gap;
  int moving_la;
  int saved_la;
  int seq;
  int pause_before;
  longint unsigned seen;
  longint unsigned saved;
  longint unsigned restored;
  line_t data;
  lzf_axi_txn txn;

  b2_rd(inst, REG_PAUSE_COUNT, pause_before);
  b2_paused_seen[inst] = 0;
  b2_stream_go(inst);
  if (pass == 0) begin
    b2_poll_on[inst] = 1'b1;
    fork
      b2_status_poller(inst);
    join_none
  end else begin
    b2_reader_on[inst] = 1'b1;
    fork
      b2_reader(inst, 1);
    join_none
  end

  // Whole line
  la = bank_la(bank, base);
  txn = write_line(inst, 2, la, random_line());
  b2_phase_write(inst, bank, "whole-line program", txn, la, -1, 1'b0, 1'b0, 1'b0, what);

  // Partial line whose fill read needs one ladder step
  la = bank_la(bank, base + 1);
  if (!b2_aged_line(inst, la, data)) report_error({what, ": set-up: no aged line for the fill"});
  txn = axi[inst].write(3, la * 64 + 8, 1, 3, BURST_INCR, no_beats, no_strobes);
  b2_phase_write(inst, bank, "partial program with a ladder step", txn, la,
                 bank_row(line_row(inst, la)), 1'b1, 1'b0, 1'b0, what);

  // Stuck cell that flips subblock 2
  la = bank_la(bank, base + 2);
  data = random_line();
  if (!b2_stick_flip(inst, la, data, 2)) report_error({what, ": set-up: no stuck cell that flips"});
  txn = write_line(inst, 4, la, data);
  b2_phase_write(inst, bank, "program with a flip", txn, la, -1, 1'b0, 1'b1, 1'b0, what);

  // Stuck odd bit over RETIRE_ODD: the program reruns on the bank's next spare
  la = bank_la(bank, base + 3);
  data = random_line();
  trow = line_row(inst, la);
  fmt = line_fmt(inst, la);
  b2_stick_odd(inst, trow, data, fmt, 1);
  spare_ptr = b2_model_reg(inst, b2_spare_reg(bank));
  entry = b2_free_entry(inst);
  b2_rd(inst, REG_MAP_SEQ, seq);
  txn = write_line(inst, 5, la, data);
  b2_phase_write(inst, bank, "program rerun on a spare", txn, la, -1, 1'b0, 1'b0, 1'b1, what);
  b2_expect(inst, b2_spare_reg(bank), -1, spare_ptr + 1, {what, ": spare pointer after the rerun"});
  b2_expect(inst, REG_RETIRE0 + 4 * entry, -1, b2_retire(bank, spare_ptr, bank_row(trow)),
            {what, ": entry of the retired slot"});
  b2_expect(inst, REG_IRQ_STATUS, (1 << IRQ_RETIRE) | (1 << IRQ_MAP_CHANGE),
            (1 << IRQ_RETIRE) | (1 << IRQ_MAP_CHANGE), {what, ": RETIRE and MAP_CHANGE"});
  b2_wr(inst, REG_IRQ_STATUS, 'h1ff);
  b2_adopt_map(inst);
  seq++;

  // The fifth program of the pass makes a gap move due, which copies slot GAP - 1 to GAP
  gap = b2_model_reg(inst, b2_gap_reg(bank));
  moving_la = lzf_txn_slot_la_bank(inst, bank, gap - 1);
  preload_line(inst, moving_la, random_line());
  la = bank_la(bank, base + 4);
  txn = write_line(inst, 6, la, random_line());
  axi[inst].wait_txn(txn);
  if (pass == 1) void'(read_line(inst, 1, moving_la));
  b2_wait_seq(inst, seq + 1, B2_LIMIT, seen, {what, ": gap move"});
  b2_phase_write(inst, bank, "program that makes a move due", txn, la, -1, 1'b0, 1'b0, 1'b0, what);
  b2_jobs[inst].push_back(b2_job("gap move", bank, b2_cycle_of(txn.done_ps), seen,
                                 lzf_txn_slot_row_bank(inst, bank, gap - 1), 1'b1, 1'b0, 1'b0));
  b2_adopt_map(inst);
  b2_expect(inst, b2_gap_reg(bank), -1, gap - 1, {what, ": GAP of the job's bank after the move"});
  b2_expect(inst, b2_start_reg(bank), -1, 0, {what, ": START of the job's bank after the move"});
  b2_done_lines[inst].push_back(moving_la);
  seq++;

  // Patrol save of a slot with one corrected bit and its restore. The patrol waits for an idle
  // host, so the stream stops until the patrol senses the slot.
  saved_la = lzf_txn_slot_la_bank(inst, bank, slot);
  data = random_line();
  preload_line(inst, saved_la, data);
  damage_line(inst, saved_la, 1, 0);
  b2_reader_on[inst] = 1'b0;
  b2_stream_stop(inst);
  b2_scrub(inst, 4, 1);
  b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b0));
  b2_wait_sense(inst, bank, lzf_txn_slot_row_bank(inst, bank, slot), cycle, 600000, seen);
  if (seen == 0) begin
    report_error($sformatf("%s: the patrol did not reach slot %0d of bank %0d", what, slot, bank));
    b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b1));
    return;
  end
  b2_stream_go(inst);
  if (pass == 1) begin
    void'(read_line(inst, 1, saved_la));
    b2_reader_on[inst] = 1'b1;
    fork
      b2_reader(inst, 1);
    join_none
  end
  b2_wait_seq(inst, seq + 1, B2_LIMIT, saved, {what, ": patrol save"});
  b2_expect(inst, REG_REWRITE, -1, B2_REWRITE_VALID | (bank << 16) | slot,
            {what, ": REWRITE after the save"});
  gap = b2_model_reg(inst, b2_gap_reg(bank));
  b2_jobs[inst].push_back(b2_job("patrol save", bank, seen, saved,
                                 lzf_txn_slot_row_bank(inst, bank, slot), 1'b1, 1'b0, 1'b0));
  b2_wait_seq(inst, seq + 2, B2_LIMIT, restored, {what, ": restore"});
  b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b1));
  b2_jobs[inst].push_back(b2_job("restore", bank, saved, restored,
                                 lzf_txn_slot_row_bank(inst, bank, gap), 1'b1, 1'b0, 1'b0));
  b2_expect(inst, REG_REWRITE, -1, (bank << 16) | slot, {what, ": REWRITE after the restore"});
  b2_done_lines[inst].push_back(saved_la);
  wait_cycles(200);

  b2_reader_on[inst] = 1'b0;
  b2_poll_on[inst] = 1'b0;
  b2_stream_stop(inst);
  b2_wait_quiet(inst);
  b2_adopt_map(inst);
  b2_rd(inst, REG_PAUSE_COUNT, value);
  b2_phases_check(inst, bank, pass, value - pause_before, what);
endtask

function automatic void b2_phases_check(input int inst, input int bank, input int pass,
                                        input int pause_count, input string what);
  b2_span_t span;
  int lent = 0;
  int worst = 0;
  longint unsigned previous_last = 0;
  foreach (b2_jobs[inst][k]) begin
    b2_job_t job = b2_jobs[inst][k];

    // A move or restore follows its job at once, so its window opens after that job's last
    // command
    if (job.begin_cycle <= previous_last) job.begin_cycle = previous_last + 1;
    b2_span(inst, job, span, what);
    b2_check_phases(job, span, what);
    lent += span.lent;
    previous_last = span.last_cycle;
    if (pass == 0 && span.lent != 0) begin
      report_error($sformatf("%s: %s: %0d reads sensed in the job's bank with no read of it",
                             what, job.name, span.lent));
    end
  end
  b2_jobs[inst].delete();
  if (pause_count != lent) begin
    report_error($sformatf("%s: PAUSE_COUNT went up by %0d, %0d lent reads at the port", what,
                           pause_count, lent));
  end
  if (pass == 0 && b2_paused_seen[inst] != 0) begin
    report_error($sformatf("%s: STATUS.PAUSED read set %0d times with no read of the job's bank",
                           what, b2_paused_seen[inst]));
  end
  if (pass == 0) begin
    foreach (b2_stream_from[inst][k]) begin
      int gap = b2_stream_gaps(inst, 1 - bank, t_sense, b2_stream_from[inst][k],
                               b2_stream_to[inst][k], what);
      if (gap > worst) worst = gap;
    end
    $display("%s: free-bank senses at most %0d cycles apart with no job sense between (limit %0d, and (n + 1) x %0d across n job-bank senses)",
             what, worst, t_sense + 1, t_sense + 1);
  end
  b2_stream_from[inst].delete();
  b2_stream_to[inst].delete();
  void'(b2_stream_latency(inst, t_sense, what));
  b2_stream_reads[inst].delete();
  $display("%s: PAUSE_COUNT up by %0d, %0d lent reads at the port", what, pause_count, lent);
endfunction

task automatic b2_phases_instance(input int inst, input int bank);
  gap_interval[inst] = 5;
  b2_pool(inst, 1 - bank);
  mac_set_drift(inst, 0.11, 0.0, 1.0);
  b2_wr(inst, REG_LADDER_STEPS, 1);
  b2_wr(inst, REG_LADDER0, 5 << 8);
  b2_wr(inst, REG_IRQ_ENABLE, 'h1ff);
  b2_log_on[inst] = 1'b1;
  bring_up(inst);
  for (int pass = 0; pass < 2; pass++) b2_phases_pass(inst, bank, pass);
  scan_map(inst, $sformatf("rww_phases instance %0d", inst));
  b2_log_on[inst] = 1'b0;
  b2_log[inst].delete();
endtask

task automatic test_rww_phases();
  require_banks(2);
  if (timeout_cycles < 6_000_000) timeout_cycles = 6_000_000;
  fork
    b2_phases_instance(0, 1);
    b2_phases_instance(1, 0);
  join
endtask

`LZF_TOP_TEST(rww_phases, test_rww_phases())

// rww_regs: reset values, stored ranges, the retirement rules per bank, refusals while BUSY and
// the wait state of every map write. In the one-bank build the bank-1 addresses are unmapped and
// the BANK fields read 0.

// One APB access driven here, so that its access cycles can be counted
task automatic b2_apb(input int inst, input bit write, input int addr, input int wdata,
                      output int rdata, output bit slverr, output int access_cycles);
  virtual lzf_apb_if vif = apb_vif[inst];
  b2_apb_get(inst);
  @(posedge clk);
  vif.psel <= 1'b1;
  vif.penable <= 1'b0;
  vif.pwrite <= write;
  vif.paddr <= 12'(addr);
  vif.pwdata <= wdata;
  vif.pstrb <= write ? 4'hf : 4'h0;
  vif.pprot <= 3'($urandom);
  @(posedge clk);
  vif.penable <= 1'b1;
  access_cycles = 0;
  do begin
    @(posedge clk);
    access_cycles++;
  end while (vif.pready !== 1'b1 && access_cycles < 64);
  rdata = vif.prdata;
  slverr = vif.pslverr === 1'b1;
  vif.psel <= 1'b0;
  vif.penable <= 1'b0;
  b2_apb_put(inst);
endtask

// A write whose outcome the specification gives: refused or not, the access cycles, and the
// value read back; the model must agree on the outcome
task automatic b2_reg_write(input int inst, input int addr, input int value, input bit refused,
                            input int cycles, input int read_back, input string what);
  int rdata;
  bit slverr;
  int access_cycles;
  bit model_refused;
  b2_apb(inst, 1'b1, addr, value, rdata, slverr, access_cycles);
  model_refused = lzf_txn_apb_write(inst, addr, value, 'hf) != 0;
  if (slverr != refused) begin
    report_error($sformatf("instance %0d: %s: write of 0x%08x to 0x%03x got PSLVERR %0d, expected %0d",
                           inst, what, value, addr, slverr, refused));
  end
  if (model_refused != refused) begin
    report_error($sformatf("instance %0d: %s: the model gives PSLVERR %0d for 0x%08x to 0x%03x",
                           inst, what, model_refused, value, addr));
  end
  if (access_cycles != cycles) begin
    report_error($sformatf("instance %0d: %s: write to 0x%03x took %0d access cycles, expected %0d",
                           inst, what, addr, access_cycles, cycles));
  end
  if (read_back >= 0) b2_expect(inst, addr, -1, read_back, {what, ": read back"});
endtask

task automatic b2_regs_one_bank(input int inst);
  int rdata;
  bit slverr;
  int access_cycles;
  string what = $sformatf("rww_regs one bank, instance %0d", inst);
  b2_expect(inst, B2_REG_VERSION, -1, 'h102, {what, ": VERSION"});
  for (int addr = B2_REG_START1; addr <= B2_REG_SPARE_PTR1; addr += 4) begin
    b2_apb(inst, 1'b0, addr, 0, rdata, slverr, access_cycles);
    if (!slverr || rdata != 0 || access_cycles != 1) begin
      report_error($sformatf("%s: read of 0x%03x: PSLVERR %0d, data 0x%08x, %0d access cycles; expected PSLVERR, 0, 1",
                             what, addr, slverr, rdata, access_cycles));
    end
    b2_reg_write(inst, addr, 5, 1'b1, 1, -1, $sformatf("%s: unmapped 0x%03x", what, addr));
  end
  b2_reg_write(inst, REG_REWRITE, B2_REWRITE_BANK | 5, 1'b0, 2, 5, {what, ": REWRITE.BANK"});
  b2_reg_write(inst, REG_SPARE_PTR, 2, 1'b0, 2, 2, {what, ": SPARE_PTR"});
  b2_reg_write(inst, REG_RETIRE0, b2_retire(1, 1, 100), 1'b0, 2, retire_value(1, 100),
               {what, ": RETIRE0.BANK"});
endtask

task automatic b2_regs_two_banks(input int inst);
  string what = $sformatf("rww_regs instance %0d", inst);
  int value;
  int la = bank_la(0, B2_WRITES);
  longint unsigned since;
  lzf_axi_txn txn;

  // Reset values
  b2_expect(inst, B2_REG_VERSION, -1, 'h102 | B2_DUAL_BANK, {what, ": VERSION"});
  b2_expect(inst, REG_START, -1, 0, {what, ": START at reset"});
  b2_expect(inst, REG_GAP, -1, B2_LINES, {what, ": GAP at reset"});
  b2_expect(inst, REG_SPARE_PTR, -1, 0, {what, ": SPARE_PTR at reset"});
  b2_expect(inst, REG_REWRITE, -1, 0, {what, ": REWRITE at reset"});
  b2_expect(inst, B2_REG_START1, -1, 0, {what, ": START1 at reset"});
  b2_expect(inst, B2_REG_GAP1, -1, B2_LINES, {what, ": GAP1 at reset"});
  b2_expect(inst, B2_REG_SPARE_PTR1, -1, 0, {what, ": SPARE_PTR1 at reset"});
  for (int k = 0; k < 64; k++) b2_expect(inst, REG_RETIRE0 + 4 * k, -1, 0, {what, ": RETIREn at reset"});

  // Stored ranges, one wait state each
  b2_reg_write(inst, REG_START, 'h7fff, 1'b0, 2, 'h3fff, {what, ": START 0x7fff"});
  b2_reg_write(inst, REG_START, 'h4005, 1'b0, 2, 5, {what, ": START 0x4005"});
  b2_reg_write(inst, B2_REG_START1, 'h7fff, 1'b0, 2, 'h3fff, {what, ": START1 0x7fff"});
  b2_reg_write(inst, B2_REG_START1, 'h4006, 1'b0, 2, 6, {what, ": START1 0x4006"});
  b2_reg_write(inst, REG_GAP, 40000, 1'b0, 2, B2_LINES, {what, ": GAP 40000"});
  b2_reg_write(inst, REG_GAP, 16385, 1'b0, 2, B2_LINES, {what, ": GAP 16385"});
  b2_reg_write(inst, REG_GAP, 16383, 1'b0, 2, 16383, {what, ": GAP 16383"});
  b2_reg_write(inst, B2_REG_GAP1, 'hffff, 1'b0, 2, B2_LINES, {what, ": GAP1 0xffff"});
  b2_reg_write(inst, B2_REG_GAP1, 7, 1'b0, 2, 7, {what, ": GAP1 7"});
  b2_reg_write(inst, REG_SPARE_PTR, 100, 1'b0, 2, B2_SPARES, {what, ": SPARE_PTR 100"});
  b2_reg_write(inst, REG_SPARE_PTR, 33, 1'b0, 2, B2_SPARES, {what, ": SPARE_PTR 33"});
  b2_reg_write(inst, B2_REG_SPARE_PTR1, 'h3f, 1'b0, 2, B2_SPARES, {what, ": SPARE_PTR1 63"});
  b2_reg_write(inst, B2_REG_SPARE_PTR1, 31, 1'b0, 2, 31, {what, ": SPARE_PTR1 31"});
  b2_reg_write(inst, REG_REWRITE, B2_REWRITE_BANK | 'h64, 1'b0, 2, B2_REWRITE_BANK | 'h64,
               {what, ": REWRITE with BANK"});
  b2_reg_write(inst, REG_REWRITE, 0, 1'b0, 2, 0, {what, ": REWRITE cleared"});
  b2_reg_write(inst, REG_CTRL, CTRL_SCRUB_PAUSE, 1'b0, 1, CTRL_SCRUB_PAUSE,
               {what, ": CTRL, not a map register"});

  // The example of the specification
  b2_reg_write(inst, REG_SPARE_PTR, 2, 1'b0, 2, 2, {what, ": SPARE_PTR 2"});
  b2_reg_write(inst, B2_REG_SPARE_PTR1, 3, 1'b0, 2, 3, {what, ": SPARE_PTR1 3"});
  b2_reg_write(inst, REG_RETIRE0, b2_retire(1, 1, 100), 1'b0, 2, b2_retire(1, 1, 100),
               {what, ": RETIRE0 bank 1 spare 1 slot 100"});
  b2_reg_write(inst, B2_REG_SPARE_PTR1, 1, 1'b1, 2, 3, {what, ": SPARE_PTR1 1 below bank 1's spare"});
  b2_reg_write(inst, REG_SPARE_PTR, 1, 1'b0, 2, 1, {what, ": SPARE_PTR 1 with no bank-0 entry"});
  b2_reg_write(inst, REG_SPARE_PTR, 2, 1'b0, 2, 2, {what, ": SPARE_PTR back to 2"});
  b2_reg_write(inst, REG_RETIRE0 + 4, b2_retire(0, 1, 100), 1'b0, 2, b2_retire(0, 1, 100),
               {what, ": RETIRE1 bank 0 spare 1 slot 100"});
  b2_reg_write(inst, REG_RETIRE0 + 4, b2_retire(1, 2, 100), 1'b1, 2, b2_retire(0, 1, 100),
               {what, ": RETIRE1 bank 1 slot 100 again"});
  b2_reg_write(inst, REG_RETIRE0 + 8, b2_retire(1, 3, 7), 1'b1, 2, 0,
               {what, ": RETIRE2 bank 1 spare at SPARE_PTR1"});
  b2_reg_write(inst, REG_RETIRE0 + 8, b2_retire(0, 1, 8), 1'b1, 2, 0,
               {what, ": RETIRE2 bank 0 spare 1 again"});
  b2_reg_write(inst, REG_RETIRE0 + 8, b2_retire(1, 2, 8), 1'b0, 2, b2_retire(1, 2, 8),
               {what, ": RETIRE2 bank 1 spare 2 slot 8"});
  b2_reg_write(inst, REG_SPARE_PTR, 1, 1'b1, 2, 2, {what, ": SPARE_PTR 1 below bank 0's spare"});
  b2_reg_write(inst, B2_REG_SPARE_PTR1, 2, 1'b1, 2, 3, {what, ": SPARE_PTR1 2 at bank 1's spare"});
  b2_reg_write(inst, REG_RETIRE0 + 8, b2_retire(1, 2, 8) & ~RETIRE_VALID, 1'b0, 2,
               b2_retire(1, 2, 8) & ~RETIRE_VALID, {what, ": RETIRE2 invalidated"});
  b2_reg_write(inst, B2_REG_SPARE_PTR1, 2, 1'b0, 2, 2, {what, ": SPARE_PTR1 2 above every spare"});

  // Back to a plain map for the traffic below
  for (int k = 0; k < 3; k++) b2_reg_write(inst, REG_RETIRE0 + 4 * k, 0, 1'b0, 2, 0, what);
  b2_reg_write(inst, REG_START, 0, 1'b0, 2, 0, what);
  b2_reg_write(inst, B2_REG_START1, 0, 1'b0, 2, 0, what);
  b2_reg_write(inst, REG_GAP, B2_LINES, 1'b0, 2, B2_LINES, what);
  b2_reg_write(inst, B2_REG_GAP1, B2_LINES, 1'b0, 2, B2_LINES, what);

  // BUSY from an error read held in R
  axi[inst].r_ready_percent = 0;
  txn = read_line(inst, 0, bank_la(1, 5));
  since = cycle;
  do b2_rd(inst, REG_STATUS, value); while ((value & B2_STATUS_BUSY) == 0 && cycle - since < 200);
  if ((value & B2_STATUS_BUSY) == 0) report_error({what, ": BUSY not set by a read held in R"});
  lzf_txn_set_busy(inst, 1);
  b2_reg_write(inst, B2_REG_START1, 9, 1'b1, 2, 0, {what, ": START1 while a read is held in R"});
  b2_reg_write(inst, REG_GAP, 9, 1'b1, 2, B2_LINES, {what, ": GAP while a read is held in R"});
  axi[inst].r_ready_percent = 100;
  axi[inst].wait_txn(txn);
  check_all_slverr(txn);
  b2_wait_quiet(inst);
  lzf_txn_set_busy(inst, 0);

  // BUSY from a bank-0 program queued before HOST_EN was cleared
  b2_wr(inst, REG_CTRL, CTRL_HOST_EN | CTRL_SCRUB_PAUSE);
  txn = write_line(inst, 1, la, random_line());
  while (!txn.aw_done) @(posedge clk);
  b2_wr(inst, REG_CTRL, CTRL_SCRUB_PAUSE);
  b2_rd(inst, REG_STATUS, value);
  if ((value & B2_STATUS_BUSY) == 0) begin
    report_error({what, ": BUSY not set while a queued program runs"});
  end else begin
    lzf_txn_set_busy(inst, 1);
    b2_reg_write(inst, B2_REG_START1, 9, 1'b1, 2, 0, {what, ": START1 while a bank-0 program runs"});
    b2_reg_write(inst, B2_REG_SPARE_PTR1, 9, 1'b1, 2, 2,
                 {what, ": SPARE_PTR1 while a bank-0 program runs"});
  end
  wait_write(inst, txn, RESP_OKAY, {what, ": program queued before HOST_EN was cleared"});
  b2_wait_quiet(inst);
  lzf_txn_set_busy(inst, 0);
  b2_reg_write(inst, B2_REG_START1, 9, 1'b0, 2, 9, {what, ": START1 once BUSY is clear"});
  b2_reg_write(inst, B2_REG_START1, 0, 1'b0, 2, 0, what);
  $display("%s: register rules checked", what);
endtask

task automatic test_rww_regs();
  $display("rww_regs: %0d bank(s)", BANKS);
  for (int inst = 0; inst < INSTANCES; inst++) begin
    if (BANKS == 2) b2_regs_two_banks(inst);
    else b2_regs_one_bank(inst);
  end
endtask

`LZF_TOP_TEST(rww_regs, test_rww_regs())

// rww_moves_both: four programs alternating between the banks, held by MAP_SYNC and released,
// run in AW order one at a time. Then with GAP_INTERVAL 1 a program in each bank completes while
// HOST_EN is clear, so that both moves are due, and the moves run in the order in which they
// became due once HOST_EN is set again with reads of both banks streaming.

// Job commands (verify senses and pulses) from a cycle on, as runs of one bank and row
task automatic b2_job_runs(input int inst, input longint unsigned from, output int banks[$],
                           output int rows[$], output longint unsigned first[$],
                           output longint unsigned last[$]);
  banks.delete();
  rows.delete();
  first.delete();
  last.delete();
  foreach (b2_log[inst][k]) begin
    b2_cmd_t entry = b2_log[inst][k];
    if (entry.cycle < from || entry.stream) continue;
    if (banks.size() != 0 && banks[$] == entry.bank && rows[$] == entry.row) begin
      last[$] = entry.cycle;
    end else begin
      banks.push_back(entry.bank);
      rows.push_back(entry.row);
      first.push_back(entry.cycle);
      last.push_back(entry.cycle);
    end
  end
endtask

// Stream senses of a bank in a range of cycles, and the first on a row
function automatic int b2_reads_between(input int inst, input int bank,
                                        input longint unsigned from, input longint unsigned to);
  int count = 0;
  foreach (b2_log[inst][k]) begin
    if (b2_log[inst][k].cycle > from && b2_log[inst][k].cycle < to && b2_log[inst][k].stream &&
        b2_log[inst][k].bank == bank) begin
      count++;
    end
  end
  return count;
endfunction

function automatic longint unsigned b2_first_sense(input int inst, input int bank, input int row,
                                                   input longint unsigned from);
  foreach (b2_log[inst][k]) begin
    if (b2_log[inst][k].cycle >= from && b2_log[inst][k].stream && b2_log[inst][k].bank == bank &&
        b2_log[inst][k].row == row) begin
      return b2_log[inst][k].cycle;
    end
  end
  return 0;
endfunction

// Software's map keeper: on each map change it reads the whole map of both banks and writes
// MAP_ACK a set time later; the cycle of each acknowledgement is kept
bit b2_keeper_on[INSTANCES];
int b2_keeper_delay[INSTANCES];
longint unsigned b2_ack_cycle[INSTANCES][int];
bit b2_keeper_hold[INSTANCES];
bit b2_keeper_busy[INSTANCES];
int b2_map_saves[INSTANCES];

// A saved REWRITE value at which the keeper stops acknowledging
int b2_keeper_stop_at[INSTANCES];
bit b2_keeper_stopped[INSTANCES];

task automatic b2_keeper(input int inst);
  int seq;
  int again;
  while (b2_keeper_on[inst]) begin
    wait_cycles(8);
    if (b2_keeper_hold[inst] || rst_n[inst] !== 1'b1) continue;
    b2_keeper_busy[inst] = 1'b1;
    b2_rd(inst, REG_MAP_SEQ, seq);
    if (seq != b2_model_reg(inst, REG_MAP_ACK)) begin
      do begin
        b2_save(inst);
        again = seq;
        b2_rd(inst, REG_MAP_SEQ, seq);
      end while (again != seq);
      if ((b2_saved[inst][REG_REWRITE] & B2_REWRITE_VALID) != 0) b2_random_patrol_saves[inst]++;
      if (b2_keeper_stop_at[inst] != 0 && b2_saved[inst][REG_REWRITE] == b2_keeper_stop_at[inst]) begin
        b2_keeper_stopped[inst] = 1'b1;
      end
      if (b2_keeper_delay[inst] > 0) wait_cycles(b2_keeper_delay[inst]);
      if (!b2_keeper_hold[inst] && !b2_keeper_stopped[inst] && rst_n[inst] === 1'b1) begin
        b2_wr(inst, REG_MAP_ACK, seq);
        b2_wr(inst, REG_IRQ_STATUS, 1 << IRQ_MAP_CHANGE);
        b2_ack_cycle[inst][seq] = cycle;
        b2_map_saves[inst]++;
      end
    end
    b2_keeper_busy[inst] = 1'b0;
  end
endtask

// The saved map of both banks, with the counts and ages where asked
int b2_saved[INSTANCES][int];
bit b2_save_counts[INSTANCES];

task automatic b2_save(input int inst);
  int value;
  int addrs[$];
  lzf_txn_map_hw_changed(inst);
  for (int addr = REG_START; addr <= B2_REG_SPARE_PTR1; addr += 4) addrs.push_back(addr);
  for (int k = 0; k < 32; k++) addrs.push_back(REG_REGION0 + 4 * k);
  for (int k = 0; k < 64; k++) addrs.push_back(REG_RETIRE0 + 4 * k);
  for (int k = 0; k < 32 && b2_save_counts[inst]; k++) addrs.push_back(REG_PCOUNT0 + 4 * k);
  for (int k = 0; k < 32 && b2_save_counts[inst]; k++) addrs.push_back(REG_AGE0 + 4 * k);
  foreach (addrs[k]) begin
    b2_rd(inst, addrs[k], value);
    b2_saved[inst][addrs[k]] = value;
    lzf_txn_map_adopt(inst, addrs[k], value);
  end
endtask

// Counts and ages first, then both spare pointers, then the rest of the map
task automatic b2_restore(input int inst);
  int addr;
  for (int k = 0; k < 32; k++) begin
    if (b2_saved[inst].exists(REG_PCOUNT0 + 4 * k)) begin
      b2_wr(inst, REG_PCOUNT0 + 4 * k, b2_saved[inst][REG_PCOUNT0+4*k]);
      b2_wr(inst, REG_AGE0 + 4 * k, b2_saved[inst][REG_AGE0+4*k]);
    end
  end
  if (b2_saved[inst].exists(REG_SPARE_PTR)) begin
    b2_wr(inst, REG_SPARE_PTR, b2_saved[inst][REG_SPARE_PTR]);
    b2_wr(inst, B2_REG_SPARE_PTR1, b2_saved[inst][B2_REG_SPARE_PTR1]);
  end
  if (b2_saved[inst].first(addr)) begin
    do begin
      if (addr == REG_SPARE_PTR || addr == B2_REG_SPARE_PTR1 || addr >= REG_PCOUNT0) continue;
      if (b2_saved[inst][addr] != 0 || addr == REG_GAP || addr == B2_REG_GAP1) begin
        b2_wr(inst, addr, b2_saved[inst][addr]);
      end
    end while (b2_saved[inst].next(addr));
  end
endtask

task automatic b2_moves_round(input int inst, input int first_bank, input bit sync,
                              input int round);
  string what = $sformatf("rww_moves_both instance %0d round %0d", inst, round);
  int second_bank = 1 - first_bank;
  int gaps[2];
  int seq;
  int banks[$];
  int rows[$];
  longint unsigned first[$];
  longint unsigned last[$];
  longint unsigned host_on;
  longint unsigned done;
  longint unsigned second_ready;
  longint unsigned source[2];
  longint unsigned end_of[2];
  int source_row[2];
  int order = 0;
  lzf_axi_txn writes[2];

  for (int b = 0; b < 2; b++) begin
    gaps[b] = b2_model_reg(inst, b2_gap_reg(b));
    source_row[b] = lzf_txn_slot_row_bank(inst, b, gaps[b] - 1);
    preload_line(inst, lzf_txn_slot_la_bank(inst, b, gaps[b] - 1), random_line());
  end
  b2_rd(inst, REG_MAP_SEQ, seq);

  // Both programs complete with HOST_EN clear
  writes[0] = write_line(inst, 1, bank_la(first_bank, B2_WRITES + 16 + 2 * round), random_line());
  writes[1] = write_line(inst, 2, bank_la(second_bank, B2_WRITES + 17 + 2 * round), random_line());
  while (writes[1].w_sent < 8 || !writes[1].aw_done) @(posedge clk);
  b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b0, 1'b1));
  for (int k = 0; k < 2; k++) axi[inst].wait_txn(writes[k], 20000);
  for (int k = 0; k < 2; k++) begin
    if (!writes[k].done || writes[k].bresp != RESP_OKAY) begin
      report_error($sformatf("%s: program %0d missed: no OKAY while HOST_EN is clear", what, k));
    end
  end
  wait_cycles(300);
  b2_expect(inst, REG_MAP_SEQ, -1, seq, {what, ": no move while HOST_EN is clear"});

  // Reads of both banks stream while the moves run
  host_on = cycle;
  b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b1));
  b2_stream_start(inst, 0);
  b2_wait_seq(inst, seq + 2, B2_LIMIT, done, {what, ": both moves"});
  b2_stream_stop(inst);
  b2_job_runs(inst, host_on, banks, rows, first, last);

  // Each move: its source sense, then its runs on the gap row
  for (int k = 0; k < 2; k++) begin
    int bank = k == 0 ? first_bank : second_bank;
    int gap_row = lzf_txn_slot_row_bank(inst, bank, gaps[bank]);
    source[k] = b2_first_sense(inst, bank, source_row[bank], k == 0 ? host_on : end_of[0]);
    end_of[k] = 0;
    foreach (banks[r]) if (banks[r] == bank && rows[r] == gap_row) end_of[k] = last[r];
    if (source[k] == 0 || end_of[k] == 0) begin
      report_error($sformatf("%s: move %0d of bank %0d: source sense at %0d, last command at %0d",
                             what, k, bank, source[k], end_of[k]));
      return;
    end
  end
  if (banks.size() == 0 || banks[0] != first_bank) begin
    report_error($sformatf("%s: the first job after HOST_EN is not bank %0d's move", what,
                           first_bank));
  end
  if (source[1] <= end_of[0]) begin
    report_error($sformatf("%s: the second move's source sense at %0d comes before the first move's last command at %0d",
                           what, source[1], end_of[0]));
  end
  if (b2_reads_between(inst, first_bank, host_on, source[0]) > 2) begin
    report_error($sformatf("%s: %0d reads of bank %0d passed its move, READ_RUN_LIMIT 2", what,
                           b2_reads_between(inst, first_bank, host_on, source[0]), first_bank));
  end

  // The reads that pass the second move count from the first one's completion, which comes
  // at most tSENSE + 13 cycles after its last verify sense, and with MAP_SYNC from the
  // acknowledgement of its change
  second_ready = end_of[0] + t_sense + 13;
  if (sync && b2_ack_cycle[inst].exists(seq + 1) && b2_ack_cycle[inst][seq+1] > second_ready) begin
    second_ready = b2_ack_cycle[inst][seq+1];
  end
  if (b2_reads_between(inst, second_bank, second_ready, source[1]) > 2) begin
    report_error($sformatf("%s: %0d reads of bank %0d passed its move, READ_RUN_LIMIT 2", what,
                           b2_reads_between(inst, second_bank, second_ready, source[1]),
                           second_bank));
  end
  if (sync) begin
    if (!b2_ack_cycle[inst].exists(seq + 1)) begin
      report_error($sformatf("%s: no acknowledgement of MAP_SEQ %0d", what, seq + 1));
    end else if (source[1] <= b2_ack_cycle[inst][seq+1]) begin
      report_error($sformatf("%s: the second move's source sense at %0d comes before MAP_ACK covers the first's change at %0d",
                             what, source[1], b2_ack_cycle[inst][seq+1]));
    end
  end

  // The map as the model moves it
  lzf_txn_gap_move_bank(inst, first_bank);
  lzf_txn_gap_move_bank(inst, second_bank);
  lzf_txn_map_hw_changed(inst);
  b2_expect(inst, REG_MAP_SEQ, -1, seq + 2, {what, ": MAP_SEQ"});
  for (int b = 0; b < 2; b++) begin
    b2_expect(inst, b2_gap_reg(b), -1, gaps[b] - 1, $sformatf("%s: GAP of bank %0d", what, b));
    b2_expect(inst, b2_start_reg(b), -1, 0, $sformatf("%s: START of bank %0d", what, b));
  end
  $display("%s: moves of bank %0d (source %0d to %0d) and bank %0d (source %0d to %0d), %0d and %0d reads passed them",
           what, first_bank, source[0], end_of[0], second_bank, source[1], end_of[1],
           b2_reads_between(inst, first_bank, host_on, source[0]),
           b2_reads_between(inst, second_bank, second_ready, source[1]));
  b2_wait_quiet(inst);
  scan_map(inst, what);
endtask

task automatic b2_moves_instance(input int inst);
  string what = $sformatf("rww_moves_both instance %0d", inst);
  int value;
  lzf_axi_txn writes[$];
  int banks[$];
  int rows[$];
  longint unsigned first[$];
  longint unsigned last[$];
  longint unsigned from;

  b2_stream_lines[inst].delete();
  for (int k = 0; k < 32; k++) begin
    for (int b = 0; b < 2; b++) begin
      int la = bank_la(b, B2_POOL + k);
      preload_line(inst, la, random_line());
      b2_stream_lines[inst].push_back(la);
    end
  end
  gap_interval[inst] = 0;
  map_sync[inst] = 1'b1;
  b2_log_on[inst] = 1'b1;
  bring_up(inst);

  // Held by MAP_SYNC with MAP_ACK ahead of MAP_SEQ, then released
  b2_wr(inst, REG_MAP_ACK, 1);
  from = cycle;
  for (int k = 0; k < 4; k++) begin
    writes.push_back(write_line(inst, k, bank_la(k % 2, B2_WRITES + k), random_line()));
  end
  foreach (writes[k]) while (writes[k].w_sent < 8) @(posedge clk);
  wait_cycles(200);
  b2_job_runs(inst, from, banks, rows, first, last);
  if (banks.size() != 0) report_error({what, ": a program started while MAP_ACK differs from MAP_SEQ"});
  b2_wr(inst, REG_MAP_ACK, 0);
  foreach (writes[k]) wait_write(inst, writes[k], RESP_OKAY, {what, ": released program"});
  b2_job_runs(inst, from, banks, rows, first, last);
  if (banks.size() != 4) begin
    report_error($sformatf("%s: %0d runs of job commands for 4 programs", what, banks.size()));
  end else begin
    foreach (writes[k]) begin
      int la = bank_la(k % 2, B2_WRITES + k);
      if (banks[k] != k % 2 || rows[k] != bank_row(line_row(inst, la))) begin
        report_error($sformatf("%s: job %0d on bank %0d row %0d, expected the program of line 0x%04x in bank %0d row %0d",
                               what, k, banks[k], rows[k], la, k % 2, bank_row(line_row(inst, la))));
      end
    end
  end
  $display("%s: four held programs ran in AW order, one at a time", what);

  // Moves due in both banks
  map_sync[inst] = 1'b0;
  b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b1));
  b2_wr(inst, REG_WEAR, 1);
  b2_wr(inst, REG_ARB, (4 << 8) | 2);
  b2_moves_round(inst, 0, 1'b0, 0);
  b2_moves_round(inst, 1, 1'b0, 1);

  // With MAP_SYNC the second move waits for the acknowledgement of the first one's change
  b2_rd(inst, REG_MAP_SEQ, value);
  b2_wr(inst, REG_MAP_ACK, value);
  map_sync[inst] = 1'b1;
  b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b1));
  b2_keeper_delay[inst] = 500;
  b2_keeper_on[inst] = 1'b1;
  fork
    b2_keeper(inst);
  join_none
  b2_moves_round(inst, $urandom % 2, 1'b1, 2);
  b2_keeper_on[inst] = 1'b0;
  wait_cycles(20);
  while (b2_keeper_busy[inst]) @(posedge clk);
  b2_log_on[inst] = 1'b0;
  b2_log[inst].delete();
endtask

task automatic test_rww_moves_both();
  require_banks(2);
  fork
    b2_moves_instance(0);
    b2_moves_instance(1);
  join
endtask

`LZF_TOP_TEST(rww_moves_both, test_rww_moves_both())

// rww_retire: one bank with spares 30 and 31 left, the other with none, and an entry of the
// other bank for the same slot number. Instance 0 has its spares in bank 0, instance 1 in bank 1.

function automatic int b2_pulses_on(input int inst, input int bank, input int row);
  int count = 0;
  foreach (b2_log[inst][k]) begin
    if (b2_log[inst][k].pulse && b2_log[inst][k].bank == bank && b2_log[inst][k].row == row) count++;
  end
  return count;
endfunction

function automatic int b2_spare_pulses(input int inst, input int bank);
  int count = 0;
  foreach (b2_log[inst][k]) begin
    if (b2_log[inst][k].pulse && b2_log[inst][k].bank == bank &&
        b2_log[inst][k].row >= B2_SPARE_ROW) begin
      count++;
    end
  end
  return count;
endfunction

task automatic b2_causes(input int inst, input int expected, input string what);
  b2_expect(inst, REG_IRQ_STATUS, 'h1ff, expected, {what, ": causes"});
  b2_wr(inst, REG_IRQ_STATUS, 'h1ff);
endtask

task automatic b2_retire_instance(input int inst, input int spare_bank);
  string what = $sformatf("rww_retire instance %0d", inst);
  int none_bank = 1 - spare_bank;
  int slot_s = 200;
  int la_other = bank_la(none_bank, slot_s);
  int la[4];
  int slots[4] = '{200, 300, 400, 401};
  int fmt;
  int value;
  line_t data[4];
  line_t other_data = random_line();
  lzf_axi_txn txn;
  resid_entry_t entries[$];

  for (int k = 0; k < 4; k++) begin
    la[k] = bank_la(k < 2 ? spare_bank : none_bank, slots[k]);
    data[k] = random_line();
  end

  // Spares 30 and 31 left in one bank, none in the other, whose slot 200 is in its spare 5
  b2_wr(inst, b2_spare_reg(spare_bank), 30);
  b2_wr(inst, b2_spare_reg(none_bank), 32);
  b2_wr(inst, REG_RETIRE0, b2_retire(none_bank, 5, slot_s));
  preload_line(inst, la_other, other_data);
  if (line_row(inst, la_other) != tb_row(none_bank, B2_SPARE_ROW + 5)) begin
    report_error($sformatf("%s: set-up: line 0x%04x not in spare 5 of bank %0d", what, la_other,
                           none_bank));
  end
  b2_wr(inst, REG_IRQ_ENABLE, 'h1ff);
  b2_log_on[inst] = 1'b1;
  bring_up(inst);

  // Slot 200 of the bank with spares, one wrong odd bit: reruns on spare 30 and retires there
  fmt = line_fmt(inst, la[0]);
  b2_stick_odd(inst, line_row(inst, la[0]), data[0], fmt, 1);
  txn = write_line(inst, 0, la[0], data[0]);
  wait_write(inst, txn, RESP_OKAY, {what, ": program rerun on spare 30"});
  b2_wait_quiet(inst);
  b2_expect(inst, b2_spare_reg(spare_bank), -1, 31, {what, ": pointer after spare 30"});
  b2_expect(inst, REG_RETIRE0, -1, b2_retire(none_bank, 5, slot_s), {what, ": other bank's entry"});
  b2_expect(inst, REG_RETIRE0 + 4, -1, b2_retire(spare_bank, 30, slot_s),
            {what, ": entry of slot 200 in the bank with spares"});
  b2_expect(inst, REG_MAP_SEQ, -1, 1, {what, ": MAP_SEQ after the retirement"});
  if (b2_pulses_on(inst, spare_bank, B2_SPARE_ROW + 30) == 0) begin
    report_error($sformatf("%s: no pulse on spare 30 (row %0d) of bank %0d", what,
                           B2_SPARE_ROW + 30, spare_bank));
  end
  b2_adopt_map(inst);
  expect_resid(inst, la[0], line_row(inst, la[0]), data[0], fmt, {what, ": rerun on spare 30"});
  b2_causes(inst, (1 << IRQ_MAP_CHANGE) | (1 << IRQ_RETIRE), {what, ": rerun on spare 30"});

  // Slot 300 and spare 31 both with a wrong odd bit: the last spare is claimed and the program
  // ends over the limit on it
  fmt = line_fmt(inst, la[1]);
  b2_stick_odd(inst, line_row(inst, la[1]), data[1], fmt, 1);
  b2_stick_odd(inst, tb_row(spare_bank, B2_SPARE_ROW + 31), data[1], fmt, 1);
  txn = write_line(inst, 1, la[1], data[1]);
  wait_write(inst, txn, RESP_OKAY, {what, ": program over the limit on spare 31"});
  b2_wait_quiet(inst);
  b2_expect(inst, b2_spare_reg(spare_bank), -1, 32, {what, ": pointer after spare 31"});
  b2_expect(inst, REG_RETIRE0 + 8, -1, b2_retire(spare_bank, 31, slots[1]),
            {what, ": entry of slot 300"});
  b2_expect(inst, REG_MAP_SEQ, -1, 2, {what, ": MAP_SEQ after the second retirement"});
  if (b2_pulses_on(inst, spare_bank, B2_SPARE_ROW + 31) == 0) begin
    report_error($sformatf("%s: no pulse on spare 31 of bank %0d", what, spare_bank));
  end
  b2_adopt_map(inst);
  expect_resid(inst, la[1], tb_row(spare_bank, B2_SPARE_ROW + 31), data[1], fmt,
               {what, ": over the limit on spare 31"});
  b2_causes(inst, (1 << IRQ_MAP_CHANGE) | (1 << IRQ_RETIRE) | (1 << IRQ_WRITE_FAIL) |
            (1 << IRQ_RESIDUAL), {what, ": over the limit on spare 31"});

  // The bank with no spare left: one wrong odd bit stays within the code, two go past it
  for (int k = 2; k < 4; k++) begin
    string case_what = $sformatf("%s: %0d stuck odd bit(s) with no spare left", what, k - 1);
    fmt = line_fmt(inst, la[k]);
    b2_stick_odd(inst, line_row(inst, la[k]), data[k], fmt, k - 1);
    if (k == 3) lzf_txn_allow_program_fail(inst, la[k], 1);
    txn = write_line(inst, k, la[k], data[k]);
    wait_write(inst, txn, k == 2 ? RESP_OKAY : RESP_SLVERR, case_what);
    b2_wait_quiet(inst);
    b2_expect(inst, b2_spare_reg(none_bank), -1, 32, {case_what, ": pointer"});
    b2_expect(inst, REG_RETIRE0 + 12, -1, 0, {case_what, ": no new entry"});
    b2_expect(inst, REG_MAP_SEQ, -1, 2, {case_what, ": no map change"});
    expect_resid(inst, la[k], line_row(inst, la[k]), data[k], fmt, case_what);
    b2_causes(inst, (1 << IRQ_WRITE_FAIL) | (1 << IRQ_RESIDUAL), case_what);
  end
  if (b2_spare_pulses(inst, none_bank) != 0) begin
    report_error($sformatf("%s: %0d pulses on spares of bank %0d, which has none left", what,
                           b2_spare_pulses(inst, none_bank), none_bank));
  end

  // The lost line reads as uncorrectable and is logged with its bank bit
  txn = read_line(inst, 4, la[3]);
  axi[inst].wait_txn(txn);
  check_all_slverr(txn);
  b2_causes(inst, 1 << IRQ_UNCORR_READ, {what, ": read of the lost line"});
  b2_expect(inst, REG_LOG_STATUS, 'h10f, 1, {what, ": error log"});
  b2_rd(inst, REG_LOG_POP, value);
  if (value != la[3] * 64 || ((value >> 20) & 1) != none_bank) begin
    report_error($sformatf("%s: LOG_POP 0x%06x, expected 0x%06x with bit 20 %0d", what, value,
                           la[3] * 64, none_bank));
  end

  // Slot 200 of each bank leads to that bank's own spare
  if (line_row(inst, la[0]) != tb_row(spare_bank, B2_SPARE_ROW + 30)) begin
    report_error($sformatf("%s: line 0x%04x translates to row %0d", what, la[0], line_row(inst, la[0])));
  end
  read_expect(inst, 5, la[0], data[0], {what, ": slot 200 of the bank with spares"});
  read_expect(inst, 6, la_other, other_data, {what, ": slot 200 of the bank with none"});
  read_expect(inst, 7, la[1], data[1], {what, ": slot 300 on spare 31"});
  read_expect(inst, 8, la[2], data[2], {what, ": residual within the code"});
  b2_wait_quiet(inst);
  scan_map(inst, what);
  $display("%s: spares 30 and 31 of bank %0d claimed, bank %0d with none left, %0d pulses on its spares",
           what, spare_bank, none_bank, b2_spare_pulses(inst, none_bank));
  b2_log_on[inst] = 1'b0;
endtask

task automatic test_rww_retire();
  require_banks(2);
  fork
    b2_retire_instance(0, 0);
    b2_retire_instance(1, 1);
  join
endtask

`LZF_TOP_TEST(rww_retire, test_rww_retire())

// Traffic over lines of both banks, reset of one controller and recovery through the saved map

bit b2_traffic_pause[INSTANCES];
bit b2_traffic_stop[INSTANCES];
int b2_lines[INSTANCES][$];

task automatic b2_traffic(input int inst, input int ops, input int max_gap = 20);
  int la;
  for (int op = 0; op < ops && !b2_traffic_stop[inst]; op++) begin
    while ((axi[inst].outstanding >= 4 || b2_traffic_pause[inst]) && !b2_traffic_stop[inst]) begin
      @(posedge clk);
    end
    if (b2_traffic_stop[inst]) break;
    la = b2_lines[inst][$urandom%b2_lines[inst].size()];
    if ($urandom % 2 == 0) void'(random_write(inst, $urandom % 4, la, $urandom % 2 == 0));
    else void'(random_read(inst, 4 + $urandom % 4, la, $urandom % 2 == 0));
    wait_cycles($urandom % (max_gap + 1));
  end
endtask

function automatic void b2_abort_allowed(input int inst, input bit on);
  if (inst == 0) begin
    g_inst[0].u_macro.set_abort_allowed(on);
    g_inst[0].u_macro1.set_abort_allowed(on);
  end else begin
    g_inst[1].u_macro.set_abort_allowed(on);
    g_inst[1].u_macro1.set_abort_allowed(on);
  end
endfunction

// Reset one controller: an AR and an AW offered during the reset are valid in the first cycle
// after it and get SLVERR; an APB access started in reset waits for PREADY
task automatic b2_reset(input int inst, input string what);
  lzf_axi_txn early[$];
  int value;
  bit id_read;
  b2_traffic_pause[inst] = 1'b1;
  b2_keeper_hold[inst] = 1'b1;
  while (b2_keeper_busy[inst]) @(posedge clk);
  b2_abort_allowed(inst, 1'b1);
  reset_assert(inst);
  $display("%s: reset at cycle %0d", what, cycle);
  @(posedge clk);
  early.push_back(read_line(inst, 9, b2_lines[inst][0]));
  early.push_back(write_line(inst, 9, b2_lines[inst][1], random_line()));
  id_read = 1'b0;
  fork
    begin
      b2_rd(inst, REG_ID, value);
      id_read = 1'b1;
    end
  join_none
  wait_cycles(5);
  reset_release(inst);
  for (int waited = 0; waited < 200 && !id_read; waited++) @(posedge clk);
  if (!id_read) report_error({what, ": the APB read started in reset did not complete"});
  foreach (early[k]) axi[inst].wait_txn(early[k], 2000);
  foreach (early[k]) begin
    if (!early[k].done || (early[k].write ? early[k].bresp != RESP_SLVERR :
                           early[k].resp[0] != RESP_SLVERR)) begin
      report_error($sformatf("%s: %s in the first cycle after reset not SLVERR", what,
                             early[k].describe()));
    end
  end
  wait_cycles(4);
  b2_abort_allowed(inst, 1'b0);
endtask

int b2_timing0[INSTANCES];
int b2_timing1[INSTANCES];

task automatic b2_set_timing(input int inst, input int sense, input int reset_width,
                             input int set_width, input int pset_width);
  mac_set_timing(inst, sense, reset_width, set_width, pset_width);
  b2_timing0[inst] = (16 << 8) | sense;
  b2_timing1[inst] = (pset_width << 16) | (set_width << 8) | reset_width;
endtask

// After a reset: the timing and the saved map back, HOST_EN and MAP_SYNC set, and every known line of both
// banks read back
task automatic b2_recover(input int inst, input string what);
  int la;

  // The macro models keep their timing across the controller's reset, so software sets the
  // controller's again
  if (b2_timing0[inst] != 0) begin
    b2_wr(inst, REG_TIMING0, b2_timing0[inst]);
    b2_wr(inst, REG_TIMING1, b2_timing1[inst]);
  end
  b2_restore(inst);
  load_weights(inst);
  b2_wr(inst, REG_WEAR, gap_interval[inst]);
  b2_wr(inst, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b1));
  b2_keeper_hold[inst] = 1'b0;
endtask

task automatic b2_read_all(input int inst, input string what);
  int la = lzf_txn_next_line(inst, -1);
  int count = 0;
  while (la >= 0) begin
    void'(read_line(inst, count % 4, la));
    count++;
    while (axi[inst].outstanding >= 6) @(posedge clk);
    la = lzf_txn_next_line(inst, la);
  end
  axi[inst].wait_idle();
  $display("%s: %0d lines of both banks read back", what, count);
endtask

// rww_map_restore: MAP_SYNC and a keeper that saves the map of both banks on each change,
// GAP_INTERVAL 3 and traffic over both banks with a line in each that retires. Each controller
// is reset alone three times while its sibling runs: in the traffic, between a patrol save of a
// bank-1 slot and its restore, and in the traffic again.

task automatic b2_map_restore_instance(input int inst);
  string what = $sformatf("rww_map_restore instance %0d", inst);
  int slot = 9 + inst;
  int saved_la;
  int seq;
  int gap_row;
  int slot_row;
  int value;
  int bank0_reads;
  bit done_ok;
  longint unsigned seen;
  longint unsigned host_on;
  longint unsigned restore_first = 0;
  longint unsigned restore_last = 0;
  line_t data;
  lzf_axi_txn txn;

  b2_set_timing(inst, 2, 4, 24, 8);
  gap_interval[inst] = 3;
  map_sync[inst] = 1'b1;
  b2_save_counts[inst] = 1'b1;
  for (int b = 0; b < 2; b++) begin
    for (int k = 0; k < 16; k++) begin
      int la = bank_la(b, B2_WRITES + 64 * inst + k);
      preload_line(inst, la, random_line());
      b2_lines[inst].push_back(la);
    end
  end
  b2_stream_lines[inst] = b2_lines[inst];
  b2_log_on[inst] = 1'b1;
  b2_wr(inst, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  bring_up(inst);
  b2_keeper_delay[inst] = 20;
  b2_keeper_on[inst] = 1'b1;
  fork
    b2_keeper(inst);
  join_none

  // A line of each bank retires on its first program, and each bank gets moves
  for (int b = 0; b < 2; b++) begin
    int la = b2_lines[inst][16*b];
    data = random_line();
    b2_stick_odd(inst, line_row(inst, la), data, line_fmt(inst, la), 1);
    txn = write_line(inst, b, la, data);
    for (int k = 1; k < 4; k++) void'(write_line(inst, b, b2_lines[inst][16*b+k], random_line()));
  end
  axi[inst].wait_idle();
  b2_rd(inst, REG_SPARE_PTR, value);
  if (value != 1) report_error($sformatf("%s: SPARE_PTR %0d after a bank-0 retirement", what, value));
  b2_rd(inst, B2_REG_SPARE_PTR1, value);
  if (value != 1) report_error($sformatf("%s: SPARE_PTR1 %0d after a bank-1 retirement", what, value));
  b2_rd(inst, REG_GAP, value);
  if (value == B2_LINES) report_error({what, ": no move in bank 0 before the first reset"});
  b2_rd(inst, B2_REG_GAP1, value);
  if (value == B2_LINES) report_error({what, ": no move in bank 1 before the first reset"});

  // First reset, in the traffic
  fork
    b2_traffic(inst, 200);
    begin
      wait_cycles(800 + $urandom % 800);
      b2_reset(inst, {what, ": first reset"});
      b2_traffic_stop[inst] = 1'b1;
    end
  join
  b2_traffic_stop[inst] = 1'b0;
  b2_traffic_pause[inst] = 1'b0;
  b2_recover(inst, {what, ": first reset"});
  b2_read_all(inst, {what, ": after the first reset"});
  b2_wait_quiet(inst);

  // Patrol save of a bank-1 slot; the keeper saves the map with REWRITE set and does not
  // acknowledge it, so the restore waits and the reset falls between the two jobs
  saved_la = lzf_txn_slot_la_bank(inst, 1, slot);
  data = random_line();
  preload_line(inst, saved_la, data);
  damage_line(inst, saved_la, 1, 0);
  b2_keeper_stop_at[inst] = B2_REWRITE_VALID | B2_REWRITE_BANK | slot;
  b2_scrub(inst, 1, 1);
  b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b0));
  seen = 0;
  for (int waited = 0; waited < 800000 && !b2_keeper_stopped[inst]; waited += 16) wait_cycles(16);
  if (!b2_keeper_stopped[inst]) begin
    report_error($sformatf("%s: no patrol save of slot %0d of bank 1 was saved", what, slot));
    b2_keeper_on[inst] = 1'b0;
    return;
  end
  b2_reset(inst, {what, ": reset between the bank-1 save and its restore"});
  b2_keeper_stop_at[inst] = 0;
  b2_keeper_stopped[inst] = 1'b0;
  b2_traffic_pause[inst] = 1'b0;
  if (b2_saved[inst][REG_REWRITE] != (B2_REWRITE_VALID | B2_REWRITE_BANK | slot)) begin
    report_error($sformatf("%s: saved REWRITE 0x%08x", what, b2_saved[inst][REG_REWRITE]));
  end

  // The restore goes first, before any read of bank 1, while bank-0 reads are served
  gap_row = lzf_txn_slot_row_bank(inst, 1, b2_saved[inst][B2_REG_GAP1]);
  slot_row = lzf_txn_slot_row_bank(inst, 1, slot);
  host_on = cycle;
  b2_recover(inst, {what, ": reset between save and restore"});
  b2_stream_start(inst, 0);
  b2_rd(inst, REG_MAP_SEQ, seq);
  done_ok = 1'b0;
  for (int waited = 0; waited < B2_LIMIT && !done_ok; waited += 8) begin
    lzf_txn_map_hw_changed(inst);
    b2_rd(inst, REG_REWRITE, value);
    done_ok = (value & B2_REWRITE_VALID) == 0;
    wait_cycles(4);
  end
  b2_stream_stop(inst);
  if (!done_ok) report_error({what, ": REWRITE.VALID stays set after the reset"});
  b2_expect(inst, REG_REWRITE, -1, B2_REWRITE_BANK | slot, {what, ": REWRITE after the restore"});
  foreach (b2_log[inst][k]) begin
    b2_cmd_t entry = b2_log[inst][k];
    if (entry.cycle < host_on) continue;
    if (entry.bank == 1 && !entry.stream && entry.row == slot_row) begin
      if (restore_first == 0) restore_first = entry.cycle;
      restore_last = entry.cycle;
    end
  end
  bank0_reads = b2_reads_between(inst, 0, restore_first, restore_last);
  foreach (b2_log[inst][k]) begin
    b2_cmd_t entry = b2_log[inst][k];
    if (entry.cycle < host_on || entry.cycle > restore_last) continue;
    if (entry.bank == 1 && entry.stream && entry.row != gap_row && entry.cycle < restore_first) begin
      report_error($sformatf("%s: bank-1 row %0d sensed at %0d, before the restore's pre-read at %0d",
                             what, entry.row, entry.cycle, restore_first));
    end
    if (!entry.stream && !(entry.bank == 1 && entry.row == slot_row)) begin
      report_error($sformatf("%s: job command on bank %0d row %0d at %0d before the restore completed",
                             what, entry.bank, entry.row, entry.cycle));
    end
  end
  if (restore_first == 0) report_error({what, ": no restore program of the saved slot"});
  if (bank0_reads == 0) report_error({what, ": no bank-0 read served during the restore"});
  $display("%s: restore of bank-1 slot %0d from cycle %0d to %0d, %0d bank-0 reads during it",
           what, slot, restore_first, restore_last, bank0_reads);
  b2_read_all(inst, {what, ": after the restore"});
  b2_wait_quiet(inst);

  // Third reset, in the traffic
  fork
    b2_traffic(inst, 200);
    begin
      wait_cycles(600 + $urandom % 1000);
      b2_reset(inst, {what, ": third reset"});
      b2_traffic_stop[inst] = 1'b1;
    end
  join
  b2_traffic_stop[inst] = 1'b0;
  b2_traffic_pause[inst] = 1'b0;
  b2_recover(inst, {what, ": third reset"});
  b2_read_all(inst, {what, ": after the third reset"});
  b2_wait_quiet(inst);
  b2_keeper_on[inst] = 1'b0;
  wait_cycles(20);
  while (b2_keeper_busy[inst]) @(posedge clk);
  b2_adopt_map(inst);
  scan_map(inst, what);
  b2_log_on[inst] = 1'b0;
  b2_log[inst].delete();
endtask

task automatic test_rww_map_restore();
  require_banks(2);
  fork
    b2_map_restore_instance(0);
    b2_map_restore_instance(1);
  join
endtask

`LZF_TOP_TEST(rww_map_restore, test_rww_map_restore())

// Power-down edges, the power-up wait of both banks and the first command after it, and the
// cycles in which ARVALID rises
longint unsigned b2_pd_rise[INSTANCES];
longint unsigned b2_pd_fall[INSTANCES];
longint unsigned b2_pd_u[INSTANCES];
longint unsigned b2_pd_first_command[INSTANCES];
bit b2_pd_prev[INSTANCES];
bit b2_pd_wait_u[INSTANCES];
int b2_t_pwrup[INSTANCES] = '{16, 16};
longint unsigned b2_ar_rises[INSTANCES][$];
bit b2_ar_prev[INSTANCES];

always @(posedge clk) begin
  bit down;
  for (int i = 0; i < INSTANCES; i++) begin
    down = port_power_down[i][0] === 1'b1;
    if (down && !b2_pd_prev[i]) b2_pd_rise[i] = cycle;
    if (!down && b2_pd_prev[i]) begin
      b2_pd_fall[i] = cycle;
      b2_pd_wait_u[i] = 1'b1;
      b2_pd_u[i] = 0;
      b2_pd_first_command[i] = 0;
    end
    if (b2_pd_wait_u[i] && cycle >= b2_pd_fall[i] + b2_t_pwrup[i] && port_ready[i][0] === 1'b1 &&
        port_ready[i][1] === 1'b1) begin
      b2_pd_u[i] = cycle;
      b2_pd_wait_u[i] = 1'b0;
    end
    if (!down && b2_pd_fall[i] != 0 && b2_pd_first_command[i] == 0 &&
        (port_cmd_valid[i][0] === 1'b1 || port_cmd_valid[i][1] === 1'b1)) begin
      b2_pd_first_command[i] = cycle;
    end
    b2_pd_prev[i] = down;
    if (axi_vif[i].arvalid === 1'b1 && !b2_ar_prev[i]) b2_ar_rises[i].push_back(cycle);
    b2_ar_prev[i] = axi_vif[i].arvalid === 1'b1 && axi_vif[i].arready !== 1'b1;
  end
end

// rww_sleep: SLEEP_EN and PD_EN written while a program of the job's bank runs (in its fill
// read, in a pause, in a pulse), with free-bank reads streaming and two job-bank reads parked.
// The free bank is ready 3 cycles and the job's bank 30 cycles after power-down falls. The block
// is woken by an AR of the free bank, an AR of the job's bank and by clearing PD_EN.

task automatic b2_sleep_round(input int inst, input int bank, input int round);
  string what = $sformatf("rww_sleep instance %0d round %0d", inst, round);
  string moments[3] = '{"fill read", "pause", "pulse"};
  int free_bank = 1 - bank;
  int la = bank_la(bank, B2_WRITES + 8 * round);
  int sleep_idle = 32;
  int row;
  int from;
  int waited;
  longint unsigned written = 0;
  longint unsigned last_busy = 0;
  longint unsigned rise;
  longint unsigned wake_valid;
  lzf_axi_txn job_write;
  lzf_axi_txn parked[$];
  lzf_axi_txn wake;
  lzf_axi_txn reads[$];

  b2_wr(inst, REG_ARB, ((round == 1 ? 4 : 0) << 8) | 8);
  preload_line(inst, la, random_line());
  row = bank_row(line_row(inst, la));
  b2_stream_reads[inst].delete();
  b2_stream_start(inst, 0);
  wait_cycles(30);
  from = b2_log[inst].size();
  job_write = axi[inst].write(3, la * 64 + 16, 0, 3, BURST_INCR, no_beats, no_strobes);

  // The moment: the fill sense, a lent read, or a pulse of the job
  for (waited = 0; waited < 20000 && written == 0; waited++) begin
    @(posedge clk);
    if (round == 1 && parked.size() == 0) begin
      for (int k = from; k < b2_log[inst].size(); k++) begin
        if (b2_log[inst][k].bank == bank && b2_log[inst][k].verify_lo) begin
          parked.push_back(read_line(inst, 1, b2_stream_lines[inst][0] ^ (1 << 14)));
          parked.push_back(read_line(inst, 2, b2_stream_lines[inst][1] ^ (1 << 14)));
          break;
        end
      end
    end
    for (int k = from; k < b2_log[inst].size(); k++) begin
      b2_cmd_t entry = b2_log[inst][k];
      bit hit = 1'b0;
      if (entry.bank != bank) continue;
      if (round == 0) hit = entry.stream && entry.row == row;
      if (round == 1) hit = entry.stream && entry.row != row && parked.size() != 0;
      if (round == 2) hit = entry.pulse;
      if (hit) begin
        if (round != 1) begin
          parked.push_back(read_line(inst, 1, b2_stream_lines[inst][0] ^ (1 << 14)));
          parked.push_back(read_line(inst, 2, b2_stream_lines[inst][1] ^ (1 << 14)));
        end
        b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b1) | B2_CTRL_SLEEP_EN | B2_CTRL_PD_EN);
        written = cycle;
        break;
      end
    end
    from = b2_log[inst].size();
  end
  if (written == 0) begin
    report_error($sformatf("%s: corner not reached: no %s of the program", what, moments[round]));
  end
  wait_cycles(40);
  b2_stream_on[inst] = 1'b0;

  // Power-down after the job, the last free-bank read and the parked reads
  for (waited = 0; waited < 40000 && port_power_down[inst][0] !== 1'b1; waited++) @(posedge clk);
  @(posedge clk);
  if (port_power_down[inst][0] !== 1'b1) begin
    report_error($sformatf("%s: no power-down after SLEEP_EN and PD_EN", what));
    return;
  end
  if (axi[inst].outstanding != 0 || !job_write.done) begin
    report_error($sformatf("%s: power-down at %0d with %0d AXI transactions open", what,
                           b2_pd_rise[inst], axi[inst].outstanding));
  end
  reads = b2_stream_reads[inst];
  foreach (parked[k]) reads.push_back(parked[k]);
  reads.push_back(job_write);
  foreach (reads[k]) begin
    if (reads[k].done && b2_cycle_of(reads[k].done_ps) > last_busy) last_busy = b2_cycle_of(reads[k].done_ps);
  end
  foreach (b2_log[inst][k]) if (b2_log[inst][k].cycle > last_busy) last_busy = b2_log[inst][k].cycle;
  if (b2_pd_rise[inst] <= last_busy || b2_pd_rise[inst] > last_busy + sleep_idle + 8) begin
    report_error($sformatf("%s: power-down at %0d, last busy cycle %0d, SLEEP_IDLE %0d", what,
                           b2_pd_rise[inst], last_busy, sleep_idle));
  end
  foreach (parked[k]) begin
    if (!parked[k].done) report_error($sformatf("%s: parked read %0d open at the power-down", what, k));
  end
  if (job_write.bresp != RESP_OKAY) report_error($sformatf("%s: B response %0d", what, job_write.bresp));
  wait_cycles(20 + $urandom % 40);

  // Wake-up
  b2_ar_rises[inst].delete();
  if (round < 2) begin
    wake = read_line(inst, 5, round == 0 ? b2_stream_lines[inst][2] : la);
    axi[inst].wait_txn(wake, 2000);
    if (!wake.done || b2_ar_rises[inst].size() == 0) begin
      report_error($sformatf("%s: the waking read did not complete", what));
    end else begin
      wake_valid = b2_ar_rises[inst][0];
      if (b2_cycle_of(wake.first_beat_ps) > wake_valid + 45) begin
        report_error($sformatf("%s: waking read of bank %0d: valid at %0d, first beat at %0d, limit 45 cycles",
                               what, round == 0 ? free_bank : bank, wake_valid,
                               b2_cycle_of(wake.first_beat_ps)));
      end
      $display("%s: woken by a read of bank %0d, first beat %0d cycles after its valid", what,
               round == 0 ? free_bank : bank, b2_cycle_of(wake.first_beat_ps) - wake_valid);
    end
  end else begin
    b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b1) | B2_CTRL_SLEEP_EN);
    wait_cycles(60);
    if (port_power_down[inst][0] === 1'b1) begin
      report_error({what, ": power-down stays high after PD_EN was cleared"});
    end
    wake = read_line(inst, 5, la);
    axi[inst].wait_txn(wake, 2000);
  end
  if (b2_pd_u[inst] == 0 || b2_pd_first_command[inst] < b2_pd_u[inst] + 2) begin
    report_error($sformatf("%s: power-down fell at %0d, both banks ready at %0d, first command at %0d",
                           what, b2_pd_fall[inst], b2_pd_u[inst], b2_pd_first_command[inst]));
  end
  $display("%s: SLEEP_EN and PD_EN written at %0d in the %s; power-down from %0d (last busy %0d) to %0d, both ready at %0d, first command at %0d",
           what, written, moments[round], b2_pd_rise[inst], last_busy, b2_pd_fall[inst],
           b2_pd_u[inst], b2_pd_first_command[inst]);
  b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b1));
  axi[inst].wait_idle();
  void'(b2_stream_latency(inst, t_sense, what));
endtask

task automatic b2_sleep_instance(input int inst, input int bank);
  b2_pool(inst, 1 - bank);
  for (int k = 0; k < 4; k++) preload_line(inst, b2_stream_lines[inst][k] ^ (1 << 14), random_line());
  mac_set_pwrup_ready(inst, 1 - bank, 3);
  mac_set_pwrup_ready(inst, bank, 30);
  pwr_set_sleep_idle(inst, 32);
  b2_log_on[inst] = 1'b1;
  bring_up(inst);
  for (int round = 0; round < 3; round++) b2_sleep_round(inst, bank, round);
  b2_log_on[inst] = 1'b0;
  b2_log[inst].delete();
endtask

task automatic test_rww_sleep();
  require_banks(2);
  fork
    b2_sleep_instance(0, 1);
    b2_sleep_instance(1, 0);
  join
endtask

`LZF_TOP_TEST(rww_sleep, test_rww_sleep())

// rww_reset: a map of both banks away from reset, and each controller reset alone while its
// sibling runs: in a pulse of a program of bank 1 with bank-0 reads in flight and two bank-1
// reads parked, in a fill read with a parked load of its line, in a gap move of bank 0 with
// bank-1 reads, and in the restore of a bank-1 slot from a REWRITE record that software wrote.

// Wait for a command of a bank from the log index on; 0 when none within the limit
task automatic b2_wait_command(input int inst, input int bank, input int row, input bit pulse,
                               input bit verify, inout int index, input int limit,
                               output longint unsigned seen_cycle);
  longint unsigned since = cycle;
  seen_cycle = 0;
  while (cycle - since < limit) begin
    for (; index < b2_log[inst].size(); index++) begin
      b2_cmd_t entry = b2_log[inst][index];
      if (entry.bank != bank || (row >= 0 && entry.row != row)) continue;
      if ((pulse && entry.pulse) || (verify && entry.verify_lo) ||
          (!pulse && !verify && entry.stream)) begin
        seen_cycle = entry.cycle;
        index++;
        return;
      end
    end
    @(posedge clk);
  end
endtask

task automatic b2_reset_case_done(input int inst, input string what);
  b2_recover(inst, what);
  b2_read_all(inst, what);
  b2_wait_quiet(inst);
  b2_traffic_pause[inst] = 1'b0;
endtask

task automatic b2_reset_instance(input int inst);
  string what = $sformatf("rww_reset instance %0d", inst);
  int index;
  int la;
  int slot = 12;
  int gap_row;
  int slot_row;
  int value;
  int fmt;
  int bank0_reads;
  bit done_ok;
  longint unsigned seen;
  longint unsigned host_on;
  longint unsigned restore_first = 0;
  longint unsigned restore_last = 0;
  levels_t levels;
  line_t data;
  lzf_axi_txn txn;
  lzf_axi_txn parked[$];

  // A map away from reset in both banks: rotations, gaps, a t=4 region and a retirement each
  b2_wr(inst, REG_START, 'h123);
  b2_wr(inst, REG_GAP, 9000);
  b2_wr(inst, B2_REG_START1, 'h321);
  b2_wr(inst, B2_REG_GAP1, 7000);
  b2_wr(inst, REG_REGION0 + 4 * 4, 1);
  b2_wr(inst, REG_REGION0 + 4 * 20, 1);
  b2_wr(inst, REG_SPARE_PTR, 4);
  b2_wr(inst, B2_REG_SPARE_PTR1, 3);
  b2_wr(inst, REG_RETIRE0 + 4 * 5, b2_retire(0, 2, 'h1040));
  b2_wr(inst, REG_RETIRE0 + 4 * 6, b2_retire(1, 1, 'h1041));
  b2_save(inst);
  for (int b = 0; b < 2; b++) begin
    for (int k = 0; k < 16; k++) begin
      la = bank_la(b, B2_WRITES + k);
      preload_line(inst, la, random_line());
      b2_lines[inst].push_back(la);
    end
  end
  map_sync[inst] = 1'b1;
  gap_interval[inst] = 0;
  b2_log_on[inst] = 1'b1;
  b2_wr(inst, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  bring_up(inst);
  b2_keeper_delay[inst] = 20;
  b2_keeper_on[inst] = 1'b1;
  fork
    b2_keeper(inst);
  join_none

  // In a pulse of a bank-1 program, bank-0 reads in flight and two bank-1 reads parked
  b2_traffic(inst, 60);
  axi[inst].wait_idle();
  b2_wr(inst, REG_ARB, 8);
  b2_stream_lines[inst] = b2_lines[inst][0:15];
  b2_stream_start(inst, 0);
  index = b2_log[inst].size();
  la = b2_lines[inst][16 + $urandom % 16];
  txn = write_line(inst, 1, la, random_line());
  b2_wait_command(inst, 1, -1, 1'b0, 1'b1, index, 20000, seen);
  parked.push_back(read_line(inst, 2, b2_lines[inst][16 + $urandom % 16]));
  parked.push_back(read_line(inst, 3, b2_lines[inst][16 + $urandom % 16]));
  b2_wait_command(inst, 1, -1, 1'b1, 1'b0, index, 20000, seen);
  while (port_pulse_en[inst][1] !== 1'b1 && cycle - seen < 100) @(posedge clk);
  if (seen == 0 || port_pulse_en[inst][1] !== 1'b1) begin
    report_error({what, ": corner not reached: no pulse of the bank-1 program"});
  end
  b2_stream_on[inst] = 1'b0;
  b2_reset(inst, {what, ": in a pulse of a bank-1 program"});
  if (txn.done) report_error({what, ": B of the program cut by the reset"});
  foreach (parked[k]) if (parked[k].done) report_error({what, ": R of a read parked at the reset"});
  b2_reset_case_done(inst, {what, ": after the reset in a pulse"});

  // In a fill read, with a parked load of its line
  b2_traffic(inst, 60);
  axi[inst].wait_idle();
  la = b2_lines[inst][16 + $urandom % 16];
  index = b2_log[inst].size();
  txn = axi[inst].write(1, la * 64 + 8, 0, 3, BURST_INCR, no_beats, no_strobes);
  b2_wait_command(inst, 1, bank_row(line_row(inst, la)), 1'b0, 1'b0, index, 20000, seen);
  if (seen == 0) report_error({what, ": corner not reached: no fill read"});
  parked.delete();
  parked.push_back(read_line(inst, 2, la));
  wait_cycles(2);
  b2_reset(inst, {what, ": in a fill read"});
  if (txn.done) report_error({what, ": B of the program cut in its fill read"});
  if (parked[0].done) report_error({what, ": R of the load parked at the reset"});
  b2_reset_case_done(inst, {what, ": after the reset in a fill read"});

  // In a gap move of bank 0, with bank-1 reads
  b2_traffic(inst, 60);
  axi[inst].wait_idle();
  gap_interval[inst] = 1;
  b2_wr(inst, REG_WEAR, 1);
  b2_stream_lines[inst] = b2_lines[inst][16:31];
  b2_stream_start(inst, 0);
  index = b2_log[inst].size();
  value = b2_model_reg(inst, REG_GAP);
  gap_row = lzf_txn_slot_row_bank(inst, 0, value);

  // The line that the move copies differs from what the gap row holds, so the move pulses
  preload_line(inst, lzf_txn_slot_la_bank(inst, 0, value - 1), random_line());
  txn = write_line(inst, 1, b2_lines[inst][$urandom % 16], random_line());
  b2_wait_command(inst, 0, gap_row, 1'b1, 1'b0, index, 20000, seen);
  if (seen == 0) report_error({what, ": corner not reached: no pulse of the bank-0 move"});
  b2_stream_on[inst] = 1'b0;
  b2_reset(inst, {what, ": in a bank-0 gap move"});
  gap_interval[inst] = 0;
  b2_reset_case_done(inst, {what, ": after the reset in a gap move"});

  // In the restore of a bank-1 slot whose saved copy is in bank 1's gap row
  b2_traffic(inst, 60);
  axi[inst].wait_idle();
  b2_wait_quiet(inst);
  b2_keeper_hold[inst] = 1'b1;
  while (b2_keeper_busy[inst]) @(posedge clk);
  b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b0, 1'b1));
  la = lzf_txn_slot_la_bank(inst, 1, slot);
  data = random_line();
  preload_line(inst, la, data);
  fmt = line_fmt(inst, la);
  gap_row = lzf_txn_slot_row_bank(inst, 1, b2_model_reg(inst, B2_REG_GAP1));
  slot_row = lzf_txn_slot_row_bank(inst, 1, slot);
  lzf_ref_encode(data, 8'h00, 1'(fmt), levels);
  mac_poke(inst, tb_row(1, gap_row), levels);

  // Slot S holds other levels, as a restore cut short leaves them, so that the restore pulses
  lzf_ref_encode(random_line(), 8'h00, 1'(fmt), levels);
  mac_poke(inst, tb_row(1, slot_row), levels);
  b2_wr(inst, REG_REWRITE, B2_REWRITE_VALID | B2_REWRITE_BANK | slot);
  b2_save(inst);
  b2_keeper_hold[inst] = 1'b0;
  index = b2_log[inst].size();
  b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b1));
  b2_wait_command(inst, 1, slot_row, 1'b1, 1'b0, index, 20000, seen);
  if (seen == 0) report_error({what, ": corner not reached: no pulse of the restore"});
  b2_reset(inst, {what, ": in the restore of a bank-1 slot"});

  // The restore again first, ahead of every bank-1 read, with bank-0 reads served
  b2_stream_lines[inst] = b2_lines[inst];
  host_on = cycle;
  b2_recover(inst, {what, ": after the reset in a restore"});
  b2_stream_start(inst, 0);
  done_ok = 1'b0;
  for (int waited = 0; waited < B2_LIMIT && !done_ok; waited += 8) begin
    lzf_txn_map_hw_changed(inst);
    b2_rd(inst, REG_REWRITE, value);
    done_ok = (value & B2_REWRITE_VALID) == 0;
    wait_cycles(4);
  end
  b2_stream_stop(inst);
  if (!done_ok) report_error({what, ": REWRITE.VALID stays set after the reset"});
  foreach (b2_log[inst][k]) begin
    b2_cmd_t entry = b2_log[inst][k];
    if (entry.cycle < host_on) continue;
    if (entry.bank == 1 && !entry.stream && entry.row == slot_row) begin
      if (restore_first == 0) restore_first = entry.cycle;
      restore_last = entry.cycle;
    end
  end
  bank0_reads = b2_reads_between(inst, 0, restore_first, restore_last);
  foreach (b2_log[inst][k]) begin
    b2_cmd_t entry = b2_log[inst][k];
    if (entry.cycle < host_on || entry.cycle > restore_last) continue;
    if (entry.bank == 1 && entry.stream && entry.row != gap_row && entry.cycle < restore_first) begin
      report_error($sformatf("%s: bank-1 row %0d sensed at %0d, before the restore's pre-read at %0d",
                             what, entry.row, entry.cycle, restore_first));
    end
  end
  if (restore_first == 0) report_error({what, ": no restore after the reset"});
  if (bank0_reads == 0) report_error({what, ": no bank-0 read served during the restore"});
  $display("%s: restore of bank-1 slot %0d after the reset from %0d to %0d, %0d bank-0 reads during it",
           what, slot, restore_first, restore_last, bank0_reads);
  b2_read_all(inst, {what, ": after the restore"});
  b2_wait_quiet(inst);
  b2_keeper_on[inst] = 1'b0;
  wait_cycles(20);
  while (b2_keeper_busy[inst]) @(posedge clk);
  b2_adopt_map(inst);
  scan_map(inst, what);
  b2_log_on[inst] = 1'b0;
  b2_log[inst].delete();
endtask

task automatic test_rww_reset();
  require_banks(2);
  fork
    b2_reset_instance(0);
    b2_reset_instance(1);
  join
endtask

`LZF_TOP_TEST(rww_reset, test_rww_reset())

// rww_migrate: the patrol walks bank 0 and then bank 1 at tSENSE 2 with SCRUB_IDLE 1. Once it has
// passed slot 1,424 of bank 1, region 17 starts a migration: on instance 0 by wear (MIGRATE_WEAR
// 1, PCOUNT17 one program below WEAR_THRESH0, and a write in region 17), on instance 1 by
// software (HOST_EN cleared and REGION17 set to 3). Host reads of both banks and writes to region
// 17 follow mid-pass. The migration ends only after the patrol has come round through bank 0.

localparam int B2_MIGRATE_REGION = 17;
localparam int B2_RETIRED_SLOT0 = 60;
localparam int B2_RETIRED_SLOT1 = 50;

function automatic int b2_row_format(input int inst, input int bank, input int row, output bit uncorr);
  line_t data;
  int odd_status;
  int even_status;
  int even_bits;
  bit fmt;
  bit [7:0] flags;
  lzf_ref_decode(b2_peek(inst, tb_row(bank, row), READ_REFS), 1'b0, data, odd_status,
                 even_status, even_bits, fmt, flags);
  uncorr = odd_status == REF_UNCORR;
  return int'(fmt);
endfunction

// Patrol visits in the log: stream senses outside the rows of host reads and the gap rows,
// with spare rows named by their slots. Slots rise within a bank, bank 0 is walked before
// bank 1, every slot of bank 0 but the gap is visited in the first lap, and a retired slot is
// visited at its spare.
function automatic void b2_check_visits(input int inst, input bit excluded[2][int],
                                        input string what, output longint unsigned bank1_start,
                                        output int bank0_second_lap);
  int previous_bank = -1;
  int previous_slot = 0;
  int errors_seen = 0;
  int lap = 0;
  bit visited[int];
  bank1_start = 0;
  bank0_second_lap = 0;
  foreach (b2_log[inst][k]) begin
    b2_cmd_t entry = b2_log[inst][k];
    int slot = entry.row;
    if (!entry.stream || entry.row == B2_LINES || excluded[entry.bank].exists(entry.row)) continue;
    if (entry.row >= B2_SPARE_ROW) slot = entry.bank == 0 ? B2_RETIRED_SLOT0 : B2_RETIRED_SLOT1;
    if (entry.bank == 0 && entry.row == B2_RETIRED_SLOT0 && errors_seen++ < 5) begin
      report_error($sformatf("%s: the retired slot %0d of bank 0 sensed at its own row", what,
                             B2_RETIRED_SLOT0));
    end
    if (entry.bank == 1 && entry.row == B2_RETIRED_SLOT1 && errors_seen++ < 5) begin
      report_error($sformatf("%s: the retired slot %0d of bank 1 sensed at its own row", what,
                             B2_RETIRED_SLOT1));
    end
    if (previous_bank == entry.bank && slot < previous_slot && errors_seen++ < 5) begin
      report_error($sformatf("%s: patrol went back from slot %0d to slot %0d of bank %0d at %0d",
                             what, previous_slot, slot, entry.bank, entry.cycle));
    end
    if (previous_bank >= 0 && previous_bank != entry.bank) begin
      if ((previous_slot < B2_LINES - 2 || slot > 1) && errors_seen++ < 5) begin
        report_error($sformatf("%s: patrol went from slot %0d of bank %0d to slot %0d of bank %0d",
                               what, previous_slot, previous_bank, slot, entry.bank));
      end
      if (entry.bank == 1 && bank1_start == 0) bank1_start = entry.cycle;
      if (entry.bank == 0) lap++;
    end
    if (entry.bank == 0 && lap == 0) visited[slot] = 1'b1;
    if (entry.bank == 0 && lap == 1) bank0_second_lap++;
    previous_bank = entry.bank;
    previous_slot = slot;
  end
  for (int slot = 0; slot < B2_LINES; slot++) begin
    if (!visited.exists(slot) && !excluded[0].exists(slot) && errors_seen++ < 5) begin
      report_error($sformatf("%s: slot %0d of bank 0 not visited in the first lap", what, slot));
    end
  end
endfunction

task automatic b2_migrate_instance(input int inst);
  string what = $sformatf("rww_migrate instance %0d", inst);
  bit excluded[2][int];
  bit uncorr;
  int value;
  int formats[2];
  int la;
  int bank0_second_lap;
  longint unsigned seen;
  longint unsigned started;
  longint unsigned bank1_start;
  longint unsigned done_cycle = 0;

  mac_set_timing(inst, 2, 4, 24, 8);
  b2_pool(inst, 0);
  for (int k = 0; k < 8; k++) begin
    la = bank_la(1, B2_POOL + k);
    preload_line(inst, la, random_line());
    b2_stream_lines[inst].push_back(la);
  end
  foreach (b2_stream_lines[inst][k]) begin
    la = b2_stream_lines[inst][k];
    excluded[line_bank(inst, la)][bank_row(line_row(inst, la))] = 1'b1;
  end

  // A retired slot in each bank, visited at its spare
  b2_wr(inst, REG_SPARE_PTR, 1);
  b2_wr(inst, B2_REG_SPARE_PTR1, 1);
  b2_wr(inst, REG_RETIRE0, b2_retire(0, 0, B2_RETIRED_SLOT0));
  b2_wr(inst, REG_RETIRE0 + 4, b2_retire(1, 0, B2_RETIRED_SLOT1));
  preload_line(inst, bank_la(0, B2_RETIRED_SLOT0), random_line());
  preload_line(inst, bank_la(1, B2_RETIRED_SLOT1), random_line());
  if (inst == 0) begin
    b2_wr(inst, MAINT_REG_SCRUB, (1 << 24) | (3 << 20) | (2 << 16) | 1);
    b2_wr(inst, REG_PCOUNT0 + 4 * B2_MIGRATE_REGION, 'h3ff);
  end else begin
    b2_scrub(inst, 1, 2);
  end
  b2_wr(inst, REG_IRQ_ENABLE, 1 << IRQ_MIGRATE_DONE);
  b2_log_on[inst] = 1'b1;
  bring_up(inst);

  // The patrol's saves and the migration change the map from here on
  lzf_txn_map_hw_changed(inst);
  b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b0));

  // The patrol past slot 1,424 of bank 1
  b2_wait_sense(inst, 1, 1425, cycle, 1200000, seen);
  if (seen == 0) begin
    report_error({what, ": the patrol did not reach slot 1,425 of bank 1"});
    return;
  end
  started = cycle;
  if (inst == 0) begin
    la = bank_la(1, 1500);
    excluded[1][1500] = 1'b1;
    wait_write(inst, write_line(inst, 1, la, random_line()), RESP_OKAY, {what, ": worn write"});
  end else begin
    b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b0, 1'b0));
    b2_wait_quiet(inst);
    b2_wr(inst, REG_REGION0 + 4 * B2_MIGRATE_REGION, 3);
    b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b0));
  end
  for (int waited = 0; waited < 20000; waited += 16) begin
    b2_rd(inst, REG_REGION0 + 4 * B2_MIGRATE_REGION, value);
    if (value == 3) break;
    wait_cycles(16);
  end
  if (value != 3) report_error($sformatf("%s: REGION17 0x%0x, no migration started", what, value));
  b2_expect(inst, REG_REGION0 + 4 * (B2_MIGRATE_REGION - 16), -1, 0, {what, ": REGION1"});

  // Host reads of both banks and writes to region 17 mid-pass
  for (int k = 0; k < 4; k++) begin
    la = bank_la(1, 1800 + k);
    excluded[1][1800 + k] = 1'b1;
    void'(write_line(inst, k, la, random_line()));
    void'(read_line(inst, 4 + k, b2_stream_lines[inst][$urandom % b2_stream_lines[inst].size()]));
  end
  axi[inst].wait_idle();
  b2_wait_sense(inst, 1, 1700, started, 400000, seen);
  formats[0] = b2_row_format(inst, 1, 1100, uncorr);
  formats[1] = b2_row_format(inst, 1, 1600, uncorr);
  if (formats[0] != 0 || formats[1] != 1) begin
    report_error($sformatf("%s: mid-pass slot 1100 at format %0d and slot 1600 at %0d, expected 0 and 1",
                           what, formats[0], formats[1]));
  end

  // MIGRATE clears at the end of the next complete pass over region 17
  for (int waited = 0; waited < 3000000 && done_cycle == 0; waited += 64) begin
    b2_rd(inst, REG_REGION0 + 4 * B2_MIGRATE_REGION, value);
    if ((value & 2) == 0) done_cycle = cycle;
    else wait_cycles(60);
  end
  b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b1));
  b2_wait_quiet(inst);
  if (done_cycle == 0) begin
    report_error({what, ": region 17's migration did not end"});
    return;
  end
  b2_expect(inst, REG_REGION0 + 4 * B2_MIGRATE_REGION, -1, 1, {what, ": REGION17 after the migration"});
  b2_expect(inst, REG_IRQ_STATUS, 1 << IRQ_MIGRATE_DONE, 1 << IRQ_MIGRATE_DONE,
            {what, ": MIGRATE_DONE"});
  b2_check_visits(inst, excluded, what, bank1_start, bank0_second_lap);
  if (bank0_second_lap < B2_LINES - excluded[0].size() - 16) begin
    report_error($sformatf("%s: MIGRATE cleared after %0d visits of bank 0's second lap", what,
                           bank0_second_lap));
  end
  for (int slot = 1024; slot < 2048; slot++) begin
    int row = lzf_txn_slot_row_bank(inst, 1, slot);
    if (b2_row_format(inst, 1, row, uncorr) != 1 || uncorr) begin
      report_error($sformatf("%s: slot %0d of bank 1 (row %0d) not at t=4 after the migration",
                             what, slot, row));
      break;
    end
    if (b2_row_format(inst, 0, lzf_txn_slot_row_bank(inst, 0, slot), uncorr) != 0) begin
      report_error($sformatf("%s: slot %0d of bank 0 left t=2", what, slot));
      break;
    end
  end
  $display("%s: migration from cycle %0d to %0d, bank 1 first visited at %0d, %0d bank-0 visits in the second lap",
           what, started, done_cycle, bank1_start, bank0_second_lap);
  b2_adopt_map(inst);
  scan_map(inst, what);
  b2_log_on[inst] = 1'b0;
  b2_log[inst].delete();
endtask

task automatic test_rww_migrate();
  require_banks(2);
  if (timeout_cycles < 8_000_000) timeout_cycles = 8_000_000;
  fork
    b2_migrate_instance(0);
    b2_migrate_instance(1);
  join
endtask

`LZF_TOP_TEST(rww_migrate, test_rww_migrate())

// rww_random: random traffic over lines of both banks on both controllers, with error bursts,
// R and B stalls, stuck cells, aged lines that need two ladder steps, gap moves, MAP_SYNC with a
// map keeper, the patrol in idle windows, PAUSE_READS and READ_RUN_LIMIT changing, and ready-low
// windows in every bank model. A watchdog fails the run when transactions stay open for 20,000
// cycles without a completion, and the run fails unless every dual-bank case was seen.

// AR handshakes: cycle, bank and testbench row of the line under the model's map
typedef struct {
  longint unsigned cycle;
  int bank;
  int row;
  int la;
} b2_ar_t;

b2_ar_t b2_ars[INSTANCES][$];
bit b2_ar_log_on[INSTANCES];

// The line and row are assigned, not initialized in their declarations, because a declaration in
// an always block is initialized once, at time zero
always @(posedge clk) begin
  int la;
  int trow;
  for (int i = 0; i < INSTANCES; i++) begin
    if (b2_ar_log_on[i] && rst_n[i] === 1'b1 && axi_vif[i] != null) begin
      if (axi_vif[i].arvalid === 1'b1 && axi_vif[i].arready === 1'b1 &&
          lzf_txn_burst_legal(int'(axi_vif[i].araddr), int'(axi_vif[i].arlen),
                              int'(axi_vif[i].arsize), int'(axi_vif[i].arburst)) != 0) begin
        la = int'(axi_vif[i].araddr) >> 6;
        trow = line_row(i, la);
        b2_ars[i].push_back('{cycle: cycle, bank: row_bank(trow), row: bank_row(trow), la: la});
      end
    end
  end
end

int b2_random_patrol_saves[INSTANCES];

task automatic b2_watchdog(input int inst);
  longint completed = axi[inst].completed;
  longint unsigned since = cycle;
  while (b2_keeper_on[inst]) begin
    wait_cycles(100);
    if (axi[inst].completed != completed || axi[inst].outstanding == 0) begin
      completed = axi[inst].completed;
      since = cycle;
    end else if (cycle - since > 20000) begin
      report_error($sformatf("rww_random instance %0d: %0d transactions open for 20,000 cycles with no completion",
                             inst, axi[inst].outstanding));
      since = cycle;
    end
  end
endtask

task automatic b2_settings_changer(input int inst);
  while (b2_keeper_on[inst]) begin
    wait_cycles(300 + $urandom % 3000);
    if (!b2_keeper_on[inst]) break;
    b2_wr(inst, REG_ARB, (($urandom % 9) << 8) | ($urandom % 9));
  end
endtask

// Clean lines of each controller outside its traffic set, for the aimed store-and-load pairs
int b2_fill_lines[INSTANCES][$];

// An aimed pair is a 4-byte store to a line of b2_fill_lines on a drained channel and a load of
// that line as soon as the store's fill read is on the port. With nothing ahead of it the load is
// parked at its handshake and completes at the merge. No other store reaches the line, so no
// earlier job of its row joins this program's span in b2_random_cover.
task automatic b2_fill_pair(input int inst, input int la);
  int trow;
  int index;
  longint unsigned seen;
  lzf_axi_txn store;
  axi[inst].wait_idle();
  trow = line_row(inst, la);
  index = b2_log[inst].size();
  store = axi[inst].write(random_id(), la * 64 + 4 * ($urandom % 16), 0, 2, BURST_INCR, no_beats,
                          no_strobes);
  b2_wait_command(inst, row_bank(trow), bank_row(trow), 1'b0, 1'b0, index, 3000, seen);
  void'(read_line(inst, random_id(), la));
endtask

// Random ops with idle windows for the patrol, and stores followed at once by a load of the
// same line, so that loads meet fill reads. The first pair and every fourth one after it are
// aimed pairs, and the others go to the traffic lines among the random ops.
task automatic b2_random_traffic(input int inst, input int ops);
  int pairs = 0;

  // A first idle window lets the patrol reach the damaged lines at the start of bank 0
  wait_cycles(600);
  for (int done = 0; done < ops;) begin
    int burst = 20 + $urandom % 60;
    traffic(inst, burst);
    done += burst;
    if (pairs % 4 == 0) begin
      b2_fill_pair(inst, b2_fill_lines[inst][(pairs / 4) % b2_fill_lines[inst].size()]);
    end else begin
      int la = traffic_lines[inst][$urandom%traffic_lines[inst].size()];
      int trow = line_row(inst, la);
      int index = b2_log[inst].size();
      longint unsigned seen;
      lzf_axi_txn store = axi[inst].write(random_id(), la * 64 + 4 * ($urandom % 16), 0, 2,
                                          BURST_INCR, no_beats, no_strobes);

      // The load follows the store's fill sense, or comes at once
      if ($urandom % 4 != 0) begin
        b2_wait_command(inst, row_bank(trow), bank_row(trow), 1'b0, 1'b0, index, 3000, seen);
        wait_cycles($urandom % 4);
      end
      void'(read_line(inst, random_id(), la));
    end
    pairs++;
    if ($urandom % 4 == 0) begin
      axi[inst].wait_idle();
      wait_cycles(100 + $urandom % 500);
    end
  end
  axi[inst].wait_idle();
endtask

// Spans of job commands on one row of a bank, and what the other commands did inside them
task automatic b2_random_cover(input int inst, output int lent, output int free_reads,
                               output int parked, output int merged);
  int span_bank[$];
  int span_row[$];
  longint unsigned span_first[$];
  longint unsigned span_last[$];
  lent = 0;
  free_reads = 0;
  parked = 0;
  merged = 0;
  foreach (b2_log[inst][k]) begin
    b2_cmd_t entry = b2_log[inst][k];
    int s = -1;
    if (entry.stream) continue;
    for (int q = span_bank.size() - 1; q >= 0 && q >= span_bank.size() - 2; q--) begin
      if (span_bank[q] == entry.bank && span_row[q] == entry.row &&
          entry.cycle - span_last[q] < 2000) begin
        s = q;
        break;
      end
    end
    if (s >= 0) span_last[s] = entry.cycle;
    else begin
      span_bank.push_back(entry.bank);
      span_row.push_back(entry.row);
      span_first.push_back(entry.cycle);
      span_last.push_back(entry.cycle);
    end
  end
  foreach (b2_log[inst][k]) begin
    b2_cmd_t entry = b2_log[inst][k];
    if (!entry.stream) continue;
    foreach (span_bank[s]) begin
      if (entry.cycle <= span_first[s] || entry.cycle >= span_last[s]) continue;
      if (entry.bank == span_bank[s] && entry.row != span_row[s]) lent++;
      if (entry.bank != span_bank[s]) free_reads++;
      break;
    end
  end

  // A read of a span's bank accepted inside the span and not sensed in the next two cycles
  // waited parked; a load of the span's own row accepted before the span and after a sense of
  // that row, with no sense of the row between them, completed from the job's entry
  foreach (b2_ars[inst][a]) begin
    b2_ar_t ar = b2_ars[inst][a];
    foreach (span_bank[s]) begin
      bit sensed = 1'b0;
      if (span_bank[s] != ar.bank) continue;
      if (ar.cycle > span_first[s] && ar.cycle < span_last[s] && ar.row != span_row[s]) begin
        foreach (b2_log[inst][k]) begin
          if (b2_log[inst][k].cycle > ar.cycle && b2_log[inst][k].cycle <= ar.cycle + 2 &&
              b2_log[inst][k].bank == ar.bank && b2_log[inst][k].stream) begin
            sensed = 1'b1;
          end
        end
        if (!sensed) parked++;
      end
      if (ar.row == span_row[s] && ar.cycle < span_first[s] && span_first[s] - ar.cycle < 200) begin
        bit fill_before = 1'b0;
        bit sense_after = 1'b0;
        foreach (b2_log[inst][k]) begin
          b2_cmd_t entry = b2_log[inst][k];
          if (!entry.stream || entry.bank != ar.bank || entry.row != ar.row) continue;
          if (entry.cycle < ar.cycle && ar.cycle - entry.cycle < 100) fill_before = 1'b1;
          if (entry.cycle > ar.cycle && entry.cycle < span_first[s]) sense_after = 1'b1;
        end
        if (fill_before && !sense_after) merged++;
      end
    end
  end
endtask

task automatic b2_random_instance(input int inst, input int ops);
  string what = $sformatf("rww_random instance %0d", inst);
  int lent;
  int free_reads;
  int parked;
  int merged;
  int value;
  int moves[2];
  line_t data;

  // Lines of both banks: neighbours, other regions, low bank-0 slots the patrol refreshes,
  // stuck cells and aged lines
  traffic_lines[inst].delete();
  for (int k = 0; k < 24; k++) begin
    int b = k % 2;
    int line = k < 8 ? 'h10 + k : (k < 16 ? $urandom % B2_LINES : B2_LINES - 1 - k);
    int la = bank_la(b, line);
    traffic_lines[inst].push_back(la);
    preload_line(inst, la, random_line());
    if (k % 6 == 5) b2_stick_odd(inst, line_row(inst, la), random_line(), line_fmt(inst, la), 1);
  end
  mac_set_drift(inst, 0.11, 0.0, 1.0);
  for (int k = 0; k < 4; k++) begin
    int la = bank_la(k % 2, 'h300 + k);
    bit found = 1'b0;
    for (int draw = 0; draw < 40 && !found; draw++) begin
      data = random_line();
      preload_line(inst, la, data);
      mac_set_age(inst, line_row(inst, la), 1000.0);
      found = b2_decodes(inst, la, READ_REFS, data, 1'b0) &&
          b2_decodes(inst, la, '{r2: 6'd40, r1: 6'd27, r0: 6'd17}, data, 1'b1);
    end
    if (found) traffic_lines[inst].push_back(la);
    else preload_line(inst, la, random_line());
  end
  for (int slot = 2; slot < 6; slot++) begin
    int la = bank_la(0, slot);
    preload_line(inst, la, random_line());
    damage_line(inst, la, 1, 0);
  end
  b2_fill_lines[inst].delete();
  for (int line = 'h180; b2_fill_lines[inst].size() < 8; line++) begin
    int la = bank_la(b2_fill_lines[inst].size() % 2, line);
    if (la inside {traffic_lines[inst]}) continue;
    b2_fill_lines[inst].push_back(la);
    preload_line(inst, la, random_line());
  end
  for (int b = 0; b < 2; b++) mac_set_ready_stalls(inst, b, 2, 6);

  gap_interval[inst] = 2 + $urandom % 5;
  map_sync[inst] = 1'b1;
  b2_wr(inst, REG_LADDER_STEPS, 2);
  b2_wr(inst, REG_LADDER0, 1 << 8);
  b2_wr(inst, REG_LADDER0 + 4, 5 << 8);
  b2_scrub(inst, 8, 1);
  b2_wr(inst, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  b2_log_on[inst] = 1'b1;
  b2_ar_log_on[inst] = 1'b1;
  bring_up(inst);
  b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b0));
  axi[inst].r_ready_percent = 85;
  axi[inst].b_ready_percent = 85;
  b2_keeper_delay[inst] = 10;
  b2_keeper_on[inst] = 1'b1;
  fork
    b2_keeper(inst);
    b2_watchdog(inst);
    b2_settings_changer(inst);
  join_none

  b2_random_traffic(inst, ops);
  b2_wait_quiet(inst);
  b2_wr(inst, REG_CTRL, b2_ctrl(inst, 1'b1, 1'b1));
  wait_cycles(200);
  b2_wait_quiet(inst);
  b2_keeper_on[inst] = 1'b0;
  wait_cycles(20);
  while (b2_keeper_busy[inst]) @(posedge clk);
  b2_adopt_map(inst);
  for (int b = 0; b < 2; b++) begin
    moves[b] = (B2_LINES - b2_model_reg(inst, b2_gap_reg(b))) +
        B2_LINES * b2_model_reg(inst, b2_start_reg(b));
  end
  b2_rd(inst, REG_MAP_SEQ, value);
  b2_random_cover(inst, lent, free_reads, parked, merged);
  $display("%s: %0d ops, GAP_INTERVAL %0d, %0d lent reads, %0d free-bank reads in jobs, %0d parked reads, %0d loads completed at a merge, gap moved %0d and %0d slots, %0d patrol saves, MAP_SEQ %0d, %0d map saves",
           what, ops, gap_interval[inst], lent, free_reads, parked, merged, moves[0], moves[1],
           b2_random_patrol_saves[inst], value, b2_map_saves[inst]);
  if (lent == 0) report_error({what, ": no lent read"});
  if (free_reads == 0) report_error({what, ": no free-bank read during a job"});
  if (parked == 0) report_error({what, ": no parked read"});
  if (merged == 0) report_error({what, ": no load completed at a fill's merge"});
  if (moves[0] == 0 || moves[1] == 0) report_error({what, ": no gap move in one of the banks"});
  if (b2_random_patrol_saves[inst] == 0) report_error({what, ": no patrol save"});
  scan_map(inst, what);
  b2_log_on[inst] = 1'b0;
  b2_ar_log_on[inst] = 1'b0;
  b2_log[inst].delete();
  b2_ars[inst].delete();
endtask

task automatic test_rww_random();
  int ops = 500;
  void'($value$plusargs("OPS=%d", ops));
  require_banks(2);
  traffic_error_percent = 4;
  fork
    b2_random_instance(0, ops);
    b2_random_instance(1, ops);
  join
endtask

`LZF_TOP_TEST(rww_random, test_rww_random())
