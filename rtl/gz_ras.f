// top: gz_ras
gz_pkg.sv
gz_ras.sv
