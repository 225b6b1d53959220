// top: tb_gz_ifu
// Top-level testbench around a gate netlist of gz_ifu. The netlist and the
// cell models are given on the command line, so only the package of the RTL
// is read here.
-F ../../rtl/gz_macros_sim.f
../../rtl/gz_pkg.sv
../ref/gz_ref_decode_pkg.sv
../top/gz_tb_pkg.sv
../ref/gz_ref_model_pkg.sv
../top/gz_tb_predict_pkg.sv
../top/gz_tb_weak_pkg.sv
../top/gz_tb_review_pkg.sv
../top/gz_tb_cond_pkg.sv
../top/tb_gz_l2.sv
../top/tb_gz_walker.sv
../top/tb_gz_backend.sv
../top/tb_gz_ifu_checker.sv
../top/tb_gz_btb_probe.sv
../top/tb_gz_uopc_probe.sv
../top/tb_gz_ftq_probe.sv
../top/tb_gz_ifu.sv
tb_gz_ifu_xcheck.sv
