// top: gz_ram_1r1w
gz_ram_1r1w_macro.sv
gz_ram_1r1w.sv
