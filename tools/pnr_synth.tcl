# synthesis for layout: the flow of synth.tcl, with registers kept in their
# own polarity and the inner stages written for the equivalence check
set stages_dir [lindex $argv 0]
set argv [lrange $argv 1 end]

set_design_rules -same_polarity

rename synthesize plain_synthesize
proc synthesize {args} {
  plain_synthesize {*}$args -stages $::stages_dir
}

source [file join [file dirname [info script]] synth.tcl]
