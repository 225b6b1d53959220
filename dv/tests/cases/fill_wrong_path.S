// =============================================================================
// fill_wrong_path.S: deferred fill with long and truncated wrong paths
// =============================================================================

// An always-taken branch that fetch predicts not taken is resolved late by
// the testbench, so the fall-through runs 24 cold lines on the wrong path.
// The branch's own line is committed and installed before the branch runs,
// so the wrong path starts within a few cycles of the branch reaching the
// back end and more than 16 of its lines are requested after that.
// A second always-taken branch sits in the middle of a line whose last
// instruction crosses into the next line, so the cut block's squashed tail
// claims a line that no committed block uses. Neither kind of line may be
// installed while DEFERRED_FILL is set.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
        .balign 64
main:
        li      a0, 0
        li      a1, 0
        j       gz_warm

        .globl  gz_wrong_branch
gz_wrong_branch:
        beq     x0, x0, gz_after_wrong

        .balign 64
        .option push
        .option norvc
        .rept   24 * 16
        addi    a0, a0, 1
        .endr
        .option pop

        .balign 64
gz_after_wrong:
        j       gz_cut_line

// -----------------------------------------------------------------------------
// Truncated block
// -----------------------------------------------------------------------------

        .balign 64
gz_cut_line:
        .option push
        .option norvc
        .rept   8
        addi    a1, a1, 1
        .endr
        beq     x0, x0, gz_cut_target
        .rept   6
        addi    a1, a1, 2
        .endr
        .option pop
        c.addi  a1, 3
        .option push
        .option norvc
        addi    a1, a1, 4
        .option pop
        .globl  gz_cut_next
gz_cut_next:
        .rept   15
        addi    a1, a1, 5
        .endr

        .balign 64
        .skip   128
gz_cut_target:
        li      t0, 8
        beq     a1, t0, 1f
        GZ_FAIL 1
1:      bnez    a0, 2f
        GZ_PASS
2:      GZ_FAIL 2

// -----------------------------------------------------------------------------
// Warm-up
// -----------------------------------------------------------------------------

// Every squashed pass through the branch before the loop is trained sends
// requests into the wrong-path lines. The loop outlasts them, so none is
// still pending when the late branch runs and its wrong path requests each
// line again.
        .balign 64
gz_warm:
        li      t1, 100
1:      addi    t1, t1, -1
        bnez    t1, 1b
        j       gz_wrong_branch
