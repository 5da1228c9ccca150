-- Cycle model of the operation arbiter pipeline, the line buffer lookups and the map

-- One rule is one clock cycle. Its parameters are the host inputs of that
-- cycle, and its body computes every stage from the registers at the start
-- of the cycle, then updates them at the edge. The arbiter decides in cycle 0
-- (acceptance, acc lookup, LA + START registered) and grants in cycle 1
-- (translation with GAP and the retirement table, grant lookup). An AW is
-- registered at its handshake and finds its entry in a later cycle, and its
-- W data arrive after that. A line job updates the map and frees its entry in
-- the cycle of its done pulse.

const
  NLINE: 2;
  NSLOT: 3;
  NENT: 2;
  NSPARE: 1;
  NROW: 4;
  NWSLOT: 2;
  SENSE_CYCLES: 2;
  JOB_CYCLES: 2;

  -- Rules this model adds to the plan; each can be turned off to see the
  -- hazard it closes
  FIX_HIT_COPY: true;
  FIX_DONE_BUBBLE: true;
  FIX_GRANT_DROP: true;

type
  line_t: 0..NLINE-1;
  slot_t: 0..NSLOT-1;
  ent_t: 0..NENT-1;
  row_t: 0..NROW-1;
  spare_t: 0..NSPARE-1;
  count_t: 0..3;
  owed_t: 0..NWSLOT;

  op_t: enum {OP_NONE, OP_READ, OP_JOB, OP_MOVE};
  aw_t: enum {AW_NONE, AW_PARTIAL, AW_FULL};
  mac_t: enum {MAC_IDLE, MAC_SENSE, MAC_HOST, MAC_MOVE};

  entry_t: record
    valid: boolean;
    line: line_t;
    rank: ent_t;
    full: boolean;
    pending: owed_t;
    started: boolean;
  end;

  -- A write whose AW has found its entry and whose WLAST is still to come
  owed_write_t: record
    entry: ent_t;
    full: boolean;
  end;

  cell_t: record
    valid: boolean;
    line: line_t;
  end;

  retire_t: record
    valid: boolean;
    slot: slot_t;
  end;

var
  -- Map, array and line buffer
  start: line_t;
  gap: slot_t;
  retire: array[spare_t] of retire_t;
  spare_ptr: 0..NSPARE;
  arr: array[row_t] of cell_t;
  lb: array[ent_t] of entry_t;

  -- AW register between the handshake and the line buffer
  awq_valid: boolean;
  awq_line: line_t;
  awq_full: boolean;

  -- Writes owed W data, in AW order
  owed: array[0..NWSLOT-1] of owed_write_t;
  owed_count: owed_t;

  -- AR held by the master until ARREADY
  ar_valid: boolean;
  ar_line: line_t;

  -- Cycle-1 registers
  grant_op: op_t;
  grant_line: line_t;
  grant_sum: line_t;
  grant_entry: ent_t;
  hit_valid: boolean;
  hit_line: line_t;

  -- Macro
  mac: mac_t;
  mac_count: count_t;
  mac_line: line_t;
  mac_row: row_t;
  mac_src: row_t;
  mac_entry: ent_t;
  mac_copied: boolean;
  mac_retire: boolean;
  mac_slot: slot_t;
  move_due: boolean;

-- Translation from a registered LA + START
function slot_of_sum(sum: line_t): slot_t;
begin
  if sum >= gap then
    return sum + 1;
  end;
  return sum;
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

function row_of_line(line: line_t): row_t;
begin
  return row_of_slot(slot_of_sum((line + start) % NLINE));
end;

-- Line buffer
function youngest(line: line_t; need_full: boolean; e: ent_t): boolean;
begin
  return lb[e].valid & lb[e].line = line & (lb[e].full | !need_full) &
    !exists f: ent_t do
      f != e & lb[f].valid & lb[f].line = line & (lb[f].full | !need_full) &
      lb[f].rank > lb[e].rank
    end;
end;

function acc_hit(line: line_t): boolean;
begin
  return exists e: ent_t do youngest(line, true, e) end;
end;

-- An AW may merge into an entry of its line whose job has not started
function mergeable(e: ent_t; line: line_t): boolean;
begin
  return lb[e].valid & lb[e].line = line & !lb[e].started;
end;

-- The registered AW finds its entry in this cycle, by a merge or a free entry
function open_merge(e: ent_t): boolean;
begin
  return awq_valid & mergeable(e, awq_line);
end;

