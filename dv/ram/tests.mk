# ==============================================================================
# tests.mk: RAM wrapper tests
# ==============================================================================

$(eval $(call gz_sim_test,ram_seed1,dv/ram/tb_gz_ram.f,tb_gz_ram,1,))
$(eval $(call gz_sim_test,ram_seed2,dv/ram/tb_gz_ram.f,tb_gz_ram,2,))
$(eval $(call gz_sim_test,ram_seed3,dv/ram/tb_gz_ram.f,tb_gz_ram,3,))
