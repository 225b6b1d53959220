# ==============================================================================
# tests_probe.mk: failing seeds of the seed sweep
# ==============================================================================

# ------------------------------------------------------------------------------
# Block end at the second conditional
# ------------------------------------------------------------------------------

# As top_pred_dr6_second_not_taken at seed 11. Of 252 blocks at the line, 229
# end at the third conditional, as if the BTB did not hold the second one.
$(eval $(call gz_pred_test,top_probe_block_end_11,dr6_second_not_taken,11,\
  +block_end=gz_dr6_line:gz_dr6_second +block_next=gz_dr6_after +block_min=180 \
  +require=btb_hit$(comma)branch_taken$(comma)mispredict_correct_path$(comma)block_end_checked))

# ------------------------------------------------------------------------------
# Constant conditionals
# ------------------------------------------------------------------------------

# As top_cond_dense at seed 12. The conditional at slot 5 of its line, which
# always goes one way, is mispredicted on its runs 16 and 38.
$(eval $(call gz_top_test,top_probe_cond_const_12,cond_dense,12,+figure=branch_accuracy +cond_slots=1 \
  +require=branch_taken$(comma)compressed))
