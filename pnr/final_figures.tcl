# Worst slack per corner, clock gates and unrouted signal nets of the final
# layout, for the summary
set path $::env(REPORTS_DIR)/6_figures.rpt
set handle [open $path w]

foreach corner $::env(CORNERS) {
  puts $handle "setup_ws $corner [worst_slack -max -corner $corner]"
  puts $handle "hold_ws $corner [worst_slack -min -corner $corner]"
}

set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set die [$block getDieArea]
puts $handle "die_width_um [expr {[$die dx] / double($micron)}]"
puts $handle "die_height_um [expr {[$die dy] / double($micron)}]"

puts $handle "clock_gates [llength [get_cells -hierarchical -quiet -filter {ref_name =~ ICG*}]]"

set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "signal_nets $signal_nets"
puts $handle "unrouted_nets $unrouted"
close $handle

# A bank pair also reports its spare and online paths. A failure there is
# written into that report and leaves the run going, because the figures
# above are the run's result.
if {[string match pair_* $::env(DESIGN_NICKNAME)]} {
  if {[catch {source [file join [file dirname [info script]] pair_paths.tcl]} error]} {
    set handle [open $::env(REPORTS_DIR)/6_pair_paths.rpt a]
    puts $handle "pair path report failed: $error"
    close $handle
  }
}
