// top: tb_gz_merge
../../rtl/gz_pkg.sv
../../rtl/gz_uopc_pkg.sv
../../rtl/gz_merge.sv
tb_gz_merge.sv
