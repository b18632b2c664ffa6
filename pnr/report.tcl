# figures of one routed unit for the summary, read from the flow's final database

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set out [open $::env(PNR_REPORT) w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# cells and area, without fill, tap and end cells
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  switch -glob -- [$master getType] {
    BLOCK* {
      incr macros
      set macro_area [expr {$macro_area + $area}]
    }
    CORE {
      incr cells
      set cell_area [expr {$cell_area + $area}]
    }
  }
}
puts $out "cells $cells"
puts $out "cell_area [format %.1f $cell_area]"
puts $out "macros $macros"
puts $out "macro_area [format %.1f $macro_area]"

# signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "nets $nets"
puts $out "unrouted $unrouted"

# worst slack of each corner, and its worst paths
foreach corner $::env(CORNERS) {
  foreach {kind edge} {setup max hold min} {
    set slack [worst_slack -$edge -corner $corner]
    puts $out "${kind}_${corner} [format %.1f $slack]"
  }
  report_checks -corner $corner -path_delay max -group_path_count 5 -endpoint_path_count 1 \
    -fields {fanout cap slew} > $::env(PNR_PATHS)_$corner.setup.txt
  report_checks -corner $corner -path_delay min -group_path_count 5 -endpoint_path_count 1 \
    > $::env(PNR_PATHS)_$corner.hold.txt

  # the tree's delay to the registers, against the estimate that the port clock carries
  report_clock_latency -corner $corner > $::env(PNR_PATHS)_$corner.latency.txt
}
close $out
