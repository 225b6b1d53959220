// =============================================================================
// mistaint_x0.S: untrusted loads into x0
// =============================================================================

// Every pass reads the untrusted word into x0, once at the start of a line
// and once behind a branch on a pseudo-random bit, so that the second load
// is also met on a wrong path. A load into x0 leaves the taint map clean, and
// its replay must still come back marked, or it is reported forever.

#include "gz_test.h"

#define PASSES 48

        .option norelax
        .text
        .globl  main
main:
        la      s0, gz_x0_data
        la      s1, gz_x0_secret
        li      s4, PASSES
        li      s5, 0
        li      s6, 0x2545f491
        j       gz_x0_loop

        .balign 64
gz_x0_loop:
        ld      x0, 0(s1)
        ld      a1, 0(s0)
        slli    t1, s6, 13
        xor     s6, s6, t1
        srli    t1, s6, 7
        xor     s6, s6, t1
        andi    t0, s6, 1
        addi    a3, a1, 5
        bnez    t0, gz_x0_skip
        lw      x0, 4(s1)
        addi    s5, s5, 1
gz_x0_skip:
        add     s7, s7, a3
        addi    s4, s4, -1
        bnez    s4, gz_x0_loop

        // s5 counts the passes that took the second load
        beqz    s5, 1f
        GZ_PASS
1:      GZ_FAIL 1

        .data
        .balign 64
gz_x0_data:
        .dword  3, 7
        .balign 64
        .globl  gz_x0_secret
gz_x0_secret:
        .dword  11
        .globl  gz_x0_secret_end
gz_x0_secret_end:
