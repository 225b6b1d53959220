// top: tb_gz_nextpc
-F ../../rtl/gz_nextpc.f
../../rtl/gz_ras.sv
tb_gz_pred_stub.sv
tb_gz_nextpc.sv
