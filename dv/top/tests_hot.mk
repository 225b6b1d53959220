# ==============================================================================
# tests_hot.mk: micro-op cache throughput of hot-loop kernels
# ==============================================================================

HOT_KINDS    := wide rvc fused
HOT_PROGRAMS := $(foreach kind,$(HOT_KINDS),$(foreach seed,1 2,rand_hot$(kind)_$(seed)))

.SECONDARY: $(foreach name,$(HOT_PROGRAMS),$(addprefix $(TOP_PROGS)/$(name)/,prog.S prog.elf spike.log symbols.txt))

# ------------------------------------------------------------------------------
# Throughput against the bound (back end always ready, commits within 14)
# ------------------------------------------------------------------------------

# Kernels of 24 to 256 micro-ops at every 4-byte alignment, in 32-bit,
# compressed and fusion-dense code. Seed 1 pairs sizes and alignments at
# random, seed 2 puts the smallest bodies at the latest alignments.
HOT_FAST := +uop_ready=100 +commit_max=14 +resolve_max=12 +keyed_draws=1

$(foreach kind,$(HOT_KINDS),$(foreach seed,1 2,$(eval $(call gz_top_test,top_uopc_ipc_$(kind)_$(seed),rand_hot$(kind)_$(seed),$(seed),\
  $(HOT_FAST) +figure=uopc_ipc +require=uopc_kernels_measured))))

# ------------------------------------------------------------------------------
# Taint policy on against off
# ------------------------------------------------------------------------------

# Every kernel of every throughput program, each within 3% of its figure
# without the policy. Both runs draw each micro-op's delays from its
# commit-order index, so a fence of the policy shifts no later delay, and
# both write gzpolicy before the start trap, the first with its reset value,
# so the program starts in the same cycle.
# gz_taint_ratio_kernels: program, seed, back-end knobs
define gz_taint_ratio_kernels
$(call gz_cmd_test,top_taint_ratio_$(1:rand_%=%),\
  $(call gz_sim_cmd,$(ROOT)/$(TOP_TB),tb_gz_ifu,$(2),+seed=$(2) +prog=$(ROOT)/$(TOP_PROGS)/$(1) $(3) \
    +keyed_draws=1 +figure=uopc_ipc_figures $(POLICY_OFF)) > off.log 2>&1 ; \
  $(call gz_sim_cmd,$(ROOT)/$(TOP_TB),tb_gz_ifu,$(2),+seed=$(2) +prog=$(ROOT)/$(TOP_PROGS)/$(1) $(3) \
    +keyed_draws=1 +figure=uopc_ipc_figures $(POLICY_TAINT)) > on.log 2>&1 ; \
  bash $(ROOT)/dv/top/taint_ratio.sh $(1:rand_%=%) off.log on.log kernels)
$(TEST_DIR)/top_taint_ratio_$(1:rand_%=%)/result: $(TOP_PROGS)/$(1)/trace.txt $(TOP_PROGS)/$(1)/image.hex
endef

$(foreach seed,1 3,$(eval $(call gz_taint_ratio_kernels,rand_hotloop_$(seed),$(seed),$(TOP_FIGURE))))
$(foreach name,$(HOT_PROGRAMS),$(eval $(call gz_taint_ratio_kernels,$(name),$(lastword $(subst _, ,$(name))),$(HOT_FAST))))

# ------------------------------------------------------------------------------
# Slow back end (commits 40 cycles late)
# ------------------------------------------------------------------------------

# Every kernel program again, with a back end that commits each micro-op 40
# cycles after it accepts it. Each kernel must run a whole pass from the
# micro-op cache within the limit of its size and stay on that path.
HOT_SLOW := +uop_ready=100 +commit_min=40 +commit_max=40 +resolve_max=30

$(foreach name,rand_hotloop_1 rand_hotloop_3 $(HOT_PROGRAMS),$(eval $(call gz_top_test,top_uopc_slow_$(name:rand_%=%),$(name),1,\
  $(HOT_SLOW) +figure=uopc_reach +require=uopc_kernels_measured)))

# ------------------------------------------------------------------------------
# Review cases of the micro-op cache path
# ------------------------------------------------------------------------------

# R3-1: the later builds of each line are written while the loop runs from
# the micro-op cache, which must not knock it off that path.
$(eval $(call gz_top_test,top_uopc_r3_1_second_build,r3_1_second_build,1,$(HOT_SLOW) +figure=uopc_reach \
  +require=uopc_kernels_measured$(comma)fused))
# R3-4: the inner branch turns in pass 13 of 48. Eight passes may leave the
# cache path while the new blocks are predicted and built.
$(eval $(call gz_top_test,top_uopc_r3_4_inner_flip,r3_4_inner_flip,1,$(HOT_FAST) +figure=uopc_reach +uopc_fallback_max=8 \
  +require=uopc_kernels_measured$(comma)mispredict_correct_path))
# R3-2: restarts served from the micro-op cache while lines of a walk that
# overflows one set wait to be written. At least 16 of them must see a line
# written between the redirect and their first micro-op.
$(eval $(call gz_top_test,top_uopc_r3_2_pending_writes,r3_2_pending_writes,1,$(TOP_FIGURE) +figure=uopc_latency \
  +pending_write_min=16 +require=uopc_hit_block$(comma)uopc_write))
