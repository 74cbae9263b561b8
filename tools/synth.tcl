# Synthesis of one build on ASAP7 at the slow corner (RVT, SS, NLDM)
# Words: top, file list, constraints, output folder, threads, effort

lassign $argv top filelist sdc out threads effort
set near_slack 400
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

# Cells that the layout flow of the platform bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef -library $platform/lef/$macro.lef
}

set_thread_count $threads

# Sources in the order of the file list
set sources {}
set handle [open $filelist]
foreach line [split [read $handle] "\n"] {
  regsub {//.*$} $line {} line
  set line [string trim $line]
  if {$line ne ""} {
    # A file with a synthesis view of the same name in syn/ is replaced by it
    set view syn/[file tail $line]
    if {[file exists $view]} {
      set line $view
    }
    lappend sources $line
  }
}
close $handle
read_rtl -top $top {*}$sources

# Units stay apart so that area can be given by unit. The field units exist
# only in the field build.
set units {cnm_collar cnm_bank_port cnm_ra cnm_fail_lanes cnm_march cnm_sched
  cnm_repair_dist cnm_fuse_ctrl cnm_tap cnm_tck_cdc cnm_regs cnm_result_file cnm_lbist
  cnm_spare_array cnm_spare_alloc}
if {$top eq "cnm_mbist_field"} {
  lappend units cnm_apb cnm_reg_arb cnm_online cnm_online_migrate cnm_online_port cnm_recorder
}
set_keep_hierarchy -across $units

read_sdc $sdc
synthesize -effort $effort

# Reports
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_cell_usage > $out/cell_usage.txt
report_check_types > $out/check_types.txt
foreach clock {clk tck} {
  report_checks -to [get_clocks $clock] -group_path_count 40 -format end \
    > $out/endpoints_$clock.txt
  report_checks -to [get_clocks $clock] -slack_max 0 -group_path_count 1000000 \
    -format end >> $out/endpoints_$clock.txt
}

# Endpoints near the clock, for the worst path of each unit in the summary
foreach clock {clk tck} {
  report_checks -to [get_clocks $clock] -slack_max $near_slack -group_path_count 1000000 \
    -format end > $out/near_$clock.txt
}

# Tables for the summary script
proc lines_of {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  return [split $text "\n"]
}

# Endpoints by clock, and the full path of the worst endpoint of each kind
set table [open $out/endpoints.tsv w]
foreach clock {clk tck} {
  set worst [dict create]
  foreach line [lines_of $out/endpoints_$clock.txt] {
    if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
      puts $table "$clock\t$start\t$end\t$slack"
      set kind [regsub -all {u_ram\.[^/]*/} "$start $end" {u_ram.*/}]
      set kind [regsub -all {\[[0-9]+\]} $kind {[*]}]
      if {![dict exists $worst $kind] || $slack < [lindex [dict get $worst $kind] 0]} {
        dict set worst $kind [list $slack $start $end]
      }
    }
  }
  set kinds [lsort -real -index 0 [dict values $worst]]
  set handle [open $out/paths_$clock.txt w]
  close $handle
  foreach entry [lrange $kinds 0 19] {
    lassign $entry slack start end
    set to [get_pins -quiet $end]
    if {[llength $to] == 0} {
      set to [get_ports -quiet $end]
    }
    if {[llength $to] > 0} {
      report_checks -to $to >> $out/paths_$clock.txt
    }
  }
}
close $table

set table [open $out/near_endpoints.tsv w]
puts $table "near\t$near_slack"
foreach clock {clk tck} {
  foreach line [lines_of $out/near_$clock.txt] {
    if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
      puts $table "$clock\t$start\t$end\t$slack"
    }
  }
}
close $table

set table [open $out/estimate_paths.tsv w]
foreach line [lines_of $out/estimate.txt] {
  if {[regexp {^Path from (\S+) to (\S+): .*slack (\S+)$} $line -> start end slack]} {
    puts $table "$start\t$end\t$slack"
  }
}
close $table

set table [open $out/cells.tsv w]
foreach cell [get_cells *] {
  set reference [get_property $cell ref_name]
  set macro [expr {[lsearch -exact $macros $reference] >= 0}]
  puts $table "[get_full_name $cell]\t$reference\t[get_property $cell area]\t$macro"
}
close $table

set table [open $out/design.tsv w]
puts $table "top\t$top"
puts $table "worst_slack\t[worst_slack -max]"
puts $table "total_negative_slack\t[total_negative_slack -max]"
foreach clock [get_clocks *] {
  puts $table "period\t[get_full_name $clock]\t[get_property $clock period]"
}
close $table

write_netlist $out/netlist.v
