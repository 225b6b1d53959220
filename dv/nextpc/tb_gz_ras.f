// top: tb_gz_ras
-F ../../rtl/gz_ras.f
tb_gz_ras.sv
