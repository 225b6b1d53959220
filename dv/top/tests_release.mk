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
# Fetch returns to the decode path at the snooped line and to the micro-op
# cache soon after, and the decode path then sits on a copy of a block that
# the cache delivered while more than 24 blocks commit. The copy must be
# dropped, with nothing lost or duplicated.
LAP_KNOBS := +uop_ready=100 +commit_min=1 +commit_max=2 +resolve_max=2 +l2_lat_min=400 +l2_lat_max=400 \
  +snoop_lines=gz_lap_start:gz_lap_end +snoop_every=613

$(eval $(call gz_top_test,top_lap_held_copy,lap_hold,1,$(LAP_KNOBS) \
  +require=decode_idle_over_lap$(comma)uopc_hit_block$(comma)periodic_snoop))
# Line 19 of the loop is snooped, so fetch returns to the micro-op cache at
# line 20, whose decoded copy ends in an instruction across the line end.
$(eval $(call gz_top_test,top_lap_cross_hold,lap_cross,1,+uop_ready=100 +commit_min=1 +commit_max=2 +resolve_max=2 \
  +snoop_lines=gz_lap_before:gz_lap_before+4 +snoop_every=613 \
  +require=decode_idle_over_lap$(comma)uopc_hit_block$(comma)line_cross))
# The crossing instruction of line 20 is a jump, and the predictors are
# flushed every fourth pass, so the held copy ends in a jump that the
# aligner corrects. The lap bound keeps every copy within a lap of the head,
# so the case left is a correction picked in the cycle in which the head
# passes its block, read from the laps. That correction must not act.
$(eval $(call gz_top_test,top_lap_passed_correction,lap_cross_corr,1,+uop_ready=100 +commit_min=1 +commit_max=2 +resolve_max=2 \
  +snoop_lines=gz_lap_before:gz_lap_before+4 +snoop_every=613 \
  +require=correction_names_passed_block$(comma)decode_idle_over_lap$(comma)uopc_hit_block))

# The block at gz_extra_block ends in a c.j at byte 62 that the BTB still
# gives a length of 4, so fetch reads the first window of the next line, and
# that line is snooped every 257 cycles. After each mispredict of the random
# branch in front of it the block is delivered from the micro-op cache while
# its extra window waits 150 to 200 cycles for the L2 at the head of the
# fetch queue, and the loop behind it runs from the cache. The FTQ head must
# be held for that window, with nothing lost or duplicated. The second run
# has a slow back end and interrupts.
LAP_EXTRA_KNOBS := +l2_lat_min=150 +l2_lat_max=200 +snoop_lines=gz_extra_block+40:gz_extra_block+41 +snoop_every=257 \
  +require=ftq_head_held_for_copy$(comma)uopc_hit_block$(comma)periodic_snoop

$(eval $(call gz_top_test,top_lap_extra_window,lap_extra,1,+uop_ready=100 +commit_min=1 +commit_max=2 +resolve_max=2 \
  $(LAP_EXTRA_KNOBS)))
$(eval $(call gz_top_test,top_lap_extra_window_2,lap_extra,3,+uop_ready=40 +commit_max=20 +interrupt_rate=5 \
  $(LAP_EXTRA_KNOBS)$(comma)interrupt_at_head))

# Blocks of 15 fused pairs and a c.j, 16 micro-ops in 31 instructions, with
# the predictors flushed every fourth pass. The aligner corrects each block
# of the pass after a flush while it is the FTQ head or the entry after it,
# the nearest that a program has come to a correction of a passed block.
# Nothing may be lost or duplicated.
$(eval $(call gz_top_test,top_lap_fused_corrections,lap_fused_corr,1,+uop_ready=100 +commit_min=1 +commit_max=2 +resolve_max=2 \
  +require=fused$(comma)csr_write$(comma)decode_idle_over_lap))

# ------------------------------------------------------------------------------
# Corners of the empty-stack cut
# ------------------------------------------------------------------------------

# Nothing may be queued past a return on an empty stack, which the return
# probes check in every top-level test, and no decoded micro-op past it may
# reach the build port. After fence.i the BTB still gives the return, now
# compressed, a length of 4.
$(eval $(call gz_top_test,top_cut_stale_ret_len,stale_ret_len,1,+ret_empty=gz_ret_site:gz_ret_end \
  +require=ret_slot_len_stale$(comma)ret_empty_checked$(comma)fence_i))
# The return block after fence.i is corrected at decode, since its slot no
# longer matches, and the correction can meet the cut.
$(eval $(call gz_top_test,top_cut_correction,stale_ret_len,2,+ret_empty=gz_ret_site:gz_ret_end \
  +require=cut_with_correction$(comma)cut_published$(comma)ret_slot_len_stale$(comma)ret_empty_checked))
# The return block of each site follows a line that falls through, so it is
# never the first block after a redirect or override and P2 cuts it. Path
# switches of the micro-op cache at the site's first line and back-end
# redirects of its xorshift conditional fall in the cycles of cuts.
$(eval $(call gz_top_test,top_cut_rewind,cut_lines,2,+resolve_max=12 +pair_resolve=1 \
  +require=cut_with_rewind$(comma)cut_published$(comma)uopc_hit_block$(comma)ret_empty_queued))
$(eval $(call gz_top_test,top_cut_redirect,cut_lines,1,+resolve_max=12 +pair_resolve=1 \
  +require=cut_with_redirect$(comma)cut_published$(comma)ret_empty_queued$(comma)mispredict_correct_path))
$(eval $(call gz_top_test,top_cut_build_port,cut_corners,3,+uop_ready=40 +commit_max=20 \
  +require=cut_block_built$(comma)uopc_write$(comma)ret_empty_queued))

# More seeds of the kill program. Seeds 10 and 12 with the late commits of
# seed 4 fill the FTQ when the micro-op cache corrects its youngest entry, so
# gz_nextpc holds that kill until commit frees the head and then sends it
# (held_kill_sent).
$(foreach seed,5 9,$(eval $(call gz_weak_test,top_kill_stress_$(seed),kill_stress,$(seed),\
  $(KILL_KNOBS) +require=$(KILL_COVERS))))
$(foreach seed,10 12,$(eval $(call gz_weak_test,top_kill_held_$(seed),kill_stress,$(seed),\
  $(KILL_KNOBS) $(KILL_KNOBS_4) +require=$(KILL_COVERS)$(comma)held_kill_set$(comma)held_kill_sent)))
# Seed 1 of the same knobs on the plain bench reaches the held kill in the
# coverage build too, whose random draws differ.
$(eval $(call gz_top_test,top_kill_held_1,kill_stress,1,$(KILL_KNOBS) $(KILL_KNOBS_4) \
  +require=direct_jump_checked$(comma)lpad_missing_released$(comma)fence_serial_m$(comma)replayed_load$(comma)csr_write$(comma)held_kill_set$(comma)held_kill_sent))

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
