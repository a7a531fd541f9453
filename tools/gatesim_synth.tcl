# synthesis for the netlist simulation: the flow of synth.tcl with the named
# modules kept, each built once, so that repeated instances share one module
set kept [lindex $argv 0]
set argv [lrange $argv 1 end]

if {[llength $kept] > 0} {
  set_keep_hierarchy -ports {*}$kept
}

source [file join [file dirname [info script]] synth.tcl]
