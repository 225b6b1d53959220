// top: tb_gz_ifu
-F tb_gz_ifu.f
tb_gz_block_probe.sv
