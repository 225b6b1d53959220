# ==============================================================================
# tests.mk: gz_btb unit tests
# ==============================================================================

BTB_TB := dv/btb/tb_gz_btb.f

$(eval $(call gz_sim_test,btb_random_1,$(BTB_TB),tb_gz_btb,1,+test=random +seed=1 +cycles=20000))
$(eval $(call gz_sim_test,btb_overflow_flush_2,$(BTB_TB),tb_gz_btb,2,+test=random +seed=2 +cycles=20000 +overflow +flushes))
$(eval $(call gz_sim_test,btb_overflow_reset_3,$(BTB_TB),tb_gz_btb,3,+test=random +seed=3 +cycles=30000 +overflow +flushes +resets))
$(eval $(call gz_sim_test,btb_ind_4,$(BTB_TB),tb_gz_btb,4,+test=ind +seed=4 +cycles=20000 +flushes))
$(eval $(call gz_sim_test,btb_ind_reset_5,$(BTB_TB),tb_gz_btb,5,+test=ind +seed=5 +cycles=30000 +flushes +resets))
