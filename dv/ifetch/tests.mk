# ==============================================================================
# tests.mk: gz_ifetch unit tests
# ==============================================================================

IFETCH_TB := dv/ifetch/tb_ifetch.f

# ------------------------------------------------------------------------------
# Directed
# ------------------------------------------------------------------------------

$(eval $(call gz_sim_test,ifetch_dr5_error_line_not_installed,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_dr5_error_line_not_installed +seed=1))
$(eval $(call gz_sim_test,ifetch_dr11_redirect_wins_port,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_dr11_redirect_wins_port +seed=1))
$(eval $(call gz_sim_test,ifetch_snoop_pending_miss,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_snoop_pending_miss +seed=1))
$(eval $(call gz_sim_test,ifetch_fencei_pending_miss,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_fencei_pending_miss +seed=1))
$(eval $(call gz_sim_test,ifetch_sfence_pending_walk,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_sfence_pending_walk +seed=1))
$(eval $(call gz_sim_test,ifetch_sfence_pending_walk_sv48,$(IFETCH_TB),tb_ifetch,2,+test=ifetch_sfence_pending_walk +seed=2))
$(eval $(call gz_sim_test,ifetch_sfence_remap,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_sfence_remap +seed=1))
$(eval $(call gz_sim_test,ifetch_sfence_remap_sv48,$(IFETCH_TB),tb_ifetch,2,+test=ifetch_sfence_remap +seed=2))

# ------------------------------------------------------------------------------
# Protocol model cases
# ------------------------------------------------------------------------------

$(eval $(call gz_sim_test,ifetch_late_join,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_late_join +seed=1))
$(eval $(call gz_sim_test,ifetch_join_beat_cycle,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_join_beat_cycle +seed=1))
$(eval $(call gz_sim_test,ifetch_joined_prefetch_error,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_joined_prefetch_error +seed=1))
$(eval $(call gz_sim_test,ifetch_snoop_last_beat,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_snoop_last_beat +seed=1))
$(eval $(call gz_sim_test,ifetch_fencei_last_beat,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_fencei_last_beat +seed=1))

# ------------------------------------------------------------------------------
# Random soak on fixed seeds
# ------------------------------------------------------------------------------

$(eval $(call gz_sim_test,ifetch_soak_1,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_soak +seed=1 +cycles=20000))
$(eval $(call gz_sim_test,ifetch_soak_snoop_error_2,$(IFETCH_TB),tb_ifetch,2,+test=ifetch_soak +seed=2 +cycles=20000 +errors +snoops))
$(eval $(call gz_sim_test,ifetch_soak_reset_3,$(IFETCH_TB),tb_ifetch,3,+test=ifetch_soak +seed=3 +cycles=20000 +errors +snoops +resets))
$(eval $(call gz_sim_test,ifetch_soak_reset_4,$(IFETCH_TB),tb_ifetch,4,+test=ifetch_soak +seed=4 +cycles=20000 +errors +snoops +resets))
$(eval $(call gz_sim_test,ifetch_soak_slow_5,$(IFETCH_TB),tb_ifetch,5,+test=ifetch_soak +seed=5 +cycles=20000 +slow +errors +snoops))
$(eval $(call gz_sim_test,ifetch_soak_split_error_9,$(IFETCH_TB),tb_ifetch,9,+test=ifetch_soak +seed=9 +cycles=20000 +errors +split_errors +snoops))

# ------------------------------------------------------------------------------
# Deferred fill and micro-op cache reports
# ------------------------------------------------------------------------------

