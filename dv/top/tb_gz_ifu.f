// top: tb_gz_ifu
-F ../../rtl/gz_macros_sim.f
-F ../../rtl/gz_ifu.f
../ref/gz_ref_decode_pkg.sv
gz_tb_pkg.sv
../ref/gz_ref_model_pkg.sv
gz_tb_predict_pkg.sv
gz_tb_weak_pkg.sv
gz_tb_review_pkg.sv
gz_tb_cond_pkg.sv
tb_gz_l2.sv
tb_gz_walker.sv
tb_gz_backend.sv
tb_gz_ifu_checker.sv
tb_gz_btb_probe.sv
tb_gz_uopc_probe.sv
tb_gz_account_probe.sv
tb_gz_inclusion_probe.sv
tb_gz_ftq_probe.sv
tb_gz_kill_probe.sv
tb_gz_ret_probe.sv
tb_gz_ret_past_probe.sv
tb_gz_reuse_probe.sv
tb_gz_btb_train_probe.sv
tb_gz_lap_probe.sv
tb_gz_review_probe.sv
tb_gz_cond_probe.sv
tb_gz_rewrite_probe.sv
tb_gz_ifu.sv
