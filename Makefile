# ==============================================================================
# Makefile: lint, elaboration, tests and protocol models
# ==============================================================================

SHELL         := bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := ci
.SUFFIXES:

ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD := build

include $(ROOT)/tools/tools.mk

VERILATOR      ?= verilator
SLANG          ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
VERIBLE_FLAGS  ?= --assignment_statement_alignment=align --case_items_alignment=align --class_member_variable_alignment=align --enum_assignment_statement_alignment=align --formal_parameters_alignment=align --module_net_variable_alignment=align --named_parameter_alignment=align --named_port_alignment=align --port_declarations_alignment=align --struct_union_members_alignment=align
HOST_CC        ?= gcc
RISCV_PREFIX   ?= riscv64-unknown-elf-
SPIKE          ?= $(ROOT)/$(BUILD)/venv/bin/spike
TEST_TIMEOUT   ?= 900
JOBS           ?= $(shell nproc)

export SPIKE RISCV_PREFIX

comma := ,
gz_quote = '$(subst ','\'',$(1))'

# -jN for a sub-make, unless make already runs jobs in parallel
gz_parallel = $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(1))

.PHONY: ci lint elab test mutants model format-check no-file-lists FORCE

# ==============================================================================
# File lists
# ==============================================================================

# A file list rtl/gz_NAME.f starts with the line "// top: MODULE" and names
# its files relative to itself, one a line and each once, since every tool
# reads it with -F. The macro models in rtl/gz_macros_sim.f go to simulation
# and lint only, and synthesis keeps the macros as black boxes. Until the full
# build rtl/gz_ifu.f exists, lint and elab check each unit list instead.
TOP_LIST     := rtl/gz_ifu.f
MACRO_LIST   := rtl/gz_macros_sim.f
MACRO_MODELS := $(sort $(wildcard rtl/macros/*.sv))
UNIT_LISTS   := $(filter-out $(TOP_LIST) $(MACRO_LIST),$(sort $(wildcard rtl/gz_*.f)))
BUILD_LISTS  := $(if $(wildcard $(TOP_LIST)),$(TOP_LIST),$(UNIT_LISTS))
BUILD_NAMES  := $(notdir $(basename $(BUILD_LISTS)))

# sets the shell variable top from the first line of a file list
define gz_list_top
top=$$(sed -n '1s|^// top: *\([A-Za-z_][A-Za-z0-9_]*\)[[:space:]]*$$|\1|p' $(1)); \
if [ -z "$$top" ]; then echo "$(1): first line must be // top: MODULE" >&2; exit 1; fi
endef

no-file-lists:
	@echo "no file list rtl/gz_*.f to check" >&2
	@exit 1

# ==============================================================================
# Lint
# ==============================================================================

lint: $(if $(BUILD_NAMES),$(addprefix lint-,$(BUILD_NAMES)),no-file-lists)

lint-%: FORCE
	@$(call gz_list_top,rtl/$*.f); \
	status=0; \
	echo "lint $*: Verilator"; \
	$(VERILATOR) --lint-only -Wall --quiet-stats --top-module $$top rtl/lint.vlt \
	  -F $(MACRO_LIST) -F rtl/$*.f || status=1; \
	echo "lint $*: slang"; \
	$(SLANG) -q -Werror --top $$top -F $(MACRO_LIST) -F rtl/$*.f || status=1; \
	exit $$status

# ==============================================================================
# Elaboration
# ==============================================================================

elab: $(if $(BUILD_NAMES),$(addprefix elab-,$(BUILD_NAMES)),no-file-lists)

elab-%: FORCE
	@$(call gz_list_top,rtl/$*.f); \
	echo "elab $*"; \
	$(call gz_elab_cmd,rtl/$*.f,$$top,$(MACRO_MODELS))

# ==============================================================================
# Tests
# ==============================================================================

# Each bench folder registers its tests in dv/NAME/tests.mk, one line a test:
#   $(eval $(call gz_sim_test,NAME,FILELIST,TOP,SEED,PLUSARGS))
#   $(eval $(call gz_cmd_test,NAME,COMMAND))
# A test runs in build/test/NAME and logs to build/test/NAME/log. A simulation
# test passes when the simulator exits 0 (assertions on) and the log holds a
# line starting "TEST PASSED" and none starting "TEST FAILED". A command test
# passes when the command exits 0 and the log holds no "TEST FAILED" line.
# FILELIST is relative to the repository and COMMAND may use $(ROOT). A test
# that runs past TEST_TIMEOUT seconds fails. Lines of a log starting "FIGURE "
# are measured figures and are repeated in the summary. A test named in
# dv/known_failing.list ("NAME # reason") still runs, and its failure is
# reported as a known issue that does not fail the target.
TEST_DIR    := $(BUILD)/test
KNOWN_LIST  := dv/known_failing.list
TESTS       :=

define gz_register
$(if $(filter $(1),$(TESTS)),$(error test $(1) is registered twice))
TESTS += $(1)
$(TEST_DIR)/$(1)/result: TEST_CMD = $(2)
$(TEST_DIR)/$(1)/result: TEST_NEEDS_PASS = $(3)
endef

gz_sim_test = $(call gz_register,$(1),$(call gz_sim_cmd,$(ROOT)/$(2),$(3),$(4),$(5)),1)
gz_cmd_test = $(call gz_register,$(1),$(2),0)

# ------------------------------------------------------------------------------
# Registered tests
# ------------------------------------------------------------------------------

$(eval $(call gz_cmd_test,csr_header,$(HOST_CC) -std=c11 -Wall -Wextra -Werror -I$(ROOT)/include -c $(ROOT)/dv/tests/cases/csr_header.c -o csr_header.o))

include $(sort $(wildcard dv/*/tests.mk))

