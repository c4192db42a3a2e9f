# run by the pnr target of the Makefile through the flow's run target, after the flow has finished
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# the flow writes the extracted parasitics only when detailed routing ran
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef

set failures {}
set lines {}

# routing
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
lappend lines [format "%-28s %d" "unrouted nets" $unrouted]
if {$unrouted > 0} {
  lappend failures "$unrouted nets are not routed"
}

# The router writes one entry per violation left after its last iteration, and an empty
# report when there is none.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  error "no router DRC report $drc_file"
}
set stream [open $drc_file]
set violations [regexp -all -line {^\s*violation type:} [read $stream]]
close $stream
lappend lines [format "%-28s %d" "router DRC violations" $violations]
if {$violations > 0} {
  lappend failures "$violations router DRC violations"
}

# worst slack of every path group at every corner
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    set worst ""
    set endpoint ""
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
        set endpoint [get_full_name [get_property $path endpoint]]
      }
    }
    if {$worst eq ""} {
      error "no $check path at corner $corner"
    }
    lappend lines [format "%-28s %+.1f ps at %s" "worst $check slack $corner" $worst $endpoint]
    if {$worst < 0} {
      lappend failures "negative $check slack at $corner"
    }
  }
}

# standard cells without fillers, tap cells and other physical-only cells, and macros apart
set physical [find_physical_only_masters]
set cells 0
set area 0.0
set macros 0
set macro_area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master getName] in $physical} {
    continue
  }
  set size [expr {[$master getWidth] * [$master getHeight]}]
  if {[$master getType] eq "BLOCK"} {
    incr macros
    set macro_area [expr {$macro_area + $size}]
  } else {
    incr cells
    set area [expr {$area + $size}]
  }
}
set dbu [$block getDbUnitsPerMicron]
lappend lines [format "%-28s %d" "cells" $cells]
lappend lines [format "%-28s %.0f um2" "cell area" [expr {$area / $dbu / $dbu}]]
lappend lines [format "%-28s %d" "macros" $macros]
lappend lines [format "%-28s %.0f um2" "macro area" [expr {$macro_area / $dbu / $dbu}]]

set summary $::env(REPORTS_DIR)/cm_summary.txt
set stream [open $summary w]
foreach line $lines {
  puts $line
  puts $stream $line
}
close $stream

if {[llength $failures] > 0} {
  error "make pnr failed: [join $failures {, }]"
}
puts "make pnr passed"
