// top: gz_uopc
gz_pkg.sv
gz_uopc_pkg.sv
gz_ram_sp_macro.sv
gz_ram_sp.sv
gz_ram_1r1w_macro.sv
gz_ram_1r1w.sv
gz_uopc_build.sv
gz_uopc_lookup.sv
gz_uopc_store.sv
gz_uopc_join.sv
gz_uopc_corr.sv
gz_uopc_steer.sv
gz_uopc_queue.sv
gz_uopc.sv
