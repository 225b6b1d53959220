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
# Versions
# ------------------------------------------------------------------------------

gz_tool_versions = $(POPPY) --version; $(GATESYN) --version; laypnr -version; eqcheck --version
