# Routed layout report

set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set summary $reports/pnr_summary.txt
set misses {}

proc record {channel name value} {
  puts $channel [format "%-28s %s" $name $value]
  puts [format "%-28s %s" $name $value]
}

# Load the routed layout with both corners' libraries
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach library $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $library
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
source $::env(PLATFORM_DIR)/setRC.tcl
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set channel [open $summary w]
record $channel design [$block getName]

# Count the nets that need a route and those that have one
set needed 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr needed
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
record $channel nets_needing_route $needed
record $channel nets_routed $routed
if {$needed == 0 || $routed != $needed} {
  lappend misses "[expr {$needed - $routed}] of $needed nets unrouted"
}

# Count the router's violations in its last report
set drc_file $reports/5_route_drc.rpt
if {![file exists $drc_file]} {
  lappend misses "no router DRC report"
  set violations missing
} else {
  set drc [open $drc_file]
  set text [read $drc]
  close $drc
  set violations [regexp -all -line {^\s*violation type:} $text]
  if {$violations == 0 && [string trim $text] ne ""} {
    set violations unparsed
  }
}
record $channel router_drc_violations $violations
if {$violations ne "0"} {
  lappend misses "router DRC violations: $violations"
}

# Take the worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  foreach {side check} {max setup min hold} {
    set slack [worst_slack -$side -corner $corner]
    record $channel "${check}_slack_$corner" [format "%.1f ps" $slack]
    if {$slack < 0} {
      lappend misses [format "%s at %s short by %.1f ps" $check $corner [expr {-$slack}]]
    }
    report_checks -path_delay $side -corner $corner -format full -fields {net fanout} \
      -digits 1 > $reports/pnr_worst_${check}_$corner.txt
  }
}

# Time the bounded crossings of a unit with both clocks, which the worst slack can hide. Every
# crossing is bounded by the core period, so an endpoint with that much slack or more has a looser
# bound.
if {[llength [get_clocks -quiet fe_clk]] > 0} {
  set core_period [get_property [get_clocks core_clk] period]
  foreach corner $::env(CORNERS) {
    foreach {from to} {fe_clk core_clk core_clk fe_clk} {
      set paths [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] \
        -path_delay max -corner $corner -group_path_count 100000 -endpoint_path_count 1]
      if {[llength $paths] == 0} {
        record $channel "crossing_${from}_$corner" missing
        lappend misses "no timed crossing from $from to $to at $corner"
        continue
      }
      set slack [get_property [lindex $paths 0] slack]
      record $channel "crossing_${from}_$corner" [format "%.1f ps" $slack]
      if {$slack < 0} {
        lappend misses [format "crossing from %s at %s short by %.1f ps" $from $corner \
          [expr {-$slack}]]
      }
      set loose 0
      foreach path $paths {
        if {[get_property $path slack] >= $core_period} {
          incr loose
        }
      }
      record $channel "crossing_${from}_loose_$corner" $loose
      if {$loose > 0} {
        lappend misses "$loose crossing endpoints from $from at $corner bounded looser than the core period"
      }
      report_checks -from [get_clocks $from] -to [get_clocks $to] -path_delay max \
        -corner $corner -format full -fields {net fanout} -digits 1 \
        > $reports/pnr_crossing_${from}_$corner.txt
    }
  }
}

# Check that every register is clocked and every port has both delays
check_setup -verbose -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints \
  -loops > $reports/pnr_check_setup.txt
set checks [open $reports/pnr_check_setup.txt]
set gaps [string trim [read $checks]]
close $checks
record $channel constraint_gaps [regexp -all -line {^\S} $gaps]
if {$gaps ne ""} {
  lappend misses "constraint gaps (pnr_check_setup.txt)"
}

# Count the cells and their area, leaving out fillers and taps
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isFiller] || $type in {CORE_WELLTAP CORE_SPACER ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
record $channel standard_cells $cells
record $channel macros $macros
record $channel cell_area [format "%.1f um2" $area]
set die [$block getDieArea]
record $channel die [format "%.2f x %.2f um" [expr {double([$die dx]) / $dbu}] \
  [expr {double([$die dy]) / $dbu}]]

# Pass only with every figure met
if {[llength $misses] == 0} {
  record $channel result pass
} else {
  foreach miss $misses {
    record $channel miss $miss
  }
  record $channel result fail
}
close $channel
