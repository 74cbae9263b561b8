# Paths of a bank-pair block end to end, for the layout notes: the spare's
# request and read paths from each bank's ports, and in the field build the
# online ports' paths into their banks' macros. Bank 1 is the far bank of
# the spare's multiplexer.
set path $::env(REPORTS_DIR)/6_pair_paths.rpt
set handle [open $path w]

# Cells by name, with the escapes of generate indexes taken out
proc cells_named {pattern {macros_only 0}} {
  set found {}
  foreach cell [get_cells *] {
    set name [string map {\\ {}} [get_full_name $cell]]
    if {![regexp $pattern $name]} {
      continue
    }
    if {$macros_only && ![string match fake* [get_property $cell ref_name]]} {
      continue
    }
    lappend found $cell
  }
  return $found
}

# Ports of one bank's data request and read data, by bit index
proc bank_bits {name width bank} {
  set found {}
  for {set bit [expr {$bank * $width}]} {$bit < ($bank + 1) * $width} {incr bit} {
    lappend found [get_ports "${name}\[$bit\]"]
  }
  return $found
}

set request_width 143
set rdata_width 128
set spare_macros [cells_named {^u_spare\.u_collar\.u_ram\.} 1]
set spare_inputs {}
foreach macro $spare_macros {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if {![string match */clk [get_full_name $pin]]} {
      lappend spare_inputs $pin
    }
  }
}

# Worst path of a group at each corner and check, into the report
proc report_group {path title args} {
  foreach {corner kind} {WC max BC min} {
    set paths [find_timing_paths {*}$args -corner $corner -path_delay $kind -group_path_count 1]
    sta::redirect_file_append_begin $path
    if {[llength $paths]} {
      sta::report_line "### $title, $corner $kind, slack [get_property [lindex $paths 0] slack]"
      report_checks {*}$args -corner $corner -path_delay $kind \
        -format full_clock_expanded -fields {fanout cap slew} -digits 1
    } else {
      sta::report_line "### $title, $corner $kind, no path"
    }
    sta::redirect_file_end
  }
}

close $handle

foreach bank {0 1} {
  set request [bank_bits i_dat_req $request_width $bank]
  set rdata [bank_bits o_dat_rdata $rdata_width $bank]
  report_group $path "spare request from bank $bank" -from $request -to $spare_inputs
  report_group $path "spare read into bank $bank" -from $spare_macros -to $rdata
}

# Online port of each bank into its bank's data macros and the spare
if {[llength [cells_named {^g_field\.g_port\[0\]\.u_online_port\.}]]} {
  foreach bank {0 1} {
    set port_cells [cells_named "^g_field\\.g_port\\\[$bank\\\]\\.u_online_port\\."]
    set bank_macros [cells_named "^g_bank\\\[$bank\\\]\\.u_bank_port\\.g_dat" 1]
    report_group $path "online port $bank into its data macros" -from $port_cells \
      -to $bank_macros
    report_group $path "online port $bank into the spare" -from $port_cells -to $spare_inputs
  }
}
