# ==============================================================================
# tests_weak.mk: top-level tests of the listed weaknesses of gz_ifu
# ==============================================================================

# These runs also bind the correction probe into gz_nextpc.
WEAK_TB := dv/top/tb_gz_ifu_weak.f

# gz_weak_test: test name, program, seed, knobs
define gz_weak_test
$(call gz_sim_test,$(1),$(WEAK_TB),tb_gz_ifu,$(3),+seed=$(3) +prog=$(ROOT)/$(TOP_PROGS)/$(2) $(4))
$(TEST_DIR)/$(1)/result: $(TOP_PROGS)/$(2)/trace.txt $(TOP_PROGS)/$(2)/image.hex
endef

.SECONDARY: $(addprefix $(TOP_PROGS)/rand_stale_1/,prog.S prog.elf spike.log symbols.txt)

# ------------------------------------------------------------------------------
# Two decode corrections in consecutive cycles
# ------------------------------------------------------------------------------

# The stale profile trains BTB entries in the middle of addi instructions,
# so that a long decoded block and a younger micro-op cache block are both
# corrected, a few cycles apart. Every direct jump must still reach the back
# end with its own target and be followed by that target, and the probe must
# see an aligner correction of an older block one cycle after a micro-op
# cache correction.
WEAK_PAIR_COVERS := correction_pair_older_second$(comma)direct_jump_checked$(comma)uopc_hit_block

$(eval $(call gz_weak_test,top_weak_corr_pair_1,rand_stale_1,1,+uop_ready=100 +require=$(WEAK_PAIR_COVERS)))

# ------------------------------------------------------------------------------
# Return stack
# ------------------------------------------------------------------------------

# Every return whose stack holds its real target must be predicted there.
# 288 returns follow c.jalr calls, and all but the first eight passes of six
# returns must be predicted taken.
$(eval $(call gz_weak_test,top_weak_rvc_return,weak_rvc_call,1,+ret_check=1 +rvc_ret_min=240 \
  +require=ret_after_rvc_call$(comma)compressed))

# The inner branch is mispredicted on about half of the 160 passes, and its
# wrong path pops twice and pushes once before the branch resolves.
$(eval $(call gz_weak_test,top_weak_ras_repair,weak_ras_repair,1,+ret_check=1 +ret_right_min=200 \
  +slow_resolve=gz_weak_branch:gz_weak_branch+4 +slow_len=40 \
  +require=wrong_path_pop_pop_push$(comma)ret_after_repair_checked$(comma)mispredict_correct_path))

# ------------------------------------------------------------------------------
# Fused jumps from the micro-op cache
# ------------------------------------------------------------------------------

# Fixed-target fused calls and jumps in loops, two of which run from the
# micro-op cache in their steady passes. No pair of these programs ever held
# a branch, so none may be delivered split inside its line, and after 16 runs
# of a pair none may be mispredicted. The random program has fused pairs in
# hot code.
$(eval $(call gz_weak_test,top_weak_fused_uopc,weak_fused_call,1,+fused_check=1 +split_check=1 \
  +figure=uopc_ipc_figures +require=uopc_kernels_measured$(comma)fused$(comma)fused_jump_warm))
$(eval $(call gz_weak_test,top_weak_fused_uopc_rand,rand_uopc_1,1,+split_check=1 \
  +require=uopc_hit_block$(comma)fused))

# Each of 48 fused calls runs once, so the back end reports it as a
# mispredict, and the shared leaf's return must go to the address after the
# jalr.
$(eval $(call gz_weak_test,top_weak_fused_link,weak_fused_link,1,+ret_check=1 +ret_right_min=40 \
  +require=fused$(comma)ret_predicted))

# ------------------------------------------------------------------------------
# Aligner carry at a rewind of a cached block
# ------------------------------------------------------------------------------

# The carry probe follows the aligner's carry from its ports and counts the
# partial kills that name a block with no window at the aligner, those that
# also remove a younger block whose windows it took, and those that remove
# the block that owns the carry (align_kill_unrecorded_carry, the sequence of
# Design Review, CR-33). The program's loop mixes lines that end in crossing
# and plain instructions, and every line of it is snooped in turn, so blocks
# switch between the two paths. Only the first count is required, as no run
# has reached the other two.
CARRY_TB     := dv/top/tb_gz_ifu_carry.f
CARRY_SNOOP  := +snoop_lines=gz_carry_start:gz_carry_end
CARRY_COVERS := align_kill_unrecorded$(comma)periodic_snoop_refetch$(comma)snoop_while_streaming$(comma)line_cross

# gz_carry_test: test name, seed, knobs
define gz_carry_test
$(call gz_sim_test,$(1),$(CARRY_TB),tb_gz_ifu,$(2),+seed=$(2) +prog=$(ROOT)/$(TOP_PROGS)/carry_mix $(3))
$(TEST_DIR)/$(1)/result: $(TOP_PROGS)/carry_mix/trace.txt $(TOP_PROGS)/carry_mix/image.hex
endef

$(eval $(call gz_carry_test,top_weak_align_carry_1,1,$(CARRY_SNOOP) +snoop_every=97 +require=$(CARRY_COVERS)))
$(eval $(call gz_carry_test,top_weak_align_carry_2,2,$(CARRY_SNOOP) +snoop_every=151 +uop_ready=100 +commit_min=1 \
  +commit_max=2 +resolve_max=2 +require=$(CARRY_COVERS)))
