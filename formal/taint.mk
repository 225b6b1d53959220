# ==============================================================================
# taint.mk: taint checkpoint restore proofs
# ==============================================================================

# The full size is four FTQ entries, two lanes, four registers a file and four
# offsets a block. The small tasks keep two registers and two offsets, which
# lets the bounded check go deeper.
FORMAL_JOBS += taint_bmc taint_bmc_small taint_prove_small taint_cover

formal_sby_taint_bmc         := gz_taint.sby bmc
formal_sby_taint_bmc_small   := gz_taint.sby bmc_small
formal_sby_taint_prove_small := gz_taint.sby prove_small
formal_sby_taint_cover       := gz_taint.sby cover
