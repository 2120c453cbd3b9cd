source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report $::env(WORK_HOME)/check-$::env(FLOW_VARIANT).rpt
file delete -force $report

proc section {name} {
  upvar report report
  set channel [open $report a]
  puts $channel "\n== $name"
  close $channel
}

proc line {text} {
  upvar report report
  set channel [open $report a]
  puts $channel $text
  close $channel
}

set block [ord::get_db_block]

# cells other than fill, tap and decap cells, and macros
set cells 0
set physical 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isFiller] || [$master isEndCap] || [string match "TAPCELL*" [$master getName]] \
      || [string match "DECAP*" [$master getName]]} {
    incr physical
  } else {
    incr cells
  }
}
section cells
line "standard cells $cells"
line "physical cells $physical"
line "macros $macros"

# A signal net with two or more pins must have routed wires.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      line "unrouted net [$net getName]"
    }
  }
}
section routing
line "signal nets $nets"
line "unrouted nets $unrouted"

# timing after extraction, at both corners
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  section setup_$corner
  line "worst slack [sta::format_time [sta::worst_slack_scene $scene max] 1]"
  line "total negative slack [sta::format_time [sta::total_negative_slack_scene_cmd $scene max] 1]"
  section hold_$corner
  line "worst slack [sta::format_time [sta::worst_slack_scene $scene min] 1]"
  line "total negative slack [sta::format_time [sta::total_negative_slack_scene_cmd $scene min] 1]"
  section setup_path_$corner
  report_checks -path_delay max -corner $corner -format full -fields {fanout cap slew} -digits 1 \
    >> $report
  section hold_path_$corner
  report_checks -path_delay min -corner $corner -format full -fields {fanout cap slew} -digits 1 \
    >> $report
}

section design_rules
report_check_types -violators >> $report

section end
