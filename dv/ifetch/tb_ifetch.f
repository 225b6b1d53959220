// top: tb_ifetch
-F ../../rtl/gz_macros_sim.f
-F ../../rtl/gz_ifetch.f
ifetch_mem_pkg.sv
ifetch_l2_model.sv
ifetch_walk_model.sv
tb_ifetch.sv
