# ==============================================================================
# gz_ftq.sby: FTQ ordering proofs at four entries
# ==============================================================================

[tasks]
prove
cover
restart_wide
commit_wide

[options]
prove: mode prove
cover: mode cover
cover: depth 20
restart_wide: mode bmc
restart_wide: depth 16
restart_wide: expect fail
commit_wide: mode bmc
commit_wide: depth 16
commit_wide: expect fail
timeout 900

[engines]
prove: abc pdr
cover: smtbmc yices
restart_wide: smtbmc yices
commit_wide: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS --top gz_ftq_props gz_pkg.sv gz_ftq.sv gz_ftq_model.sv gz_ftq_props.sv
cover: read_slang -D SYNTHESIS --top gz_ftq_props gz_pkg.sv gz_ftq.sv gz_ftq_model.sv gz_ftq_props.sv
restart_wide: read_slang -D SYNTHESIS -D GZ_FORMAL_RESTART_WIDE --top gz_ftq_props gz_pkg.sv gz_ftq.sv gz_ftq_model.sv gz_ftq_props.sv
commit_wide: read_slang -D SYNTHESIS -D GZ_FORMAL_COMMIT_WIDE --top gz_ftq_props gz_pkg.sv gz_ftq.sv gz_ftq_model.sv gz_ftq_props.sv
prep -top gz_ftq_props
memory_map
opt -full
opt_clean -purge

[files]
../rtl/gz_pkg.sv
../rtl/gz_ftq.sv
gz_ftq_model.sv
gz_ftq_props.sv
