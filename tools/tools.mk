# ==============================================================================
# tools.mk: simulator and synthesis tool commands
# ==============================================================================

# ------------------------------------------------------------------------------
# Simulator
# ------------------------------------------------------------------------------

# Assertions are on unless --no-assert is given, so none is passed here.
POPPY           ?= poppy
POPPY_SIM_FLAGS ?=

# gz_sim_cmd: file list, top, seed, plusargs
gz_sim_cmd = $(POPPY) sim $(POPPY_SIM_FLAGS) -F $(1) --top $(2) --seed $(3) $(4)

# gz_gate_sim_cmd: cell models and netlist, file list, top, seed, plusargs.
# Timing blocks of the cell models are left out, so the netlist runs with
# zero delays and every flop and macro word starts unknown.
gz_gate_sim_cmd = $(POPPY) sim $(POPPY_SIM_FLAGS) -nospecify $(1) -F $(2) --top $(3) --seed $(4) $(5)

# ------------------------------------------------------------------------------
# Synthesis tool lint
# ------------------------------------------------------------------------------

GATESYN            ?= gatesyn
GATESYN_LINT_FLAGS ?= --rules chip --no-latches

# Macro models are read as trusted sources and kept as black boxes.
gz_macro_boxes = $(foreach model,$(1),--ours $(model) --blackbox $(basename $(notdir $(model))))

# gz_elab_cmd: file list, top, macro model files
gz_elab_cmd = $(GATESYN) lint --top $(2) $(GATESYN_LINT_FLAGS) $(call gz_macro_boxes,$(3)) -F $(1)

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------

GATESYN_THREADS ?= $(shell nproc)

# SYNTH_HIER=1 keeps the submodules, for cells by submodule.
SYNTH_HIER ?= 0

# gz_synth_cmd: file list, top, constraints, output folder, libraries, macro
# libraries, cells not to use, memory limit in bits, seed, macros to define.
# Reports go to report.txt and messages to synth.log in the output folder.
# The netlist is the same at any thread count.
gz_synth_cmd = $(GATESYN) $(ROOT)/tools/synth.tcl \
  list=$(1) top=$(2) sdc=$(3) out=$(4) \
  libs=$(call gz_quote,$(5)) macro_libs=$(call gz_quote,$(6)) \
  dont_use=$(call gz_quote,$(7)) memory_bits=$(8) seed=$(9) defines=$(call gz_quote,$(10)) \
  threads=$(GATESYN_THREADS) hier=$(SYNTH_HIER) \
  > $(4)/report.txt 2> $(4)/synth.log

# gz_synth_paths: output folder; the ten worst paths as a table
gz_synth_paths = awk -f $(ROOT)/tools/synth_paths.awk $(1)/report.txt > $(1)/paths.txt

# gz_synth_estimate: output folder; the closing estimate of the layout
gz_synth_estimate = sed -n 's/^Note: \[FLOW-040\] //p' $(1)/synth.log

# gz_synth_estimate_ps: output folder; the slack of that estimate in ps, with
# its sign, and an error where the note is missing or worded otherwise
gz_synth_estimate_ps = awk -f $(ROOT)/tools/synth_estimate.awk $(1)/synth.log

# ------------------------------------------------------------------------------
# Place and route
# ------------------------------------------------------------------------------

LAYPNR ?= laypnr

# gz_pnr_cmd: flow settings file, flow goal; run in the layout folder, with
# the router standing in for OpenROAD in the stock flow
gz_pnr_cmd = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(1) OPENROAD_EXE=$$(command -v $(LAYPNR)) $(2)

# gz_timing_cmd: Tcl script of OpenROAD's commands, run by the router alone
gz_timing_cmd = $(LAYPNR) -no_init -no_splash -threads $(TIMING_THREADS) -exit $(1)

# ------------------------------------------------------------------------------
# Equivalence
# ------------------------------------------------------------------------------

# gz_equiv_cmd: name=value words of eqcheck.sh; prints the verdict line and
# exits with eqcheck's own code, of which only 0 is a proof
gz_equiv_cmd = bash $(ROOT)/tools/eqcheck.sh $(1)

# ------------------------------------------------------------------------------
# Versions
# ------------------------------------------------------------------------------

gz_tool_versions = $(POPPY) --version; $(GATESYN) --version; laypnr -version; eqcheck --version

# ------------------------------------------------------------------------------
# Random start state
# ------------------------------------------------------------------------------

# gz_random_init: seed, module whose flops start from drawn values
gz_random_init = --two-state=random:$(1) --two-state-module $(2)