$(eval $(call gz_sim_test,ifetch_soak_deferred_6,$(IFETCH_TB),tb_ifetch,6,+test=ifetch_soak +seed=6 +cycles=20000 +deferred +uopc))
$(eval $(call gz_sim_test,ifetch_soak_deferred_snoop_7,$(IFETCH_TB),tb_ifetch,7,+test=ifetch_soak +seed=7 +cycles=20000 +deferred +errors +snoops +resets))
$(eval $(call gz_sim_test,ifetch_soak_deferred_toggle_8,$(IFETCH_TB),tb_ifetch,8,+test=ifetch_soak +seed=8 +cycles=20000 +deferred +toggle +uopc +snoops +slow))
$(eval $(call gz_sim_test,ifetch_itlb_overlap,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_itlb_overlap +seed=1))
$(eval $(call gz_sim_test,ifetch_itlb_overlap_sv48,$(IFETCH_TB),tb_ifetch,2,+test=ifetch_itlb_overlap +seed=2))
$(eval $(call gz_sim_test,ifetch_cross_page_walk,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_cross_page_walk +seed=1))
$(eval $(call gz_sim_test,ifetch_cross_page_walk_sv48,$(IFETCH_TB),tb_ifetch,2,+test=ifetch_cross_page_walk +seed=2))
$(eval $(call gz_sim_test,ifetch_policy_change_pending,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_policy_change_pending +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_commit_last_beat,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_commit_last_beat +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_deferred_fill,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_deferred_fill +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_inval_after_hit,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_inval_after_hit +seed=1))
$(eval $(call gz_sim_test,ifetch_inval_at_commit,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_inval_at_commit +seed=1))
$(eval $(call gz_sim_test,ifetch_uopc_mode,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_uopc_mode +seed=1))
$(eval $(call gz_sim_test,ifetch_uopc_page_cross,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_uopc_page_cross +seed=1))
$(eval $(call gz_sim_test,ifetch_uopc_page_cross_sv48,$(IFETCH_TB),tb_ifetch,2,+test=ifetch_uopc_page_cross +seed=2))
$(eval $(call gz_sim_test,ifetch_snoop_last_beat_deferred,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_snoop_last_beat +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_fill_restart,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_fill_restart +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_join_at_move,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_join_at_move +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_join_at_drop,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_join_at_drop +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_prefetch_buffered,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_prefetch_buffered +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_error_beat_refetch,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_error_beat_refetch +seed=1))
$(eval $(call gz_sim_test,ifetch_snoop_install_start,$(IFETCH_TB),tb_ifetch,1,+test=ifetch_snoop_install_start +seed=1 +deferred))

# ------------------------------------------------------------------------------
# Every test again with a 16-entry FTQ, so indices wrap sooner
# ------------------------------------------------------------------------------

