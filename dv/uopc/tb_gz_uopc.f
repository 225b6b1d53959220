// top: tb_gz_uopc
-F ../../rtl/gz_macros_sim.f
-F ../../rtl/gz_uopc.f
../../rtl/gz_merge.sv
tb_gz_uopc.sv
