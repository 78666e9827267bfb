# Sign-off figures of the routed block, read after the flow's final stage
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set failures {}

# Setup and hold at every corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts [format "layout %s setup slack %.1f ps" $corner $setup]
  puts [format "layout %s hold slack %.1f ps" $corner $hold]
  if {$setup < 0} {
    lappend failures "setup at $corner"
    report_checks -path_delay max -corner $corner -group_path_count 5 -format end
  }
  if {$hold < 0} {
    lappend failures "hold at $corner"
    report_checks -path_delay min -corner $corner -group_path_count 5 -format end
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "layout unrouted nets $unrouted"
if {$unrouted > 0} {
  lappend failures "unrouted nets"
}

# Violations left by the detailed router; an empty report means none
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  error "$drc_file is missing"
}
set handle [open $drc_file]
set drc_text [read $handle]
close $handle
set violations [regexp -all -line {^\s*violation type:} $drc_text]
if {$violations == 0 && [string trim $drc_text] ne ""} {
  error "$drc_file holds no violation this script can read"
}
puts "layout router DRC violations $violations"
if {$violations > 0} {
  lappend failures "router DRC violations"
}

# Cells other than fillers and taps
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isFiller] && [$master getType] ni {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    incr cells
  }
}
puts "layout cells $cells"

report_design_area

if {[llength $failures] > 0} {
  error "layout targets missed: [join $failures {, }]"
}
