// top: gz_nextpc
gz_pkg.sv
gz_redirect_arb.sv
gz_ftq.sv
gz_nextpc.sv
