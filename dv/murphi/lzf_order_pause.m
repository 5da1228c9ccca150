-- Message-level model of the read and line-job path with write pausing

-- One or two IDs, two lines of two byte groups, two read slots and two
-- line-buffer entries. The array has the three start-gap slots and one spare row. One line
-- job runs at a time: a host program, a gap move, or the save and restore of
-- an in-place rewrite. Its program part is a fixed script of commands (a
-- pre-read pair, a pulse after a current grant, a verify pair, and a rerun on
-- the spare), and the arbiter lends the macro to reads at its pause points.
-- Reads never stop arriving, so a job that lent the macro without bound would
-- show up as a broken invariant rather than as a deadlock.

const
  NID: 1;
  NLINE: 2;
  NGRP: 2;
  NENT: 2;
  NRSLOT: 2;
  NSLOT: 3;
  NSPARE: 1;
  NROW: 4;
  MAXW: 2;
  GARBAGE: 4;
  READ_RUN_LIMIT: 1;
  LADDER: 1;
  PMAX: 2;
  PAUSE_INIT: 1;

  -- Features of a run: HOST adds writes, host programs and reruns on the
  -- spare; MOVES adds gap moves; REWRITES adds the save and restore of an
  -- in-place rewrite; ERRORS adds uncorrectable senses with a one-step
  -- ladder; PAUSE_WRITES lets software write PAUSE_READS (0 to PMAX) at
  -- any time
  HOST: true;
  MOVES: false;
  REWRITES: false;
  ERRORS: false;
  PAUSE_WRITES: false;

  -- Rules of the specification; each can be turned off to see the fault
  -- it closes
  FIX_COUNT_AT_OR_ABOVE: true;
  FIX_OWN_LINE_HIT: true;
  FIX_RESTORE_HOLD: true;
  FIX_RETRY_HOLD: true;
  FIX_PAIR: true;
  FIX_LEND_FIRST: true;
  FIX_PROGRAM_RETRY_HOLD: true;

type
  id_t: scalarset(NID);
  line_t: 0..NLINE-1;
  grp_t: 0..NGRP-1;
  ent_t: 0..NENT-1;
  rs_t: 0..NRSLOT-1;
  slot_t: 0..NSLOT-1;
  row_t: 0..NROW-1;
  spare_t: 0..NSPARE-1;
  val_t: 0..GARBAGE;
  wv_t: NLINE..NLINE+MAXW-1;
  vmask_t: array[val_t] of boolean;
  pause_t: 0..PMAX;

  rd_state_t: enum {R_FREE, R_PEND, R_SENSE, R_DONE};
  mac_t: enum {M_IDLE, M_READ};
  kind_t: enum {J_NONE, J_HOST, J_MOVE, J_SAVE, J_RESTORE};
  part_t: enum {P_SOURCE, P_PROGRAM, P_DONE};
  wstate_t: enum {WV_NONE, WV_ENTRY, WV_DONE};

  -- Program script: pre-read pair, pulse, verify pair
  step_t: enum {S_PRE_A, S_PRE_B, S_PULSE, S_VERIFY_A, S_VERIFY_B};

  rd_slot_t: record
    st: rd_state_t;
    id: id_t;
    line: line_t;
    rank: rs_t;
    idseq: rs_t;
    step: 0..LADDER;
    row: row_t;
    err: boolean;
    lent: boolean;
    copied: array[grp_t] of boolean;
    data: array[grp_t] of val_t;
    forbid: array[grp_t] of vmask_t;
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

  -- Read slots, line buffer and per-ID order
  rd: array[rs_t] of rd_slot_t;
  lb: array[ent_t] of entry_t;
  ar_count: array[id_t] of rs_t;
  r_count: array[id_t] of rs_t;

  -- Arbiter and macro
  mac: mac_t;
  mac_read: rs_t;
  passed: 0..READ_RUN_LIMIT;
  pause_reads: pause_t;
  move_due: boolean;
  moves: 0..1;
  saves: 0..1;

  -- Line job
  job_kind: kind_t;
  job_part: part_t;
  job_step: step_t;
  job_started_program: boolean;
  job_granted_current: boolean;
  job_lent: pause_t;
  job_entry: ent_t;
  job_slot: slot_t;
  job_row: row_t;
  job_data: array[grp_t] of val_t;
  job_err: boolean;
  job_retire: boolean;
  job_rerun: boolean;

  -- Map and array
  start: line_t;
  gap: slot_t;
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

  -- Ghost state: reads lent outside grant waits since the job's last
  -- command, and job commands taken while the AR could have been lent
  lent_nowait: 0..PMAX+1;
  ar_passed: 0..2;