# proofs of make formal
include $(ROOT)/formal/formal.mk

# ------------------------------------------------------------------------------
# Running and reporting
# ------------------------------------------------------------------------------

$(TEST_DIR)/%/result: FORCE
	@if [ -z $(call gz_quote,$(TEST_CMD)) ]; then \
	  echo "$*: not a registered test" >&2; exit 1; fi
	@rm -rf $(TEST_DIR)/$*
	@mkdir -p $(TEST_DIR)/$*
	@cd $(TEST_DIR)/$* && rc=0 && \
	  { timeout $(TEST_TIMEOUT) bash -c $(call gz_quote,$(TEST_CMD)) > log 2>&1 || rc=$$?; } && \
	  result=pass && \
	  { [ $$rc -eq 0 ] || result=fail; } && \
	  { ! grep -q '^TEST FAILED' log || result=fail; } && \
	  { [ $(TEST_NEEDS_PASS) -eq 0 ] || grep -q '^TEST PASSED' log || result=fail; } && \
	  echo $$result > result && \
	  echo "$$result $* (exit $$rc)"

# Prints known issues, failures and figures, then the closing count. Only a
# failure that the known-issues list does not name fails the target.
define gz_summary
status=0; passed=0; failed=0; \
[ -f $(KNOWN_LIST) ] || { echo "$(KNOWN_LIST) is missing" >&2; status=1; }; \
while read -r line; do \
  name=$${line%%#*}; name=$${name//[[:space:]]/}; \
  case "$$line" in *'#'*[![:space:]]*) ;; *) echo "$(KNOWN_LIST): no reason for $$name" >&2; status=1;; esac; \
  case " $(TESTS) " in *" $$name "*) ;; *) echo "$(KNOWN_LIST): $$name is not a registered test" >&2; status=1;; esac; \
done < <(sed -e '/^[[:space:]]*#/d' -e '/^[[:space:]]*$$/d' $(KNOWN_LIST) 2>/dev/null || true); \
for name in $(1); do \
  result=$$(cat $(TEST_DIR)/$$name/result 2>/dev/null || echo fail); \
  reason=$$(sed -n "s|^[[:space:]]*$$name[[:space:]]*#[[:space:]]*||p" $(KNOWN_LIST) 2>/dev/null | head -1); \
  if [ "$$result" = pass ]; then \
    passed=$$((passed + 1)); \
    [ -z "$$reason" ] || echo "listed as known issue but passes: $$name"; \
  else \
    failed=$$((failed + 1)); \
    if [ -n "$$reason" ]; then echo "known issue: $$name ($$reason)"; \
    else echo "FAILED: $$name (log in $(TEST_DIR)/$$name/log)"; status=1; fi; \
  fi; \
  sed -n "s|^FIGURE |FIGURE $$name: |p" $(TEST_DIR)/$$name/log 2>/dev/null || true; \
done; \
[ -n "$(strip $(1))" ] || { echo "no test registered" >&2; status=1; }; \
echo "$$passed passed, $$failed failed"; \
exit $$status
endef

# Results are kept for the summary, and the list is read after every include.
.PRECIOUS: $(TEST_DIR)/%/result
.SECONDEXPANSION:

test: $$(addprefix $(TEST_DIR)/,$$(addsuffix /result,$$(TESTS)))
	@$(call gz_summary,$(TESTS))

test-%: $(TEST_DIR)/%/result
	@$(call gz_summary,$*)

# ==============================================================================
# CI, models and formatting
# ==============================================================================

# Every part runs even if another one fails. Coverage, whose top-level build
# is the longest step, runs beside lint, elaboration, mutants, proofs and the
# tests, which run one after another. The test programs are built first,
# because coverage and the tests both read them. Each part writes its output
# to build/ci/PART.log, which is printed once both lanes are done, the tests
# last so that their count closes the output, each with its wall time.
CI_DIR    := $(BUILD)/ci
CI_SERIAL := lint-elab mutants formal test

