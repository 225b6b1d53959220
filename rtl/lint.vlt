// =============================================================================
// lint.vlt: Verilator lint waivers
// =============================================================================

`verilator_config

// Each waiver names one rule and file, with the reason in the comment above it.

// The package serves every unit, and a build of one unit reads only part of it.
lint_off -rule UNUSEDPARAM -file "*/gz_pkg.sv"

// The micro-op cache and the guard, which read the I-cache invalidations and
// the fetch privilege, are not built yet.
lint_off -rule UNUSEDSIGNAL -file "*/gz_ifu.sv" -match "*icache_inval*"
lint_off -rule UNUSEDSIGNAL -file "*/gz_ifu.sv" -match "*priv*"
