# ==============================================================================
# tests.mk: taint map unit tests
# ==============================================================================

TAINT_TB := dv/taint/tb_gz_taint.f

$(eval $(call gz_sim_test,taint_random_seed1,$(TAINT_TB),tb_gz_taint,1,+uops=20000))
$(eval $(call gz_sim_test,taint_random_seed2,$(TAINT_TB),tb_gz_taint,2,+uops=20000 +regs=4))
$(eval $(call gz_sim_test,taint_backpressure,$(TAINT_TB),tb_gz_taint,3,+uops=10000 +ready=30 +valid=95))
$(eval $(call gz_sim_test,taint_restart_heavy,$(TAINT_TB),tb_gz_taint,4,+uops=10000 +restart=150 +double=50))
$(eval $(call gz_sim_test,taint_reset,$(TAINT_TB),tb_gz_taint,5,+uops=10000 +reset=20))
$(eval $(call gz_sim_test,taint_wide_regs,$(TAINT_TB),tb_gz_taint,6,+uops=10000 +regs=32 +commit=80))
$(eval $(call gz_sim_test,taint_kill,$(TAINT_TB),tb_gz_taint,7,+uops=20000 +kill=150 +ready=60))

# restore properties of the proof, as concurrent assertions
TAINT_PROPS_TB := dv/taint/tb_gz_taint_props.f

$(eval $(call gz_sim_test,taint_props_seed1,$(TAINT_PROPS_TB),tb_gz_taint_props,1,+cycles=50000))
$(eval $(call gz_sim_test,taint_props_reset,$(TAINT_PROPS_TB),tb_gz_taint_props,2,+cycles=50000 +reset=30))

# loads replayed after a mistaint, and a second redirect of every kind that
# drops the replay before the load reaches the stage
$(eval $(call gz_sim_test,taint_replay,$(TAINT_TB),tb_gz_taint,8,+uops=20000 +restart=60 +replay=80 +second=70))
$(eval $(call gz_sim_test,taint_replay_kill,$(TAINT_TB),tb_gz_taint,9,+uops=20000 +restart=40 +replay=80 +second=50 +kill=150 +ready=60))

# the mistaint of a load into x0, whose replay keeps x0 clean and its own
# taint set
$(eval $(call gz_sim_test,taint_mistaint_x0,$(TAINT_TB),tb_gz_taint,10,+uops=20000 +restart=60 +replay=80 +x0=50))

# a mistaint in the youngest entry of a full FTQ, whose replay opens the
# oldest entry once the head frees it
$(eval $(call gz_sim_test,taint_mistaint_full,$(TAINT_TB),tb_gz_taint,11,+uops=20000 +restart=40 +replay=80 +full=50 +commit=10))
