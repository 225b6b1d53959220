# ==============================================================================
# gz_taint.sby: taint checkpoint restore at four entries and two lanes
# ==============================================================================

[tasks]
bmc
bmc_small
prove_small
cover

[options]
bmc: mode bmc
bmc: depth 8
bmc_small: mode bmc
bmc_small: depth 12
prove_small: mode prove
cover: mode cover
cover: depth 12
timeout 1800

[engines]
bmc: abc bmc3
bmc_small: abc bmc3
prove_small: abc pdr
cover: smtbmc yices

[script]
bmc: read_slang -D SYNTHESIS --top gz_taint_props gz_pkg.sv gz_taint_lanes.sv gz_taint_ckpt.sv gz_taint.sv gz_taint_model.sv gz_taint_props.sv
cover: read_slang -D SYNTHESIS --top gz_taint_props gz_pkg.sv gz_taint_lanes.sv gz_taint_ckpt.sv gz_taint.sv gz_taint_model.sv gz_taint_props.sv
bmc_small: read_slang -D SYNTHESIS -D GZ_FORMAL_TAINT_SMALL --top gz_taint_props gz_pkg.sv gz_taint_lanes.sv gz_taint_ckpt.sv gz_taint.sv gz_taint_model.sv gz_taint_props.sv
prove_small: read_slang -D SYNTHESIS -D GZ_FORMAL_TAINT_SMALL --top gz_taint_props gz_pkg.sv gz_taint_lanes.sv gz_taint_ckpt.sv gz_taint.sv gz_taint_model.sv gz_taint_props.sv
prep -top gz_taint_props
memory_map
opt -full
opt_clean -purge

[files]
../rtl/gz_pkg.sv
../rtl/gz_taint_lanes.sv
../rtl/gz_taint_ckpt.sv
../rtl/gz_taint.sv
gz_taint_model.sv
gz_taint_props.sv
