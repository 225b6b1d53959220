// top: tb_gz_tage
-F ../../rtl/gz_macros_sim.f
-F ../../rtl/gz_tage.f
tb_gz_tage.sv
