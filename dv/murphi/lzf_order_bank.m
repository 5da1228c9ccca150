-- Message-level model of the read and line-job path with two banks

-- Bank 0 holds one line and bank 1 two, each bank with its own start-gap
-- slots, and bank 1 one spare row. One line job runs at a time and holds its
-- bank. Host reads, fill reads and source senses share one sense stream,
-- while the job's program commands go to its own bank's port. Reads of the
-- job's bank are parked in read slots and lent at pause points. Reads never
-- stop arriving, as in the pause model.

const
  NID: 1;
  NLINE0: 1;
  NLINE1: 2;
  NGRP: 2;
  NENT: 2;
  NRSLOT: 2;
  PARK_LIMIT: 1;
  NSPARE: 1;
  MAXW: 2;
  READ_RUN_LIMIT: 1;
  LADDER: 1;
  PAUSE_READS: 1;

  -- Features of a run: HOST adds writes to bank 1 with host programs,
  -- RERUNS their reruns on the spare, HOST0 writes to bank 0 as well, and
  -- READS0 reads of bank 0; MOVES adds gap moves and REWRITES the save and
  -- restore of an in-place rewrite, both in bank 1; ERRORS adds
  -- uncorrectable senses with a one-step ladder; R_WINDOWS lets the master
  -- hold R, so that a read finds no free R window
  HOST: true;
  RERUNS: true;
  HOST0: false;
  READS0: true;
  MOVES: false;
  REWRITES: false;
  ERRORS: false;
  R_WINDOWS: false;

  -- Rules of the specification; each can be turned off to see the fault
  -- it closes
  FIX_FILL_SERVE: true;
  FIX_PARK_PICK: true;
  FIX_DONE_DECIDE: true;
  FIX_SOURCE_FIRST: true;
  FIX_PARK_SUM: true;

  NLINE: NLINE0 + NLINE1;
  NSLOT0: NLINE0 + 1;
  NSLOT1: NLINE1 + 1;
  NROW: NSLOT0 + NSLOT1 + NSPARE;
  SPARE_ROW: NSLOT0 + NSLOT1;
  GARBAGE: NLINE + MAXW;
  AR_TARGET: NRSLOT;
  NO_TARGET: NRSLOT + 1;

type
  id_t: scalarset(NID);
  bank_t: 0..1;
  line_t: 0..NLINE-1;
  grp_t: 0..NGRP-1;
  ent_t: 0..NENT-1;
  rs_t: 0..NRSLOT-1;
  slot_t: 0..NSLOT1-1;
  sum_t: 0..NLINE1-1;
  row_t: 0..NROW-1;
  spare_t: 0..NSPARE-1;
  val_t: 0..GARBAGE;
  wv_t: NLINE..NLINE+MAXW-1;
  vmask_t: array[val_t] of boolean;
  lend_t: 0..PAUSE_READS;
  target_t: 0..NO_TARGET;

  rd_state_t: enum {R_FREE, R_PEND, R_SENSE, R_DONE};
  kind_t: enum {J_NONE, J_HOST, J_MOVE, J_SAVE, J_RESTORE};
  part_t: enum {P_SOURCE, P_PROGRAM, P_DONE};
  wstate_t: enum {WV_NONE, WV_ENTRY, WV_DONE};

  -- Program script: pre-read pair, pulse, verify pair
  step_t: enum {S_PRE_A, S_PRE_B, S_PULSE, S_VERIFY_A, S_VERIFY_B};

  -- A pending slot is a retry, or a parked read that has not been sensed
  rd_slot_t: record
    st: rd_state_t;
    id: id_t;
    line: line_t;
    rank: rs_t;
    idseq: rs_t;
    step: 0..LADDER;
    parked: boolean;
    sum: sum_t;
    row: row_t;
    err: boolean;
    lent: boolean;
    copied: array[grp_t] of boolean;
    data: array[grp_t] of val_t;
    forbid: array[grp_t] of vmask_t;
    passed_over: boolean;
    from_fill: boolean;
    at_done: boolean;
  end;

  entry_t: record
    valid: boolean;
    line: line_t;
    rank: ent_t;
    started: boolean;
    mask: array[grp_t] of boolean;
    data: array[grp_t] of val_t;
  end;

  retire_t: record
    valid: boolean;
    slot: slot_t;
  end;

var
  -- AR channel, one request at a time and in order
  ar_valid: boolean;
  ar_id: id_t;
  ar_line: line_t;

  -- Read slots, line buffer, per-ID order and R
  rd: array[rs_t] of rd_slot_t;
  lb: array[ent_t] of entry_t;
  ar_count: array[id_t] of rs_t;
  r_count: array[id_t] of rs_t;
  r_window: boolean;

  -- Sense stream: a host read or the job's source sense
  stream_busy: boolean;
  stream_source: boolean;
  stream_lent: boolean;
  stream_read: rs_t;
  stream_bank: bank_t;

  -- Arbiter
  passed: 0..READ_RUN_LIMIT;
  move_due: boolean;
  moves: 0..1;
  saves: 0..1;

  -- Line job
  job_kind: kind_t;
  job_bank: bank_t;
  job_part: part_t;
  job_step: step_t;
  job_started_program: boolean;
  job_granted_current: boolean;
  job_lent: lend_t;
  job_source_step: 0..LADDER;
  job_entry: ent_t;
  job_slot: slot_t;
  job_row: row_t;
  job_data: array[grp_t] of val_t;
  job_err: boolean;
  job_retire: boolean;
  job_rerun: boolean;

  -- Map per bank, spares and the rewrite record in bank 1, and the array
  start: array[bank_t] of sum_t;
  gap: array[bank_t] of slot_t;
  retire: array[spare_t] of retire_t;
  spare_ptr: 0..NSPARE;
  rewrite_valid: boolean;
  rewrite_slot: slot_t;
  restore_ready: boolean;
  arr: array[row_t] of array[grp_t] of val_t;

  -- Ghost state: data check
  writes_used: 0..MAXW;
  val_line: array[val_t] of line_t;
  wv_state: array[wv_t] of wstate_t;
  wv_entry: array[wv_t] of ent_t;
  wv_strobe: array[wv_t] of array[grp_t] of boolean;
  wv_prior: array[wv_t] of vmask_t;
  started: array[line_t] of array[grp_t] of vmask_t;
  stale: array[line_t] of array[grp_t] of vmask_t;
  acked: vmask_t;

  -- Ghost state: host reads that took the stream while the job's source
  -- sense waited for it
  source_passed: 0..1;

