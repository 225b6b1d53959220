// =============================================================================
// lpad_misaligned.S: landing pad two bytes past a 4-byte boundary
// =============================================================================

// Landing pads are on for M-mode. Each pass of the loop jumps through x12 to
// an lpad that starts two bytes past a 4-byte boundary, which Zicfilp does
// not accept as a landing pad, so every pass faults with a software-check
// exception (tval 2). Once the jump is trained it is predicted taken to that
// lpad. A second jump of the pass reaches an aligned lpad and must pass.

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
        li      s4, 32
        li      s5, 0
        j       gz_odd_base

// -----------------------------------------------------------------------------
// Loop, and its two jump targets
// -----------------------------------------------------------------------------

        .balign 512
        .globl  gz_odd_base
gz_odd_base:
        addi    s5, s5, 1
        addi    s6, s5, 3
        la      x12, gz_odd_pad
        GZ_EXPECT_FAULT 2f
        jalr    x0, 0(x12)
        GZ_FAIL 1
        .balign 4
2:      GZ_LPAD
        GZ_CHECK_CAUSE CAUSE_SW_CHECK, 2

        // aligned pad, which passes
        la      x12, gz_even_pad
        jalr    x0, 0(x12)
        GZ_FAIL 3
gz_even_back:
        addi    s4, s4, -1
        bnez    s4, gz_odd_base

        li      t0, 64
        beq     s5, t0, 3f
        GZ_FAIL 4
3:      GZ_PASS

        .org    gz_odd_base + 0x200
        c.nop
        .globl  gz_odd_pad
gz_odd_pad:
        GZ_LPAD
        GZ_FAIL 5

        .balign 64
        .globl  gz_even_pad
gz_even_pad:
        GZ_LPAD
        addi    s5, s5, 1
        j       gz_even_back