ci:
	@rm -rf $(CI_DIR); \
	mkdir -p $(CI_DIR); \
	part() { \
	  local start=$$(date +%s) rc=0; \
	  $(MAKE) --no-print-directory $$(echo $$1 | tr - ' ') > $(CI_DIR)/$$1.log 2>&1 || rc=$$?; \
	  echo "$$rc $$(( $$(date +%s) - start ))" > $(CI_DIR)/$$1.status; \
	}; \
	start=$$(date +%s); \
	part progs; \
	part coverage & \
	for name in $(CI_SERIAL); do part $$name; done; \
	wait; \
	status=0; \
	for name in progs $(CI_SERIAL) coverage; do \
	  read -r rc took < $(CI_DIR)/$$name.status || { rc=1; took=0; }; \
	  [ "$$rc" -eq 0 ] || status=1; \
	  [ $$name = test ] && continue; \
	  cat $(CI_DIR)/$$name.log; \
	  echo "ci: $$name took $$took s (exit $$rc)"; \
	done; \
	read -r rc took < $(CI_DIR)/test.status || took=0; \
	echo "ci: test took $$took s, all parts $$(( $$(date +%s) - start )) s"; \
	cat $(CI_DIR)/test.log; \
	exit $$status

# Deliberate test bugs of dv/mutants/mutants.tsv, each applied to a copy.
mutants:
	@bash dv/mutants/run.sh

model:
	@if [ -d model ]; then $(MAKE) -C model; \
	else echo "model: no model folder" >&2; exit 1; fi

