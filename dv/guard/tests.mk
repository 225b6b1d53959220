# ==============================================================================
# tests.mk: fence guard unit tests
# ==============================================================================

GUARD_TB := dv/guard/tb_gz_guard.f

$(eval $(call gz_sim_test,guard_random,$(GUARD_TB),tb_gz_guard,21,+test=random +groups=20000))
$(eval $(call gz_sim_test,guard_fences,$(GUARD_TB),tb_gz_guard,22,+test=fences +groups=20000 +taint_pct=60 +load_pct=50 +full_pct=90 +lpad_pct=0 +lpad_hit_pct=0 +gap_pct=0 +policy_permille=50))
$(eval $(call gz_sim_test,guard_lpad,$(GUARD_TB),tb_gz_guard,23,+test=lpad +groups=20000 +jump_pct=40 +lpad_hit_pct=40 +gap_pct=50 +resolve_pct=30))
$(eval $(call gz_sim_test,guard_backpressure,$(GUARD_TB),tb_gz_guard,24,+test=backpressure +groups=15000 +ready_pct=30 +idle_pct=0 +full_pct=80))
$(eval $(call gz_sim_test,guard_reset,$(GUARD_TB),tb_gz_guard,25,+test=reset +groups=15000 +reset_permille=3))
