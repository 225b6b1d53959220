// top: gz_uq
gz_pkg.sv
gz_uq_csr.sv
gz_uq.sv
