# Static timing of the synthesized netlist at one corner, with ideal clocks
# Environment: NETLIST, TOP, SDC, CORNER (slow or fast), REPORT_DIR

set cell_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
set corner $::env(CORNER)
set corner_libs {
  slow sg13g2_stdcell_slow_1p08V_125C.lib
  fast sg13g2_stdcell_fast_1p32V_m40C.lib
}

read_liberty $cell_dir/lib/[dict get $corner_libs $corner]
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

# The reset tree is built by layout, so before layout the recovery and
# removal checks (group asynchronous) are read apart from the data pins.
set prefix $::env(REPORT_DIR)/sta_$corner
report_checks -path_delay max -group_path_count 20 -format end -digits 3 > ${prefix}_setup_end.rpt
report_checks -path_delay max -path_group clk -group_path_count 10 -fields {fanout} -digits 3 \
  > ${prefix}_setup.rpt
report_checks -path_delay min -group_path_count 20 -format end -digits 3 > ${prefix}_hold_end.rpt
report_checks -path_delay min -path_group clk -slack_max 0 -group_path_count 100000 -format end \
  -digits 3 > ${prefix}_hold_violators.rpt
report_checks -path_delay min -path_group clk -group_path_count 10 -fields {fanout} -digits 3 \
  > ${prefix}_hold.rpt

# Worst of all groups
report_worst_slack -max -digits 3
report_worst_slack -min -digits 3
