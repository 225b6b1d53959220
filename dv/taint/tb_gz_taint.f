// top: tb_gz_taint
-F ../../rtl/gz_taint.f
tb_gz_taint.sv
