// top: tb_gz_align
-F ../../rtl/gz_align.f
tb_gz_align.sv
