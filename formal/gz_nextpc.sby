# ==============================================================================
# gz_nextpc.sby: FTQ port handshakes of gz_nextpc at four entries
# ==============================================================================

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top gz_nextpc_props gz_pkg.sv gz_nextpc_pkg.sv gz_redirect_arb.sv gz_ftq.sv gz_ubtb.sv gz_nextpc_p2.sv gz_nextpc_train.sv gz_nextpc_stage.sv gz_nextpc_restart.sv gz_nextpc_ftq.sv gz_nextpc_p0.sv gz_nextpc.sv gz_nextpc_props.sv
prep -top gz_nextpc_props
memory_map
opt -full
opt_clean -purge

[files]
../rtl/gz_pkg.sv
../rtl/gz_nextpc_pkg.sv
../rtl/gz_redirect_arb.sv
../rtl/gz_ftq.sv
../rtl/gz_ubtb.sv
../rtl/gz_nextpc_p2.sv
../rtl/gz_nextpc_train.sv
../rtl/gz_nextpc_stage.sv
../rtl/gz_nextpc_restart.sv
../rtl/gz_nextpc_ftq.sv
../rtl/gz_nextpc_p0.sv
../rtl/gz_nextpc.sv
gz_nextpc_props.sv
