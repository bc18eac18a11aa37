# Synthesis with inner stages for the equivalence checker
# Words: the stages folder, then the words of synth.tcl

set stages [lindex $argv 0]
set argv [lrange $argv 1 end]

# Have the script's synthesize write the stages too; they guide the checker and leave the netlist
# as it is
rename synthesize synthesize_without_stages
proc synthesize {args} {
  synthesize_without_stages -stages $::stages {*}$args
}
source [file join [file dirname [info script]] synth.tcl]
