# Flow hook after the netlist is read: the kept units keep their ports through every later step.
# The setting is stored in the design, so later stages read it back with the database.
set_opt_config -keep_module_ports 1
