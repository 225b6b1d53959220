// top: tb_gz_uopc_lookup
../../rtl/gz_pkg.sv
../../rtl/gz_uopc_pkg.sv
../../rtl/gz_uopc_lookup.sv
tb_gz_uopc_lookup.sv
