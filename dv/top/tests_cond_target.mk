# ==============================================================================
# tests_cond_target.mk: taken targets of conditionals after code changes
# ==============================================================================

# ------------------------------------------------------------------------------
# Remapped page under a stale conditional slot
# ------------------------------------------------------------------------------

# The new bne starts one halfword before the old c.bnez slot, and the
# correction at the bne falls through to window + 0xfc. The second timing
# keeps the back end always ready.
COND_REMAP_KNOBS := +cond_target=1 +cond_target_min=100 +cond_corr=window+fc:window+fc \
  +require=cond_target_armed$(comma)cond_target_checked$(comma)cond_corr_in_range$(comma)sfence_vma$(comma)walk_sv39$(comma)btb_hit

$(eval $(call gz_top_test,top_btb_cond_target_remap_1,btb_cond_remap,1,$(COND_REMAP_KNOBS)))
$(eval $(call gz_top_test,top_btb_cond_target_remap_2,btb_cond_remap,2,+uop_ready=100 +resolve_max=4 +commit_max=8 \
  $(COND_REMAP_KNOBS)))

# ------------------------------------------------------------------------------
# Conditional rewritten in place with fence.i
# ------------------------------------------------------------------------------

# A bne, a c.bnez and a bne in turn at one address, then a bne over the
# halfword before an old c.bnez, whose correction falls through to
# gz_split_func + 0xfc.
COND_SMC_KNOBS := +cond_target=1 +cond_target_min=100 +cond_corr=gz_split_func+fc:gz_split_func+fc \
  +require=cond_target_armed$(comma)cond_target_checked$(comma)cond_target_stale_before$(comma)cond_corr_in_range$(comma)fence_i$(comma)snoop_store$(comma)btb_hit

$(eval $(call gz_top_test,top_btb_cond_target_smc_1,btb_cond_smc,1,$(COND_SMC_KNOBS)))
$(eval $(call gz_top_test,top_btb_cond_target_smc_2,btb_cond_smc,2,+uop_ready=100 +resolve_max=4 +commit_max=8 \
  $(COND_SMC_KNOBS)))
