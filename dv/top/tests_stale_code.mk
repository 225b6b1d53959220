# ==============================================================================
# tests_stale_code.mk: stale block ends and misaligned landing pads
# ==============================================================================

# ------------------------------------------------------------------------------
# Landing pad off a 4-byte boundary
# ------------------------------------------------------------------------------

# Every pass jumps through x12 to an lpad at gz_odd_base + 0x202, which the
# ISA simulator faults with a software check (tval 2). Once the jump is
# predicted taken, the unit must hold that block until the jump resolves and
# release it as the exception micro-op. The second timing resolves within 3
# cycles and commits 150 to 200 cycles after delivery.
STALE_LPAD_COVERS := lpad_fault_matched$(comma)lpad_missing_released$(comma)lpad_present

$(eval $(call gz_top_test,top_lpad_misaligned_1,lpad_misaligned,1,+lpad=4 +require=$(STALE_LPAD_COVERS)))
$(eval $(call gz_top_test,top_lpad_misaligned_2,lpad_misaligned,2,+lpad=4 +resolve_max=3 +commit_min=150 \
  +commit_max=200 +uop_ready=100 +require=$(STALE_LPAD_COVERS)))

# ------------------------------------------------------------------------------
# Stale block ends after fence.i
# ------------------------------------------------------------------------------

# The BTB keeps a taken c.j at offset 0 of gz_smc_line from the old code, and
# the new code's addiw crosses into that line. The addiw is the only
# instruction of the program that crosses a line, so line_cross shows that
# the new code ran. No cover point shows the correction of the stale block
# itself. These runs bind the correction probe into gz_nextpc, which prints
# the corrections it counted. The second timing keeps the back end always
# ready and commits within 8 cycles.
STALE_SMC_COVERS := fence_i$(comma)snoop_store$(comma)btb_hit$(comma)line_cross

$(eval $(call gz_weak_test,top_stale_end_smc_1,stale_end_smc,1,+require=$(STALE_SMC_COVERS)))
$(eval $(call gz_weak_test,top_stale_end_smc_2,stale_end_smc,2,+uop_ready=100 +resolve_max=4 +commit_max=8 \
  +require=$(STALE_SMC_COVERS)))

# ------------------------------------------------------------------------------
# Stale block ends after a satp switch
# ------------------------------------------------------------------------------

# Only the second space starts a block at window. The block probe counts the
# blocks fetched there that end at gz_two_second, not taken, with the next
# block at window + 0x38, which is the length of 4 learnt in the first space,
# and at least one must be seen. The micro-op cache write check is off, as
# both spaces use one VA. The second timing keeps the back end always ready.
STALE_SPACE_KNOBS := +uopc_write_check=0 +block_end=window:window+34 +block_next=window+38 +block_min=1 \
  +require=block_end_checked$(comma)satp_write$(comma)walk_sv39$(comma)btb_hit

$(eval $(call gz_pred_test,top_stale_end_spaces_1,stale_end_spaces,1,$(STALE_SPACE_KNOBS)))
$(eval $(call gz_pred_test,top_stale_end_spaces_2,stale_end_spaces,2,+uop_ready=100 +resolve_max=4 +commit_max=8 \
  $(STALE_SPACE_KNOBS)))

# ------------------------------------------------------------------------------
# Stale block end behind a crossing block of the micro-op cache
# ------------------------------------------------------------------------------

# The block before the stale end is a micro-op cache hit in every pass, and
# the back end is always ready and commits in one cycle, so the aligner's
# correction of the addiw comes close to the commit of that block. The
# commit pointer stays on the block until a younger micro-op reaches the
# back end, so the correction was seen with the block at the FTQ head or
# behind it, never passed.
$(eval $(call gz_top_test,top_stale_end_hit,stale_end_hit,1,+uop_ready=100 +commit_min=1 +commit_max=1 +resolve_max=2 \
  +require=fence_i$(comma)btb_hit$(comma)line_cross$(comma)uopc_hit_block$(comma)fused))
