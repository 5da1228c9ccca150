// Top-level tests of the two-bank configuration, included in tb_top

// Helpers of tb_top for the tests of two banks
//
// Configuration
//   BANKS                           banks of both controllers (1 or 2), BANK_ROWS rows per bank
//   require_banks(banks)            fails the test at once unless BANKS and VERSION.DUAL_BANK of
//                                   both controllers give that many banks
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
//   high), start_ps (handshake), first_beat_ps and done_ps. write_reg, read_reg, bring_up,
//   host_enable, wait_quiet, save_map, restore_map, measure_reads.
//
// Scoreboard: the lzf_txn_* calls of lzf_txn_model_pkg, set to BANKS banks for both controllers
//   before any traffic; lzf_txn_translate_bank, lzf_txn_gap_move_bank, lzf_txn_slot_row_bank and
//   lzf_txn_map_check; job rules through lzf_txn_job_begin and lzf_txn_job_end.
