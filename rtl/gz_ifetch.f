// top: gz_ifetch
gz_pkg.sv
gz_ram_sp_macro.sv
gz_ram_sp.sv
gz_itlb.sv
gz_icache_tags.sv
gz_icache_data.sv
gz_fill_buffer.sv
gz_imiss.sv
gz_ifetch_queue.sv
gz_ifetch_select.sv
gz_ifetch_hit.sv
gz_ifetch.sv
