// top: tb_gz_ref_decode
../../rtl/gz_pkg.sv
gz_ref_decode_pkg.sv
tb_gz_ref_decode.sv
