// =============================================================================
// redirect_fills.S: mispredicts over cold lines with fills pending
// =============================================================================

// Sixteen cold segments each end in a taken forward branch that the cold
// predictor takes as not taken. The wrong path runs into 192 bytes of cold
// fall-through lines, so fills and prefetches are still pending when the
// branch redirects. The testbench also sends snoops for the lines from
// gz_snoop_start to gz_snoop_end around each redirect. Each segment runs once
// per pass and the program makes two passes.

#include "gz_test.h"

        .text
        .globl  main
main:
        li      s2, 2
        li      a0, 0
pass:
        .balign 64
        .globl  gz_snoop_start
gz_snoop_start:
        .rept   16
        .balign 64
        addi    a0, a0, 1
        xori    a1, a0, 5
        bnez    a0, 2f
        .rept   48
        addi    a2, a2, 1
        .endr
2:
        .endr
        .balign 64
        .globl  gz_snoop_end
gz_snoop_end:
        addi    s2, s2, -1
        bnez    s2, pass

        li      t0, 32
        beq     a0, t0, 1f
        GZ_FAIL 1
1:      GZ_PASS
