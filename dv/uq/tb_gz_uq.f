// top: tb_gz_uq
-F ../../rtl/gz_uq.f
tb_gz_uq.sv
