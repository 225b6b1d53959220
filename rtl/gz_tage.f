// top: gz_tage
gz_pkg.sv
gz_ram_1r1w_macro.sv
gz_ram_1r1w.sv
gz_tage_base.sv
gz_tage_hist.sv
gz_tage_useful.sv
gz_tage.sv
