# ==============================================================================
# tests.mk: decode stage tests
# ==============================================================================

$(eval $(call gz_sim_test,dec_rvc_sweep,dv/dec/tb_gz_dec.f,tb_gz_dec,11,+test=rvc_sweep))
$(eval $(call gz_sim_test,dec_random,dv/dec/tb_gz_dec.f,tb_gz_dec,12,+test=random +groups=40000))
$(eval $(call gz_sim_test,dec_random_stall,dv/dec/tb_gz_dec.f,tb_gz_dec,13,+test=random +groups=60000 +ready_pct=30 +flush_pct=5))
$(eval $(call gz_sim_test,dec_fusion,dv/dec/tb_gz_dec.f,tb_gz_dec,14,+test=fusion +groups=20000))
$(eval $(call gz_sim_test,dec_kill,dv/dec/tb_gz_dec.f,tb_gz_dec,15,+test=random +groups=40000 +ready_pct=50 +kill_pct=10))
