// top: gz_btb
gz_pkg.sv
gz_ram_sp_macro.sv
gz_ram_sp.sv
gz_ram_1r1w_macro.sv
gz_ram_1r1w.sv
gz_btb_ind.sv
gz_btb.sv
