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
