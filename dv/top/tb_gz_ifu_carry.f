// top: tb_gz_ifu
-F tb_gz_ifu_weak.f
tb_gz_carry_probe.sv
