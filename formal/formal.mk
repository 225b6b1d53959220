# ==============================================================================
# formal.mk: SymbiYosys proofs of the FTQ, next PC and taint
# ==============================================================================

# Each job is a file and task of formal/ and runs in build/formal/JOB. A job
# passes when sby exits 0. A task marked "expect fail" exits 0 on any
# counterexample, so its job also names the assertion that must fail.
FORMAL_DIR  := $(BUILD)/formal
SBY         ?= sby

FORMAL_JOBS := ftq_prove ftq_cover ftq_restart_wide ftq_commit_wide nextpc_prove

formal_sby_ftq_prove        := gz_ftq.sby prove
formal_sby_ftq_cover        := gz_ftq.sby cover
formal_sby_ftq_restart_wide := gz_ftq.sby restart_wide
formal_sby_ftq_commit_wide  := gz_ftq.sby commit_wide
formal_sby_nextpc_prove     := gz_nextpc.sby

formal_fails_ftq_restart_wide := p_fetch
formal_fails_ftq_commit_wide  := p_free_rule

include $(ROOT)/formal/taint.mk

.PHONY: formal formal-jobs
formal:
	@$(MAKE) --no-print-directory $(call gz_parallel,$(JOBS)) formal-jobs

formal-jobs: $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_JOBS)))
	@status=0; passed=0; failed=0; \
	for job in $(FORMAL_JOBS); do \
	  result=$$(cat $(FORMAL_DIR)/$$job.result 2>/dev/null || echo fail); \
	  if [ "$$result" = pass ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); status=1; \
	    echo "FAILED: $$job (log in $(FORMAL_DIR)/$$job.log)"; fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	exit $$status

# The result line names the mode, and the depth of a bounded job, from the
# configuration that sby wrote for the task.
$(FORMAL_DIR)/%.result: FORCE
	@if [ -z "$(formal_sby_$*)" ]; then echo "$*: not a formal job" >&2; exit 1; fi
	@mkdir -p $(FORMAL_DIR)
	@rm -f $@
	@cd $(ROOT)/formal && rc=0 && start=$$(date +%s) && \
	  { $(SBY) -f -d $(ROOT)/$(FORMAL_DIR)/$* $(formal_sby_$*) > $(ROOT)/$(FORMAL_DIR)/$*.log 2>&1 || rc=$$?; } && \
	  result=pass && { [ $$rc -eq 0 ] || result=fail; } && \
	  { [ -z "$(formal_fails_$*)" ] || \
	    grep -q 'failed assertion [A-Za-z_.]*\.$(formal_fails_$*) ' $(ROOT)/$(FORMAL_DIR)/$*.log || \
	    result=fail; } && \
	  echo $$result > $(ROOT)/$@ && \
	  config=$(ROOT)/$(FORMAL_DIR)/$*/config.sby && \
	  mode=$$(sed -n 's/^mode  *//p' $$config 2>/dev/null | head -n 1 || true) && \
	  depth=$$(sed -n 's/^depth  *//p' $$config 2>/dev/null | head -n 1 || true) && \
	  echo "$$result $* (sby status $$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(ROOT)/$(FORMAL_DIR)/$*.log | tail -n 1)," \
	    "$${mode:-no mode}$${depth:+ to depth $$depth}, $$(( $$(date +%s) - start )) s)"