format-check:
	@unformatted=0; \
	for file in $(sort $(wildcard rtl/*.sv rtl/macros/*.sv)); do \
	  $(VERIBLE_FORMAT) $(VERIBLE_FLAGS) --verify $$file > /dev/null 2>&1 || \
	    { echo "not formatted or not parsed: $$file"; unformatted=$$((unformatted + 1)); }; \
	done; \
	echo "format-check: $$unformatted files to format"; \
	[ $$unformatted -eq 0 ]

# ==============================================================================
# Synthesis
# ==============================================================================

# Every unit file list except the RAM wrappers, which are built inside the
# units that use them, is synthesized on its own against the slow corner
# (WC) of ASAP7 with the block constraints. The fakeram7 and fakeregfile
# macros stay black boxes timed by their own Liberty models. Results go to
# build/synth/NAME: netlist, report.txt, synth.log, summary.txt, paths.txt.
ASAP7_DIR     ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR ?= $(ASAP7_DIR)/lib/NLDM
ASAP7_VT      ?= RVT

SYNTH_SDC  ?= syn/gz_ifu.sdc
SYNTH_LIBS ?= $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
                AO_$(ASAP7_VT)_SS_nldm_211120.lib.gz \
                INVBUF_$(ASAP7_VT)_SS_nldm_220122.lib.gz \
                OA_$(ASAP7_VT)_SS_nldm_211120.lib.gz \
                SEQ_$(ASAP7_VT)_SS_nldm_220123.lib \
                SIMPLE_$(ASAP7_VT)_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS ?= $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib $(ASAP7_LIB_DIR)/fakeregfile_*.lib))
SYNTH_DONT_USE   ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The micro-op queue keeps its 48 entries in flip-flops because all eight
# lanes read and write it each cycle, which no PDK macro offers, and the
# I-cache tags are eight 2,816-bit way arrays that the tool sees as one. The
# limit is raised above the usual 4,096 bits so that these arrays are built.
SYNTH_MEMORY_MAX_BITS ?= 32768

# SIZE=reduced builds the reduced configuration of rtl/gz_pkg.sv, with fewer
# sets, ways and entries and the same ports and logic, in build/synth_reduced.
SIZE ?= full
SIZE_DEFINES_full    :=
SIZE_DEFINES_reduced := GZ_CFG_REDUCED
ifeq ($(filter full reduced,$(SIZE)),)
$(error SIZE must be full or reduced, not '$(SIZE)')
endif
SYNTH_DEFINES := $(SIZE_DEFINES_$(SIZE))
SYNTH_DIR     := $(BUILD)/synth$(if $(filter reduced,$(SIZE)),_reduced)

# SYNTH_SEED draws the gates anew (0 is the tool's default draw), and
# SYNTH_OUT moves the results of one unit elsewhere.
SYNTH_SEED ?= 0
SYNTH_OUT  ?= $(SYNTH_DIR)/$*

SYNTH_LISTS := $(filter-out $(MACRO_LIST) rtl/gz_ram_%.f,$(sort $(wildcard rtl/gz_*.f)))
SYNTH_NAMES := $(notdir $(basename $(SYNTH_LISTS)))

.PHONY: synth

# Every unit is built even if one fails, and the table closes the output.
synth:
	@status=0; \
	for name in $(SYNTH_NAMES); do \
	  $(MAKE) --no-print-directory synth-$$name || status=1; \
	done; \
	echo; \
	printf '%-10s %8s %10s %12s\n' unit cells area_um2 worst_ps; \
	for name in $(SYNTH_NAMES); do \
	  summary=$(SYNTH_DIR)/$$name/summary.txt; \
	  if [ -f $$summary ]; then \
	    awk -v name=$$name '{value[$$1] = $$2} END {printf "%-10s %8s %10s %12s\n", name, value["cells"], value["area_um2"], value["worst_ps"]}' $$summary; \
	  else printf '%-10s %8s\n' $$name "no result"; fi; \
	done; \
	exit $$status

# A unit fails when it does not build or misses the clock at the slow corner.
synth-%: FORCE
	@$(call gz_list_top,rtl/$*.f); \
	if [ ! -d "$(ASAP7_LIB_DIR)" ]; then \
	  echo "synth $*: no ASAP7 libraries in '$(ASAP7_LIB_DIR)' (set FLOW_HOME)" >&2; exit 1; fi; \
	out=$(abspath $(SYNTH_OUT)); \
	rm -rf $$out; \
	mkdir -p $$out; \
	echo "synth $*: $$top, $(SIZE) size, seed $(SYNTH_SEED)"; \
	$(call gz_synth_cmd,$(ROOT)/rtl/$*.f,$$top,$(ROOT)/$(SYNTH_SDC),$$out,$(SYNTH_LIBS),$(SYNTH_MACRO_LIBS),$(SYNTH_DONT_USE),$(SYNTH_MEMORY_MAX_BITS),$(SYNTH_SEED),$(SYNTH_DEFINES)) || \
	  { echo "synth $*: synthesis failed, log in $(SYNTH_OUT)/synth.log" >&2; exit 1; }; \
	$(call gz_synth_paths,$$out) || \
	  { echo "synth $*: no path table from $(SYNTH_OUT)/report.txt" >&2; exit 1; }; \
	estimate=$$($(call gz_synth_estimate_ps,$$out)) || \
	  { echo "synth $*: closing estimate not parsed in $(SYNTH_OUT)/synth.log" >&2; exit 1; }; \
	echo "estimate_ps $$estimate" >> $$out/summary.txt; \
	sed 's/^/  /' $$out/summary.txt; \
	echo "  estimate    $$($(call gz_synth_estimate,$$out))"; \
	sed 's/^/  /' $$out/paths.txt; \
	worst=$$(awk '$$1 == "worst_ps" {print $$2}' $$out/summary.txt); \
	if [ -z "$$worst" ]; then echo "synth $*: no worst slack in summary" >&2; exit 1; fi; \
	if awk -v slack="$$worst" 'BEGIN {exit !(slack < 0)}'; then \
	  echo "synth $*: setup slack $$worst ps at the slow corner, clock missed" >&2; exit 1; fi

# ------------------------------------------------------------------------------
# Spread over seeds
# ------------------------------------------------------------------------------

# The same sources and settings give the same netlist, so a rerun repeats
# every figure. The draw of the gates moves with any edit, however, so
# synth-spread-NAME builds SPREAD_SEEDS draws in build/synth/NAME/seed_N and
# prints the range of worst slack and layout estimate over them.
SPREAD_SEEDS ?= 0 1 2

synth-spread-%: FORCE
	@mkdir -p $(SYNTH_DIR)/spread; \
	for seed in $(SPREAD_SEEDS); do \
	  $(MAKE) --no-print-directory SYNTH_SEED=$$seed SYNTH_OUT=$(SYNTH_DIR)/spread/$*/seed_$$seed synth-$* \
	    > $(SYNTH_DIR)/spread/$*.seed_$$seed.log 2>&1 || true; \
	done; \
	python3 syn/synth_spread.py --unit $* $(foreach seed,$(SPREAD_SEEDS),$(SYNTH_DIR)/spread/$*/seed_$(seed))

# ------------------------------------------------------------------------------
# Layout of one unit
# ------------------------------------------------------------------------------

# A unit of up to 40,000 cells at full size is laid out whole. The units of
# LAYOUT_REDUCED pass that size and are synthesized, laid out and proved at
# the reduced configuration (SIZE=reduced), and PNR_SIZE=full or reduced
# sets one size for every unit. The whole design is laid out by its units.
LAYOUT_REDUCED ?= gz_btb gz_ifetch gz_ifu gz_merge gz_nextpc gz_taint gz_uopc gz_uq
LAYOUT_UNITS   := $(filter-out gz_ifu,$(SYNTH_NAMES))
PNR_SIZE       ?=

layout_size    = $(or $(PNR_SIZE),$(if $(filter $(1),$(LAYOUT_REDUCED)),reduced,full))
layout_synth   = $(BUILD)/synth$(if $(filter reduced,$(call layout_size,$(1))),_reduced)/$(1)
layout_defines = $(SIZE_DEFINES_$(call layout_size,$(1)))

# Takes the netlist of synth-NAME at the unit's layout size through the stock
# OpenROAD flow with syn/config.mk, in build/synth[_reduced]/NAME/pnr. Outside
# CI. A run that passes PNR_TIMEOUT seconds is stopped and fails, and the last
# stage that it finished is still reported. PNR_RESUME=1 keeps the folder and
# goes on from the last finished stage; the flow would otherwise redo every
# stage, as it takes the copied netlist for new. PNR_FLOW_ARGS passes further
# settings to the flow.
PNR_TIMEOUT ?= 3600
PNR_GOAL    ?= finish
PNR_CORES   ?= 4
PNR_RESUME  ?= 0
PNR_FLOW_ARGS ?=
PNR_DIR      = $(ROOT)/$(call layout_synth,$(1))/pnr
PNR_RESULTS  = $(call PNR_DIR,$(1))/results/asap7/$(1)/base
PNR_REPORTS  = $(call PNR_DIR,$(1))/reports/asap7/$(1)/base

# stages of the stock flow, latest first
PNR_STAGES := 6_final 5_route 5_1_grt 4_cts 3_place 3_4_place_resized 3_3_place_gp 3_2_place_iop 2_floorplan

# flow arguments of one unit; needs the shell variable top
gz_pnr_args = GZ_ROOT=$(ROOT) GZ_UNIT=$(1) GZ_TOP=$$top GZ_NETLIST=$(ROOT)/$(call layout_synth,$(1))/$$top.v \
  WORK_HOME=$(call PNR_DIR,$(1)) NUM_CORES=$(PNR_CORES)

.PHONY: synth-spread-% pnr pnr-% pnr-report-%

# Every unit is synthesized at its layout size and laid out, one after
# another, even if one fails, and the table closes the output. A unit that
# misses the clock in synthesis is still laid out.
pnr:
	@status=0; \
	for name in $(LAYOUT_UNITS); do \
	  case " $(LAYOUT_REDUCED) " in *" $$name "*) size=reduced;; *) size=full;; esac; \
	  [ -z "$(PNR_SIZE)" ] || size=$(PNR_SIZE); \
	  $(MAKE) --no-print-directory SIZE=$$size synth-$$name || \
	    echo "pnr $$name: synthesis failed or missed the clock" >&2; \
	  $(MAKE) --no-print-directory pnr-$$name || status=1; \
	done; \
	echo; \
	printf '%-10s %-8s %-8s %8s %9s %9s %9s %9s %9s %9s %6s  %s\n' unit size stage cells setup_WC setup_BC hold_WC hold_BC recov_WC remov_BC drc result; \
	for name in $(LAYOUT_UNITS); do \
	  case " $(LAYOUT_REDUCED) " in *" $$name "*) dir=synth_reduced;; *) dir=synth;; esac; \
	  [ -z "$(PNR_SIZE)" ] || dir=synth$$([ $(PNR_SIZE) = reduced ] && echo _reduced); \
	  figures=$(BUILD)/$$dir/$$name/pnr/figures.txt; \
	  if [ -f $$figures ]; then \
	    awk -v name=$$name '{value[$$1] = $$2} END {printf "%-10s %-8s %-8s %8s %9s %9s %9s %9s %9s %9s %6s  %s\n", name, value["size"], value["stage"], value["cells"], value["setup_WC_ps"], value["setup_BC_ps"], value["hold_WC_ps"], value["hold_BC_ps"], value["recovery_WC_ps"], value["removal_BC_ps"], value["drc_violations"], value["result"]}' $$figures; \
	  else printf '%-10s %s\n' $$name "no result"; fi; \
	done; \
	exit $$status

