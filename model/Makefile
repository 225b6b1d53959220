# =============================================================================
# Makefile: Murphi protocol models of the fetch unit
# =============================================================================

ROOT    := $(abspath $(CURDIR)/..)
BUILD   ?= $(ROOT)/build/model
RUMUR   ?= rumur
CC      ?= cc
CFLAGS  := -std=c11 -O2 -mcx16
THREADS ?= 2
LIMIT   ?= 300

# message model runs: name, source, constant edits
MSG_ERR_EDIT    :=
MSG_TOGGLE_EDIT := s/^  AllowErrors  : true;/  AllowErrors  : false;/; s/^  AllowToggle  : false;/  AllowToggle  : true;/

MSG_FIXES  := FixKeepBeat FixJoinedError
PIPE_FIXES := FixForward FixSnoopFill FixBeatUsers FixBuildKill FixCommitKill FixFenceBeat

RUNS := msg_errors msg_toggle pipe
CEX  := $(MSG_FIXES:%=cex_msg_%) cex_msg_FixModeAtAlloc $(PIPE_FIXES:%=cex_pipe_%)

.PHONY: all check cex clean
.DELETE_ON_ERROR:
.SECONDARY:

all: check

check: $(RUNS:%=$(BUILD)/%.pass)
	@echo "protocol models: all properties hold"

cex: $(CEX:%=$(BUILD)/%.found)
	@echo "protocol models: every counterexample reproduced"

# -----------------------------------------------------------------------------
# Sources for each run
# -----------------------------------------------------------------------------

$(BUILD)/msg_errors.m: ifetch_msg.m | $(BUILD)
	sed '$(MSG_ERR_EDIT)' $< > $@

$(BUILD)/msg_toggle.m: ifetch_msg.m | $(BUILD)
	sed '$(MSG_TOGGLE_EDIT)' $< > $@

$(BUILD)/pipe.m: ifetch_pipe.m | $(BUILD)
	cp $< $@

$(BUILD)/cex_msg_FixModeAtAlloc.m: ifetch_msg.m | $(BUILD)
	sed '$(MSG_TOGGLE_EDIT); s/^  FixModeAtAlloc *: true;/  FixModeAtAlloc : false;/' $< > $@

$(BUILD)/cex_msg_%.m: ifetch_msg.m | $(BUILD)
	sed 's/^  $* *: true;/  $* : false;/' $< > $@
	grep -q '^  $* : false;' $@

$(BUILD)/cex_pipe_%.m: ifetch_pipe.m | $(BUILD)
	sed 's/^  $* *: true;/  $* : false;/' $< > $@
	grep -q '^  $* : false;' $@

# -----------------------------------------------------------------------------
# Verifiers
# -----------------------------------------------------------------------------

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) --threads $(THREADS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# A run passes only on exit status zero with a clean summary.
$(BUILD)/%.pass: $(BUILD)/%.bin
	timeout $(LIMIT) $< > $(BUILD)/$*.log 2>&1 || { tail -n 40 $(BUILD)/$*.log; exit 1; }
	grep -q '^	No error found.$$' $(BUILD)/$*.log
	grep -a 'states,' $(BUILD)/$*.log | tail -n 1
	touch $@

# A counterexample run must stop on a property, not on a time-out or crash.
$(BUILD)/%.found: $(BUILD)/%.bin
	status=0; timeout $(LIMIT) $< > $(BUILD)/$*.log 2>&1 || status=$$?; \
	test $$status -eq 1 || { echo "$*: expected a violation, exit status $$status"; exit 1; }
	sed -n '/error trace for the error/{n;n;p;q}' $(BUILD)/$*.log | tee $@.tmp
	test -s $@.tmp
	mv $@.tmp $@

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