function open_ready(): boolean;
begin
  return awq_valid &
    exists e: ent_t do mergeable(e, awq_line) | !lb[e].valid end;
end;

-- An entry taking a merge in this cycle is not offered as a job
function ready(e: ent_t): boolean;
begin
  return lb[e].valid & !lb[e].started & lb[e].pending = 0 & !open_merge(e);
end;

function oldest_ready(e: ent_t): boolean;
begin
  return ready(e) & !exists f: ent_t do ready(f) & lb[f].rank < lb[e].rank end;
end;

function job_ready(): boolean;
begin
  return exists e: ent_t do ready(e) end;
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

function slots_used(): 0..NWSLOT + 1;
begin
  if awq_valid then
    return owed_count + 1;
  end;
  return owed_count;
end;

function owes(e: ent_t): owed_t;
var n: owed_t;
begin
  n := 0;
  for k: 0..NWSLOT-1 do
    if k < owed_count then
      if owed[k].entry = e then n := n + 1; end;
    end;
  end;
  return n;
end;

procedure free_entry(e: ent_t);
begin
  for f: ent_t do
    if lb[f].valid & lb[f].rank > lb[e].rank then
      lb[f].rank := lb[f].rank - 1;
    end;
  end;
  undefine lb[e];
  lb[e].valid := false;
end;

procedure clear_grant();
begin
  grant_op := OP_NONE;
  undefine grant_line;
  undefine grant_sum;
  undefine grant_entry;
end;

procedure clear_mac();
begin
  mac := MAC_IDLE;
  undefine mac_count;
  undefine mac_line;
  undefine mac_row;
  undefine mac_src;
  undefine mac_entry;
  undefine mac_copied;
  undefine mac_retire;
  undefine mac_slot;
end;

-- Lines are renamed to LA + START once a move has changed START, which sets
-- START back to 0. Lines enter the rules only through equality and LA + START,
-- so the renamed state behaves as the old one does. A registered sum keeps
-- its value, so a sum formed with a stale START stays stale.
procedure rename_lines();
begin
  for r: row_t do
    if arr[r].valid then
      arr[r].line := (arr[r].line + start) % NLINE;
    end;
  end;
  for e: ent_t do
    if lb[e].valid then
      lb[e].line := (lb[e].line + start) % NLINE;
    end;
  end;
  if awq_valid then
    awq_line := (awq_line + start) % NLINE;
  end;
  if ar_valid then
    ar_line := (ar_line + start) % NLINE;
  end;
  if grant_op = OP_READ | grant_op = OP_JOB then
    grant_line := (grant_line + start) % NLINE;
  end;
  if hit_valid then
    hit_line := (hit_line + start) % NLINE;
  end;
  if mac = MAC_SENSE | mac = MAC_HOST then
    mac_line := (mac_line + start) % NLINE;
  end;
  start := 0;
end;

startstate "fresh map"
begin
  start := 0;
  gap := NSLOT - 1;
  for k: spare_t do
    retire[k].valid := false;
    undefine retire[k].slot;
  end;
  spare_ptr := 0;
  for r: row_t do
    if r < NLINE then
      arr[r].valid := true;
      arr[r].line := r;
    else
      arr[r].valid := false;
      undefine arr[r].line;
    end;
  end;
  for e: ent_t do
    undefine lb[e];
    lb[e].valid := false;
  end;
  awq_valid := false;
  undefine awq_line;
  undefine awq_full;
  undefine owed;
  owed_count := 0;
  ar_valid := false;
  undefine ar_line;
  clear_grant();
  hit_valid := false;
  undefine hit_line;
  clear_mac();
  move_due := false;
end;

-- One clock cycle. Inputs: a new AR, an AW handshake (a write of the full
-- line or part of it), the last W beat of the oldest write still owed data,
-- and a program that leaves too many stuck cells. An AW is taken while a
-- write slot is free and the AW before it finds its entry in this cycle.
ruleset new_ar: boolean; ar_in: line_t; aw: aw_t; aw_in: line_t; w_last: boolean;
        stuck: boolean do
rule "clock"
  (!new_ar | !ar_valid) & (new_ar | ar_in = 0) & (aw != AW_NONE | aw_in = 0) &
  (aw = AW_NONE | (slots_used() < NWSLOT & (!awq_valid | open_ready()))) &
  (!w_last | owed_count > 0) &
  (!stuck | (mac = MAC_HOST & mac_count = 1 & !mac_retire & spare_ptr < NSPARE))