pnr-%: FORCE
	@$(call gz_list_top,rtl/$*.f); \
	size=$(call layout_size,$*); \
	netlist=$(ROOT)/$(call layout_synth,$*)/$$top.v; \
	if [ ! -f $$netlist ]; then \
	  echo "pnr $*: no netlist $(call layout_synth,$*)/$$top.v (run make SIZE=$$size synth-$*)" >&2; exit 1; fi; \
	work=$(call PNR_DIR,$*); \
	keep=""; \
	if [ "$(PNR_RESUME)" = 1 ] && [ -f $(call PNR_RESULTS,$*)/1_2_yosys.v ]; then \
	  keep="-o $(call PNR_RESULTS,$*)/1_2_yosys.v -o $(call PNR_RESULTS,$*)/1_2_yosys.sdc"; \
	  mv $$work/flow.log $$work/flow.$$(date +%s).log 2>/dev/null || true; \
	else \
	  rm -rf $$work; \
	fi; \
	mkdir -p $$work; \
	echo "pnr $*: $$top, $$size size, log in $(call layout_synth,$*)/pnr/flow.log"; \
	start=$$(date +%s); \
	status=0; \
	rc=0; \
	( cd $$work && timeout $(PNR_TIMEOUT) $(call gz_pnr_cmd,$(ROOT)/syn/config.mk,$(PNR_GOAL)) \
	    $$keep $(call gz_pnr_args,$*) $(PNR_FLOW_ARGS) ) > $$work/flow.log 2>&1 || rc=$$?; \
	echo "pnr $*: flow ran $$(( $$(date +%s) - start )) s"; \
	if [ $$rc -eq 124 ]; then echo "pnr $*: stopped after $(PNR_TIMEOUT) s" >&2; status=1; \
	elif [ $$rc -ne 0 ]; then echo "pnr $*: flow failed (exit $$rc)" >&2; tail -20 $$work/flow.log >&2; status=1; fi; \
	$(MAKE) --no-print-directory pnr-report-$* || status=1; \
	exit $$status

