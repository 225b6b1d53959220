// top: tb_gz_ifu
-F tb_gz_ifu.f
tb_gz_weak_probe.sv
