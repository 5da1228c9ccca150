-- Message-level ordering model of the host front end, line buffer, arbiter and line jobs

-- The host sees two IDs and two lines of two byte groups each. The line buffer
-- has two entries, and the array has the two start-gap slots, the gap and the
-- spares. Every message handler checks that its receiver expects it. Write
-- values are unique per round, so a read can be checked against the writes
-- that overlap it. When everything has drained, the round ends: the array is
-- relabelled with each line's initial value and the budgets start again.

const
  NID: 2;
  NLINE: 2;
  NGRP: 2;
  NENT: 2;
  NRSLOT: 2;
  NWSLOT: 2;
  NSLOT: 3;
  NSPARE: 1;
  NROW: 4;
  MAXW: 2;
  MAXR: 2;
  NVAL: 4;
  GARBAGE: 4;
  READ_RUN_LIMIT: 1;
  LADDER: 1;
  MAXMOVE: 1;

  -- Runs cover the features one at a time: WAITS lets W data wait on the
  -- master's own outstanding reads; ERRORS adds uncorrectable host and fill
  -- reads with a one-step ladder; MAP_CHANGES adds the gap move, retirement
  -- and MAP_SYNC, with MAP_ACK written only while no read is outstanding
  WAITS: true;
  ERRORS: false;
  MAP_CHANGES: false;
  MAP_SYNC: MAP_CHANGES;
  ACK_WAITS_READS: true;

  -- Review fixes; each can be turned off to see the fault it closes
  FIX_R1: true;
  FIX_R2: true;
  FIX_HOLD: true;

type
  id_t: scalarset(NID);
  line_t: 0..NLINE-1;
  grp_t: 0..NGRP-1;
  ent_t: 0..NENT-1;
  rs_t: 0..NRSLOT-1;
  ws_t: 0..NWSLOT-1;
  slot_t: 0..NSLOT-1;
  row_t: 0..NROW-1;
  spare_t: 0..NSPARE-1;
  val_t: 0..GARBAGE;
  vmask_t: array[val_t] of boolean;

  rd_state_t: enum {R_FREE, R_PEND, R_SENSE, R_DONE};
  wr_state_t: enum {W_FREE, W_OPEN, W_DATA, W_WAIT, W_DONE};
  owner_t: enum {M_IDLE, M_READ, M_HOST, M_MOVE};
  phase_t: enum {J_FILL, J_PROG, J_DONE};

  rd_slot_t: record
    st: rd_state_t;
    id: id_t;
    line: line_t;
    rank: rs_t;
    idseq: rs_t;
    step: 0..LADDER;
    row: row_t;
    err: boolean;
    copied: array[grp_t] of boolean;
    data: array[grp_t] of val_t;
    forbid: array[grp_t] of vmask_t;
  end;

  wr_slot_t: record
    st: wr_state_t;
    id: id_t;
    line: line_t;
    rank: ws_t;
    idseq: ws_t;
    strobe: array[grp_t] of boolean;
    beat: grp_t;
    val: val_t;
    entry: ent_t;
    err: boolean;
    dep: array[rs_t] of boolean;
    dep_ar: boolean;
    prior: vmask_t;
  end;

  entry_t: record
    valid: boolean;
    line: line_t;
    rank: ent_t;
    started: boolean;
    missing: 0..NWSLOT;
    mask: array[grp_t] of boolean;
    data: array[grp_t] of val_t;
  end;

  retire_t: record
    valid: boolean;
    slot: slot_t;
  end;

var
  -- Host channels (one request each)
  ar_valid: boolean;
  ar_id: id_t;
  ar_line: line_t;
  aw_valid: boolean;
  aw_id: id_t;
  aw_line: line_t;
  aw_strobe: array[grp_t] of boolean;
  aw_waits: boolean;

  -- Front end and line buffer
  rd: array[rs_t] of rd_slot_t;
  wr: array[ws_t] of wr_slot_t;
  lb: array[ent_t] of entry_t;
  ar_count: array[id_t] of rs_t;
  r_count: array[id_t] of rs_t;
  aw_count: array[id_t] of ws_t;
  b_count: array[id_t] of ws_t;

  -- Arbiter and macro
  owner: owner_t;
  owner_read: rs_t;
  passed: 0..READ_RUN_LIMIT;
  move_due: boolean;
  moves: 0..MAXMOVE;

  -- Line job
  job_entry: ent_t;
  job_slot: slot_t;
  job_row: row_t;
  job_phase: phase_t;
  job_err: boolean;
  job_retire: boolean;
  job_reruns: 0..1;

  -- Map and array
  start: line_t;
  gap: slot_t;
  retire: array[spare_t] of retire_t;
  spare_ptr: 0..NSPARE;
  -- MAP_SEQ != MAP_ACK; the counter values themselves are never compared
  map_unacked: boolean;
  arr: array[row_t] of array[grp_t] of val_t;

  -- Ghost state for the data check
  writes_used: 0..MAXW;
  reads_used: 0..MAXR;
  val_line: array[val_t] of line_t;
  started: array[line_t] of array[grp_t] of vmask_t;
  stale: array[line_t] of array[grp_t] of vmask_t;
  acked: vmask_t;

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

