// top: gz_taint
gz_pkg.sv
gz_taint_lanes.sv
gz_taint_ckpt.sv
gz_taint.sv
