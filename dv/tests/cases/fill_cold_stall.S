// =============================================================================
// fill_cold_stall.S: cold code behind a commit stall with deferred fill
// =============================================================================

// The testbench holds commit for 40 cycles at gz_cold_start, while fetch runs
// ahead through 28 cold lines, more than the 16 lines that the fill buffer
// holds. Every line must still reach decode and be installed only after its
// block commits.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      a0, 0
        .balign 64
        .globl  gz_cold_start
gz_cold_start:
        .option push
        .option norvc
        .rept   28 * 16
        addi    a0, a0, 1
        .endr
        .option pop
        li      t0, 28 * 16
        beq     a0, t0, 1f
        GZ_FAIL 1
1:      GZ_PASS