-- Banks and translation
function bank_of(line: line_t): bank_t;
begin
  return line < NLINE0 ? 0 : 1;
end;

function sum_of(line: line_t): sum_t;
begin
  if line < NLINE0 then
    return (line + start[0]) % NLINE0;
  end;
  return (line - NLINE0 + start[1]) % NLINE1;
end;

function slot_of_sum(bank: bank_t; sum: sum_t): slot_t;
begin
  if sum >= gap[bank] then
    return sum + 1;
  end;
  return sum;
end;

function slot_of(line: line_t): slot_t;
var sum: sum_t;
var bank: bank_t;
begin
  if line < NLINE0 then
    bank := 0;
    sum := (line + start[0]) % NLINE0;
  else
    bank := 1;
    sum := (line - NLINE0 + start[1]) % NLINE1;
  end;
  if sum >= gap[bank] then
    return sum + 1;
  end;
  return sum;
end;

function row_of_slot(bank: bank_t; slot: slot_t): row_t;
begin
  if bank = 0 then
    return slot;
  end;
  for k: spare_t do
    if retire[k].valid & retire[k].slot = slot then
      return SPARE_ROW + k;
    end;
  end;
  return NSLOT0 + slot;
end;

function row_of(line: line_t): row_t;
begin
  return row_of_slot(bank_of(line), slot_of(line));
end;

function bank_of_row(row: row_t): bank_t;
begin
  return row < NSLOT0 ? 0 : 1;
end;

-- Line buffer
function entry_full(e: ent_t): boolean;
begin
  return forall g: grp_t do lb[e].mask[g] end;
end;

function youngest(e: ent_t): boolean;
begin
  return lb[e].valid &
    !exists f: ent_t do
      f != e & lb[f].valid & lb[f].line = lb[e].line & lb[f].rank > lb[e].rank
    end;
end;

function lb_count(): 0..NENT;
var n: 0..NENT;
begin
  n := 0;
  for e: ent_t do
    if lb[e].valid then n := n + 1; end;
  end;
  return n;
end;

-- Served at acceptance: the youngest entry is full, or it is partial over
-- the full entry of a started job
function acc_hit(line: line_t): boolean;
begin
  return exists e: ent_t do
    lb[e].valid & lb[e].line = line & youngest(e) &
    (entry_full(e) |
     exists f: ent_t do
       f != e & lb[f].valid & lb[f].line = line & lb[f].started & entry_full(f)
     end)
  end;
end;

function line_in_rewrite(line: line_t): boolean;
begin
  return rewrite_valid & bank_of(line) = 1 & slot_of(line) = rewrite_slot;
end;

function entry_ready(e: ent_t): boolean;
begin
  return lb[e].valid & !lb[e].started & !line_in_rewrite(lb[e].line);
end;

-- Oldest ready entry, NENT when none is ready
function oldest_ready(): 0..NENT;
var best: 0..NENT;
begin
  best := NENT;
  for e: ent_t do
    if entry_ready(e) & (best = NENT | lb[e].rank < lb[best].rank) then
      best := e;
    end;
  end;
  return best;
end;

-- Bank of the job that the arbiter would grant next, 2 when none is ready
function next_job(): 0..2;
var e: 0..NENT;
begin
  if restore_ready | move_due then
    return 1;
  end;
  e := oldest_ready();
  if e = NENT then
    return 2;
  end;
  return bank_of(lb[e].line);
end;

function job_running(): boolean;
begin
  return job_kind != J_NONE;
end;

function in_job_bank(line: line_t): boolean;
begin
  return job_running() & bank_of(line) = job_bank;
end;

-- With no job running, reads of the next job's bank yield to it after
-- READ_RUN_LIMIT of them; reads of the other bank never do. Returns the
-- bank whose reads yield, 2 for none.
function yielding_bank(): 0..2;
begin
  if job_running() | passed < READ_RUN_LIMIT then
    return 2;
  end;
  return next_job();
end;

-- Read slots
function rd_used(): 0..NRSLOT;
var n: 0..NRSLOT;
begin
  n := 0;
  for s: rs_t do
    if rd[s].st != R_FREE then n := n + 1; end;
  end;
  return n;
end;

function parked_count(): 0..NRSLOT;
var n: 0..NRSLOT;
begin
  n := 0;
  for s: rs_t do
    if rd[s].st = R_PEND & rd[s].parked then n := n + 1; end;
  end;
  return n;
end;

function free_rd_slot(s: rs_t): boolean;
begin
  return rd[s].st = R_FREE & !exists o: rs_t do o < s & rd[o].st = R_FREE end;
end;

function any_free_rd(): boolean;
begin
  return exists s: rs_t do rd[s].st = R_FREE end;
