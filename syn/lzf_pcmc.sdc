# Constraints of lzf_pcmc and its units, shared by synthesis and layout

set clk_period 12.5

# Clock
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# Delay budgets (ns)
# AXI, APB and the current port come from the system interconnect, which
# takes 30% of the period on either side of the block.
set system_max [expr {0.30 * $clk_period}]
set system_in_min 0.50
set system_out_min -0.10

# The macro sits beside the block, so its wires are short. We give it 15% of
# the period, which covers its clock-to-output and its setup.
set macro_max [expr {0.15 * $clk_period}]
set macro_in_min 0.30
set macro_out_min -0.20

# Ports between units are seen only when a unit is synthesized or laid out
# alone. The neighbouring unit shares the cycle, so it is given 40%.
set unit_max [expr {0.40 * $clk_period}]
set unit_in_min 0.20
set unit_out_min -0.10

proc lzf_port_delays {direction patterns max min} {
  set ports [get_ports -quiet -filter "direction == $direction" $patterns]
  if {[llength $ports] == 0} {
    return
  }
  if {$direction eq "input"} {
    set_input_delay -clock clk -max $max $ports
    set_input_delay -clock clk -min $min $ports
  } else {
    set_output_delay -clock clk -max $max $ports
    set_output_delay -clock clk -min $min $ports
  }
}

# Port delays
set system_ports {s_axi_* psel penable pwrite paddr* pwdata* pstrb* pprot* prdata* pready pslverr irq cur_*}
set macro_ports {mac_*}
set unit_ports {*_i *_o}
foreach direction {input output} {
  lzf_port_delays $direction $system_ports $system_max \
    [expr {$direction eq "input" ? $system_in_min : $system_out_min}]
  lzf_port_delays $direction $macro_ports $macro_max \
    [expr {$direction eq "input" ? $macro_in_min : $macro_out_min}]
  lzf_port_delays $direction $unit_ports $unit_max \
    [expr {$direction eq "input" ? $unit_in_min : $unit_out_min}]
}
lzf_port_delays input rst_n $system_max $system_in_min

# At the top, rst_n only reaches the asynchronous clear of the two synchronizer
# flops. Its assertion is asynchronous by design and its release is retimed by
# them, so that path is not timed. The synchronized reset that leaves them is
# timed as usual (recovery and removal). A unit alone has no synchronizer, and
# its rst_n is timed like any other input.
set reset_synchronizer [get_cells -quiet {u_rst_sync.sync_q*}]
if {[llength $reset_synchronizer] > 0} {
  set_false_path -from [get_ports rst_n] -to $reset_synchronizer
}

# Drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.010 [all_outputs]