-- Line buffer lookups
function entry_full(e: ent_t): boolean;
begin
  return forall g: grp_t do lb[e].mask[g] end;
end;

function has_younger(e: ent_t; line: line_t; need_full: boolean): boolean;
begin
  return exists f: ent_t do
    f != e & lb[f].valid & lb[f].line = line & lb[f].rank > lb[e].rank &
    (!need_full | entry_full(f))
  end;
end;

function acc_hit(line: line_t): boolean;
begin
  return exists e: ent_t do lb[e].valid & lb[e].line = line & entry_full(e) end;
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

function job_held(): boolean;
begin
  return MAP_SYNC & map_unacked;
end;

function entry_ready(e: ent_t): boolean;
begin
  if !lb[e].valid | lb[e].started then
    return false;
  end;
  if FIX_R1 then
    return lb[e].missing = 0;
  else
    return exists g: grp_t do lb[e].mask[g] end;
  end;
end;

function oldest_ready(e: ent_t): boolean;
begin
  return entry_ready(e) &
    !exists f: ent_t do entry_ready(f) & lb[f].rank < lb[e].rank end;
end;

-- A program job as the arbiter sees it: held jobs count as not ready
function job_ready(): boolean;
begin
  return exists e: ent_t do entry_ready(e) end & (!job_held() | !FIX_HOLD);
end;

-- A job that can actually start
function job_startable(): boolean;
begin
  return exists e: ent_t do entry_ready(e) end & !job_held();
end;

function reads_blocked(): boolean;
begin
  if !FIX_R2 & lb_count() = NENT then
    return true;
  end;
  if !job_ready() then
    return false;
  end;
  return passed >= READ_RUN_LIMIT | lb_count() = NENT;
end;

-- Ranks keep the age order of slots and entries
function rd_used(): 0..NRSLOT;
var n: 0..NRSLOT;
begin
  n := 0;
  for s: rs_t do
    if rd[s].st != R_FREE then n := n + 1; end;
  end;
  return n;
end;

function wr_used(): 0..NWSLOT;
var n: 0..NWSLOT;
begin
  n := 0;
  for s: ws_t do
    if wr[s].st != W_FREE then n := n + 1; end;
  end;
  return n;
end;

procedure clear_rd(s: rs_t);
begin
  undefine rd[s];
  rd[s].st := R_FREE;
end;

procedure clear_wr(s: ws_t);
begin
  undefine wr[s];
  wr[s].st := W_FREE;
end;

procedure clear_entry(e: ent_t);
begin
  undefine lb[e];
  lb[e].valid := false;
end;

procedure free_rd(s: rs_t);
begin
  for o: rs_t do
    if rd[o].st != R_FREE & rd[o].rank > rd[s].rank then
      rd[o].rank := rd[o].rank - 1;
    end;
  end;
  for w: ws_t do
    if wr[w].st = W_OPEN | wr[w].st = W_DATA then
      wr[w].dep[s] := false;
    end;
  end;
  clear_rd(s);
end;

procedure free_wr(s: ws_t);
begin
  for o: ws_t do
    if wr[o].st != W_FREE & wr[o].rank > wr[s].rank then
      wr[o].rank := wr[o].rank - 1;
    end;
  end;
  clear_wr(s);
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

procedure bump_seq();
begin
  map_unacked := true;
end;