==>
var
  free_next: boolean;
  done_pulse: boolean;
  decide: op_t;
  decide_entry: ent_t;
  decide_line: line_t;
  decide_sum: line_t;
  accept_hit: boolean;
  target: ent_t;
  found: boolean;
  copy_full: boolean;
  source: slot_t;
  w_entry: ent_t;
  open_fire: boolean;
  open_new: boolean;
  open_target: ent_t;
  job_start: boolean;
begin
  -- AW register: merge or open, from the entries at the start of the cycle
  open_fire := open_ready();
  open_new := false;
  if open_fire then
    found := false;
    for e: ent_t do
      if mergeable(e, awq_line) then
        found := true;
        open_target := e;
      end;
    end;
    if !found then
      open_new := true;
      for e: ent_t do
        if !lb[e].valid & !found then
          found := true;
          open_target := e;
        end;
      end;
    end;
  end;

  -- Macro progress; a job's last cycle carries its done pulse
  done_pulse := false;
  free_next := false;
  if mac = MAC_IDLE then
    free_next := grant_op = OP_NONE;
  elsif mac_count > 1 then
    mac_count := mac_count - 1;
  elsif mac = MAC_SENSE then
    if !mac_copied then
      if !arr[mac_row].valid | arr[mac_row].line != mac_line then
        error "sense read a row that does not hold its line";
      end;
    end;
    clear_mac();
    free_next := grant_op = OP_NONE;
  elsif mac = MAC_HOST & stuck then
    -- Too many stuck cells: claim the next spare and run again
    arr[mac_row].valid := false;
    undefine arr[mac_row].line;
    mac_row := NSLOT + spare_ptr;
    spare_ptr := spare_ptr + 1;
    mac_retire := true;
    mac_count := JOB_CYCLES;
  else
    done_pulse := true;
    free_next := !FIX_DONE_BUBBLE;
  end;

  -- Cycle 0: decision and acceptance, from the registers of this cycle
  decide := OP_NONE;
  accept_hit := false;
  if ar_valid & acc_hit(ar_line) then
    accept_hit := true;
  end;
  if free_next & grant_op = OP_NONE then
    if move_due then
      decide := OP_MOVE;
    elsif ar_valid & !accept_hit & !(job_ready() & lb_count() = NENT) then
      decide := OP_READ;
    elsif job_ready() then
      decide := OP_JOB;
      for e: ent_t do
        if oldest_ready(e) then
          decide_entry := e;
        end;
      end;
    end;
  end;

  -- LA + START is registered with this cycle's START
  if decide = OP_READ then
    decide_line := ar_line;
    decide_sum := (ar_line + start) % NLINE;
  elsif decide = OP_JOB then
    decide_line := lb[decide_entry].line;
    decide_sum := (decide_line + start) % NLINE;
  end;

  -- Full-hit data is copied now, or at cycle 1 through the grant lookup
  if hit_valid & !FIX_HIT_COPY then
    found := false;
    for e: ent_t do
      if youngest(hit_line, false, e) then
        found := true;
        if !lb[e].full then
          error "full-hit read copied a younger partial entry";
        end;
      end;
    end;
    if !found then
      error "full-hit read found no entry at its data copy";
    end;
  end;

  -- Cycle 1: grant, translation and grant lookup
  if grant_op = OP_READ then
    if mac != MAC_IDLE then
      error "read granted while the macro is busy";
    end;
    if row_of_slot(slot_of_sum(grant_sum)) != row_of_line(grant_line) then
      error "read translated with a stale LA + START";
    end;
    copy_full := false;
    for e: ent_t do
      if youngest(grant_line, false, e) then
        copy_full := lb[e].full;
      end;
    end;
    mac := MAC_SENSE;
    mac_count := SENSE_CYCLES;
    mac_line := grant_line;
    mac_row := row_of_slot(slot_of_sum(grant_sum));
    mac_copied := copy_full;
  elsif grant_op = OP_JOB then
    -- The job starts only while its entry is still the oldest ready one
    job_start := !FIX_GRANT_DROP | oldest_ready(grant_entry);
    if job_start then
      if mac != MAC_IDLE then
        error "job granted while the macro is busy";
      end;
      if !lb[grant_entry].valid | lb[grant_entry].started then
        error "job granted for an entry that is gone or running";
      end;
      if lb[grant_entry].pending > 0 then
        error "job started with a merged write still missing WLAST";
      end;
      if row_of_slot(slot_of_sum(grant_sum)) != row_of_line(grant_line) then
        error "job translated with a stale LA + START";
      end;
      lb[grant_entry].started := true;
      mac := MAC_HOST;
      mac_count := JOB_CYCLES;
      mac_line := grant_line;
      mac_entry := grant_entry;
      mac_slot := slot_of_sum(grant_sum);
      mac_row := row_of_slot(mac_slot);
      mac_retire := false;
    end;
  elsif grant_op = OP_MOVE then
    if mac != MAC_IDLE then
      error "move granted while the macro is busy";
    end;
    if gap = 0 then
      source := NSLOT - 1;
    else
      source := gap - 1;
    end;
    mac := MAC_MOVE;
    mac_count := JOB_CYCLES;
    mac_src := row_of_slot(source);
    mac_row := row_of_slot(gap);
  end;

  -- Job completion at the edge of its done pulse
  if done_pulse then
    if mac = MAC_HOST then
      arr[mac_row].valid := true;
      arr[mac_row].line := mac_line;
      if mac_retire then
        for k: spare_t do
          if retire[k].valid & retire[k].slot = mac_slot then
            retire[k].valid := false;
          end;
        end;
        retire[mac_row - NSLOT].valid := true;
        retire[mac_row - NSLOT].slot := mac_slot;
      end;
      free_entry(mac_entry);
      move_due := true;
    else
      arr[mac_row] := arr[mac_src];
      if gap = 0 then
        gap := NSLOT - 1;
        start := (start + 1) % NLINE;
      else
        gap := gap - 1;
      end;
    end;
    clear_mac();
  end;

  -- Edge: cycle-1 registers
  clear_grant();
  hit_valid := false;
  undefine hit_line;
  if decide = OP_READ then
    grant_op := OP_READ;
    grant_line := decide_line;
    grant_sum := decide_sum;
  elsif decide = OP_JOB then
    grant_op := OP_JOB;
    grant_entry := decide_entry;
    grant_line := decide_line;
    grant_sum := decide_sum;
  elsif decide = OP_MOVE then
    grant_op := OP_MOVE;
    move_due := false;
  end;
  if accept_hit then
    hit_valid := true;
    hit_line := ar_line;
  end;
  if accept_hit | decide = OP_READ then
    ar_valid := false;
    undefine ar_line;
  end;

  -- Edge: WLAST of the oldest write owed data
  if w_last then
    w_entry := owed[0].entry;
    if !lb[w_entry].valid | lb[w_entry].started then
      error "W beat for an entry that is gone or whose job has started";
    end;
    lb[w_entry].pending := lb[w_entry].pending - 1;
    lb[w_entry].full := lb[w_entry].full | owed[0].full;
    for k: 0..NWSLOT-2 do
      owed[k] := owed[k + 1];
    end;
    undefine owed[NWSLOT - 1];
    owed_count := owed_count - 1;
  end;

  -- Edge: the registered AW enters the line buffer
  if open_fire then
    if open_new then
      lb[open_target].valid := true;
      lb[open_target].line := awq_line;
      lb[open_target].rank := lb_count() - 1;
      lb[open_target].full := false;
      lb[open_target].pending := 0;
      lb[open_target].started := false;
    end;
    lb[open_target].pending := lb[open_target].pending + 1;
    owed[owed_count].entry := open_target;
    owed[owed_count].full := awq_full;
    owed_count := owed_count + 1;
    awq_valid := false;
    undefine awq_line;
    undefine awq_full;
  end;

  -- Edge: AW handshake
  if aw != AW_NONE then
    awq_valid := true;
    awq_line := aw_in;
    awq_full := aw = AW_FULL;
  end;
  if new_ar then
    ar_valid := true;
    ar_line := ar_in;
  end;
  if start != 0 then
    rename_lines();
  end;
end;
end;

invariant "the map is a bijection from lines to rows"
  forall a: line_t do forall b: line_t do
    a != b -> row_of_line(a) != row_of_line(b)
  end end;

invariant "one unstarted entry per line"
  forall e: ent_t do forall f: ent_t do
    (e != f & lb[e].valid & lb[f].valid & lb[e].line = lb[f].line) ->
      (lb[e].started | lb[f].started)
  end end;

invariant "a started job owes no WLAST"
  forall e: ent_t do
    (lb[e].valid & lb[e].started) -> lb[e].pending = 0
  end;

invariant "missing-WLAST counts match the writes owed data"
  forall e: ent_t do
    lb[e].valid -> lb[e].pending = owes(e)
  end;

liveness "the line buffer drains"
  lb_count() = 0 & !awq_valid;
