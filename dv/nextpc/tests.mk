# ==============================================================================
# tests.mk: next-PC unit tests
# ==============================================================================

NEXTPC_TB := dv/nextpc/tb_gz_nextpc.f

$(eval $(call gz_sim_test,nextpc_dr2_full_ftq_redirect,$(NEXTPC_TB),tb_gz_nextpc,1,+test=dr2_full_ftq_redirect))
$(eval $(call gz_sim_test,nextpc_two_lane_mispredict,$(NEXTPC_TB),tb_gz_nextpc,1,+test=two_lane_mispredict))
$(eval $(call gz_sim_test,nextpc_mistaint_vs_mispredict,$(NEXTPC_TB),tb_gz_nextpc,1,+test=mistaint_vs_mispredict))
$(eval $(call gz_sim_test,nextpc_redirect_commit_same_cycle,$(NEXTPC_TB),tb_gz_nextpc,1,+test=redirect_commit_same_cycle))
$(eval $(call gz_sim_test,nextpc_trap_first_cycle,$(NEXTPC_TB),tb_gz_nextpc,1,+test=trap_first_cycle))
$(eval $(call gz_sim_test,nextpc_reset_mid_traffic,$(NEXTPC_TB),tb_gz_nextpc,1,+test=reset_mid_traffic))

# a trap at a younger position and then a redirect at an older one, which
# reports the privilege of its own entry as the previous one, and a
# surviving interrupt after a return or a younger trap, which reports that of
# the path after its position
$(eval $(call gz_sim_test,nextpc_older_after_trap,$(NEXTPC_TB),tb_gz_nextpc,5,+test=older_after_trap))
$(eval $(call gz_sim_test,nextpc_interrupt_after_return,$(NEXTPC_TB),tb_gz_nextpc,6,+test=interrupt_after_return))

# the fetch unit reports a copy of the head block while commit runs ahead, and
# the FTQ head waits 16 entries past it until the copy goes
$(eval $(call gz_sim_test,nextpc_lap_hold,$(NEXTPC_TB),tb_gz_nextpc,1,+test=lap_hold))
$(eval $(call gz_sim_test,nextpc_soak_seed1,$(NEXTPC_TB),tb_gz_nextpc,1,+test=soak))
$(eval $(call gz_sim_test,nextpc_soak_seed2,$(NEXTPC_TB),tb_gz_nextpc,2,+test=soak))
$(eval $(call gz_sim_test,nextpc_soak_seed3,$(NEXTPC_TB),tb_gz_nextpc,3,+test=soak))
$(eval $(call gz_sim_test,nextpc_soak_slow_commit,$(NEXTPC_TB),tb_gz_nextpc,4,+test=soak +commit=6))

NEXTPC_PRED_TB := dv/nextpc/tb_gz_nextpc_pred.f

$(eval $(call gz_sim_test,nextpc_override,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,1,+test=override))
$(eval $(call gz_sim_test,nextpc_ras_overflow_trap,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,1,+test=ras_overflow_trap))
$(eval $(call gz_sim_test,nextpc_underflow_stall,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,1,+test=underflow_stall))
$(eval $(call gz_sim_test,nextpc_domain_switch,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,1,+test=domain_switch))
$(eval $(call gz_sim_test,nextpc_ubtb_wrong_path,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,1,+test=ubtb_wrong_path))
$(eval $(call gz_sim_test,nextpc_rewind,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,2,+test=rewind +slow_train +lpad=15))
$(eval $(call gz_sim_test,nextpc_keep_first_block,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,3,+test=keep_first_block))
$(eval $(call gz_sim_test,nextpc_tage_sweep,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,4,+test=override +ready_delay=60 +lpad=10))
$(eval $(call gz_sim_test,nextpc_pred_reset_mid_traffic,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,5,+test=reset_mid_traffic))
$(eval $(call gz_sim_test,nextpc_p2_rules,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,6,+test=p2_rules))
$(eval $(call gz_sim_test,nextpc_pred_soak_seed1,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,13,+test=soak +lpad=3 +commit=40))
$(eval $(call gz_sim_test,nextpc_pred_soak_seed2,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,12,+test=soak +slow_train))

# an aligner correction one cycle after a micro-op cache correction of the
# block behind it
$(eval $(call gz_sim_test,nextpc_corr_pair,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,14,+test=corr_pair +pair=50))

# BTB answers that lose a bank to training, which must never override
$(eval $(call gz_sim_test,nextpc_lost_bank_seed1,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,18,+test=soak +lost=10))
$(eval $(call gz_sim_test,nextpc_lost_bank_seed2,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,16,+test=soak +lost=20 +slow_train))

# return stack against its model, with clears and repairs in adjacent cycles
RAS_TB := dv/nextpc/tb_gz_ras.f

$(eval $(call gz_sim_test,ras_clear_repair_seed1,$(RAS_TB),tb_gz_ras,1,))
$(eval $(call gz_sim_test,ras_clear_repair_seed2,$(RAS_TB),tb_gz_ras,2,))

# mispredicts and corrections of older blocks in the cycle of a cut
$(eval $(call gz_sim_test,nextpc_cut_collide,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,7,+test=cut_collide))

# branches resolved to a wrong outcome and then removed by an interrupt train
# nothing, and those an interrupt keeps still train
$(eval $(call gz_sim_test,nextpc_trap_flip,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,19,+test=trap_flip))

# blocks older than a flushing domain switch that commit after its flush
$(eval $(call gz_sim_test,nextpc_switch_train,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,20,+test=switch_train +commit=10))
$(eval $(call gz_sim_test,nextpc_switch_train_keep,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,21,+test=switch_train +commit=10 +keep +slow_train))

# BTB writes of a block corrected at a conditional or at an instruction
# without a branch, and of a conditional resolved taken at the block end
$(eval $(call gz_sim_test,nextpc_train_cond_tail,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,1,+test=train +case=cond_tail))
$(eval $(call gz_sim_test,nextpc_train_rvc_cond,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,1,+test=train +case=rvc_cond))
$(eval $(call gz_sim_test,nextpc_train_none_tail,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,1,+test=train +case=none_tail))
$(eval $(call gz_sim_test,nextpc_train_cond_unnamed,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,1,+test=train +case=cond_unnamed))
$(eval $(call gz_sim_test,nextpc_train_res_target,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,1,+test=train +case=res_target))
$(eval $(call gz_sim_test,nextpc_train_res_not_taken,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,1,+test=train +case=res_not_taken))
$(eval $(call gz_sim_test,nextpc_train_cond_last_slot,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,1,+test=train +case=cond_last_slot))
$(eval $(call gz_sim_test,nextpc_train_cross,$(NEXTPC_PRED_TB),tb_gz_nextpc_pred,1,+test=train +case=cross))
