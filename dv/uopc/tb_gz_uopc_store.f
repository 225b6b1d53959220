// top: tb_gz_uopc_store
-F ../../rtl/gz_macros_sim.f
../../rtl/gz_pkg.sv
../../rtl/gz_uopc_pkg.sv
../../rtl/gz_ram_sp_macro.sv
../../rtl/gz_ram_sp.sv
../../rtl/gz_ram_1r1w_macro.sv
../../rtl/gz_ram_1r1w.sv
../../rtl/gz_uopc_store.sv
tb_gz_uopc_store.sv
