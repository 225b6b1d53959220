# ==============================================================================
# synth.tcl: gatesyn synthesis and timing of one unit
# ==============================================================================

# Words are name=value: top, list, sdc, out, libs, macro_libs, dont_use,
# threads, memory_bits, paths, seed, defines, hier.
array set option {threads 1 memory_bits 4096 paths 10 seed 0 dont_use {} macro_libs {} defines {} hier 0}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value]} {
    error "synth.tcl: word '$word' is not name=value"
  }
  set option($name) $value
}
foreach name {top list sdc out libs} {
  if {![info exists option($name)] || $option($name) eq ""} {
    error "synth.tcl: $name= is missing"
  }
}

# ------------------------------------------------------------------------------
# File list
# ------------------------------------------------------------------------------

# Paths in a list count from the list's folder, and // starts a comment.
proc list_files {list_file} {
  set folder [file dirname [file normalize $list_file]]
  set channel [open $list_file r]
  set files {}
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} continue
    if {[string index $line 0] eq "-" || [string index $line 0] eq "+"} {
      error "synth.tcl: $list_file: option '$line' is not supported"
    }
    lappend files [file join $folder $line]
  }
  close $channel
  return $files
}

# ------------------------------------------------------------------------------
# Libraries and design
# ------------------------------------------------------------------------------

set_thread_count $option(threads)

# The first library sets the time unit (ps), so the macros come last.
read_liberty -dont_use $option(dont_use) $option(libs)
if {$option(macro_libs) ne ""} {
  read_liberty $option(macro_libs)
}

set_design_rules -same_polarity
set_memory_limit $option(memory_bits)

# With hier=1 every module is kept with its borders, so the cell usage is
# reported by submodule. Logic is not optimised across the borders, so the
# totals differ a little from those of the flat build.
if {$option(hier)} {
  set_keep_hierarchy -all
}

set defines {}
foreach define $option(defines) {
  lappend defines -define $define
}
read_rtl {*}$defines -top $option(top) [list_files $option(list)]
read_sdc $option(sdc)

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------

file mkdir $option(out)
synthesize -seed $option(seed) -stages [file join $option(out) stages]
write_netlist [file join $option(out) $option(top).v]

# ------------------------------------------------------------------------------
# Reports
# ------------------------------------------------------------------------------

proc banner {title} {
  puts ""
  puts [string repeat "=" 78]
  puts $title
  puts [string repeat "=" 78]
}

banner "results"
report_results

banner "memories"
report_memories

banner "cell usage"
report_cell_usage

banner "worst endpoints"
report_checks -path_count $option(paths) -format end

banner "worst paths"
report_checks -path_count $option(paths)

# SRAM reads have a stage of their own, so macro pins should see short paths.
set macro_cells [get_cells -quiet -filter "is_macro==true" *]
if {[llength $macro_cells] > 0} {
  banner "paths into macros"
  report_checks -path_count 3 -to [get_pins -of_objects $macro_cells -filter "direction==input"]

  banner "paths out of macros"
  report_checks -path_count 3 -from $macro_cells
}

banner "estimate"
report_estimate

# ------------------------------------------------------------------------------
# Summary
# ------------------------------------------------------------------------------

# Registers and area of the macros are given apart from the logic.
set cells [get_cells *]
set area 0.0
set macros 0
set macro_area 0.0
foreach cell $cells {
  set cell_area [get_property $cell area]
  set area [expr {$area + $cell_area}]
  if {[get_property $cell is_macro]} {
    incr macros
    set macro_area [expr {$macro_area + $cell_area}]
  }
}
set registers [expr {[llength [all_registers -cells]] - $macros}]

set channel [open [file join $option(out) summary.txt] w]
puts $channel [format "unit       %s" $option(top)]
puts $channel [format "cells      %d" [llength $cells]]
puts $channel [format "registers  %d" $registers]
puts $channel [format "macros     %d" $macros]
puts $channel [format "area_um2   %.2f" $area]
puts $channel [format "macro_um2  %.2f" $macro_area]
puts $channel [format "wns_ps     %.1f" [expr {min(0.0, [worst_slack -max])}]]
puts $channel [format "worst_ps   %.1f" [worst_slack -max]]
puts $channel [format "tns_ps     %.1f" [total_negative_slack -max]]
close $channel
