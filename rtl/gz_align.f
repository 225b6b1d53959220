// top: gz_align
gz_pkg.sv
gz_align_pkg.sv
gz_align_boundary.sv
gz_align_pick.sv
gz_align.sv
