# ==============================================================================
# tests_release.mk: review cases of the release-blocker round
# ==============================================================================

# ------------------------------------------------------------------------------
# Return-stack clear at a domain switch
# ------------------------------------------------------------------------------

# Commits follow within 4 cycles and branches resolve within 60, so the
# branches behind each gzdomain write are still open when it commits. The
# oldest resolves as a mispredict in the cycle after the unit takes the
# write, and the refetch follows a cycle later. No return after a switch may
# be predicted to a link pushed before it.
$(eval $(call gz_top_test,top_ras_clear_repair,domain_clear_repair,1,+switch_mispredict=1 +commit_max=4 +resolve_max=60 \
  +ret_empty=gz_empty_start:gz_empty_end \
  +require=switch_mispredict_before_refetch$(comma)ret_after_switch_empty$(comma)ret_after_switch_checked$(comma)ret_empty_checked))
$(eval $(call gz_top_test,top_ras_clear_repair_2,domain_clear_repair,2,+switch_mispredict=1 +commit_min=1 +commit_max=1 +resolve_max=40 \
  +uop_ready=100 +ret_empty=gz_empty_start:gz_empty_end \
  +require=switch_mispredict_before_refetch$(comma)ret_after_switch_empty$(comma)ret_after_switch_checked$(comma)ret_empty_checked))

# ------------------------------------------------------------------------------
# Laps of decoded copies
# ------------------------------------------------------------------------------

# The back end is always ready and commits within 2 cycles, the L2 answers
# after 400, and one line of the 40-line loop is snooped every 613 cycles.
# A decoded copy held behind the miss of its snooped line then waits while
# more than 24 blocks commit on the cache path, and must be dropped. The
# probe also counts L2 answers for the line of a cached block that came
# more than 24 commits after fetch took it (decode_held_over_lap).
LAP_KNOBS := +uop_ready=100 +commit_min=1 +commit_max=2 +resolve_max=2 +l2_lat_min=400 +l2_lat_max=400 \
  +snoop_lines=gz_lap_start:gz_lap_end +snoop_every=613

$(eval $(call gz_top_test,top_lap_held_copy,lap_hold,1,$(LAP_KNOBS) \
  +require=passed_copy_window$(comma)uopc_hit_block$(comma)periodic_snoop))
# The same loop with the predictors flushed every fourth pass, so that a
# held copy of a corrected block reaches the aligner after its block passed.
$(eval $(call gz_top_test,top_lap_passed_correction,lap_passed_corr,1,$(LAP_KNOBS) \
  +require=correction_from_passed_copy$(comma)passed_copy_window$(comma)uopc_hit_block))

# ------------------------------------------------------------------------------
# Corners of the empty-stack cut
# ------------------------------------------------------------------------------

# Nothing may be queued past a return on an empty stack, which the return
# probes check in every top-level test, and no decoded micro-op past it may
# reach the build port. After fence.i the BTB still gives the return, now
# compressed, a length of 4.
$(eval $(call gz_top_test,top_cut_stale_ret_len,stale_ret_len,1,+ret_empty=gz_ret_site:gz_ret_end \
  +require=ret_slot_len_stale$(comma)ret_empty_checked$(comma)fence_i))
# Path switches of the micro-op cache and back-end redirects of the
# xorshift conditionals fall in the cycles of cuts.
$(eval $(call gz_top_test,top_cut_rewind,cut_corners,1,+uop_ready=100 +commit_max=4 +resolve_max=4 \
  +require=cut_with_rewind$(comma)uopc_hit_block$(comma)ret_empty_queued))
$(eval $(call gz_top_test,top_cut_redirect,cut_corners,2,+resolve_max=6 +pair_resolve=1 \
  +require=cut_with_redirect$(comma)ret_empty_queued$(comma)mispredict_correct_path))
$(eval $(call gz_top_test,top_cut_correction,cut_patch,1,+uop_ready=100 +commit_max=4 +resolve_max=4 \
  +require=cut_with_correction$(comma)fence_i$(comma)ret_empty_queued))
$(eval $(call gz_top_test,top_cut_build_port,cut_corners,3,+uop_ready=40 +commit_max=20 \
  +require=cut_block_built$(comma)uopc_write$(comma)ret_empty_queued))

# The held kill of the youngest entry of a full FTQ, which seeds 5 and 9 of
# the kill program send. No cover point shows that kill.
$(foreach seed,5 9,$(eval $(call gz_weak_test,top_kill_stress_$(seed),kill_stress,$(seed),\
  $(KILL_KNOBS) +require=$(KILL_COVERS))))

# ------------------------------------------------------------------------------
# Bimodal base rows shared by two blocks
# ------------------------------------------------------------------------------

$(eval $(call gz_top_test,top_tage_region_pair,region_pair,1,+figure=branch_accuracy +cond_slots=1 \
  +learn=gz_learn_a:gz_learn_b +learn_runs=150 +require=region_pair_learned$(comma)branch_taken))
$(eval $(call gz_top_test,top_tage_region_pair_fast,region_pair,2,$(TOP_FIGURE) +figure=branch_accuracy +cond_slots=1 \
  +learn=gz_learn_a:gz_learn_b +learn_runs=150 +require=region_pair_learned$(comma)branch_taken))

# ------------------------------------------------------------------------------
# Builds from the deferred fill buffer
# ------------------------------------------------------------------------------

# Commits 40 cycles late, as in the slow throughput runs, so the FTQ is full
# and lines wait in the fill buffer. Each kernel must run a whole pass from
# the micro-op cache within ceil(24 / L) + 4 passes and stay there, which a
# stranded build entry or a line written without its next line's way
# prevents.
$(eval $(call gz_top_test,top_uopcb_fill_strand,fill_strand,1,$(HOT_SLOW) +figure=uopc_reach \
  +require=uopc_kernels_measured$(comma)snoop_store$(comma)fill_lines_over_buffer$(comma)ftq_full))
$(eval $(call gz_top_test,top_uopcb_fill_cross,fill_cross,1,$(HOT_SLOW) +figure=uopc_reach \
  +require=uopc_kernels_measured$(comma)line_cross$(comma)ftq_full))
