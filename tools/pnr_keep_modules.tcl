# Flow hook after the netlist is read: the kept units keep their ports through every later step.
# The setting is stored in the design, so later stages read it back with the database.
set_opt_config -keep_module_ports 1

# The floorplan removes logic whose outputs nothing reads. A unit output that the top leaves
# unread would lose its driver, and the unit would no longer match its RTL in the equivalence
# check. A trial run of the removal, taken back at once, names that logic. Only the nets at the
# far end of it, which nothing reads, become don't-touch: that keeps the logic behind them, and
# its other nets can still take hold buffers.
set block [ord::get_db_block]
set unread_nets {}
begin_trial
set instances_before {}
foreach instance [$block getInsts] {
  dict set instances_before [$instance getName] 1
}
eliminate_dead_logic
foreach instance [$block getInsts] {
  dict unset instances_before [$instance getName]
}
end_trial -undo
foreach name [dict keys $instances_before] {
  foreach iterm [[$block findInst $name] getITerms] {
    set net [$iterm getNet]
    if {![$iterm isOutputSignal] || $net eq "NULL"} {
      continue
    }
    set readers 0
    foreach load [$net getITerms] {
      if {[$load isInputSignal]} {
        incr readers
      }
    }
    if {$readers == 0 && [llength [$net getBTerms]] == 0} {
      dict set unread_nets [$net getName] 1
    }
  }
}
foreach name [dict keys $unread_nets] {
  [$block findNet $name] setDoNotTouch 1
}
puts "kept [dict size $instances_before] cells whose outputs nothing reads,\
  [dict size $unread_nets] unread nets don't-touch"
