// top: tb_gz_guard
-F ../../rtl/gz_guard.f
tb_gz_guard.sv
