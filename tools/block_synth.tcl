# Flat synthesis of one block for layout at the slow corner, with the stages
# that guide the equivalence check
# Words: top, parameters (name=value,..; - for none), file list, constraints,
# output folder, threads

lassign $argv top parameters filelist sdc out threads
file mkdir $out

# Libraries: standard cells first, since the first library sets the units
set platform $::env(FLOW_HOME)/platforms/asap7
set libdir $platform/lib/NLDM
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $libdir/asap7sc7p5t_$group
}
set macros {fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeram_32x46
            fakeram7_256x32 fakeregfile_32x46}
foreach macro $macros {
  read_liberty $libdir/$macro.lib
}

# Cells that the layout flow bars. The clock-gate view instantiates its cell,
# which stays.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef -library $platform/lef/$macro.lef
}

set_thread_count $threads
set_design_rules -same_polarity

# Sources; a synthesis view in syn/ replaces the source of the same name
set sources {}
set handle [open $filelist]
foreach line [split [read $handle] "\n"] {
  regsub {//.*$} $line {} line
  set line [string trim $line]
  if {$line ne ""} {
    set view syn/[file tail $line]
    if {[file exists $view]} {
      set line $view
    }
    lappend sources $line
  }
}
close $handle

set options {}
if {$parameters ne "-"} {
  foreach pair [split $parameters ,] {
    lappend options -parameter $pair
  }
}
read_rtl -top $top {*}$options {*}$sources

read_sdc $sdc
synthesize -effort medium -stages $out/stages

report_cell_usage > $out/cell_usage.txt
report_checks -group_path_count 20 -format end > $out/endpoints.txt
write_netlist $out/netlist.v
