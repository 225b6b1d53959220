# ==============================================================================
# tests.mk: micro-op queue and policy CSR unit tests
# ==============================================================================

UQ_TB := dv/uq/tb_gz_uq.f

$(eval $(call gz_sim_test,uq_random_seed1,$(UQ_TB),tb_gz_uq,1,+test=random))
$(eval $(call gz_sim_test,uq_random_seed2,$(UQ_TB),tb_gz_uq,2,+test=random +lanes=8))
$(eval $(call gz_sim_test,uq_stream_4,$(UQ_TB),tb_gz_uq,1,+test=stream +lanes=4))
$(eval $(call gz_sim_test,uq_stream_8,$(UQ_TB),tb_gz_uq,1,+test=stream +lanes=8))
$(eval $(call gz_sim_test,uq_backpressure,$(UQ_TB),tb_gz_uq,3,+test=backpressure +lanes=8))
$(eval $(call gz_sim_test,uq_reset,$(UQ_TB),tb_gz_uq,4,+test=reset))

# a trap held for a cycle with a full output register and the back end ready
$(eval $(call gz_sim_test,uq_trap_hold,$(UQ_TB),tb_gz_uq,5,+test=trap_hold +lanes=8))
