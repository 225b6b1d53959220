// top: gz_merge
gz_pkg.sv
gz_uopc_pkg.sv
gz_merge.sv
