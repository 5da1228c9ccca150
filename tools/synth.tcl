# Synthesis of one top at the slow corner, and its reports
# Words: top, file list, SDC, output folder, reset input, effort (medium if left out), a folder
# for the inner stages and hints that guide eqcheck (none if left out), the modules that stay
# whole in the netlist (none if left out), parameters of the top as NAME=VALUE (none if left out)
# and the thread count (8 if left out). The netlist is the same at any thread count.

lassign $argv top file_list sdc_file out_dir reset_input effort stages_dir kept_modules parameters \
  threads
if {$effort eq ""} {
  set effort medium
}
if {$threads eq ""} {
  set threads 8
}
if {$reset_input eq ""} {
  error "usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR RESET_INPUT"
}
file mkdir $out_dir

set cell_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
set slow_lib $cell_dir/lib/sg13g2_stdcell_slow_1p08V_125C.lib

# Cells the layout platform keeps out of logic. The integrated clock gate stays
# barred, so synthesis builds none of its own; the instances of the clock-gate
# wrapper are kept, with one OUT-012 warning.
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# Sources from the file list, one path a line
set sources {}
set list_channel [open $file_list r]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  # The clock-gate wrapper becomes the PDK's integrated gate
  if {[file tail $line] eq "lzf_clk_gate.sv"} {
    set line [file join [file dirname [info script]] lzf_clk_gate_sg13g2.sv]
  }
  lappend sources $line
}
close $list_channel

# Libraries and technology
read_liberty -dont_use $dont_use $slow_lib
read_lef -tech $cell_dir/lef/sg13g2_tech.lef
read_lef -library $cell_dir/lef/sg13g2_stdcell.lef

# Design and constraints
set_design_rules -same_polarity
set_reset_inputs $reset_input
set_thread_count $threads

# Each unit of the top stays a module with the ports of its text, built in place with the times
# of the whole design, so that eqcheck can take the netlist one unit at a time
if {[llength $kept_modules] > 0} {
  set_keep_hierarchy -in_place {*}$kept_modules
}

# The hints need a register policy named before synthesis; free is the default one
if {$stages_dir ne ""} {
  set_register_policy free
}
set parameter_options {}
foreach parameter $parameters {
  lappend parameter_options -parameter $parameter
}
read_rtl -top $top {*}$parameter_options {*}$sources
link_design $top
read_sdc $sdc_file

# The stages only guide the equivalence checker and leave the netlist as it is
if {$stages_dir eq ""} {
  synthesize -effort $effort
} else {
  set hints_dir [file join [file dirname $stages_dir] hints]
  file delete -force $stages_dir $hints_dir
  synthesize -effort $effort -stages $stages_dir
  write_hints $hints_dir
}

# Netlist and reports
write_netlist $out_dir/$top.v

puts "== results"
report_results
puts "== area"
report_design_area
puts "== worst setup slack"
report_worst_slack -max -digits 3
report_tns -max -digits 3
puts "== endpoints"
report_checks -path_count 200 -format end -digits 3
puts "== paths"
report_checks -path_count 10 -digits 3
# A kept unit joins its cell names with a slash, a flattened one with a dot, and the command
# registers of a bank sit in its generate block
puts "== grant path"
report_checks -to [get_cells -quiet {u_macro_port/u_cmd_* u_macro_port.u_cmd_*
  u_macro_port/g_bank*.u_cmd_* u_macro_port.g_bank*.u_cmd_*}] -path_count 3 \
  -digits 3
puts "== unit paths"
set units {}
foreach register [all_registers -cells] {
  if {[regexp {^(u_[^./]+)[./]} [get_full_name $register] -> unit]} {
    dict set units $unit 1
  }
}
foreach unit [lsort [dict keys $units]] {
  report_checks -to [get_cells -quiet "$unit/* $unit.*"] -path_count 1 -digits 3
}
report_checks -to [all_outputs] -path_count 1 -digits 3
puts "== estimate"
report_estimate -path_count 4
puts "== cells"
report_cell_usage
