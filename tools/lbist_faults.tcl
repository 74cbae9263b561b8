# Flat synthesis of the cache controller model for the logic BIST fault grading
# Words: file list, output folder

lassign $argv filelist out
file mkdir $out

set platform $::env(FLOW_HOME)/platforms/asap7
set libdir $platform/lib/NLDM
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $libdir/asap7sc7p5t_$group
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Every scan flop stays as written, in its own polarity, so that the scan
# paths of the netlist are those of the source. Retiming is off by default.
set_design_rules -same_polarity
set_register_policy keep
set_keep_registers

set sources {}
set handle [open $filelist]
foreach line [split [read $handle] "\n"] {
  regsub {//.*$} $line {} line
  set line [string trim $line]
  if {$line ne ""} {
    lappend sources $line
  }
}
close $handle
read_rtl -top cnm_cc_model {*}$sources

synthesize -effort medium

report_cell_usage > $out/cell_usage.txt
write_netlist -flat -noattr $out/netlist.v
write_cell_models $out/cells.v