-- Read acceptance or retry grant: take the macro, translate, copy the entry
procedure grant_read(s: rs_t);
var row: row_t;
begin
  row := row_of_slot(slot_of(rd[s].line));
  rd[s].row := row;
  rd[s].st := R_SENSE;
  for g: grp_t do
    rd[s].copied[g] := false;
    undefine rd[s].data[g];
  end;
  for e: ent_t do
    if lb[e].valid & lb[e].line = rd[s].line & !has_younger(e, rd[s].line, false) then
      for g: grp_t do
        if lb[e].mask[g] then
          rd[s].copied[g] := true;
          rd[s].data[g] := lb[e].data[g];
        end;
      end;
    end;
  end;
  owner := M_READ;
  owner_read := s;
  if job_ready() & passed < READ_RUN_LIMIT then
    passed := passed + 1;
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
  for g: grp_t do
    rd[s].forbid[g] := stale[ar_line][g];
  end;
  for w: ws_t do
    if wr[w].st = W_OPEN | wr[w].st = W_DATA then
      if wr[w].dep_ar then
        wr[w].dep[s] := true;
      end;
      wr[w].dep_ar := false;
    end;
  end;
  ar_valid := false;
  undefine ar_id;
  undefine ar_line;
  reads_used := reads_used + 1;
end;

function free_rd_slot(s: rs_t): boolean;
begin
  return rd[s].st = R_FREE & !exists o: rs_t do o < s & rd[o].st = R_FREE end;
end;

function free_wr_slot(s: ws_t): boolean;
begin
  return wr[s].st = W_FREE & !exists o: ws_t do o < s & wr[o].st = W_FREE end;
end;

function pending_retry(): boolean;
begin
  return exists s: rs_t do rd[s].st = R_PEND end;
end;

function quiet(): boolean;
begin
  return !ar_valid & !aw_valid & owner = M_IDLE & !move_due &
    rd_used() = 0 & wr_used() = 0 & lb_count() = 0;
end;

startstate "fresh map"
begin
  ar_valid := false;
  undefine ar_id;
  undefine ar_line;
  aw_valid := false;
  undefine aw_id;
  undefine aw_line;
  undefine aw_strobe;
  undefine aw_waits;
  for s: rs_t do clear_rd(s); end;
  for s: ws_t do clear_wr(s); end;
  for e: ent_t do clear_entry(e); end;
  for i: id_t do
    ar_count[i] := 0;
    r_count[i] := 0;
    aw_count[i] := 0;
    b_count[i] := 0;
  end;
  owner := M_IDLE;
  undefine owner_read;
  passed := 0;
  move_due := false;
  moves := 0;
  undefine job_entry;
  undefine job_slot;
  undefine job_row;
  undefine job_phase;
  undefine job_err;
  undefine job_retire;
  undefine job_reruns;
  start := 0;
  gap := NSLOT - 1;
  for k: spare_t do
    retire[k].valid := false;
    undefine retire[k].slot;
  end;
  spare_ptr := 0;
  map_unacked := false;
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
  reads_used := 0;
  for v: val_t do
    acked[v] := v < NLINE;
    if v < NLINE then
      val_line[v] := v;
    else
      undefine val_line[v];
    end;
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

-- Software writes MAP_ACK after a map change
rule "software writes MAP_ACK"
  map_unacked & (!ACK_WAITS_READS | (rd_used() = 0 & !ar_valid))
==>
begin
  map_unacked := false;
end;

-- Master: AR
ruleset i: id_t; l: line_t do
  rule "master presents AR"
    !ar_valid & reads_used < MAXR
  ==>
  begin
    ar_valid := true;
    ar_id := i;
    ar_line := l;
  end;
end;

-- Master: AW, with W data that may wait on the master's own outstanding reads
ruleset i: id_t; l: line_t; full: boolean; waits: boolean do
  rule "master presents AW"
    !aw_valid & writes_used < MAXW & (!waits | (WAITS & (rd_used() > 0 | ar_valid)))
  ==>
  begin
    aw_valid := true;
    aw_id := i;
    aw_line := l;
    aw_strobe[0] := true;
    aw_strobe[1] := full;
    aw_waits := waits;
  end;
end;

-- AR with a full line-buffer entry completes from the entry, also during a job
ruleset s: rs_t do
  rule "AR hits a full entry"
    ar_valid & free_rd_slot(s) & acc_hit(ar_line)
  ==>
  var line: line_t;
  begin
    line := ar_line;
    accept_ar(s);
    for e: ent_t do
      if lb[e].valid & lb[e].line = line & entry_full(e) & !has_younger(e, line, true) then
        for g: grp_t do
          rd[s].copied[g] := true;
          rd[s].data[g] := lb[e].data[g];
        end;
      end;
    end;
    rd[s].st := R_DONE;
  end;
