// =============================================================================
// uopc_empty_ret.S: cached line with a return inside, hit on an empty stack
// =============================================================================

// The body is one 64-byte line of 32-bit instructions with a return at its
// third instruction, whose link is the instruction behind it. Each pass first
// flushes the predictors and runs the body below a call, so the return stack
// holds a link, the BTB does not know the return and the return falls
// through without a mispredict: decode builds both regions of the line with
// the return inside, once the I-cache holds them. The predictors are then
// flushed again and two domain writes empty the return stack.
// The body is entered again by a jump, on the empty stack, in the domain
// that built its lines, and its block hits in the micro-op cache. The return
// must stop fetch there, with pred_taken set and its own PC as pred_target.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s7, 1
        li      s8, 24
        li      a1, 0
        li      a2, 0
        GZ_POLICY_WRITE GZ_DOMAIN, s7

pass_loop:
        GZ_POLICY_WRITEI GZ_FLUSH, 2
        call    warm

        // lets training of the body's blocks finish before the flush
        li      t1, 32
1:
        addi    t1, t1, -1
        bnez    t1, 1b
        GZ_POLICY_WRITEI GZ_FLUSH, 2
        li      t1, 2
        GZ_POLICY_WRITE GZ_DOMAIN, t1
        GZ_POLICY_WRITE GZ_DOMAIN, s7

        // empty pass
        la      ra, body_next
        la      s2, empty_back
        j       body
empty_back:
        addi    s8, s8, -1
        bnez    s8, pass_loop

        // each body run adds 2 to a1 and 12 to a2, in 48 runs
        li      t0, 96
        bne     a1, t0, fail
        li      t0, 576
        bne     a2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        // The link of the call stays on the return stack, because the
        // return of the body falls through unpredicted, and the model pops
        // it there. warm goes back by an indirect jump, so neither pops it
        // again, and the domain writes empty the stack.
        .balign 64
warm:
        mv      s1, ra
        la      ra, body_next
        la      s2, warm_back
        j       body
warm_back:
        jr      s1

        .balign 64
        .option push
        .option norvc
body:
        addi    a1, a1, 1
        addi    a1, a1, 1
        ret
body_next:
        .rept   12
        addi    a2, a2, 1
        .endr
        jr      s2
        .option pop
