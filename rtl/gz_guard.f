// top: gz_guard
gz_pkg.sv
gz_guard.sv