end;

function is_retry(s: rs_t): boolean;
begin
  return rd[s].st = R_PEND & !rd[s].parked;
end;

function is_parked(s: rs_t): boolean;
begin
  return rd[s].st = R_PEND & rd[s].parked;
end;

-- Pausing
function pause_point(): boolean;
begin
  return job_running() & job_part = P_PROGRAM & job_started_program &
    job_step != S_PRE_B & job_step != S_VERIFY_B;
end;

function grant_wait(): boolean;
begin
  return job_step = S_PULSE & !job_granted_current;
end;

function can_lend(): boolean;
begin
  return pause_point() & PAUSE_READS != 0 & (grant_wait() | job_lent < PAUSE_READS);
end;

-- A job holds the reads of the slot it programs: the line of a restore, and
-- the retries of a host program's line (a new AR of it is a line-buffer hit,
-- and a parked one completes from the entry once the fill has merged)
function job_holds(line: line_t): boolean;
begin
  return job_running() & bank_of(line) = job_bank & job_kind != J_MOVE &
    job_kind != J_SAVE & slot_of(line) = job_slot;
end;

-- The one hold that the specification keeps for a parked read
function restore_holds(line: line_t): boolean;
begin
  return job_kind = J_RESTORE & bank_of(line) = job_bank & slot_of(line) = job_slot;
end;

-- Reads of the job's bank at a pause point: retries oldest first (one
-- behind a held retry waits with it), then the oldest parked read that may
-- go, then the AR. The pick is one function with loops because the
-- generator copies a callee's whole call tree into every call site.
function oldest_job_retry(): target_t;
var best: target_t;
begin
  best := NO_TARGET;
  for s: rs_t do
    if is_retry(s) & in_job_bank(rd[s].line) &
       (best = NO_TARGET | rd[s].rank < rd[best].rank) then
      best := s;
    end;
  end;
  return best;
end;

function parked_may_go(s: rs_t): boolean;
begin
  return is_parked(s) & in_job_bank(rd[s].line) & !job_holds(rd[s].line);
end;

-- The read that the job lends its bank to at this pause point; the job
-- holds for it while the stream is busy, and only while an R window is free
function lend_target(): target_t;
var best: target_t;
begin
  if !can_lend() | !r_window then
    return NO_TARGET;
  end;

  best := oldest_job_retry();
  if best != NO_TARGET then
    if !job_holds(rd[best].line) then
      return best;
    end;
  end;

  best := NO_TARGET;
  for s: rs_t do
    if is_parked(s) & in_job_bank(rd[s].line) & (!FIX_PARK_PICK | !job_holds(rd[s].line)) &
       (best = NO_TARGET | rd[s].rank < rd[best].rank) then
      best := s;
    end;
  end;
  if best != NO_TARGET then
    if !job_holds(rd[best].line) then
      return best;
    end;
  end;

  if ar_valid & in_job_bank(ar_line) & !acc_hit(ar_line) & any_free_rd() &
     !job_holds(ar_line) & !exists s: rs_t do parked_may_go(s) end then
    return AR_TARGET;
  end;
  return NO_TARGET;
end;

function job_retry_lendable(): boolean;
var best: target_t;
begin
  best := oldest_job_retry();
  if best = NO_TARGET then
    return false;
  end;
  return !job_holds(rd[best].line);
end;

-- Reads of the free bank, or of any bank with no job: retries, then parked
-- reads, then the AR, each the oldest that may go. While the job's source
-- sense waits, it goes first.
function source_waits(): boolean;
begin
  return job_running() & job_part = P_SOURCE &
    !(stream_busy & stream_source);
end;

function free_reads_may_go(): boolean;
begin
  if source_waits() then
    return !FIX_SOURCE_FIRST & source_passed < READ_RUN_LIMIT;
  end;
  return true;
end;

function free_target(): target_t;
var best: target_t;
var yielding: 0..2;
begin
  yielding := yielding_bank();
  best := NO_TARGET;
  for s: rs_t do
    if is_retry(s) & !in_job_bank(rd[s].line) & bank_of(rd[s].line) != yielding &
       (best = NO_TARGET | rd[s].rank < rd[best].rank) then
      best := s;
    end;
  end;
  if best != NO_TARGET then
    return best;
  end;
  for s: rs_t do
    if is_parked(s) & !in_job_bank(rd[s].line) & bank_of(rd[s].line) != yielding &
       (best = NO_TARGET | rd[s].rank < rd[best].rank) then
      best := s;
    end;
  end;
  if best != NO_TARGET then
    return best;
  end;
  if ar_valid & !in_job_bank(ar_line) & !acc_hit(ar_line) & any_free_rd() &
     bank_of(ar_line) != yielding then
    return AR_TARGET;
  end;
  return NO_TARGET;
end;

function stream_free_read(): boolean;
begin
  return !stream_busy & r_window & free_reads_may_go() & lend_target() = NO_TARGET;
end;

procedure clear_rd(s: rs_t);
begin
  undefine rd[s];
  rd[s].st := R_FREE;
end;

procedure clear_entry(e: ent_t);
begin
  undefine lb[e];
  lb[e].valid := false;
end;

procedure clear_job();
begin
  job_kind := J_NONE;
  undefine job_bank;
  undefine job_part;
  undefine job_step;
  undefine job_started_program;
  undefine job_granted_current;
  undefine job_lent;
  undefine job_source_step;
  undefine job_entry;
  undefine job_slot;
  undefine job_row;
  undefine job_data;
  undefine job_err;
  undefine job_retire;
  undefine job_rerun;
  source_passed := 0;
end;

