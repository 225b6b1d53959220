// top: gz_nextpc
gz_pkg.sv
gz_nextpc_pkg.sv
gz_redirect_arb.sv
gz_ftq.sv
gz_ubtb.sv
gz_nextpc_p2.sv
gz_nextpc_train.sv
gz_nextpc_stage.sv
gz_nextpc_restart.sv
gz_nextpc_ftq.sv
gz_nextpc_p0.sv
gz_nextpc.sv
