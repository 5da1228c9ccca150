`verilator_config
// Package constants describe the whole line format and register map; each unit uses only some.
lint_off -rule UNUSEDPARAM -file "*lzf_pkg.sv"
// Every unit takes the whole configuration struct and reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzf_*.sv" -match "*'cfg_i'*"
// The synchronizer's first stage is cleared asynchronously and loaded on the clock by design.
lint_off -rule SYNCASYNCNET -file "*lzf_rst_sync.sv"
// The clock-gate wrapper holds the one intended latch, written as always_latch, which Verilator
// takes without a waiver. The synthesis lint reads that wrapper as a black box for the same reason.