# Times the latest finished stage at every corner and checks its figures.
# A report that lacks a section, or a line that is not parsed, fails.
pnr-report-%: FORCE
	@$(call gz_list_top,rtl/$*.f); \
	work=$(call PNR_DIR,$*); \
	stage=""; \
	for name in $(PNR_STAGES); do \
	  if [ -f $(call PNR_RESULTS,$*)/$$name.odb ]; then stage=$$name; break; fi; \
	done; \
	if [ -z "$$stage" ]; then echo "pnr $*: no finished stage in $(call layout_synth,$*)/pnr" >&2; exit 1; fi; \
	rm -rf $$work/corners $$work/figures.txt; \
	mkdir -p $$work/corners; \
	( cd $$work && $(call gz_pnr_cmd,$(ROOT)/syn/config.mk,run) $(call gz_pnr_args,$*) \
	    RUN_SCRIPT=$(ROOT)/syn/pnr_report.tcl GZ_STAGE=$$stage GZ_REPORT_DIR=$$work/corners ) \
	  > $$work/corners.log 2>&1 || \
	  { echo "pnr $*: timing of $$stage failed, log in $(call layout_synth,$*)/pnr/corners.log" >&2; exit 1; }; \
	echo "pnr $*: $$stage"; \
	python3 syn/pnr_summary.py --name $* --size $(call layout_size,$*) --reports $$work/corners \
	  --drc $(call PNR_REPORTS,$*)/5_route_drc.rpt --figures $$work/figures.txt

# ------------------------------------------------------------------------------
# Timing of a whole netlist
# ------------------------------------------------------------------------------

# Times the netlist of synth-NAME at the product size (timing-gz_ifu for the
# assembled design) with syn/gz_ifu.sdc at WC and BC, with ideal clocks and
# no wires, so the paths between units are timed before layout. Setup, hold,
# recovery, removal and the paths from rst_ni go to build/synth/NAME/timing.
# A timer error, a missing report, a line that is not parsed and a negative
# slack fail. Outside CI.
TIMING_THREADS ?= 4
TIMING_LIBS_WC  = $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)
TIMING_LIBS_BC  = $(subst _SS_,_FF_,$(SYNTH_LIBS)) $(SYNTH_MACRO_LIBS)

.PHONY: timing-%

timing-%: FORCE
	@$(call gz_list_top,rtl/$*.f); \
	netlist=$(ROOT)/$(BUILD)/synth/$*/$$top.v; \
	work=$(ROOT)/$(BUILD)/synth/$*/timing; \
	[ -f $$netlist ] || { echo "timing $*: no netlist $(BUILD)/synth/$*/$$top.v (run make synth-$*)" >&2; exit 1; }; \
	rm -rf $$work; \
	mkdir -p $$work; \
	echo "timing $*: $$top, log in $(BUILD)/synth/$*/timing/timing.log"; \
	start=$$(date +%s); \
	GZ_TOP=$$top GZ_NETLIST=$$netlist GZ_SDC=$(ROOT)/syn/gz_ifu.sdc GZ_REPORT_DIR=$$work \
	  GZ_LIBS_WC='$(TIMING_LIBS_WC)' GZ_LIBS_BC='$(TIMING_LIBS_BC)' \
	  $(call gz_timing_cmd,$(ROOT)/syn/top_timing.tcl) > $$work/timing.log 2>&1 || \
	  { echo "timing $*: timer failed, log in $(BUILD)/synth/$*/timing/timing.log" >&2; tail -5 $$work/timing.log >&2; exit 1; }; \
	if grep -q '^\[ERROR' $$work/timing.log; then \
	  echo "timing $*: timer error, log in $(BUILD)/synth/$*/timing/timing.log" >&2; exit 1; fi; \
	echo "timing $*: timer ran $$(( $$(date +%s) - start )) s"; \
	python3 -B syn/top_timing.py --name $* --reports $$work --figures $$work/figures.txt

# ------------------------------------------------------------------------------
# Equivalence
# ------------------------------------------------------------------------------

# Proves the netlist of synth-NAME at the unit's layout size against its RTL
# at that size, guided by the inner stages of synthesis, and the routed
# netlist of pnr-NAME against that netlist, register by register, with the
# macros compared at their pins. Both proofs must pass; a difference, an
# undecided proof, a job that runs past EQ_BUDGET seconds and a missing routed
# netlist all fail. Outside CI, in build/synth[_reduced]/NAME/equiv.
EQ_BUDGET  ?= 3600
EQ_THREADS ?= 4
EQ_LIBS     = $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)

# The reference of the RTL declares the macros itself, so its proof reads the
# standard cells alone.

.PHONY: equiv-%