procedure free_rd(s: rs_t);
begin
  for o: rs_t do
    if rd[o].st != R_FREE & rd[o].rank > rd[s].rank then
      rd[o].rank := rd[o].rank - 1;
    end;
  end;
  clear_rd(s);
end;

procedure free_entry(e: ent_t);
begin
  for f: ent_t do
    if lb[f].valid & lb[f].rank > lb[e].rank then
      lb[f].rank := lb[f].rank - 1;
    end;
  end;
  clear_entry(e);
end;

-- Complete a read from the line buffer: the started full entry first, then
-- the youngest entry over it
procedure serve_from_buffer(s: rs_t);
var line: line_t;
begin
  line := rd[s].line;
  for g: grp_t do
    rd[s].copied[g] := false;
  end;
  for e: ent_t do
    if lb[e].valid & lb[e].line = line & !youngest(e) & lb[e].started & entry_full(e) then
      for g: grp_t do
        rd[s].copied[g] := true;
        rd[s].data[g] := lb[e].data[g];
      end;
    end;
  end;
  for e: ent_t do
    if youngest(e) & lb[e].line = line then
      for g: grp_t do
        if lb[e].mask[g] then
          rd[s].copied[g] := true;
          rd[s].data[g] := lb[e].data[g];
        end;
      end;
    end;
  end;
  if exists g: grp_t do !rd[s].copied[g] end then
    error "read served from the line buffer without a whole line";
  end;
  rd[s].st := R_DONE;
  rd[s].parked := false;
  rd[s].passed_over := false;
end;

-- A stream sense goes on its bank's port
procedure take_stream(bank: bank_t);
begin
  if stream_busy then
    error "two senses in the stream at once";
  end;
  stream_busy := true;
  stream_bank := bank;
end;

-- A read takes the stream with the slot of its decision: translate the sum,
-- check the bank and the row, copy the youngest entry
procedure grant_read_sum(s: rs_t; sum: sum_t; lent: boolean);
var row: row_t;
var bank: bank_t;
begin
  bank := bank_of(rd[s].line);
  row := row_of_slot(bank, slot_of_sum(bank, sum));
  if job_running() & bank = job_bank & !pause_point() then
    error "host read sensed in the job's bank outside a pause point";
  end;
  if job_running() & job_part = P_PROGRAM & row = job_row then
    error "read granted on the row that the running job programs";
  end;
  if source_waits() then
    source_passed := 1;
  end;
  take_stream(bank);
  stream_source := false;
  stream_lent := lent;
  stream_read := s;
  rd[s].row := row;
  undefine rd[s].sum;
  rd[s].st := R_SENSE;
  rd[s].lent := lent;
  rd[s].passed_over := false;
  for g: grp_t do
    rd[s].copied[g] := false;
    undefine rd[s].data[g];
  end;
  for e: ent_t do
    if youngest(e) & lb[e].line = rd[s].line then
      for g: grp_t do
        if lb[e].mask[g] then
          rd[s].copied[g] := true;
          rd[s].data[g] := lb[e].data[g];
        end;
      end;
    end;
  end;
  if lent then
    if !grant_wait() & job_lent < PAUSE_READS then
      job_lent := job_lent + 1;
    end;
  elsif !job_running() & passed < READ_RUN_LIMIT & next_job() = bank then
    passed := passed + 1;
  end;
end;

-- A parked read forms LA + START again at its decision. Keeping the sum
-- of its acceptance would mix the old START with the new GAP after a wrap
-- move in its bank.
procedure grant_read(s: rs_t; lent: boolean);
var sum: sum_t;
begin
  if isundefined(rd[s].sum) then
    sum := sum_of(rd[s].line);
  else
    sum := rd[s].sum;
  end;
  grant_read_sum(s, sum, lent);
end;

procedure accept_ar(s: rs_t; parked: boolean);
begin
  rd[s].st := R_PEND;
  rd[s].id := ar_id;
  rd[s].line := ar_line;
  rd[s].rank := rd_used() - 1;
  rd[s].idseq := ar_count[ar_id];
  ar_count[ar_id] := (ar_count[ar_id] + 1) % NRSLOT;
  rd[s].step := 0;
  rd[s].parked := parked;
  if parked & !FIX_PARK_SUM then
    rd[s].sum := sum_of(ar_line);
  else
    undefine rd[s].sum;
  end;
  rd[s].err := false;
  rd[s].lent := false;
  rd[s].passed_over := false;
  rd[s].from_fill := false;
  rd[s].at_done := false;
  for g: grp_t do
    rd[s].forbid[g] := stale[ar_line][g];
  end;
  ar_valid := false;
  undefine ar_id;
  undefine ar_line;
end;

-- Map checks. The map changes only at a job's completion and the array
-- only at a pulse, so we check them there rather than in every state.
function map_ok(): boolean;
var rows: array[line_t] of row_t;
begin
  for l: line_t do
    rows[l] := row_of(l);
    if bank_of_row(rows[l]) != bank_of(l) then
      return false;
    end;
  end;
  return forall a: line_t do forall b: line_t do
    a < b -> rows[a] != rows[b]
  end end;
end;

function rows_ok(): boolean;
var row: row_t;
begin
  for l: line_t do
    row := row_of(l);
    if exists g: grp_t do arr[row][g] = GARBAGE end &
       !(job_running() &
         (job_row = row | (job_kind = J_HOST & lb[job_entry].line = l))) then
      return false;
    end;
  end;
  return true;
end;

