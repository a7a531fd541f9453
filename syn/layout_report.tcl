# worst slack of each corner, and signal nets left without wires
set report [open [file join $::env(REPORTS_DIR) 6_layout_check.rpt] w]

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "corner %s setup %.2f hold %.2f" $corner $setup $hold]
}

set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets unrouted $unrouted"

# worst recovery and removal of each corner at the asynchronous set and clear pins
set async_pins [all_registers -async_pins]
puts $report "asynchronous pins [llength $async_pins]"
if {[llength $async_pins] > 0} {
  foreach corner $::env(CORNERS) {
    set slacks {}
    foreach delay {max min} {
      set paths [find_timing_paths -to $async_pins -path_delay $delay -corner $corner -group_path_count 1]
      if {[llength $paths] == 0} {
        lappend slacks none
      } else {
        lappend slacks [format %.2f [get_property [lindex $paths 0] slack]]
      }
    }
    puts $report [format "corner %s recovery %s removal %s" $corner {*}$slacks]
  }
}
close $report

# worst setup path of each group at every corner
# A sub-unit's ports face logic of the same cycle rather than registers, so the
# group from register to register is the one that compares with the whole unit.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set path_groups [list \
  register_to_register [list -from [all_registers -clock_pins] -to [all_registers -data_pins]] \
  input_to_register [list -from $data_inputs -to [all_registers -data_pins]] \
  register_to_output [list -from [all_registers -clock_pins] -to [all_outputs]] \
  input_to_output [list -from $data_inputs -to [all_outputs]]]

# A unit without registers has no register pins to select, which
# find_timing_paths refuses, so its register groups are written as none.
set has_registers [expr {[llength [all_registers]] > 0}]

set report [open [file join $::env(REPORTS_DIR) 6_path_groups.rpt] w]
foreach corner $::env(CORNERS) {
  foreach {name selection} $path_groups {
    if {!$has_registers && $name ne "input_to_output"} {
      puts $report [format "corner %s %s none" $corner $name]
      continue
    }
    set ends [find_timing_paths {*}$selection -path_delay max -corner $corner -group_path_count 1]
    if {[llength $ends] == 0} {
      puts $report [format "corner %s %s none" $corner $name]
      continue
    }
    set end [lindex $ends 0]
    puts $report [format "corner %s %s setup %.2f from %s to %s" $corner $name [get_property $end slack] \
      [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
  }
}
close $report
