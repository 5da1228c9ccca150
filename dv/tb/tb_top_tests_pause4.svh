// Top-level tests of the restore's lent reads and retries, included in tb_top

// pause_restore_retry: the patrol saves slot S of an aged line L, which decodes only at ladder
// step 2, while PAUSE_READS is 0. An AR of L that rises in the save passes the ready restore
// (READ_RUN_LIMIT 1), fails at step 0 on the old row, and its retry meets the restore, which lends
// the macro to reads of other lines (PAUSE_READS 4 from the AR handshake on). The retry must wait
// for the whole restore and then sense the rewritten row at step 0 and return L. On instance 0 a
// new AR of L in the restore is held at the head of the channel until the retry has gone. On
// instance 1 a second aged line is read in the restore, and its retry waits behind the held one.

localparam int HELD_RUN_LIMIT = 1;
localparam int HELD_PAUSE_READS = 4;
localparam int HELD_LIMIT = 60000;

// A failed sense has its retry pending within this many cycles after its levels return, the
// corrected-read budget at t=2
localparam int HELD_DECODE_CYCLES = 36;

task automatic held_arb(input int inst, input int pause_reads);
  write_reg(inst, REG_ARB, (pause_reads << ARB_PAUSE_SHIFT) | HELD_RUN_LIMIT);
endtask

function automatic bit held_job_command(input maint_cmd_t entry);
  return entry.pulse || entry.refs == LENDING_VERIFY_LO || entry.refs == LENDING_VERIFY_HI;
endfunction

// Log index of the first read sense of a row in [from, stop); -1 when there is none
function automatic int held_first_read(input int inst, input int row, input int from,
                                       input int stop);
  for (int c = from; c < stop && c < maint_log[inst].size(); c++) begin
    if (maint_log[inst][c].row == row && !held_job_command(maint_log[inst][c])) return c;
  end
  return -1;
endfunction

function automatic string held_steps_text(input int steps[$]);
  string text = "";
  foreach (steps[k]) text = {text, k == 0 ? "" : " ", $sformatf("%0d", steps[k])};
  return steps.size() == 0 ? "none" : text;
endfunction