-- Translation
function slot_of(line: line_t): slot_t;
var s: 0..NLINE;
begin
  s := (line + start) % NLINE;
  if s >= gap then
    s := s + 1;
  end;
  return s;
end;

function row_of_slot(slot: slot_t): row_t;
begin
  for k: spare_t do
    if retire[k].valid & retire[k].slot = slot then
      return NSLOT + k;
    end;
  end;
  return slot;
end;

function row_of(line: line_t): row_t;
begin
  return row_of_slot(slot_of(line));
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
     (FIX_OWN_LINE_HIT &
      exists f: ent_t do
        f != e & lb[f].valid & lb[f].line = line & lb[f].started & entry_full(f)
      end))
  end;
end;

function line_in_rewrite(line: line_t): boolean;
begin
  return rewrite_valid & slot_of(line) = rewrite_slot;
end;

function entry_ready(e: ent_t): boolean;
begin
  return lb[e].valid & !lb[e].started & !line_in_rewrite(lb[e].line);
end;

function oldest_ready(e: ent_t): boolean;
begin
  return entry_ready(e) &
    !exists f: ent_t do entry_ready(f) & lb[f].rank < lb[e].rank end;
end;

function job_ready(): boolean;
begin
  return restore_ready | move_due | exists e: ent_t do entry_ready(e) end;
end;

function reads_blocked(): boolean;
begin
  return job_ready() & passed >= READ_RUN_LIMIT;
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

function free_rd_slot(s: rs_t): boolean;
begin
  return rd[s].st = R_FREE & !exists o: rs_t do o < s & rd[o].st = R_FREE end;
end;

function any_free_rd(): boolean;
begin
  return exists s: rs_t do rd[s].st = R_FREE end;
end;

function first_retry(s: rs_t): boolean;
begin
  return rd[s].st = R_PEND &
    !exists o: rs_t do rd[o].st = R_PEND & rd[o].rank < rd[s].rank end;
end;

function pending_retry(): boolean;
begin
  return exists s: rs_t do rd[s].st = R_PEND end;
end;

-- Pausing
function pause_point(): boolean;
begin
  return job_kind != J_NONE & job_part = P_PROGRAM & job_started_program & mac = M_IDLE &
    (!FIX_PAIR | (job_step != S_PRE_B & job_step != S_VERIFY_B));
end;

function grant_wait(): boolean;
begin
  return job_step = S_PULSE & !job_granted_current;
end;

function count_allows(): boolean;
begin
  if grant_wait() then
    return true;
  end;
  if FIX_COUNT_AT_OR_ABOVE then
    return job_lent < pause_reads;
  else
    return job_lent != pause_reads;
  end;
end;

function can_lend(): boolean;
begin
  return pause_point() & pause_reads != 0 & count_allows();
end;

-- A job holds the reads that translate to the slot it programs: the line
-- of a restore, and the retries of the line of a host program (its new ARs
-- are served from the line buffer). Moves and saves program the gap.
function job_holds(line: line_t; retry: boolean): boolean;
begin
  if job_kind = J_NONE | slot_of(line) != job_slot then
    return false;
  end;
  if job_kind = J_HOST then
    return FIX_PROGRAM_RETRY_HOLD;
  end;
  if retry then
    return FIX_RETRY_HOLD;
  end;
  return FIX_RESTORE_HOLD;
end;

-- Retries are offered oldest first, so one behind a held retry waits with it
function lendable_retry(s: rs_t): boolean;
begin
  return first_retry(s) & !job_holds(rd[s].line, true);
end;

function any_lendable_retry(): boolean;
begin
  return exists s: rs_t do lendable_retry(s) end;
end;

