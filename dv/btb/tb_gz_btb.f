// top: tb_gz_btb
-F ../../rtl/gz_macros_sim.f
-F ../../rtl/gz_btb.f
tb_gz_btb.sv
