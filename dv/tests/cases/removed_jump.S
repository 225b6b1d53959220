// =============================================================================
// removed_jump.S: M-mode loop through an indirect jump with one target
// =============================================================================

// Each of the 48 passes of an M-mode loop reaches the jalr x0, 0(a5) at
// gz_jump after two older instructions of its fetch block, and the jump
// always goes to gz_target_t0. No committed jump reaches gz_target_t1. The
// back end resolves the first instance of the jump in every pass to
// gz_target_t1 and removes it with an interrupt into gz_removal_handler,
// whose mret returns to the jump (+removed_jump). The ISA simulator never
// runs that handler.

#include "gz_test.h"

#define PASSES 48

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s3, PASSES
        li      s6, 0
        j       gz_loop

        .balign 64
gz_loop:
        la      a5, gz_target_t0
        addi    s2, s2, 1
        addi    s4, s4, 3
        .globl  gz_jump
gz_jump:
        jalr    x0, 0(a5)

        .balign 64
        .globl  gz_target_t0
gz_target_t0:
        addi    s3, s3, -1
        bnez    s3, gz_loop
        li      t0, PASSES
        bne     s2, t0, 1f
        bnez    s6, 1f
        GZ_PASS
1:      GZ_FAIL 1

        .balign 64
        .globl  gz_target_t1
gz_target_t1:
        addi    s6, s6, 1
        addi    s6, s6, 2
        j       gz_target_t0

        .balign 64
        .globl  gz_removal_handler
gz_removal_handler:
        mret
