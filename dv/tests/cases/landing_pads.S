// =============================================================================
// landing_pads.S: landing pads on jumps through a register in M-mode
// =============================================================================

// mseccfg.MLPE turns landing pads on for M-mode. A call through t1 reaches a
// target that starts with a landing pad, or one without, which faults with a
// software-check exception. Calls through x5 need no pad. The missing-pad
// call is repeated after fence.i, so its target line is cold each time while
// the jump is still known to the predictors.

#include "gz_test.h"

#define GZ_LPAD         auipc x0, 0
#define CAUSE_SW_CHECK  18
#define MSECCFG         0x747
#define MSECCFG_MLPE    0x400

        .option norelax
        .text
        .globl  main
main:
        li      t0, MSECCFG_MLPE
        csrs    MSECCFG, t0
        li      s5, 0
        li      s4, 24

        // target with a pad, warm
gz_loop:
        la      t1, gz_pad_target
        jalr    ra, 0(t1)

        // jump through x5, no pad needed
        la      t0, gz_plain_target
        jalr    ra, 0(t0)

        // target without a pad, warm, and cold after fence.i
        GZ_EXPECT_FAULT 2f
        la      t1, gz_missing_target
        jalr    ra, 0(t1)
        GZ_FAIL 1
2:      GZ_LPAD
        GZ_CHECK_CAUSE CAUSE_SW_CHECK, 2
        fence.i
        GZ_EXPECT_FAULT 3f
        la      t1, gz_cold_target
        jalr    ra, 0(t1)
        GZ_FAIL 3
3:      GZ_LPAD
        GZ_CHECK_CAUSE CAUSE_SW_CHECK, 4
        addi    s4, s4, -1
        bnez    s4, gz_loop

        li      t0, 48
        beq     s5, t0, 4f
        GZ_FAIL 5
4:      GZ_PASS

// -----------------------------------------------------------------------------
// Targets, each in a line of its own
// -----------------------------------------------------------------------------

        .balign 64
gz_pad_target:
        GZ_LPAD
        addi    s5, s5, 1
        ret

        .balign 64
gz_plain_target:
        addi    s5, s5, 1
        ret

        .balign 64
        .globl  gz_missing_target
gz_missing_target:
        addi    s5, s5, 100
        ret

        .balign 64
        .globl  gz_cold_target
gz_cold_target:
        addi    s5, s5, 100
        ret
