# ==============================================================================
# tests_kill.mk: decode corrections and holds under the taint policy
# ==============================================================================

# These runs bind the correction probe into gz_nextpc, which prints the
# aligner and micro-op cache corrections it counted.
KILL_KNOBS  := +policy=1032a +untrusted=gz_kill_secret:gz_kill_secret_end +lpad=4
KILL_COVERS := direct_jump_checked$(comma)p2_override_kill$(comma)lpad_missing_released$(comma)fence_serial_m$(comma)replayed_load$(comma)csr_write

KILL_KNOBS_1 :=
KILL_KNOBS_2 := +uop_ready=40 +l2_ready=40 +l2_rsp=50 +pair_resolve=1
KILL_KNOBS_3 := +uop_ready=100 +resolve_max=4 +commit_max=8
KILL_KNOBS_4 := +uop_ready=100 +commit_min=150 +commit_max=200

# Seed 4 commits 150 to 200 cycles after delivery, so the BTB learns the
# corrected jumps late and the loop switches between the two paths often.
$(foreach seed,1 2 3 4,$(eval $(call gz_weak_test,top_kill_stress_$(seed),kill_stress,$(seed),\
  $(KILL_KNOBS) $(KILL_KNOBS_$(seed)) +require=$(KILL_COVERS))))

# ------------------------------------------------------------------------------
# Aligner correction one cycle after a micro-op cache correction
# ------------------------------------------------------------------------------

# Each of 16 chunks runs a ladder of eight lines into a block C whose jal has
# no BTB entry after a predictor flush, followed by blocks O, P and H, H
# holding a jal of its own. The jal of C sits after 0 to 15 instructions, so
# the aligner correction of C falls at a different cycle in each chunk.
$(eval $(call gz_weak_test,top_weak_corr_pair_2,corr_pair,1,+uop_ready=100 +require=$(WEAK_PAIR_COVERS)))