equiv-%: FORCE
	@$(call gz_list_top,rtl/$*.f); \
	netlist=$(ROOT)/$(call layout_synth,$*)/$$top.v; \
	routed=$(call PNR_RESULTS,$*)/6_final.v; \
	work=$(ROOT)/$(call layout_synth,$*)/equiv; \
	[ -f $$netlist ] || { echo "equiv $*: no netlist $(call layout_synth,$*)/$$top.v (run make SIZE=$(call layout_size,$*) synth-$*)" >&2; exit 1; }; \
	echo "equiv $*: $(call layout_size,$*) size"; \
	status=0; \
	start=$$(date +%s); \
	verdict=$$($(call gz_equiv_cmd,kind=rtl work=$$work/rtl top=$$top clock=clk_i netlist=$$netlist \
	  list=$(ROOT)/rtl/$*.f macro_models='$(abspath $(MACRO_MODELS))' stages=$(ROOT)/$(call layout_synth,$*)/stages \
	  libs='$(SYNTH_LIBS)' defines='$(call layout_defines,$*)' budget=$(EQ_BUDGET) threads=$(EQ_THREADS))) || status=1; \
	echo "equiv $*: RTL against netlist, $$(( $$(date +%s) - start )) s: $${verdict:-no verdict}"; \
	if [ -f $$routed ]; then \
	  start=$$(date +%s); \
	  verdict=$$($(call gz_equiv_cmd,kind=layout work=$$work/layout top=$$top clock=clk_i netlist=$$netlist \
	    layout=$$routed libs='$(EQ_LIBS)' budget=$(EQ_BUDGET) threads=$(EQ_THREADS))) || status=1; \
	  echo "equiv $*: netlist against layout, $$(( $$(date +%s) - start )) s: $${verdict:-no verdict}"; \
	else \
	  echo "equiv $*: no routed netlist $(call layout_synth,$*)/pnr/.../6_final.v, layout not proved" >&2; status=1; \
	fi; \
	exit $$status

# ------------------------------------------------------------------------------
# Gate-level run from unknown values
# ------------------------------------------------------------------------------

# Runs one top-level test on the netlist of synth-gz_ifu (or GATESIM_NETLIST,
# such as the routed one) with the PDK's cell models, from unknown values in
# every flop and macro word. Besides the checks of the testbench against the
# reference model, dv/gates/tb_gz_ifu_xcheck.sv fails the run on an unknown
# control output from the first clock edge in reset on, and on an unknown
# payload while it is valid. Outside CI, in build/gatesim, under the pass rule
# of a simulation test.
GATESIM_NETLIST ?= $(BUILD)/synth/gz_ifu/gz_ifu.v
GATESIM_PROG    ?= ecall_roundtrip
GATESIM_SEED    ?= 1
GATESIM_TIMEOUT ?= 3600
GATESIM_DIR     ?= $(BUILD)/gatesim
GATESIM_CELLS    = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_$(ASAP7_VT)_TT_*.v)) \
                   $(ASAP7_DIR)/verilog/stdcell/empty.v

.PHONY: gatesim

gatesim: $(TOP_PROGS)/$(GATESIM_PROG)/trace.txt $(TOP_PROGS)/$(GATESIM_PROG)/image.hex
	@[ -f $(GATESIM_NETLIST) ] || { echo "gatesim: no netlist $(GATESIM_NETLIST) (run make synth-gz_ifu)" >&2; exit 1; }
	@[ -n "$(filter %.v,$(GATESIM_CELLS))" ] && [ -f $(ASAP7_DIR)/verilog/stdcell/empty.v ] || \
	  { echo "gatesim: no ASAP7 cell models in '$(ASAP7_DIR)' (set FLOW_HOME)" >&2; exit 1; }
	@rm -rf $(GATESIM_DIR)
	@mkdir -p $(GATESIM_DIR)
	@echo "gatesim: $(GATESIM_NETLIST), program $(GATESIM_PROG), log in $(GATESIM_DIR)/log"
	@cd $(GATESIM_DIR) && rc=0 && start=$$(date +%s) && \
	  { timeout $(GATESIM_TIMEOUT) $(call gz_gate_sim_cmd,$(GATESIM_CELLS) $(abspath $(GATESIM_NETLIST)),$(ROOT)/dv/gates/tb_gz_ifu_gates.f,tb_gz_ifu,$(GATESIM_SEED),+seed=$(GATESIM_SEED) +prog=$(ROOT)/$(TOP_PROGS)/$(GATESIM_PROG)) \
	      > log 2>&1 || rc=$$?; } && \
	  result=pass && \
	  { [ $$rc -eq 0 ] || result=fail; } && \
	  { ! grep -q '^TEST FAILED' log || result=fail; } && \
	  { grep -q '^TEST PASSED' log || result=fail; } && \
	  echo $$result > result && \
	  sed -n 's/^FIGURE /FIGURE gatesim: /p' log && \
	  echo "$$result gatesim (exit $$rc, $$(( $$(date +%s) - start )) s)" && \
	  [ $$result = pass ]