task automatic held_instance(input int inst);
  int slot = inst == 0 ? 3 : 6;
  int sense = inst == 0 ? 8 : 12;
  int second_la = 'h2400 + inst;
  int slot_row;
  int second_row = -1;
  int gap_row;
  int from;
  int lend_from;
  int count_before;
  int waited = 0;
  int restore_first;
  int restore_last;
  int save_first;
  int save_last;
  int source = -1;
  int attempt = -1;
  int retry;
  int second_retry;
  int passed = 0;
  int lent = 0;
  int lent_pending = 0;
  int behind_lent = 0;
  int save_span;
  int restore_span;
  int steps_source[$];
  int steps_inside[$];
  int steps_after[$];
  int second_inside[$];
  int second_after[$];
  longint unsigned ar_cycle;
  longint unsigned handshake;
  bit found;
  bit seen;
  bit reached;
  bit uncorr;
  bit fmt;
  line_t data;
  line_t second_data;
  lzf_axi_txn read;
  lzf_axi_txn second;
  lzf_axi_txn held;
  longint unsigned held_rise = 0;
  longint unsigned held_handshake = 0;
  int retries_expected = inst == 0 ? 2 : 1;
  lending_span_t spans[$];
  string what = $sformatf("pause_restore_retry instance %0d", inst);

  // Aged line in slot S, clean neighbours, a pool of clean lines for the other reads
  set_timing(inst, sense, 4, 24, 8);
  corner_ladder(inst);
  held_arb(inst, 0);
  scrub_config(inst, 4, 1);
  for (int s = 0; s < slot + 4; s++) if (s != slot) preload_line(inst, s, random_line());
  corner_aged_line(inst, slot, 1, data, found);
  if (!found) return;
  slot_row = line_row(inst, slot);
  if (inst == 1) begin
    corner_aged_line(inst, second_la, 0, second_data, found);
    if (!found) return;
    second_row = line_row(inst, second_la);
  end
  lending_lines(inst, 'h2000, 12);
  lzf_txn_map_hw_changed(inst);
  bring_up(inst);
  maint_log_on[inst] = 1'b1;
  read_reg(inst, LENDING_REG_PAUSE_COUNT, count_before);
  gap_row = lzf_txn_slot_row(inst, model_reg(inst, REG_GAP));
  from = maint_log[inst].size();
  lend_from = lending_log[inst].size();
  maint_ctrl(inst, 1'b1, 1'b0);

  // The AR of L rises at the save's first pulse and waits for the save, which lends nothing
  lending_wait_pulse(inst, gap_row, lend_from, seen);
  if (!seen) begin
    report_error({what, ": no save job pulsed the gap row"});
    return;
  end
  ar_cycle = cycle;
  read = read_line(inst, 0, slot);
  while (read.handle < 0 && waited < HELD_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (read.handle < 0) begin
    report_error({what, ": the read of the saved line was never accepted"});
    return;
  end
  handshake = lending_cycle_of(read.start_ps);

  // Lending on before the restore's first pause point, and reads of other lines from now on
  held_arb(inst, HELD_PAUSE_READS);
  if (inst == 1) second = read_line(inst, 1, second_la);
  lending_reader_open[inst] = 2;
  lending_reader_gap[inst] = 4;
  lending_reader_start(inst);

  // Instance 0: a new AR of L once the restore has lent a read after a pulse
  if (inst == 0) begin
    lending_wait_pause(inst, slot_row, lend_from, seen);
    if (seen) begin
      held = read_line(inst, 2, slot);
    end else begin
      report_error({what, ": the restore lent no read after a pulse"});
    end
  end

  wait_map_seq(inst, 2, {what, ": restore"}, reached);
  axi[inst].wait_txn(read, HELD_LIMIT);
  if (held != null) axi[inst].wait_txn(held, HELD_LIMIT);
  if (inst == 1) axi[inst].wait_txn(second, HELD_LIMIT);
  lending_reader_stop[inst] = 1'b1;
  axi[inst].wait_idle();
  scrub_settle(inst);
  if (!reached) return;

  // Save, the read that passes the restore, the restore's source sense and program part
  corner_job_span(inst, slot_row, from, restore_first, restore_last);
  corner_job_span(inst, gap_row, from, save_first, save_last);
  if (restore_first < 0 || save_last < 0 || save_last > restore_first) begin
    report_error({what, ": no program part of the save on the gap row followed by one of the restore on slot S"});
    return;
  end
  source = held_first_read(inst, gap_row, save_last + 1, restore_first);
  if (source < 0) begin
    report_error({what, ": no source sense of the gap row before the restore's program part"});
    return;
  end
  if (ar_cycle >= maint_log[inst][save_last].cycle) begin
    report_error($sformatf("%s: set-up: the AR rose at cycle %0d, after the save's last command at %0d",
                           what, ar_cycle, maint_log[inst][save_last].cycle));
  end
  if (handshake <= maint_log[inst][save_last].cycle) begin
    report_error($sformatf("%s: the read of the saved line was accepted at cycle %0d, before the save's last command at %0d with PAUSE_READS 0",
                           what, handshake, maint_log[inst][save_last].cycle));
  end
  for (int c = save_last + 1; c < source; c++) begin
    maint_cmd_t entry = maint_log[inst][c];
    if (entry.pulse) begin
      report_error($sformatf("%s: pulse on row %0d between the save and the restore", what,
                             entry.row));
      continue;
    end
    passed++;
    if (entry.row == slot_row && entry.refs == READ_REFS) attempt = c;
    else report_error($sformatf("%s: a sense of row %0d (%s) passed the ready restore", what,
                                entry.row, refs_text(entry.refs)));
  end
  if (passed != 1 || attempt < 0) begin
    report_error($sformatf("%s: %0d senses passed the ready restore, expected the first attempt of the line alone",
                           what, passed));
    return;
  end
  cover_hit("pause.read_passes_restore");

  // The retry is held through the restore, while reads of other lines are lent
  corner_row_steps(inst, slot_row, source, restore_first, steps_source);
  corner_row_steps(inst, slot_row, restore_first, restore_last + 1, steps_inside);
  corner_row_steps(inst, slot_row, restore_last + 1, maint_log[inst].size(), steps_after);
  if (steps_source.size() != 0) begin
    report_error($sformatf("%s: %0d senses of slot S in the restore's source part", what,
                           steps_source.size()));
  end
  if (held != null && held.handle >= 0) begin
    foreach (lending_ars[inst][k]) begin
      if (lending_ars[inst][k].la == slot) begin
        held_rise = lending_ars[inst][k].rise;
        held_handshake = lending_ars[inst][k].handshake;
      end
    end
  end
  for (int c = restore_first + 1; c < restore_last; c++) begin
    maint_cmd_t entry = maint_log[inst][c];
    if (held_job_command(entry)) continue;
    if (entry.row == slot_row) begin
      report_error($sformatf("%s: read sense of slot S under restore at cycle %0d (%s)", what,
                             entry.cycle, refs_text(entry.refs)));
      continue;
    end
    lent++;
    if (entry.cycle > maint_log[inst][attempt].cycle + sense + HELD_DECODE_CYCLES) lent_pending++;
    if (held != null && held_rise != 0 && entry.cycle > held_rise + 1) behind_lent++;
  end
  if (steps_inside.size() == 0) cover_hit("pause.restore_retry_held");
  if (lent == 0) report_error({what, ": the restore lent no read"});
  if (lent_pending == 0) begin
    report_error({what, ": no read of another line was lent while the retry waited"});
  end else begin
    cover_hit("pause.lent_past_held_retry");
  end
  retry = held_first_read(inst, slot_row, restore_last + 1, maint_log[inst].size());
  if (steps_after.size() != retries_expected || retry < 0 || steps_after.sum() != 0) begin
    report_error($sformatf("%s: ladder steps after the restore %s, expected %s", what,
                           held_steps_text(steps_after), inst == 0 ?
                           "the retry and the held AR at step 0" : "the retry alone at step 0"));
  end
  expect_read(read, data, {what, ": read of the restored line"});

  // The new AR of L waits at the head of the channel until the restore completes, and so do the
  // ARs behind it
  if (held != null) begin
    if (held_rise == 0 || held_rise >= maint_log[inst][restore_last].cycle) begin
      report_error($sformatf("%s: set-up: the new AR of the line rose at cycle %0d, not during the restore",
                             what, held_rise));
    end else if (held_handshake <= maint_log[inst][restore_last].cycle) begin
      report_error($sformatf("%s: the new AR of the line was accepted at cycle %0d, the restore's last command was at %0d",
                             what, held_handshake, maint_log[inst][restore_last].cycle));
    end else begin
      cover_hit("pause.restore_line_ar_held");
    end
    if (retry >= 0 && held_handshake < maint_log[inst][retry].cycle) begin
      report_error($sformatf("%s: the held AR was accepted at cycle %0d, ahead of the retry sensed at %0d",
                             what, held_handshake, maint_log[inst][retry].cycle));
    end
    if (behind_lent != 0) begin
      report_error($sformatf("%s: %0d reads lent after the held AR rose at cycle %0d", what,
                             behind_lent, held_rise));
    end
    expect_read(held, data, {what, ": new read of the restored line"});
    $display("%s: new AR of slot %0d rose at cycle %0d in the restore and was accepted at %0d, %0d reads lent after it rose",
             what, slot, held_rise, held_handshake, behind_lent);
  end
  if (corrected_bits(inst, slot_row, 1'b0, uncorr, fmt) != 0 || uncorr) begin
    report_error({what, ": slot S does not read clean after the restore"});
  end
  expect_reg(inst, REG_MAP_SEQ, -1, 2, {what, ": MAP_SEQ after the save and the restore"});
  expect_reg(inst, REG_REWRITE, -1, slot, {what, ": REWRITE after the restore"});

  // The save lent nothing, and PAUSE_COUNT holds exactly the restore's lent reads
  lending_spans(inst, lend_from, spans);
  save_span = lending_find_span(spans, gap_row);
  restore_span = lending_find_span(spans, slot_row);
  if (save_span >= 0 && spans[save_span].lent != 0) begin
    report_error($sformatf("%s: the save lent %0d reads with PAUSE_READS 0", what,
                           spans[save_span].lent));
  end
  if (restore_span < 0 || spans[restore_span].lent != lent) begin
    report_error($sformatf("%s: the span tracker found %0d lent reads in the restore, the log %0d",
                           what, restore_span < 0 ? -1 : spans[restore_span].lent, lent));
  end
  lending_check_count(inst, count_before, spans, what);

  // Instance 1: the second read's first attempt is lent, and its retry waits behind the held one
  if (inst == 1) begin
    int second_attempt = held_first_read(inst, second_row, restore_first, restore_last);
    int second_lent = 0;
    corner_row_steps(inst, second_row, restore_first, restore_last + 1, second_inside);
    corner_row_steps(inst, second_row, restore_last + 1, maint_log[inst].size(), second_after);
    second_retry = held_first_read(inst, second_row, restore_last + 1, maint_log[inst].size());
    if (second_attempt < 0) begin
      report_error({what, ": the second aged line was not lent in the restore"});
    end else if (maint_log[inst][second_attempt].cycle + sense + HELD_DECODE_CYCLES >=
                 maint_log[inst][restore_last].cycle) begin
      report_error($sformatf("%s: set-up: the second line's first attempt at cycle %0d leaves no time for its retry before the restore's last command at %0d",
                             what, maint_log[inst][second_attempt].cycle,
                             maint_log[inst][restore_last].cycle));
    end
    if (second_attempt >= 0) begin
      for (int c = second_attempt + 1; c < restore_last; c++) begin
        maint_cmd_t entry = maint_log[inst][c];
        if (!held_job_command(entry) && entry.row != slot_row && entry.row != second_row &&
            entry.cycle > maint_log[inst][second_attempt].cycle + sense + HELD_DECODE_CYCLES) begin
          second_lent++;
        end
      end
      if (second_lent == 0) report_error({what, ": no read was lent while both retries waited"});
    end
    if (second_inside.size() != 1 || second_inside[0] != 0) begin
      report_error($sformatf("%s: ladder steps of the second line in the restore %s, expected its first attempt alone",
                             what, held_steps_text(second_inside)));
    end else begin
      cover_hit("pause.retry_behind_held_retry");
    end
    if (second_after.size() != 2 || second_after[0] != 1 || second_after[1] != 2) begin
      report_error($sformatf("%s: ladder steps of the second line after the restore %s, expected 1 2",
                             what, held_steps_text(second_after)));
    end
    if (retry >= 0 && second_retry >= 0 && second_retry < retry) begin
      report_error({what, ": the younger retry went before the held one after the restore"});
    end
    expect_read(second, second_data, {what, ": read of the second aged line"});

    // A fresh write, so that the end-of-test scans find the line clean at step 0
    second = write_line(inst, 1, second_la, random_line());
    axi[inst].wait_txn(second, HELD_LIMIT);
    if (!second.done || second.bresp != RESP_OKAY) report_error({what, ": write of the second line not OKAY"});
    $display("%s: second aged line: steps %s in the restore, %s after it; %0d reads lent while both retries waited",
             what, held_steps_text(second_inside), held_steps_text(second_after), second_lent);
  end

  $display("%s: save into row %0d ended at cycle %0d; AR of slot %0d rose at %0d, accepted at %0d, first attempt at %0d; restore source sense at %0d",
           what, gap_row, maint_log[inst][save_last].cycle, slot, ar_cycle, handshake,
           maint_log[inst][attempt].cycle, maint_log[inst][source].cycle);
  $display("%s: restore of slot %0d from cycle %0d to %0d, %0d commands; %0d reads lent, %0d of them after the retry was due; steps of slot S inside %s, after %s (retry at cycle %0d)",
           what, slot, maint_log[inst][restore_first].cycle, maint_log[inst][restore_last].cycle,
           restore_span < 0 ? -1 : spans[restore_span].commands, lent, lent_pending,
           held_steps_text(steps_inside), held_steps_text(steps_after),
           retry < 0 ? -1 : longint'(maint_log[inst][retry].cycle));

  read_expect(inst, 2, slot, data, {what, ": read after the restore"});
  save_map(inst);
  scan_map(inst, {what, ": after the restore"});
endtask

task automatic test_pause_restore_retry();
  fork
    held_instance(0);
    held_instance(1);
  join
endtask

`LZF_TOP_TEST(pause_restore_retry, test_pause_restore_retry())
