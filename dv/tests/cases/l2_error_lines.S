// =============================================================================
// l2_error_lines.S: lines fetched on a wrong path or by prefetch
// =============================================================================

// The lines from gz_err_start to gz_err_end are first reached only by the
// wrong path of a cold forward branch that is taken, and later run on the
// correct path. The lines from gz_prefetch_start to gz_prefetch_end are run
// straight through, so each is asked for by a next-line prefetch before its
// demand fetch. The testbench answers the first L2 request of each such line
// with error set. An errored line must never be installed, so the correct
// path refetches it and sees no fault, as the trace expects.

#include "gz_test.h"

        .text
        .globl  main
main:
        li      s2, 0
        li      t0, 1
        bnez    t0, far

        .balign 64
        .globl  gz_err_start
gz_err_start:
        .rept   48
        addi    s2, s2, 1
        .endr
        j       prefetch_run
        .balign 64
        .globl  gz_err_end
gz_err_end:

far:
        li      t1, 3
        mul     t1, t1, t1
        j       gz_err_start

        .balign 64
prefetch_run:
        nop
        .balign 64
        .globl  gz_prefetch_start
gz_prefetch_start:
        .rept   96
        addi    s2, s2, 1
        .endr
        .balign 64
        .globl  gz_prefetch_end
gz_prefetch_end:
        li      t0, 48 + 96
        beq     s2, t0, 1f
        GZ_FAIL 1
1:      GZ_PASS