function ar_lendable(): boolean;
begin
  return ar_valid & !acc_hit(ar_line) & any_free_rd() & !job_holds(ar_line, false);
end;

function read_lendable(): boolean;
begin
  return can_lend() & (any_lendable_retry() | ar_lendable());
end;

-- The AR of the latency bound: any line but that of a running restore,
-- nothing else waiting, lending on
function ar_eligible(): boolean;
begin
  return ar_valid & !acc_hit(ar_line) & any_free_rd() &
    !(job_kind = J_RESTORE & slot_of(ar_line) = job_slot) &
    !pending_retry() & mac = M_IDLE & pause_reads >= 1 & job_kind != J_NONE &
    job_part = P_PROGRAM;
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
  undefine job_part;
  undefine job_step;
  undefine job_started_program;
  undefine job_granted_current;
  undefine job_lent;
  undefine job_entry;
  undefine job_slot;
  undefine job_row;
  undefine job_data;
  undefine job_err;
  undefine job_retire;
  undefine job_rerun;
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

-- A read takes the macro: translate, check the row, copy the youngest entry
procedure grant_read(s: rs_t; lent: boolean);
var row: row_t;
begin
  row := row_of(rd[s].line);
  if job_kind != J_NONE & job_part = P_PROGRAM & row = job_row then
    error "read granted on the row that the running job programs";
  end;
  rd[s].row := row;
  rd[s].st := R_SENSE;
  rd[s].lent := lent;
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
  mac := M_READ;
  mac_read := s;
  if lent then
    if job_lent < PMAX then
      job_lent := job_lent + 1;
    end;
    if !grant_wait() & lent_nowait <= PMAX then
      lent_nowait := lent_nowait + 1;
    end;
  else
    if job_ready() & passed < READ_RUN_LIMIT then
      passed := passed + 1;
    end;
  end;
end;

procedure accept_ar(s: rs_t);
begin
  rd[s].st := R_PEND;
  rd[s].id := ar_id;
  rd[s].line := ar_line;
  rd[s].rank := rd_used() - 1;
  rd[s].idseq := ar_count[ar_id];
  ar_count[ar_id] := (ar_count[ar_id] + 1) % NRSLOT;
  rd[s].step := 0;
  rd[s].err := false;
  rd[s].lent := false;
  for g: grp_t do
    rd[s].forbid[g] := stale[ar_line][g];
  end;
  ar_valid := false;
  undefine ar_id;
  undefine ar_line;
end;

-- A command of the job's program part restarts the lending count
procedure job_command();
begin
  -- a verify pair counts as one command
  if ar_eligible() & job_step != S_PRE_B & job_step != S_VERIFY_B & ar_passed < 2 then
    ar_passed := ar_passed + 1;
  end;
  job_lent := 0;
  lent_nowait := 0;
  job_started_program := true;
end;

procedure reset_ghosts();
begin
  if !ar_eligible() & !(ar_valid & mac = M_READ) then
    ar_passed := 0;
  end;
end;

procedure start_job(kind: kind_t);
begin
  job_kind := kind;
  job_part := P_SOURCE;
  job_step := S_PRE_A;
  job_started_program := false;
  job_granted_current := false;
  job_lent := 0;
  job_err := false;
  job_retire := false;
  job_rerun := false;
  undefine job_entry;
  undefine job_data;
  passed := 0;
  lent_nowait := 0;
end;

function quiet(): boolean;
begin
  return !ar_valid & mac = M_IDLE & job_kind = J_NONE & !move_due & !restore_ready &
    rd_used() = 0 & lb_count() = 0;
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
  mac := M_IDLE;
  undefine mac_read;
  passed := 0;
  pause_reads := PAUSE_INIT;
  move_due := false;
  moves := 0;
  saves := 0;
  clear_job();
  start := 0;
  gap := NSLOT - 1;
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
      if r < NLINE then
        arr[r][g] := r;
      else
        arr[r][g] := GARBAGE;
      end;
    end;
  end;
  writes_used := 0;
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
  lent_nowait := 0;
  ar_passed := 0;
end;

-- Software writes PAUSE_READS at any time
ruleset p: pause_t do
  rule "software writes PAUSE_READS"
    PAUSE_WRITES & p != pause_reads
  ==>
  begin
    pause_reads := p;
    reset_ghosts();
  end;
