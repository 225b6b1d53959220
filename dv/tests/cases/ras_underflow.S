// =============================================================================
// ras_underflow.S: returns with no call, then a longjmp-like unwind
// =============================================================================

// Before any call the return stacks are empty, and eight returns through a
// hand-set ra each stall until they resolve. The loop repeats them once the
// BTB knows them. A longjmp-like sequence then leaves stale entries, and a
// loop of plain calls shows that return prediction still works.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s8, 5
empty_loop:
        la      ra, empty_1
        j       gz_empty_start

        .balign 64
gz_empty_start:
        ret
        .balign 64
empty_1:
        addi    s2, s2, 1
        la      ra, empty_2
        ret
empty_2:
        la      ra, empty_3
        c.jr    ra
        .balign 32
empty_3:
        addi    s2, s2, 1
        la      ra, empty_4
        ret
        .balign 64
        .skip   60
empty_4:
        la      t0, empty_5
        jalr    x0, 0(t0)
empty_5:
        la      t0, empty_6
        mv      ra, t0
        ret
empty_6:
        addi    s2, s2, 1
        la      x5, empty_7
        jalr    x0, 0(x5)
        .balign 64
empty_7:
        la      ra, empty_8
        ret
gz_empty_end:
empty_8:
        addi    s8, s8, -1
        bnez    s8, empty_loop

        // longjmp: the inner call never returns
        li      s3, 4
unwind_loop:
        mv      s4, sp
        call    unwind_outer
unwind_resume:
        addi    s3, s3, -1
        bnez    s3, unwind_loop

        // returns through stale entries, then a plain call
        la      ra, stale_1
        ret
stale_1:
        la      ra, stale_2
        ret
stale_2:
        li      s8, 8
leaf_loop:
        call    leaf
        addi    s8, s8, -1
        bnez    s8, leaf_loop

        li      t0, 15
        bne     s2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

unwind_outer:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        call    unwind_inner
        j       fail
unwind_inner:
        mv      sp, s4
        la      t0, unwind_resume
        jr      t0

leaf:
        c.addi  a1, 1
        ret