-- Ghost: a parked read that the specification lets go (any line but the
-- restore's) and that is first in line at the job's pause point
function parked_first_in_line(s: rs_t): boolean;
begin
  return is_parked(s) & in_job_bank(rd[s].line) & !restore_holds(rd[s].line) &
    !job_retry_lendable() &
    !exists o: rs_t do
      is_parked(o) & in_job_bank(rd[o].line) & !restore_holds(rd[o].line) &
      rd[o].rank < rd[s].rank
    end;
end;

-- A command of the job's program part restarts the lending count
procedure job_command();
begin
  if can_lend() & r_window then
    for s: rs_t do
      if parked_first_in_line(s) then
        rd[s].passed_over := true;
      end;
    end;
  end;
  if stream_busy & stream_bank = job_bank then
    error "a bank has two operations at once";
  end;
  job_lent := 0;
  job_started_program := true;
end;

procedure start_job(kind: kind_t; bank: bank_t; slot: slot_t);
begin
  job_kind := kind;
  job_bank := bank;
  job_part := P_SOURCE;
  job_step := S_PRE_A;
  job_started_program := false;
  job_granted_current := false;
  job_lent := 0;
  job_source_step := 0;
  job_err := false;
  job_retire := false;
  job_rerun := false;
  job_slot := slot;
  job_row := row_of_slot(bank, slot);
  undefine job_entry;
  undefine job_data;
  passed := 0;
  source_passed := 0;
end;

-- Completion: the array, the map and the line buffer change here
procedure complete_job();
var line: line_t;
var ok: boolean;
begin
  if job_kind = J_HOST then
    line := lb[job_entry].line;
    ok := !job_err;
    if ok then
      for g: grp_t do
        arr[job_row][g] := lb[job_entry].data[g];
      end;
      if job_retire then
        retire[job_row - SPARE_ROW].valid := true;
        retire[job_row - SPARE_ROW].slot := job_slot;
      end;
    end;
    for w: wv_t do
      if wv_state[w] = WV_ENTRY & wv_entry[w] = job_entry then
        if ok then
          acked[w] := true;
          for g: grp_t do
            if wv_strobe[w][g] then
              for v: val_t do
                if wv_prior[w][v] then
                  stale[line][g][v] := true;
                end;
              end;
            end;
          end;
        end;
        wv_state[w] := WV_DONE;
        undefine wv_entry[w];
      end;
    end;
    free_entry(job_entry);
    if MOVES & moves = 0 & ok & bank_of(line) = 1 then
      move_due := true;
    end;
  else
    for g: grp_t do
      arr[job_row][g] := job_data[g];
    end;
    if job_kind = J_MOVE then
      if gap[1] = 0 then
        gap[1] := NSLOT1 - 1;
        start[1] := (start[1] + 1) % NLINE1;
      else
        gap[1] := gap[1] - 1;
      end;
    elsif job_kind = J_SAVE then
      rewrite_valid := true;
      restore_ready := true;
    else
      rewrite_valid := false;
      undefine rewrite_slot;
    end;
  end;
  clear_job();
  if !map_ok() then
    error "the map is no bijection from lines to rows within each bank";
  end;
  if !rows_ok() then
    error "a mapped row holds garbage outside the running job";
  end;
end;

function quiet(): boolean;
begin
  return !ar_valid & !stream_busy & !job_running() & !move_due & !restore_ready &
    rd_used() = 0 & lb_count() = 0;
end;

-- Writes, moves and saves of a round forgotten; each line's initial value is its own
procedure clear_round();
begin
  writes_used := 0;
  moves := 0;
  saves := 0;
  for v: val_t do
    acked[v] := v < NLINE;
    if v < NLINE then
      val_line[v] := v;
    else
      undefine val_line[v];
    end;
  end;
  for w: wv_t do
    wv_state[w] := WV_NONE;
    undefine wv_entry[w];
    undefine wv_strobe[w];
    undefine wv_prior[w];
  end;
  for l: line_t do
    for g: grp_t do
      for v: val_t do
        started[l][g][v] := v = l;
        stale[l][g][v] := false;
      end;
    end;
  end;
end;

startstate "fresh map"
begin
  ar_valid := false;
  undefine ar_id;
  undefine ar_line;
  for s: rs_t do clear_rd(s); end;
  for e: ent_t do clear_entry(e); end;
  for i: id_t do
    ar_count[i] := 0;
    r_count[i] := 0;
  end;
  r_window := true;
  stream_busy := false;
  stream_source := false;
  stream_lent := false;
  undefine stream_read;
  undefine stream_bank;
  passed := 0;
  move_due := false;
  clear_job();
  for b: bank_t do
    start[b] := 0;
    gap[b] := b = 0 ? NSLOT0 - 1 : NSLOT1 - 1;
  end;
  for k: spare_t do
    retire[k].valid := false;
    undefine retire[k].slot;
  end;
  spare_ptr := 0;
  rewrite_valid := false;
  undefine rewrite_slot;
  restore_ready := false;
  for r: row_t do
    for g: grp_t do
      arr[r][g] := GARBAGE;
    end;
  end;
  for l: line_t do
    for g: grp_t do
      arr[row_of(l)][g] := l;
    end;
  end;
  clear_round();
end;

-- Master: AR, without end
ruleset i: id_t; l: line_t do
  rule "master presents AR"
    !ar_valid & (READS0 | bank_of(l) = 1)
  ==>
  begin
    ar_valid := true;
    ar_id := i;
    ar_line := l;
  end;
end;

-- Master: R held off, so that the arbiter finds no free R window
rule "master holds R"
  R_WINDOWS & r_window
==>
begin
  r_window := false;
end;

rule "master releases R"
  !r_window
==>
begin
  r_window := true;
end;

-- Master: a whole write (AW and its W beats) reaches the line buffer
ruleset l: line_t; full: boolean do
  rule "write enters the line buffer"
    HOST & (HOST0 | bank_of(l) = 1) & writes_used < MAXW &
    (exists e: ent_t do lb[e].valid & lb[e].line = l & !lb[e].started end | lb_count() < NENT)
  ==>
  var target: ent_t;
  var found: boolean;
  var v: wv_t;
  begin
    v := NLINE + writes_used;
    found := false;
    for e: ent_t do
      if lb[e].valid & lb[e].line = l & !lb[e].started then
        target := e;
        found := true;
      end;
    end;
    if !found then
      for e: ent_t do
        if !lb[e].valid & !found then
          target := e;
          found := true;
        end;
      end;
      lb[target].valid := true;
      lb[target].line := l;
      lb[target].rank := lb_count() - 1;
      lb[target].started := false;
      for g: grp_t do
        lb[target].mask[g] := false;
        undefine lb[target].data[g];
      end;
    end;
    for g: grp_t do
      wv_strobe[v][g] := g = 0 | full;
      if g = 0 | full then
        lb[target].mask[g] := true;
        lb[target].data[g] := v;
        started[l][g][v] := true;
      end;
    end;
    wv_state[v] := WV_ENTRY;
    wv_entry[v] := target;
    wv_prior[v] := acked;
    val_line[v] := l;
    writes_used := writes_used + 1;
  end;
end;

-- AR served from the line buffer at acceptance, also during a job
ruleset s: rs_t do
  rule "AR served from the line buffer"
    ar_valid & free_rd_slot(s) & acc_hit(ar_line)
  ==>
  begin
    accept_ar(s, false);
    serve_from_buffer(s);
  end;
end;

-- AR of the job's bank that cannot go now: parked while the limit allows
ruleset s: rs_t do
  rule "AR parked"
    ar_valid & free_rd_slot(s) & in_job_bank(ar_line) & !acc_hit(ar_line) &
    parked_count() < PARK_LIMIT &
    !(!stream_busy & lend_target() = AR_TARGET)
  ==>
  begin
    accept_ar(s, true);
  end;
end;

-- Stream opening, the job's own first: its source sense and ladder retries
rule "source sense granted"
  !stream_busy & job_running() & job_part = P_SOURCE
==>
begin
  take_stream(job_bank);
  stream_source := true;
  stream_lent := false;
  undefine stream_read;
end;

-- Stream opening at a pause point: reads of the job's bank
ruleset s: rs_t do
  rule "retry or parked read lent"
    rd[s].st = R_PEND & !stream_busy & lend_target() = s
  ==>
  begin
    grant_read(s, true);
  end;
end;

ruleset s: rs_t do
  rule "AR lent"
    ar_valid & free_rd_slot(s) & !stream_busy & lend_target() = AR_TARGET
  ==>
  begin
    accept_ar(s, false);
    grant_read(s, true);
  end;
end;

-- Stream opening otherwise: reads of the free bank, as if no job ran
ruleset s: rs_t do
  rule "retry or parked read granted"
    rd[s].st = R_PEND & stream_free_read() & free_target() = s
  ==>
  begin
    grant_read(s, false);
  end;
end;

ruleset s: rs_t do
  rule "AR accepted and granted"
    ar_valid & free_rd_slot(s) & stream_free_read() & free_target() = AR_TARGET
  ==>
  begin
    accept_ar(s, false);
    grant_read(s, false);
  end;
end;

-- Sense result of a host read
ruleset uncorrectable: boolean do
  rule "read sense result"
    stream_busy & !stream_source & (ERRORS | !uncorrectable)
  ==>
  var s: rs_t;
  begin
    s := stream_read;
    if rd[s].st != R_SENSE then
      error "sense result for a slot that is not sensing";
    end;
    stream_busy := false;
    stream_lent := false;
    undefine stream_read;
    undefine stream_bank;
    if uncorrectable then
      if rd[s].step < LADDER then
        rd[s].step := rd[s].step + 1;
        rd[s].st := R_PEND;
      else
        rd[s].err := true;
        rd[s].st := R_DONE;
      end;
      undefine rd[s].row;
      undefine rd[s].copied;
      undefine rd[s].data;
    else
      for g: grp_t do
        if !rd[s].copied[g] then
          rd[s].data[g] := arr[rd[s].row][g];
        end;
      end;
      rd[s].st := R_DONE;
      undefine rd[s].row;
    end;
    rd[s].parked := false;
    rd[s].lent := false;
    rd[s].at_done := false;
  end;
end;

-- R: never ahead of an older slot with the same ID
ruleset s: rs_t do
  rule "R burst"
    rd[s].st = R_DONE & r_window &
    !exists o: rs_t do rd[o].st != R_FREE & rd[o].id = rd[s].id & rd[o].rank < rd[s].rank end
  ==>
  begin
    if rd[s].idseq != r_count[rd[s].id] then
      error "R out of order for its ID";
    end;
    r_count[rd[s].id] := (r_count[rd[s].id] + 1) % NRSLOT;
    if !rd[s].err then
      for g: grp_t do
        if rd[s].data[g] = GARBAGE then
          error "read returned a row in the middle of a program";
        end;
        if !started[rd[s].line][g][rd[s].data[g]] then
          error "read returned a value never written to its line and bytes";
        end;
        if rd[s].forbid[g][rd[s].data[g]] then
          error "read returned a value overwritten and acknowledged before the AR";
        end;
      end;
    end;
    free_rd(s);
  end;
end;

-- Jobs start with no job in flight and no sense in their bank, and only when
-- no read of their own bank goes first; reads of the other bank never delay
-- them
function read_first(bank: bank_t): boolean;
begin
  return (stream_busy & stream_bank = bank) | passed < READ_RUN_LIMIT &
    (exists s: rs_t do rd[s].st = R_PEND & bank_of(rd[s].line) = bank end |
     (ar_valid & bank_of(ar_line) = bank & !acc_hit(ar_line) & any_free_rd()));
end;

rule "restore granted"
  !job_running() & restore_ready & !read_first(1)
==>
begin
  start_job(J_RESTORE, 1, rewrite_slot);
  restore_ready := false;
end;

-- Without host programs, a move becomes due as if one elsewhere had made it so
rule "gap move becomes due"
  MOVES & !HOST & moves = 0 & !move_due
==>
begin
  move_due := true;
end;

rule "gap move granted"
  !job_running() & !restore_ready & !rewrite_valid & move_due & !read_first(1)
==>
begin
  start_job(J_MOVE, 1, gap[1]);
  move_due := false;
  moves := 1;
end;

ruleset e: ent_t do
  rule "host program granted"
    !job_running() & !restore_ready & !move_due & oldest_ready() = e &
    !read_first(bank_of(lb[e].line))
  ==>
  begin
    start_job(J_HOST, bank_of(lb[e].line), slot_of(lb[e].line));
    lb[e].started := true;
    job_entry := e;
    if entry_full(e) then
      job_part := P_PROGRAM;
    end;
  end;
end;

-- Patrol save of a line slot of bank 1 into its gap row
ruleset s: slot_t do
  rule "save granted"
    REWRITES & saves = 0 & s != gap[1] & !job_running() & !restore_ready &
    !move_due & !rewrite_valid & next_job() = 2 & !read_first(1)
  ==>
  begin
    start_job(J_SAVE, 1, gap[1]);
    saves := 1;
    rewrite_slot := s;
  end;
end;

-- Source sense result: the fill merges, or the source line is taken
ruleset uncorrectable: boolean do
  rule "source sense result"
    stream_busy & stream_source & (!uncorrectable | ERRORS)
  ==>
  var source: row_t;
  begin
    stream_busy := false;
    stream_source := false;
    undefine stream_bank;
    if job_kind = J_HOST then
      if uncorrectable then
        if job_source_step < LADDER then
          job_source_step := job_source_step + 1;
        else
          job_err := true;
          job_part := P_DONE;
        end;
      else
        for g: grp_t do
          if !lb[job_entry].mask[g] then
            lb[job_entry].data[g] := arr[job_row][g];
            lb[job_entry].mask[g] := true;
          end;
        end;
        job_part := P_PROGRAM;
        -- parked reads of the program's line complete from its entry
        if FIX_FILL_SERVE then
          for s: rs_t do
            if is_parked(s) & rd[s].line = lb[job_entry].line then
              serve_from_buffer(s);
              rd[s].from_fill := true;
            end;
          end;
        end;
      end;
    elsif uncorrectable & job_source_step < LADDER then
      job_source_step := job_source_step + 1;
    else
      -- a source still uncorrectable is copied as sensed
      if job_kind = J_MOVE then
        source := row_of_slot(1, gap[1] = 0 ? NSLOT1 - 1 : gap[1] - 1);
      elsif job_kind = J_SAVE then
        source := row_of_slot(1, rewrite_slot);
      else
        source := row_of_slot(1, gap[1]);
      end;
      for g: grp_t do
        job_data[g] := arr[source][g];
      end;
      job_part := P_PROGRAM;
    end;
  end;
end;

-- Current for the pulse
rule "current granted"
  job_running() & job_part = P_PROGRAM & job_step = S_PULSE & !job_granted_current
==>
begin
  job_granted_current := true;
end;

-- Job commands on the job's port; at a pause point a lendable read of the
-- job's bank goes first, and the job waits for the read it lent
ruleset stuck: boolean do
  rule "job command"
    job_running() & job_part = P_PROGRAM & !(stream_busy & stream_lent) &
    !(job_step = S_PULSE & !job_granted_current) & lend_target() = NO_TARGET &
    (!stuck | (RERUNS & job_kind = J_HOST & job_bank = 1 & job_step = S_VERIFY_B))
  ==>
  begin
    job_command();
    switch job_step
    case S_PRE_A:
      job_step := S_PRE_B;
    case S_PRE_B:
      job_step := S_PULSE;
    case S_PULSE:
      for g: grp_t do
        arr[job_row][g] := GARBAGE;
      end;
      if !rows_ok() then
        error "a mapped row holds garbage outside the running job";
      end;
      job_step := S_VERIFY_A;
    case S_VERIFY_A:
      job_step := S_VERIFY_B;
    case S_VERIFY_B:
      job_granted_current := false;
      if stuck & spare_ptr < NSPARE & !job_rerun then
        job_row := SPARE_ROW + spare_ptr;
        spare_ptr := spare_ptr + 1;
        job_retire := true;
        job_rerun := true;
        job_step := S_PRE_A;
      else
        job_part := P_DONE;
        undefine job_step;
      end;
    end;
  end;
end;

rule "job completes"
  job_running() & job_part = P_DONE
==>
begin
  complete_job();
end;

-- A read decided in the completion cycle forms LA + START with the map
-- before the completion and is granted with the map after it. Reads of the
-- free bank may be decided there, reads of the job's bank may not.
function done_decides(line: line_t): boolean;
begin
  return !in_job_bank(line) | !FIX_DONE_DECIDE;
end;

ruleset s: rs_t do
  rule "job completes, pending read decided in its cycle"
    job_running() & job_part = P_DONE & !stream_busy & r_window &
    rd[s].st = R_PEND & done_decides(rd[s].line) &
    (free_target() = s | (in_job_bank(rd[s].line) & free_target() >= AR_TARGET))
  ==>
  var sum: sum_t;
  begin
    sum := sum_of(rd[s].line);
    complete_job();
    grant_read_sum(s, sum, false);
    rd[s].at_done := true;
  end;
end;

ruleset s: rs_t do
  rule "job completes, AR decided in its cycle"
    job_running() & job_part = P_DONE & !stream_busy & r_window &
    ar_valid & done_decides(ar_line) & !acc_hit(ar_line) & free_rd_slot(s) &
    free_target() >= AR_TARGET
  ==>
  var sum: sum_t;
  begin
    sum := sum_of(ar_line);
    accept_ar(s, false);
    complete_job();
    grant_read_sum(s, sum, false);
    rd[s].at_done := true;
  end;
end;

-- End of a round: relabel the array with each line's initial value
rule "round ends"
  quiet() & (writes_used > 0 | moves > 0 | saves > 0)
==>
begin
  for r: row_t do
    for g: grp_t do
      if arr[r][g] != GARBAGE then
        arr[r][g] := val_line[arr[r][g]];
      end;
    end;
  end;
  clear_round();
  undefine rewrite_slot;
end;

-- Ownership of the stream and the banks
invariant "a sensing slot owns the stream"
  forall s: rs_t do
    rd[s].st = R_SENSE -> (stream_busy & !stream_source & stream_read = s)
  end;

invariant "no host read sensed in the job's bank outside a pause point"
  forall s: rs_t do
    (rd[s].st = R_SENSE & in_job_bank(rd[s].line)) ->
      (rd[s].lent & job_part = P_PROGRAM)
  end;

invariant "the job's source sense is passed by no host read"
  source_passed = 0;

-- Parked reads
invariant "parked reads stay within their limit"
  parked_count() <= PARK_LIMIT;

invariant "no read of the program's line parked once its fill has merged"
  forall s: rs_t do
    (is_parked(s) & job_kind = J_HOST & job_part != P_SOURCE & !job_err) ->
      rd[s].line != lb[job_entry].line
  end;

invariant "a parked read that may go is never passed at a pause point"
  forall s: rs_t do
    rd[s].st != R_FREE -> !rd[s].passed_over
  end;

-- Map and line buffer
invariant "no map change while a job runs: its row is still its slot's"
  (job_kind = J_HOST & job_part != P_DONE & !job_retire) ->
    job_row = row_of_slot(job_bank, job_slot);

invariant "one unstarted entry per line"
  forall e: ent_t do forall f: ent_t do
    (e != f & lb[e].valid & lb[f].valid & lb[e].line = lb[f].line) ->
      (lb[e].started | lb[f].started)
  end end;

invariant "the entry of a host program in its program part is full"
  (job_kind = J_HOST & job_part = P_PROGRAM) -> entry_full(job_entry);


-- Scenarios each run must reach; a feature that is off counts as reached
function sensing_in(bank: bank_t): boolean;
begin
  return exists s: rs_t do rd[s].st = R_SENSE & bank_of(rd[s].line) = bank end;
end;

cover "a free-bank read sensed in the job's program part"
  !READS0 | job_running() & job_part = P_PROGRAM & sensing_in(1 - job_bank);

cover "a free-bank read sensed while the job's source sense waits"
  !READS0 | (source_waits() & sensing_in(1 - job_bank));

cover "a parked read lent at a pause point"
  exists s: rs_t do
    rd[s].st = R_SENSE & rd[s].lent & in_job_bank(rd[s].line)
  end;

cover "an AR of the job's bank held at the handshake by the park limit"
  ar_valid & in_job_bank(ar_line) & !acc_hit(ar_line) & parked_count() = PARK_LIMIT;

cover "a parked read of the program's line served after the fill"
  !HOST | exists s: rs_t do rd[s].st = R_DONE & rd[s].from_fill end;

cover "the same, with a younger partial entry laid over the job's entry"
  !HOST | MAXW < 2 |
  exists s: rs_t do exists e: ent_t do exists f: ent_t do
    rd[s].st = R_DONE & rd[s].from_fill & youngest(e) & lb[e].line = rd[s].line &
    !lb[e].mask[1] & lb[f].valid & lb[f].started & lb[f].line = rd[s].line &
    entry_full(f) & rd[s].data[0] = lb[e].data[0] & rd[s].data[1] = lb[f].data[1] &
    lb[e].data[0] != lb[f].data[0]
  end end end;

cover "a parked read of the restore's line with a parked read behind it lent"
  !REWRITES | PARK_LIMIT < 2 |
  exists s: rs_t do exists o: rs_t do
    is_parked(s) & restore_holds(rd[s].line) & rd[o].st = R_SENSE & rd[o].lent &
    rd[o].rank > rd[s].rank
  end end;

cover "a wrap move completing with a free-bank read decided in its cycle"
  !MOVES |
  (gap[1] = NSLOT1 - 1 & start[1] != 0 & moves = 1 &
   exists s: rs_t do rd[s].st = R_SENSE & rd[s].at_done & bank_of(rd[s].line) = 0 end);

cover "a retry lent"
  !ERRORS | exists s: rs_t do rd[s].st = R_SENSE & rd[s].lent & rd[s].step > 0 end;

cover "a read held for want of an R window at a pause point"
  !R_WINDOWS | (!r_window & pause_point() & exists s: rs_t do is_parked(s) end);

liveness "every job completes"
  job_kind = J_NONE;
