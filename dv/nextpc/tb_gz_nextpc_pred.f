// top: tb_gz_nextpc_pred
-F ../../rtl/gz_nextpc.f
../../rtl/gz_ras.sv
tb_gz_pred_stub.sv
tb_gz_nextpc_pred.sv
