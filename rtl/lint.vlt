// =============================================================================
// lint.vlt: Verilator lint waivers
// =============================================================================

`verilator_config

// Each waiver names one rule and file, with the reason in the comment above it.

// The package serves every unit, and a build of one unit reads only part of it.
lint_off -rule UNUSEDPARAM -file "*/gz_pkg.sv"