end;

-- Master: AR, without end
ruleset i: id_t; l: line_t do
  rule "master presents AR"
    !ar_valid
  ==>
  begin
    ar_valid := true;
    ar_id := i;
    ar_line := l;
    ar_passed := 0;
  end;
end;

-- Master: a whole write (AW and its W beats) reaches the line buffer
ruleset l: line_t; full: boolean do
  rule "write enters the line buffer"
    HOST & writes_used < MAXW &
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
    reset_ghosts();
  end;
end;

-- AR served from the line buffer at acceptance, also during a job
ruleset s: rs_t do
  rule "AR served from the line buffer"
    ar_valid & free_rd_slot(s) & acc_hit(ar_line)
  ==>
  var line: line_t;
  begin
    line := ar_line;
    accept_ar(s);
    for g: grp_t do
      rd[s].copied[g] := false;
    end;
    -- older full entry first, then the youngest entry over it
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
    reset_ghosts();
  end;
end;

-- Macro free: a retry, then a new read, unless a job has been passed over
ruleset s: rs_t do
  rule "retry granted"
    mac = M_IDLE & job_kind = J_NONE & first_retry(s) & !reads_blocked()
  ==>
  begin
    grant_read(s, false);
    reset_ghosts();
  end;
end;

ruleset s: rs_t do
  rule "AR accepted and granted"
    mac = M_IDLE & job_kind = J_NONE & ar_valid & free_rd_slot(s) & !acc_hit(ar_line) &
    !pending_retry() & !reads_blocked()
  ==>
  begin
    accept_ar(s);
    grant_read(s, false);
    reset_ghosts();
  end;
end;

-- Pause point: retries first, then the AR
ruleset s: rs_t do
  rule "retry lent"
    can_lend() & lendable_retry(s)
  ==>
  begin
    grant_read(s, true);
    reset_ghosts();
  end;
end;

ruleset s: rs_t do
  rule "AR lent"
    can_lend() & !any_lendable_retry() & ar_lendable() & free_rd_slot(s)
  ==>
  begin
    accept_ar(s);
    grant_read(s, true);
    reset_ghosts();
  end;
end;

-- Sense result of a host read
ruleset s: rs_t; uncorrectable: boolean do
  rule "read sense result"
    mac = M_READ & mac_read = s & (ERRORS | !uncorrectable)
  ==>
  begin
    if rd[s].st != R_SENSE then
      error "sense result for a slot that is not sensing";
    end;
    mac := M_IDLE;
    undefine mac_read;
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
    rd[s].lent := false;
    reset_ghosts();
  end;
end;

-- R: never ahead of an older slot with the same ID
ruleset s: rs_t do
  rule "R burst"
    rd[s].st = R_DONE &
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
    reset_ghosts();
  end;
end;

-- Jobs start only with the macro free, no job in flight and no read first
function read_first(): boolean;
begin
  return !reads_blocked() &
    (pending_retry() | (ar_valid & !acc_hit(ar_line) & any_free_rd()));
end;

rule "restore granted"
  mac = M_IDLE & job_kind = J_NONE & restore_ready & !read_first()
==>
begin
  start_job(J_RESTORE);
  restore_ready := false;
  job_slot := rewrite_slot;
  job_row := row_of_slot(rewrite_slot);
  reset_ghosts();
end;

-- Without host programs, a move becomes due as if one elsewhere had made it so
rule "gap move becomes due"
  MOVES & !HOST & moves = 0 & !move_due
==>
begin
  move_due := true;
  reset_ghosts();
end;

rule "gap move granted"
  mac = M_IDLE & job_kind = J_NONE & !restore_ready & !rewrite_valid & move_due & !read_first()
==>
begin
  start_job(J_MOVE);
  move_due := false;
  moves := 1;
  job_slot := gap;
  job_row := row_of_slot(gap);
  reset_ghosts();
end;

ruleset e: ent_t do
  rule "host program granted"
    mac = M_IDLE & job_kind = J_NONE & !restore_ready & !move_due & oldest_ready(e) &
    !read_first()
  ==>
  begin
    start_job(J_HOST);
    lb[e].started := true;
    job_entry := e;
    job_slot := slot_of(lb[e].line);
    job_row := row_of_slot(job_slot);
    reset_ghosts();
  end;