$(eval $(call gz_sim_test,ifetch_dr5_error_line_not_installed_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_dr5_error_line_not_installed +seed=1))
$(eval $(call gz_sim_test,ifetch_dr11_redirect_wins_port_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_dr11_redirect_wins_port +seed=1))
$(eval $(call gz_sim_test,ifetch_snoop_pending_miss_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_snoop_pending_miss +seed=1))
$(eval $(call gz_sim_test,ifetch_fencei_pending_miss_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_fencei_pending_miss +seed=1))
$(eval $(call gz_sim_test,ifetch_sfence_pending_walk_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_sfence_pending_walk +seed=1))
$(eval $(call gz_sim_test,ifetch_sfence_pending_walk_sv48_ftq16,$(IFETCH_TB),tb_ifetch,2,-G FtqSize=16 +test=ifetch_sfence_pending_walk +seed=2))
$(eval $(call gz_sim_test,ifetch_sfence_remap_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_sfence_remap +seed=1))
$(eval $(call gz_sim_test,ifetch_sfence_remap_sv48_ftq16,$(IFETCH_TB),tb_ifetch,2,-G FtqSize=16 +test=ifetch_sfence_remap +seed=2))
$(eval $(call gz_sim_test,ifetch_late_join_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_late_join +seed=1))
$(eval $(call gz_sim_test,ifetch_join_beat_cycle_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_join_beat_cycle +seed=1))
$(eval $(call gz_sim_test,ifetch_joined_prefetch_error_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_joined_prefetch_error +seed=1))
$(eval $(call gz_sim_test,ifetch_snoop_last_beat_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_snoop_last_beat +seed=1))
$(eval $(call gz_sim_test,ifetch_fencei_last_beat_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_fencei_last_beat +seed=1))
$(eval $(call gz_sim_test,ifetch_soak_1_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_soak +seed=1 +cycles=20000))
$(eval $(call gz_sim_test,ifetch_soak_snoop_error_2_ftq16,$(IFETCH_TB),tb_ifetch,2,-G FtqSize=16 +test=ifetch_soak +seed=2 +cycles=20000 +errors +snoops))
$(eval $(call gz_sim_test,ifetch_soak_reset_3_ftq16,$(IFETCH_TB),tb_ifetch,3,-G FtqSize=16 +test=ifetch_soak +seed=3 +cycles=20000 +errors +snoops +resets))
$(eval $(call gz_sim_test,ifetch_soak_reset_4_ftq16,$(IFETCH_TB),tb_ifetch,4,-G FtqSize=16 +test=ifetch_soak +seed=4 +cycles=20000 +errors +snoops +resets))
$(eval $(call gz_sim_test,ifetch_soak_slow_5_ftq16,$(IFETCH_TB),tb_ifetch,5,-G FtqSize=16 +test=ifetch_soak +seed=5 +cycles=20000 +slow +errors +snoops))
$(eval $(call gz_sim_test,ifetch_soak_split_error_9_ftq16,$(IFETCH_TB),tb_ifetch,9,-G FtqSize=16 +test=ifetch_soak +seed=9 +cycles=20000 +errors +split_errors +snoops))
$(eval $(call gz_sim_test,ifetch_soak_deferred_6_ftq16,$(IFETCH_TB),tb_ifetch,6,-G FtqSize=16 +test=ifetch_soak +seed=6 +cycles=20000 +deferred +uopc))
$(eval $(call gz_sim_test,ifetch_soak_deferred_snoop_7_ftq16,$(IFETCH_TB),tb_ifetch,7,-G FtqSize=16 +test=ifetch_soak +seed=7 +cycles=20000 +deferred +errors +snoops +resets))
$(eval $(call gz_sim_test,ifetch_soak_deferred_toggle_8_ftq16,$(IFETCH_TB),tb_ifetch,8,-G FtqSize=16 +test=ifetch_soak +seed=8 +cycles=20000 +deferred +toggle +uopc +snoops +slow))
$(eval $(call gz_sim_test,ifetch_itlb_overlap_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_itlb_overlap +seed=1))
$(eval $(call gz_sim_test,ifetch_itlb_overlap_sv48_ftq16,$(IFETCH_TB),tb_ifetch,2,-G FtqSize=16 +test=ifetch_itlb_overlap +seed=2))
$(eval $(call gz_sim_test,ifetch_cross_page_walk_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_cross_page_walk +seed=1))
$(eval $(call gz_sim_test,ifetch_cross_page_walk_sv48_ftq16,$(IFETCH_TB),tb_ifetch,2,-G FtqSize=16 +test=ifetch_cross_page_walk +seed=2))
$(eval $(call gz_sim_test,ifetch_policy_change_pending_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_policy_change_pending +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_commit_last_beat_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_commit_last_beat +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_deferred_fill_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_deferred_fill +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_inval_after_hit_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_inval_after_hit +seed=1))
$(eval $(call gz_sim_test,ifetch_inval_at_commit_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_inval_at_commit +seed=1))
$(eval $(call gz_sim_test,ifetch_uopc_mode_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_uopc_mode +seed=1))
$(eval $(call gz_sim_test,ifetch_uopc_page_cross_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_uopc_page_cross +seed=1))
$(eval $(call gz_sim_test,ifetch_uopc_page_cross_sv48_ftq16,$(IFETCH_TB),tb_ifetch,2,-G FtqSize=16 +test=ifetch_uopc_page_cross +seed=2))
$(eval $(call gz_sim_test,ifetch_snoop_last_beat_deferred_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_snoop_last_beat +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_fill_restart_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_fill_restart +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_join_at_move_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_join_at_move +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_join_at_drop_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_join_at_drop +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_prefetch_buffered_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_prefetch_buffered +seed=1 +deferred))
$(eval $(call gz_sim_test,ifetch_error_beat_refetch_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_error_beat_refetch +seed=1))
$(eval $(call gz_sim_test,ifetch_snoop_install_start_ftq16,$(IFETCH_TB),tb_ifetch,1,-G FtqSize=16 +test=ifetch_snoop_install_start +seed=1 +deferred))
