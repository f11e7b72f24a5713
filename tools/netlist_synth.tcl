# STAGES FOLDER
# The first word is the folder for the inner stages; the rest are the words of
# synth.tcl. The stages guide the equivalence check and leave the netlist as
# make synth writes it.
set stages_dir [lindex $argv 0]
set argv [lrange $argv 1 end]

rename synthesize plain_synthesize
proc synthesize {args} {
  plain_synthesize {*}$args -stages $::stages_dir
}

source tools/synth.tcl
