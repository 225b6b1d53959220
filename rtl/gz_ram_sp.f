// top: gz_ram_sp
gz_ram_sp_macro.sv
gz_ram_sp.sv
