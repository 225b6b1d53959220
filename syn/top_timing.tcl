# ==============================================================================
# top_timing.tcl: setup and hold of a whole netlist at both corners
# ==============================================================================

# Read from the environment: GZ_TOP, GZ_NETLIST, GZ_SDC, GZ_REPORT_DIR and
# the Liberty files of each corner, GZ_LIBS_WC and GZ_LIBS_BC.

set report_dir $::env(GZ_REPORT_DIR)
set corners    {WC BC}
set path_count 10

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------

define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(GZ_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}
read_verilog $::env(GZ_NETLIST)
link_design $::env(GZ_TOP)
read_sdc $::env(GZ_SDC)

# Clocks stay ideal and nets carry pin loads only, as no layout exists.
set sta_recovery_removal_checks_enabled 1
set macros [get_cells -hierarchical -quiet -filter "is_memory==1"]

# ------------------------------------------------------------------------------
# Summary
# ------------------------------------------------------------------------------

set channel [open [file join $report_dir summary.txt] w]
puts $channel [format "stage            %s" synthesis]
puts $channel [format "parasitics       %s" none]
puts $channel [format "corners          %s" $corners]
puts $channel [format "cells            %d" [llength [get_cells -hierarchical *]]]
puts $channel [format "registers        %d" [expr {[llength [all_registers -cells]] - [llength $macros]}]]
close $channel

# ------------------------------------------------------------------------------
# Timing by corner
# ------------------------------------------------------------------------------

# The same files as those of a unit layout, so one reader checks both.
# Before layout the reset net is one unbuffered net on every reset pin, so
# the paths from rst_ni come first in every group and hide the others. The
# paths from every other start point are written apart for that reason.
set reset_port [get_ports rst_ni]
set clock_port [get_ports [get_property [get_clocks] sources]]
set inputs     [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set inputs     [lsearch -inline -all -not -exact $inputs $reset_port]
set others     [concat [all_registers -clock_pins] $macros $inputs]
foreach corner $corners {
  report_checks -path_delay max -corner $corner -group_path_count $path_count \
    -format json > [file join $report_dir setup_$corner.json]
  report_checks -path_delay min -corner $corner -group_path_count $path_count \
    -format json > [file join $report_dir hold_$corner.json]
  report_checks -path_delay max -corner $corner -group_path_count $path_count \
    -from $reset_port -format json > [file join $report_dir reset_setup_$corner.json]
  report_checks -path_delay min -corner $corner -group_path_count $path_count \
    -from $reset_port -format json > [file join $report_dir reset_hold_$corner.json]
  report_checks -path_delay max -corner $corner -group_path_count $path_count \
    -from $others -format json > [file join $report_dir others_setup_$corner.json]
  report_checks -path_delay min -corner $corner -group_path_count $path_count \
    -from $others -format json > [file join $report_dir others_hold_$corner.json]
}
