# ==============================================================================
# tests.mk: gz_tage unit tests
# ==============================================================================

TAGE_TB := dv/tage/tb_gz_tage.f

$(eval $(call gz_sim_test,tage_hist_1,$(TAGE_TB),tb_gz_tage,1,+test=hist +seed=1 +cycles=20000))
$(eval $(call gz_sim_test,tage_hist_reset_2,$(TAGE_TB),tb_gz_tage,2,+test=hist +seed=2 +cycles=30000 +resets))
$(eval $(call gz_sim_test,tage_loop_3,$(TAGE_TB),tb_gz_tage,3,+test=loop +seed=3 +cycles=30000))
$(eval $(call gz_sim_test,tage_corr_4,$(TAGE_TB),tb_gz_tage,4,+test=corr +seed=4 +cycles=30000))
$(eval $(call gz_sim_test,tage_corr_reset_5,$(TAGE_TB),tb_gz_tage,5,+test=corr +seed=5 +cycles=40000 +resets))
$(eval $(call gz_sim_test,tage_noise_6,$(TAGE_TB),tb_gz_tage,6,+test=noise +seed=6 +cycles=40000 +btb_miss=5))
$(eval $(call gz_sim_test,tage_noise_reset_7,$(TAGE_TB),tb_gz_tage,7,+test=noise +seed=7 +cycles=40000 +resets +btb_miss=5))
$(eval $(call gz_sim_test,tage_useful_8,$(TAGE_TB),tb_gz_tage,8,+test=useful +seed=8 +cycles=30000))
$(eval $(call gz_sim_test,tage_sweep_busy_9,$(TAGE_TB),tb_gz_tage,9,+test=useful +seed=9 +cycles=30000 +busy))
$(eval $(call gz_sim_test,tage_region_10,$(TAGE_TB),tb_gz_tage,10,+test=region +seed=10 +cycles=20000))
$(eval $(call gz_sim_test,tage_region_reset_11,$(TAGE_TB),tb_gz_tage,11,+test=region +seed=11 +cycles=30000 +resets))
$(eval $(call gz_sim_test,tage_sweep_steady_12,$(TAGE_TB),tb_gz_tage,12,+test=steady +seed=12 +cycles=6000 +busy))
$(eval $(call gz_sim_test,tage_sweep_churn_13,$(TAGE_TB),tb_gz_tage,13,+test=churn +seed=13 +cycles=20000 +busy))

# slot 1 without an outcome, with the first conditional missing from some
# answers, on lines that are learned again
$(eval $(call gz_sim_test,tage_rank_14,$(TAGE_TB),tb_gz_tage,14,+test=rank +seed=14 +cycles=64000 +btb_miss=20))
