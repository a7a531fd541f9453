lassign $argv top out_dir file_list sdc threads memory_bits goal
set libs [lrange $argv 7 end]

proc read_file_list {path} {
  set base [file dirname $path]
  set sources {}
  set includes {}
  set channel [open $path]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[regexp {^\+incdir\+(.+?)\+?$} $line -> dir]} {
      lappend includes [file join $base $dir]
    } else {
      lappend sources [file join $base $line]
    }
  }
  close $channel
  return [list $sources $includes]
}

# libraries, macros last
foreach lib $libs {
  read_liberty $lib
}

# sources
lassign [read_file_list $file_list] sources includes
set include_words {}
foreach dir $includes {
  lappend include_words -include $dir
}
read_rtl -top $top {*}$include_words {*}$sources
set_reset_inputs rst_n
set_memory_limit $memory_bits
set_thread_count $threads

read_sdc $sdc

# resets stay unbuffered until the layout builds their trees, where recovery and removal are timed
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

# keep the leader unit's copy of the step-start flag apart from the array's
# copy, which synthesis would otherwise join with it as an equal register
set lead_flags [get_cells -quiet {*qr_main_lead_first_q* *qr_tail_lead_first_q*}]
if {[llength $lead_flags] > 0} {
  set_dont_touch $lead_flags
}

synthesize -goal $goal

# reports
file mkdir $out_dir
set prefix [file join $out_dir $top]
report_results > $prefix.results
report_estimate -path_count 4 > $prefix.estimate
report_checks -path_count 10 -digits 1 > $prefix.paths
report_check_types > $prefix.checks
stat > $prefix.stat
write_netlist $prefix.v

# one-line summary from the estimate's paths
proc path_summary {estimate_file} {
  set channel [open $estimate_file]
  set lines [split [read $channel] "\n"]
  close $channel
  set paths {}
  set current {}
  foreach line $lines {
    if {[regexp {^Path from (\S+) to (\S+): .*slack (-?[0-9.]+)} $line -> from to slack]} {
      if {$current ne ""} {
        lappend paths $current
      }
      set current [list $from $to $slack 0]
    } elseif {$current ne "" && [regexp {^\s+-?[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+[0-9]+\s+\S+ \(} $line]} {
      lset current 3 [expr {[lindex $current 3] + 1}]
    } elseif {$current ne "" && [string trim $line] eq ""} {
      lappend paths $current
      set current {}
    }
  }
  if {$current ne ""} {
    lappend paths $current
  }
  return $paths
}

set worst {- - 1e30 0}
set worst_internal {- - 1e30 0}
foreach path [path_summary $prefix.estimate] {
  lassign $path from to slack rows
  if {$slack < [lindex $worst 2]} {
    set worst $path
  }
  # both ends on a cell pin: register or macro to register or macro
  if {[string first / $from] >= 0 && [string first / $to] >= 0 && $slack < [lindex $worst_internal 2]} {
    set worst_internal $path
  }
}

# the first row of a path is its launching register or port driver
proc depth {path} {
  return [expr {max([lindex $path 3] - 1, 0)}]
}

proc result_figure {text name} {
  if {[regexp "(?n)^$name (\\S+)" $text -> value]} {
    return $value
  }
  return -
}

set channel [open $prefix.results]
set results [read $channel]
close $channel

# a build for speed reports the period it reached
set channel [open $prefix.estimate]
set estimate [read $channel]
close $channel
set period -
regexp {Module \S+: period ([0-9.]+)} $estimate -> period

set summary [open $prefix.summary w]
puts $summary [format "%s goal=%s period=%s cells=%s registers=%s area=%s ideal_slack=%s" $top $goal $period \
  [result_figure $results cells] [result_figure $results registers] \
  [result_figure $results area] [result_figure $results "worst slack"]]
puts $summary [format "worst slack=%s depth=%d from=%s to=%s" \
  [lindex $worst 2] [depth $worst] [lindex $worst 0] [lindex $worst 1]]
puts $summary [format "worst internal slack=%s depth=%d from=%s to=%s" \
  [lindex $worst_internal 2] [depth $worst_internal] [lindex $worst_internal 0] [lindex $worst_internal 1]]
close $summary
