# Layout of lzf_pcmc or one of its units from its synthesized netlist
# Set on the command line: DESIGN_NAME, NETLIST and SDC

export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = ihp-sg13g2

export SYNTH_NETLIST_FILES = $(NETLIST)
export SDC_FILE = $(SDC)

# Setup and hold are signed off at both corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# The units of the top stay modules from the netlist to the routed netlist, so that each can be
# proved equal to its RTL alone
export SYNTH_HIERARCHICAL = 1
export OPENROAD_HIERARCHICAL = 1

# Repair sizes and buffers but keeps the netlist's logic and pin order. Rebuilt cones left the
# equivalence check of the routed netlist without an answer after an hour.
export SKIP_PIN_SWAP = 1

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# The reset reaches every flop and is buffered only by the repair after global placement, so
# the repair and the timing-driven placement before it see data pins alone. The floorplan writes
# the setting into its constraints, so it is restored before they are written.
export PRE_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))data_pins_only.tcl
export POST_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))all_pins.tcl
export PRE_GLOBAL_PLACE_TCL = $(dir $(DESIGN_CONFIG))data_pins_only.tcl

# Filler cells alone, because the decap cells break rule M1.b, and metal fill
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1

# Worst endpoints at each corner and the clock gate enables, beside the final report
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))final_corners.tcl
