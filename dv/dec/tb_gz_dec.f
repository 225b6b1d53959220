// top: tb_gz_dec
-F ../../rtl/gz_dec.f
../ref/gz_ref_decode_pkg.sv
tb_gz_dec.sv