end;

-- AR that needs a sense is accepted only together with its grant
ruleset s: rs_t do
  rule "AR accepted and granted"
    ar_valid & free_rd_slot(s) & !acc_hit(ar_line) & owner = M_IDLE & !move_due &
    !pending_retry() & !reads_blocked()
  ==>
  begin
    accept_ar(s);
    grant_read(s);
  end;
end;

ruleset s: rs_t do
  rule "retry granted"
    rd[s].st = R_PEND & owner = M_IDLE & !move_due & !reads_blocked() &
    !exists o: rs_t do rd[o].st = R_PEND & rd[o].rank < rd[s].rank end
  ==>
  begin
    grant_read(s);
  end;
end;

-- Sense result of a host read
ruleset s: rs_t; uncorrectable: boolean do
  rule "host sense result"
    owner = M_READ & owner_read = s & (ERRORS | !uncorrectable)
  ==>
  begin
    if rd[s].st != R_SENSE then
      error "sense result for a slot that is not sensing";
    end;
    owner := M_IDLE;
    undefine owner_read;
    if uncorrectable then
      if rd[s].step < LADDER then
        rd[s].step := rd[s].step + 1;
        rd[s].st := R_PEND;
      else
        rd[s].err := true;
        rd[s].st := R_DONE;
      end;
    else
      for g: grp_t do
        if !rd[s].copied[g] then
          rd[s].data[g] := arr[rd[s].row][g];
        end;
      end;
      rd[s].st := R_DONE;
    end;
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
          error "read returned a location that was never written with its line";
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

-- AW: a free write slot, once the AW before it has found its entry
function aw_finding(): boolean;
begin
  return exists o: ws_t do wr[o].st = W_OPEN end;
end;

ruleset s: ws_t do
  rule "AW accepted"
    aw_valid & free_wr_slot(s) & !aw_finding()
  ==>
  begin
    wr[s].st := W_OPEN;
    wr[s].id := aw_id;
    wr[s].line := aw_line;
    wr[s].rank := wr_used() - 1;
    wr[s].idseq := aw_count[aw_id];
    aw_count[aw_id] := (aw_count[aw_id] + 1) % NWSLOT;
    wr[s].strobe := aw_strobe;
    wr[s].beat := aw_strobe[0] ? 0 : 1;
    wr[s].val := NLINE + writes_used;
    undefine wr[s].entry;
    wr[s].err := false;
    for r: rs_t do
      wr[s].dep[r] := aw_waits & rd[r].st != R_FREE;
    end;
    wr[s].dep_ar := aw_waits & ar_valid;
    wr[s].prior := acked;

    val_line[NLINE + writes_used] := aw_line;
    for g: grp_t do
      if aw_strobe[g] then
        started[aw_line][g][NLINE + writes_used] := true;
      end;
    end;
    writes_used := writes_used + 1;
    aw_valid := false;
    undefine aw_id;
    undefine aw_line;
    undefine aw_strobe;
    undefine aw_waits;
  end;
end;

-- The registered AW merges into the line's entry whose job has not started,
-- or opens a free one, and waits while neither is possible
ruleset s: ws_t do
  rule "AW finds its entry"
    wr[s].st = W_OPEN &
    (exists e: ent_t do lb[e].valid & lb[e].line = wr[s].line & !lb[e].started end |
     lb_count() < NENT)
  ==>
  var target: ent_t;
  var found: boolean;
  begin
    found := false;
    for e: ent_t do
      if lb[e].valid & lb[e].line = wr[s].line & !lb[e].started then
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
      lb[target].line := wr[s].line;
      lb[target].rank := lb_count() - 1;
      lb[target].started := false;
      lb[target].missing := 0;
      for g: grp_t do
        lb[target].mask[g] := false;
        undefine lb[target].data[g];
      end;
    end;
    lb[target].missing := lb[target].missing + 1;
    wr[s].entry := target;
    wr[s].st := W_DATA;
  end;
end;

