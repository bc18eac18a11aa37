# Synthesis of the design or one unit at the slow corner
# Words: top, file list, SDC, output folder, then NAME=VALUE parameters, BOX= black boxes, LIB=
# Liberty files and AIM_PERIOD= the period in ps that a free period aims at

lassign $argv top file_list sdc out
set libs {}

# Split the words into parameters, black boxes and libraries
foreach word [lrange $argv 4 end] {
  if {[string match LIB=* $word]} {
    lappend libs [string range $word 4 end]
  } elseif {[string match BOX=* $word]} {
    read_rtl -blackbox [string range $word 4 end]
  } elseif {[string match AIM_PERIOD=* $word]} {
    set aim_period [string range $word 11 end]
  } else {
    read_rtl -parameter $word
  }
}

# Name a black box by its parameters, as the equivalence reference does
if {[lsearch -glob [lrange $argv 4 end] BOX=*] >= 0} {
  read_rtl -boxes_by_parameters
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

# Read the file list and the lists it names
proc read_list {path top} {
  set channel [open $path]
  set words [regsub -all -line {(//|#).*$} [read $channel] {}]
  close $channel
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      read_list [lindex $words [incr i]] $top
    } elseif {[string match +incdir+* $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne ""} { read_rtl -include $dir }
      }
    } else {
      read_rtl -top $top $word
    }
  }
}
read_list $file_list $top

# Free the period and aim it at the clock with area traded against time. At a given clock the full
# build is judged out of reach and every path of the clock is relaxed, so this must precede read_sdc,
# which links the design.
set synthesize_options {}
if {[info exists aim_period]} {
  set_free_period -least $aim_period
  set synthesize_options {-tradeoff 3}
}

set_design_rules -same_polarity
set_thread_count 2
read_sdc $sdc
synthesize {*}$synthesize_options
write_netlist $out/$top.v

# Report timing and area
report_worst_slack -max -digits 0 -as_given > $out/worst_slack.txt
report_tns -max -digits 0 -as_given >> $out/worst_slack.txt
report_checks -path_count 20 -format end -as_given > $out/endpoints.txt
report_checks -as_given > $out/worst_path.txt
report_cell_usage > $out/cells.txt
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
puts "worst setup slack before repair: [worst_slack -max -as_given] ps (layout estimate in estimate.txt)"
