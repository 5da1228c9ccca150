# Flow hook sourced before each stage reads its design (PLATFORM_TCL)
#
# The floorplan's removal of logic that nothing reads is skipped. With the units kept as modules it
# removes the drivers of unit outputs that the top leaves unread, and the routed units would then
# no longer match their RTL. Synthesis has already removed what is unread within a unit.
if {[info commands ::lzf_eliminate_dead_logic_skipped] eq ""} {
  rename ::eliminate_dead_logic ::lzf_eliminate_dead_logic_skipped
  proc ::eliminate_dead_logic {args} {
    puts "eliminate_dead_logic skipped: unit outputs that the top leaves unread keep their logic"
  }
}
