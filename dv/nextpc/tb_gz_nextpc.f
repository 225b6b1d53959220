// top: tb_gz_nextpc
-F ../../rtl/gz_nextpc.f
tb_gz_nextpc.sv
