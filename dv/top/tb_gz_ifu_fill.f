// top: tb_gz_ifu
-F tb_gz_ifu.f
tb_gz_fill_probe.sv
tb_gz_train_probe.sv
