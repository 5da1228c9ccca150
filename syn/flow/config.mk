# Layout of lzf_pcmc or one of its units from its synthesized netlist
# Set on the command line: DESIGN_NAME, NETLIST and SDC

export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = ihp-sg13g2

export SYNTH_NETLIST_FILES = $(NETLIST)
export SDC_FILE = $(SDC)

export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export USE_FILL = 1