end;

-- Patrol save of a line slot into the gap row
ruleset s: slot_t do
  rule "save granted"
    REWRITES & saves = 0 & s != gap & mac = M_IDLE & job_kind = J_NONE & !restore_ready &
    !move_due & !rewrite_valid & !job_ready() & !read_first()
  ==>
  begin
    start_job(J_SAVE);
    saves := 1;
    rewrite_slot := s;
    job_slot := gap;
    job_row := row_of_slot(gap);
    reset_ghosts();
  end;
end;

-- Source part, not pausable: fill read, or the source sense of a move,
-- save or restore
ruleset uncorrectable: boolean do
  rule "source sense"
    mac = M_IDLE & job_kind != J_NONE & job_part = P_SOURCE &
    (!uncorrectable | (ERRORS & job_kind = J_HOST))
  ==>
  var source: row_t;
  begin
    if job_kind = J_HOST then
      if entry_full(job_entry) then
        job_part := P_PROGRAM;
      elsif uncorrectable then
        job_err := true;
        job_part := P_DONE;
      else
        for g: grp_t do
          if !lb[job_entry].mask[g] then
            lb[job_entry].data[g] := arr[job_row][g];
            lb[job_entry].mask[g] := true;
          end;
        end;
        job_part := P_PROGRAM;
      end;
    else
      if job_kind = J_MOVE then
        source := row_of_slot(gap = 0 ? NSLOT - 1 : gap - 1);
      elsif job_kind = J_SAVE then
        source := row_of_slot(rewrite_slot);
      else
        source := row_of_slot(gap);
      end;
      for g: grp_t do
        job_data[g] := arr[source][g];
      end;
      job_part := P_PROGRAM;
    end;
    reset_ghosts();
  end;
end;

-- Current for the pulse
rule "current granted"
  job_kind != J_NONE & job_part = P_PROGRAM & job_step = S_PULSE & !job_granted_current
==>
begin
  job_granted_current := true;
  reset_ghosts();
end;

-- Job commands; at a pause point a lendable read goes first
ruleset stuck: boolean do
  rule "job command"
    mac = M_IDLE & job_kind != J_NONE & job_part = P_PROGRAM &
    !(job_step = S_PULSE & !job_granted_current) & (!FIX_LEND_FIRST | !read_lendable()) &
    (!stuck | (HOST & job_kind = J_HOST & job_step = S_VERIFY_B))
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
      job_step := S_VERIFY_A;
    case S_VERIFY_A:
      job_step := S_VERIFY_B;
    case S_VERIFY_B:
      job_granted_current := false;
      if stuck & spare_ptr < NSPARE & !job_rerun then
        job_row := NSLOT + spare_ptr;
        spare_ptr := spare_ptr + 1;
        job_retire := true;
        job_rerun := true;
        job_step := S_PRE_A;
      else
        job_part := P_DONE;
        undefine job_step;
      end;
    end;
    reset_ghosts();
  end;
end;

-- Completion: the array, the map and the line buffer change here
rule "job completes"
  job_kind != J_NONE & job_part = P_DONE & mac = M_IDLE
==>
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
        retire[job_row - NSLOT].valid := true;
        retire[job_row - NSLOT].slot := job_slot;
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
    if MOVES & moves = 0 & ok then
      move_due := true;
    end;
  else
    for g: grp_t do
      arr[job_row][g] := job_data[g];
    end;
    if job_kind = J_MOVE then
      if gap = 0 then
        gap := NSLOT - 1;
        start := (start + 1) % NLINE;
      else
        gap := gap - 1;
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
  lent_nowait := 0;
  reset_ghosts();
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
  writes_used := 0;
  moves := 0;
  saves := 0;
  for v: val_t do
    acked[v] := v < NLINE;
    if v >= NLINE then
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
  undefine rewrite_slot;
end;

-- Ownership and progress
invariant "a sensing slot owns the macro"
  forall s: rs_t do
    rd[s].st = R_SENSE -> (mac = M_READ & mac_read = s)
  end;

