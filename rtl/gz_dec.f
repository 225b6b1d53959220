// top: gz_dec
gz_pkg.sv
gz_dec_pkg.sv
gz_dec_rvc.sv
gz_dec_lane.sv
gz_dec_fuse.sv
gz_dec.sv
