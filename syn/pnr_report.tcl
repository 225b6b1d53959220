# ==============================================================================
# pnr_report.tcl: corner timing and size of one layout stage
# ==============================================================================

# Run by the flow's "run" target with GZ_STAGE (a stage name such as 6_final
# or 3_place) and GZ_REPORT_DIR. The stage's database and constraints are
# read from RESULTS_DIR.

source $::env(SCRIPTS_DIR)/load.tcl

set stage      $::env(GZ_STAGE)
set report_dir $::env(GZ_REPORT_DIR)
set path_count 10

# Stages that write no constraints of their own keep those of synthesis.
set sdc $stage.sdc
if {![file exists $::env(RESULTS_DIR)/$sdc]} {
  set sdc 1_synth.sdc
}
load_design $stage.odb $sdc

# ------------------------------------------------------------------------------
# Parasitics
# ------------------------------------------------------------------------------

# Clocks are ideal before the tree is built, so propagation starts at CTS.
set stage_number [scan $stage %d]
if {$stage_number >= 4} {
  set_propagated_clock [all_clocks]
}

set spef $::env(RESULTS_DIR)/$stage.spef
if {[file exists $spef]} {
  read_spef $spef
  set parasitics extracted
} else {
  estimate_parasitics -placement
  set parasitics placement
}

# ------------------------------------------------------------------------------
# Size
# ------------------------------------------------------------------------------

set block     [ord::get_db_block]
set dbu       [$block getDbUnitsPerMicron]
set core      [$block getCoreArea]
set core_um2  [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set die       [$block getDieArea]
set die_um2   [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]

set cells      0
set macros     0
set cell_um2   0.0
set macro_um2  0.0
set fill_cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isFiller]} {
    incr fill_cells
  } elseif {[$master isBlock]} {
    incr macros
    set macro_um2 [expr {$macro_um2 + $area}]
  } else {
    incr cells
    set cell_um2 [expr {$cell_um2 + $area}]
  }
}

set nets     0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getITermCount] + [$net getBTermCount] < 2} continue
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# ------------------------------------------------------------------------------
# Summary
# ------------------------------------------------------------------------------

set channel [open [file join $report_dir summary.txt] w]
puts $channel [format "stage            %s" $stage]
puts $channel [format "parasitics       %s" $parasitics]
puts $channel [format "corners          %s" $::env(CORNERS)]
puts $channel [format "cells            %d" $cells]
puts $channel [format "fill_cells       %d" $fill_cells]
puts $channel [format "macros           %d" $macros]
puts $channel [format "cell_um2         %.1f" $cell_um2]
puts $channel [format "macro_um2        %.1f" $macro_um2]
puts $channel [format "core_um2         %.1f" $core_um2]
puts $channel [format "die_um2          %.1f" $die_um2]
puts $channel [format "utilization_pct  %.1f" [expr {100.0 * ($cell_um2 + $macro_um2) / $core_um2}]]
puts $channel [format "signal_nets      %d" $nets]
puts $channel [format "unrouted_nets    %d" $unrouted]
close $channel

# ------------------------------------------------------------------------------
# Timing by corner
# ------------------------------------------------------------------------------

# One file per corner and check, worst endpoints of each path group first.
# Recovery and removal at the asynchronous reset pins form the group
# "asynchronous", and the paths from rst_ni are written apart as well, so
# the reset is seen in full beside the data paths that it qualifies.
set sta_recovery_removal_checks_enabled 1
set reset_port [get_ports rst_ni]
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count $path_count \
    -format json > [file join $report_dir setup_$corner.json]
  report_checks -path_delay min -scenes $corner -group_path_count $path_count \
    -format json > [file join $report_dir hold_$corner.json]
  report_checks -path_delay max -scenes $corner -group_path_count $path_count \
    -from $reset_port -format json > [file join $report_dir reset_setup_$corner.json]
  report_checks -path_delay min -scenes $corner -group_path_count $path_count \
    -from $reset_port -format json > [file join $report_dir reset_hold_$corner.json]
}