invariant "a read holds the macro during a job only when the job lent it"
  (mac = M_READ & job_kind != J_NONE) -> rd[mac_read].lent;

invariant "lent reads only at pause points of the program part"
  forall s: rs_t do
    (rd[s].st = R_SENSE & rd[s].lent) -> (job_kind != J_NONE & job_part = P_PROGRAM)
  end;

invariant "no pause between the senses of a verify pair"
  forall s: rs_t do
    (rd[s].st = R_SENSE & rd[s].lent) ->
      (job_kind != J_NONE & job_part = P_PROGRAM & job_step != S_PRE_B & job_step != S_VERIFY_B)
  end;

invariant "a job lends at most PAUSE_READS reads per command outside grant waits"
  lent_nowait <= PMAX;

invariant "a waiting read is passed by at most one job command"
  ar_passed <= 1;

invariant "no map change while a job runs: its row is still its slot's"
  (job_kind = J_HOST & job_part != P_DONE & !job_retire) -> job_row = row_of_slot(job_slot);

invariant "the map is a bijection from lines to rows"
  forall a: line_t do forall b: line_t do
    a != b -> row_of(a) != row_of(b)
  end end;

invariant "one unstarted entry per line"
  forall e: ent_t do forall f: ent_t do
    (e != f & lb[e].valid & lb[f].valid & lb[e].line = lb[f].line) ->
      (lb[e].started | lb[f].started)
  end end;

invariant "the entry of a host program in its program part is full"
  (job_kind = J_HOST & job_part = P_PROGRAM) -> entry_full(job_entry);

invariant "no mapped row holds garbage outside the running job"
  forall l: line_t do forall g: grp_t do
    arr[row_of(l)][g] = GARBAGE ->
      (job_kind != J_NONE &
       (job_row = row_of(l) | (job_kind = J_HOST & lb[job_entry].line = l)))
  end end;

liveness "every job completes"
  job_kind = J_NONE;

-- Scenarios each run must reach; a feature that is off counts as reached
function lent_in(kind: kind_t): boolean;
begin
  return exists s: rs_t do rd[s].st = R_SENSE & rd[s].lent end & job_kind = kind;
end;

cover "a read lent during a host program"
  !HOST | lent_in(J_HOST);

cover "a read lent in a grant wait"
  exists s: rs_t do rd[s].st = R_SENSE & rd[s].lent end &
  job_kind != J_NONE & job_part = P_PROGRAM & job_step = S_PULSE & !job_granted_current;

cover "a pause that has lent all its reads"
  pause_point() & pause_reads != 0 & job_lent >= pause_reads & !grant_wait();

cover "a read served from a younger partial entry over the job's entry"
  !HOST | MAXW < 2 |
  exists s: rs_t do exists e: ent_t do exists f: ent_t do
    rd[s].st = R_DONE & !rd[s].err & youngest(e) & lb[e].line = rd[s].line &
    !lb[e].mask[1] & lb[f].valid & lb[f].started & lb[f].line = rd[s].line &
    entry_full(f) & rd[s].data[0] = lb[e].data[0] & rd[s].data[1] = lb[f].data[1] &
    lb[e].data[0] != lb[f].data[0]
  end end end;

cover "a read of the moved line lent from the source slot"
  !MOVES |
  exists s: rs_t do
    rd[s].st = R_SENSE & rd[s].lent & job_kind = J_MOVE &
    slot_of(rd[s].line) = (gap = 0 ? NSLOT - 1 : gap - 1)
  end;

cover "a read lent during a restore"
  !REWRITES | lent_in(J_RESTORE);

cover "an AR of the restored line held at a pause point"
  !REWRITES | (ar_valid & job_holds(ar_line, false) & pause_point());

cover "a retry lent"
  !ERRORS | exists s: rs_t do rd[s].st = R_SENSE & rd[s].lent & rd[s].step > 0 end;

cover "a retry held by the job that programs its line"
  !ERRORS | exists s: rs_t do rd[s].st = R_PEND & job_holds(rd[s].line, true) & pause_point() end;

cover "PAUSE_READS lowered below the reads lent in a pause"
  !PAUSE_WRITES | (pause_point() & pause_reads != 0 & job_lent > pause_reads);
