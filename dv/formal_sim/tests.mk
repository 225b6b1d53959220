# ==============================================================================
# tests.mk: FTQ proof properties in simulation
# ==============================================================================

FORMAL_SIM_TB := dv/formal_sim/tb_gz_ftq_props.f

$(eval $(call gz_sim_test,formal_sim_ftq_seed1,$(FORMAL_SIM_TB),tb_gz_ftq_props,1,))
$(eval $(call gz_sim_test,formal_sim_ftq_seed2,$(FORMAL_SIM_TB),tb_gz_ftq_props,2,))
$(eval $(call gz_sim_test,formal_sim_ftq_slow_commit,$(FORMAL_SIM_TB),tb_gz_ftq_props,3,+commit=10 +restart=10))
$(eval $(call gz_sim_test,formal_sim_ftq_reset,$(FORMAL_SIM_TB),tb_gz_ftq_props,4,+reset=1))