-- W beats follow AW order; one beat per byte group written
ruleset s: ws_t do
  rule "W beat"
    wr[s].st = W_DATA &
    !exists o: ws_t do wr[o].st = W_DATA & wr[o].rank < wr[s].rank end &
    !exists r: rs_t do wr[s].dep[r] end & !wr[s].dep_ar
  ==>
  var e: ent_t;
  var g: grp_t;
  var last: boolean;
  begin
    e := wr[s].entry;
    g := wr[s].beat;
    if !lb[e].valid | lb[e].line != wr[s].line then
      error "W beat for an entry that no longer holds its line";
    end;
    if lb[e].started then
      error "W beat for an entry whose job has started";
    end;
    lb[e].data[g] := wr[s].val;
    lb[e].mask[g] := true;
    last := g = NGRP - 1 | !wr[s].strobe[NGRP - 1];
    if last then
      lb[e].missing := lb[e].missing - 1;
      wr[s].st := W_WAIT;
      undefine wr[s].beat;
      undefine wr[s].dep;
      undefine wr[s].dep_ar;
    else
      wr[s].beat := g + 1;
    end;
  end;
end;

-- Host program job, oldest ready entry first
ruleset e: ent_t do
  rule "host job granted"
    owner = M_IDLE & !move_due & oldest_ready(e) & !job_held() &
    !(ar_valid & !acc_hit(ar_line) & exists r: rs_t do rd[r].st = R_FREE end &
      !pending_retry() & !reads_blocked()) &
    !(pending_retry() & !reads_blocked())
  ==>
  begin
    owner := M_HOST;
    passed := 0;
    lb[e].started := true;
    job_entry := e;
    job_slot := slot_of(lb[e].line);
    job_row := row_of_slot(job_slot);
    job_phase := entry_full(e) ? J_PROG : J_FILL;
    job_err := false;
    job_retire := false;
    job_reruns := 0;
  end;
end;

-- Fill read of a partial entry; the entry bytes win
ruleset uncorrectable: boolean do
  rule "fill read result"
    owner = M_HOST & job_phase = J_FILL & (ERRORS | !uncorrectable)
  ==>
  begin
    if uncorrectable then
      job_err := true;
      job_phase := J_DONE;
    else
      for g: grp_t do
        if !lb[job_entry].mask[g] then
          lb[job_entry].data[g] := arr[job_row][g];
          lb[job_entry].mask[g] := true;
        end;
      end;
      job_phase := J_PROG;
    end;
  end;
end;

-- Program and verify; too many stuck cells reruns the job on the next spare
ruleset stuck: boolean do
  rule "program result"
    owner = M_HOST & job_phase = J_PROG & (MAP_CHANGES | !stuck)
  ==>
  begin
    if stuck & spare_ptr < NSPARE & job_reruns = 0 then
      for g: grp_t do
        arr[job_row][g] := GARBAGE;
      end;
      job_row := NSLOT + spare_ptr;
      spare_ptr := spare_ptr + 1;
      job_retire := true;
      job_reruns := 1;
    else
      for g: grp_t do
        arr[job_row][g] := lb[job_entry].data[g];
      end;
      job_phase := J_DONE;
    end;
  end;
end;

rule "host job completes"
  owner = M_HOST & job_phase = J_DONE
==>
begin
  if job_retire then
    for k: spare_t do
      if retire[k].valid & retire[k].slot = job_slot then
        retire[k].valid := false;
        undefine retire[k].slot;
      end;
    end;
    retire[job_row - NSLOT].valid := true;
    retire[job_row - NSLOT].slot := job_slot;
    bump_seq();
  end;
  for s: ws_t do
    if (wr[s].st = W_DATA | wr[s].st = W_WAIT) & wr[s].entry = job_entry then
      if wr[s].st = W_DATA then
        error "job completed for an entry with a write still missing WLAST";
      end;
      wr[s].st := W_DONE;
      wr[s].err := job_err;
      undefine wr[s].entry;
    end;
  end;
  free_entry(job_entry);
  if MAP_CHANGES & moves < MAXMOVE & !job_err then
    move_due := true;
  end;
  owner := M_IDLE;
  undefine job_entry;
  undefine job_slot;
  undefine job_row;
  undefine job_phase;
  undefine job_err;
  undefine job_retire;
  undefine job_reruns;
end;

-- Gap move: copy slot GAP-1 to GAP, then GAP-1 (from GAP 0, slot NSLOT-1 to 0)
rule "gap move granted"
  owner = M_IDLE & move_due
==>
begin
  owner := M_MOVE;
  move_due := false;
  moves := moves + 1;
