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

# asynchronous pins: those not tied to a constant, and how many of them are timed
# A pin counts as tied only by its own driver, a tie cell or a supply net, and
# not by propagated constants, so that a case analysis that holds the reset
# cannot make its pins look tied.
set async_pins [all_registers -async_pins]
set driven_pins {}
foreach pin $async_pins {
  set tied 0
  set net [get_nets -quiet -of_objects $pin]
  if {$net ne ""} {
    set db_net [sta::sta_to_db_net $net]
    if {[$db_net getSigType] in {POWER GROUND}} {
      set tied 1
    }
    foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
      set port [$driver liberty_port]
      if {$port ne "NULL" && [$port function] in {0 1}} {
        set tied 1
      }
    }
  }
  if {!$tied} {
    lappend driven_pins $pin
  }
}
set driven [llength $driven_pins]
puts $report [format "asynchronous pins %d tied %d driven %d" [llength $async_pins] \
  [expr {[llength $async_pins] - $driven}] $driven]

foreach corner $::env(CORNERS) {
  set fields {}
  foreach delay {max min} {
    set timed 0
    set worst none
    if {$driven > 0} {
      set paths [find_timing_paths -to $driven_pins -path_delay $delay -corner $corner \
        -group_path_count $driven -endpoint_path_count 1]
      set ends [dict create]
      foreach path $paths {
        dict set ends [get_full_name [get_property $path endpoint]] 1
        set slack [get_property $path slack]
        if {$worst eq "none" || $slack < $worst} {
          set worst $slack
        }
      }
      set timed [dict size $ends]
      if {$worst ne "none"} {
        set worst [format %.2f $worst]
      }
    }
    lappend fields $timed $worst
  }
  puts $report [format "corner %s recovery timed %d worst %s removal timed %d worst %s" $corner {*}$fields]
}
close $report

# worst setup path of each group at every corner
# A path through a port is timed only up to the port's budget, so the group
# from register to register holds the paths that lie wholly in the unit.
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
