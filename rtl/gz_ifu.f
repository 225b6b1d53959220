// top: gz_ifu
gz_pkg.sv
gz_ram_sp_macro.sv
gz_ram_sp.sv
gz_ram_1r1w_macro.sv
gz_ram_1r1w.sv
gz_redirect_arb.sv
gz_ftq.sv
gz_nextpc.sv
gz_itlb.sv
gz_icache_tags.sv
gz_icache_data.sv
gz_imiss.sv
gz_ifetch_queue.sv
gz_ifetch.sv
gz_align_pkg.sv
gz_align_boundary.sv
gz_align_pick.sv
gz_align.sv
gz_dec_rvc.sv
gz_dec_lane.sv
gz_dec_fuse.sv
gz_dec.sv
gz_merge.sv
gz_taint.sv
gz_guard.sv
gz_uq_csr.sv
gz_uq.sv
gz_ifu.sv