end;

rule "gap move completes"
  owner = M_MOVE
==>
var source: slot_t;
begin
  if gap = 0 then
    source := NSLOT - 1;
  else
    source := gap - 1;
  end;
  for g: grp_t do
    arr[row_of_slot(gap)][g] := arr[row_of_slot(source)][g];
  end;
  if gap = 0 then
    gap := NSLOT - 1;
    start := (start + 1) % NLINE;
  else
    gap := gap - 1;
  end;
  bump_seq();
  owner := M_IDLE;
end;

-- B: after the job, in AW order per ID
ruleset s: ws_t do
  rule "B response"
    wr[s].st = W_DONE &
    !exists o: ws_t do wr[o].st != W_FREE & wr[o].id = wr[s].id & wr[o].rank < wr[s].rank end
  ==>
  begin
    if wr[s].idseq != b_count[wr[s].id] then
      error "B out of order for its ID";
    end;
    b_count[wr[s].id] := (b_count[wr[s].id] + 1) % NWSLOT;
    if !wr[s].err then
      acked[wr[s].val] := true;
      for g: grp_t do
        if wr[s].strobe[g] then
          for v: val_t do
            if wr[s].prior[v] then
              stale[wr[s].line][g][v] := true;
            end;
          end;
        end;
      end;
    end;
    free_wr(s);
  end;
end;

-- End of a round: relabel the array with each line's initial value
rule "round ends"
  quiet() & (writes_used > 0 | reads_used > 0)
==>
begin
  -- Lines are also renamed to LA + START, which sets START to 0. Nothing is
  -- in flight and every line is treated alike, so the renamed state behaves
  -- as the old one does, and rounds do not differ in START alone.
  for r: row_t do
    for g: grp_t do
      if arr[r][g] != GARBAGE then
        arr[r][g] := (val_line[arr[r][g]] + start) % NLINE;
      end;
    end;
  end;
  start := 0;
  writes_used := 0;
  reads_used := 0;
  moves := 0;

  -- Every R and B has gone, so the per-ID counts start again from 0, which
  -- keeps rounds from differing only in them
  for i: id_t do
    if ar_count[i] != r_count[i] | aw_count[i] != b_count[i] then
      error "a round ends with an R or B still owed";
    end;
    ar_count[i] := 0;
    r_count[i] := 0;
    aw_count[i] := 0;
    b_count[i] := 0;
  end;
  for v: val_t do
    acked[v] := v < NLINE;
    if v >= NLINE then
      undefine val_line[v];
    end;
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

-- Bookkeeping invariants
function writes_sending(e: ent_t): 0..NWSLOT;
var n: 0..NWSLOT;
begin
  n := 0;
  for s: ws_t do
    if wr[s].st = W_DATA & wr[s].entry = e then n := n + 1; end;
  end;
  return n;
end;

invariant "missing-WLAST counts match the writes still sending data"
  forall e: ent_t do
    lb[e].valid -> lb[e].missing = writes_sending(e)
  end;

invariant "every write waiting for its job has a live entry for its line"
  forall s: ws_t do
    (wr[s].st = W_DATA | wr[s].st = W_WAIT) ->
      (lb[wr[s].entry].valid & lb[wr[s].entry].line = wr[s].line)
  end;

invariant "a write finding its entry is the youngest write"
  forall s: ws_t do
    wr[s].st = W_OPEN ->
      !exists o: ws_t do wr[o].st != W_FREE & wr[o].rank > wr[s].rank end
  end;

invariant "one unstarted entry per line"
  forall e: ent_t do forall f: ent_t do
    (e != f & lb[e].valid & lb[f].valid & lb[e].line = lb[f].line) ->
      (lb[e].started | lb[f].started)
  end end;

invariant "a sensing slot owns the macro"
  forall s: rs_t do
    rd[s].st = R_SENSE -> (owner = M_READ & owner_read = s)
  end;

invariant "the map is a bijection from lines to rows"
  forall a: line_t do forall b: line_t do
    a != b -> row_of_slot(slot_of(a)) != row_of_slot(slot_of(b))
  end end;

invariant "no mapped row holds garbage outside a job"
  owner != M_HOST -> forall l: line_t do forall g: grp_t do
    arr[row_of_slot(slot_of(l))][g] != GARBAGE
  end end;

liveness "everything drains"
  quiet();
