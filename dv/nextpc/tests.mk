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
$(eval $(call gz_sim_test,nextpc_soak_seed1,$(NEXTPC_TB),tb_gz_nextpc,1,+test=soak))
$(eval $(call gz_sim_test,nextpc_soak_seed2,$(NEXTPC_TB),tb_gz_nextpc,2,+test=soak))
$(eval $(call gz_sim_test,nextpc_soak_seed3,$(NEXTPC_TB),tb_gz_nextpc,3,+test=soak))
$(eval $(call gz_sim_test,nextpc_soak_slow_commit,$(NEXTPC_TB),tb_gz_nextpc,4,+test=soak +commit=6))
