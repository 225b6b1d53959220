// top: tb_gz_ram
-F ../../rtl/gz_macros_sim.f
-F ../../rtl/gz_ram_sp.f
-F ../../rtl/gz_ram_1r1w.f
tb_gz_ram_sp_check.sv
tb_gz_ram_1r1w_check.sv
tb_gz_ram.sv
