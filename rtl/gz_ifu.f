// top: gz_ifu
gz_pkg.sv
gz_ram_sp_macro.sv
gz_ram_sp.sv
gz_ram_1r1w_macro.sv
gz_ram_1r1w.sv
gz_btb_ind.sv
gz_btb.sv
gz_tage_base.sv
gz_tage_hist.sv
gz_tage_useful.sv
gz_tage.sv
gz_ras.sv
gz_nextpc_pkg.sv
gz_redirect_arb.sv
gz_ftq.sv
gz_ubtb.sv
gz_nextpc_p2.sv
gz_nextpc_train.sv
gz_nextpc_stage.sv
gz_nextpc_restart.sv
gz_nextpc_ftq.sv
gz_nextpc_p0.sv
gz_nextpc.sv
gz_itlb.sv
gz_icache_tags.sv
gz_icache_data.sv
gz_fill_buffer.sv
gz_imiss.sv
gz_ifetch_queue.sv
gz_ifetch_select.sv
gz_ifetch_hit.sv
gz_ifetch.sv
gz_align_pkg.sv
gz_align_boundary.sv
gz_align_pick.sv
gz_align.sv
gz_dec_pkg.sv
gz_dec_rvc.sv
gz_dec_lane.sv
gz_dec_fuse.sv
gz_dec.sv
gz_uopc_pkg.sv
gz_uopc_build.sv
gz_uopc_lookup.sv
gz_uopc_store.sv
gz_uopc_join.sv
gz_uopc_corr.sv
gz_uopc_steer.sv
gz_uopc_queue.sv
gz_uopc.sv
gz_merge.sv
gz_taint_lanes.sv
gz_taint_ckpt.sv
gz_taint.sv
gz_guard.sv
gz_uq_csr.sv
gz_uq.sv
gz_ifu.sv