# ==============================================================================
# Coverage
# ==============================================================================

# The simulator counts no line or branch coverage, so the benches of
# dv/coverage/benches.list are also built with Verilator. They are built from
# one copy of rtl/ and dv/, taken at the start, so that every bench and the
# listing of missed lines see the same version of the sources. The tests of
# dv/coverage/tests.list run on these builds with their registered seeds and
# plusargs, in build/coverage/test/NAME and under the usual pass rule. The
# data and the COVER lines of the passing tests are merged and reported. The
# target fails below COV_MIN percent of line points or of branch arms, on a
# cover point of the benches that no passing test hits and that
# dv/coverage/cover_waivers.txt does not name, and on a listed test that
# fails and is not a known issue. JOBS tests and COV_JOBS builds run at once,
# and COV_JOBS is also the compile job count of one build.
VERILATOR_COVERAGE ?= verilator_coverage

COV_DIR     := $(BUILD)/coverage
COV_SRC     := $(COV_DIR)/src
COV_BENCHES := $(shell sed -e 's/#.*//' dv/coverage/benches.list 2>/dev/null)
COV_TESTS   := $(shell sed -e 's/#.*//' dv/coverage/tests.list 2>/dev/null)
COV_SIMS    := $(foreach list,$(COV_BENCHES),$(COV_DIR)/bench/$(basename $(notdir $(list)))/sim)
COV_MIN     := 90
COV_TIMEOUT ?= $(TEST_TIMEOUT)
COV_JOBS    ?= $(JOBS)
COV_VFLAGS  := --binary --timing --assert --coverage-line --coverage-user -j $(COV_JOBS) \
               -Wno-fatal -Wno-lint -Wno-style -Wno-ENUMVALUE

# Stands in for the simulator command of every test in the runs below, so a
# test runs the build of its file list with the same seed and plusargs.
COV_SIM := $(ROOT)/$(COV_DIR)/bench/$$(basename $$(notdir $$(1)))/sim \
           +verilator+seed+$$(3) +verilator+coverage+file+coverage.dat $$(4)

.PHONY: coverage coverage-tests

coverage:
	@[ -n "$(strip $(COV_BENCHES))" ] && [ -n "$(strip $(COV_TESTS))" ] || \
	  { echo "coverage: no bench or no test listed in dv/coverage" >&2; exit 1; }
	@mkdir -p $(COV_SRC) && rsync -a --delete rtl dv $(COV_SRC)/
	@$(MAKE) --no-print-directory $(call gz_parallel,$(COV_JOBS)) $(COV_SIMS)
	@status=0; \
	$(MAKE) --no-print-directory $(call gz_parallel,$(JOBS)) TEST_DIR=$(COV_DIR)/test TEST_TIMEOUT=$(COV_TIMEOUT) \
	  'gz_sim_cmd=$(COV_SIM)' coverage-tests || status=1; \
	data=""; \
	logs=""; \
	for name in $(COV_TESTS); do \
	  [ "$$(cat $(COV_DIR)/test/$$name/result 2>/dev/null)" = pass ] || continue; \
	  logs="$$logs $(COV_DIR)/test/$$name/log"; \
	  if [ -f $(COV_DIR)/test/$$name/coverage.dat ]; then data="$$data $(COV_DIR)/test/$$name/coverage.dat"; \
	  else echo "coverage: $$name passed without coverage data" >&2; status=1; fi; \
	done; \
	[ -n "$$data" ] || { echo "coverage: no passing test" >&2; exit 1; }; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$data > /dev/null; \
	rm -rf $(COV_DIR)/annotated; \
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat > /dev/null; \
	python3 dv/coverage/coverage_report.py --root $(COV_SRC) --exclusions dv/coverage/exclusions.txt \
	  --minimum $(COV_MIN) --uncovered $(COV_DIR)/uncovered.txt $(COV_DIR)/merged.dat || status=1; \
	python3 dv/coverage/cover_points.py $(addprefix --bench $(COV_SRC)/,$(COV_BENCHES)) \
	  --waivers dv/coverage/cover_waivers.txt $$logs || status=1; \
	exit $$status

coverage-tests: $(addprefix $(TEST_DIR)/,$(addsuffix /result,$(COV_TESTS)))
	@$(call gz_summary,$(COV_TESTS))

$(COV_DIR)/bench/%/sim: FORCE
	@list="$(filter %/$*.f,$(COV_BENCHES))"; \
	[ -n "$$list" ] || { echo "coverage: no bench $* in dv/coverage/benches.list" >&2; exit 1; }; \
	$(call gz_list_top,$(COV_SRC)/$$list); \
	mkdir -p $(@D); \
	echo "coverage: building $$list"; \
	$(VERILATOR) $(COV_VFLAGS) --top-module $$top -F $(COV_SRC)/$$list --Mdir $(@D) -o sim > $(@D).log 2>&1 || \
	  { echo "coverage: build of $$list failed, log in $(@D).log" >&2; exit 1; }
