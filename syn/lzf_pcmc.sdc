# Constraints of lzf_pcmc, shared by synthesis and layout

set clk_period 12.5

# Clock
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# Port groups
set macro_inputs [get_ports {mac_levels* mac_ready}]
set macro_outputs [get_ports {mac_cmd_* mac_pulse_en mac_power_down}]
set system_inputs [get_ports -filter "direction == input" {s_axi_* psel penable pwrite paddr* pwdata* pstrb* pprot* cur_grant_units*}]
set system_outputs [get_ports -filter "direction == output" {s_axi_* prdata* pready pslverr irq cur_req_*}]

# AXI, APB and the current port come from the system interconnect, which
# takes 30% of the period on either side of the block
set system_max [expr {0.30 * $clk_period}]
set system_in_min 0.50
set system_out_min -0.10

# The macro sits beside the block, so its wires are short. We give it 15%
# of the period, which covers its clock-to-output and its setup.
set macro_max [expr {0.15 * $clk_period}]
set macro_in_min 0.30
set macro_out_min -0.20

set_input_delay -clock clk -max $system_max $system_inputs
set_input_delay -clock clk -min $system_in_min $system_inputs
set_output_delay -clock clk -max $system_max $system_outputs
set_output_delay -clock clk -min $system_out_min $system_outputs

set_input_delay -clock clk -max $macro_max $macro_inputs
set_input_delay -clock clk -min $macro_in_min $macro_inputs
set_output_delay -clock clk -max $macro_max $macro_outputs
set_output_delay -clock clk -min $macro_out_min $macro_outputs

# Reset input
set_input_delay -clock clk -max $system_max [get_ports rst_n]
set_input_delay -clock clk -min $system_in_min [get_ports rst_n]

# The reset input only reaches the asynchronous clear of the two synchronizer
# flops. Its assertion is asynchronous by design and its release is retimed by
# those flops, so the path from the port is not timed. The synchronized reset
# that leaves them is timed as usual (recovery and removal).
set_false_path -from [get_ports rst_n]

# Drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.010 [all_outputs]
