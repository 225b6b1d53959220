// =============================================================================
// kill_stress.S: decode corrections, overrides and pad holds with taint
// =============================================================================

// Each pass loads the untrusted word into a1, whose taint then reaches every
// later load address and jump register of the pass. Every fourth pass starts
// with a write of gzflush that clears the predictors, so the jal at the end
// of each of the twelve hops has no BTB entry and decode corrects the hop.
// The hops are short, so the corrections follow each other closely. A hot
// loop with a branch on a pseudo-random bit gives micro-op cache hits and
// overrides of the micro-BTB, and two calls through tainted registers end
// the pass, one at a landing pad and one at a target without a pad.

#include "gz_test.h"

#define PASSES          12
#define LOOP_COUNT      24
#define MSECCFG         0x747
#define MSECCFG_MLPE    0x400
#define GZ_LPAD         auipc x0, 0

// a short hop whose loads and jump use the tainted a1
.macro HOP k, next
        .balign 128
gz_kill_hop\k:
        and     a2, a1, s3
        add     a2, a2, s0
        ld      a3, 0(a2)
        c.add   a5, a3
        .option push
        .option norvc
        jal     x0, gz_kill_hop\next
        .option pop
.endm

        .option norelax
        .text
        .globl  main
main:
        li      t0, MSECCFG_MLPE
        csrs    MSECCFG, t0
        la      s0, gz_kill_data
        la      s1, gz_kill_secret
        li      s3, 8
        li      s4, PASSES
        li      s6, 0x2545f491
        li      a5, 0

gz_kill_pass:
        andi    t0, s4, 3
        bnez    t0, 1f
        GZ_POLICY_WRITEI GZ_FLUSH, 2
1:      ld      a1, 0(s1)
        call    gz_kill_hop0

        // hot loop, its branch on a bit of the xorshift
        li      s5, LOOP_COUNT
2:      slli    t1, s6, 13
        xor     s6, s6, t1
        srli    t1, s6, 7
        xor     s6, s6, t1
        slli    t1, s6, 17
        xor     s6, s6, t1
        andi    t0, s6, 1
        beqz    t0, 3f
        c.addi  a4, 1
3:      and     a2, a1, s3
        add     a2, a2, s0
        ld      a3, 0(a2)
        add     a5, a5, a3
        addi    s5, s5, -1
        bnez    s5, 2b

        // calls through tainted registers, with and without a pad
        and     t3, a1, x0
        la      t1, gz_kill_pad
        add     t1, t1, t3
        jalr    ra, 0(t1)
        GZ_EXPECT_FAULT 4f
        la      t1, gz_kill_nopad
        add     t1, t1, t3
        jalr    ra, 0(t1)
        GZ_FAIL 2
        .balign 4
4:      GZ_LPAD
        GZ_CHECK_CAUSE 18, 3

        addi    s4, s4, -1
        bnez    s4, gz_kill_pass
        GZ_PASS

        .balign 64
gz_kill_pad:
        GZ_LPAD
        addi    a6, a6, 1
        ret

        .balign 64
gz_kill_nopad:
        addi    a6, a6, 1
        ret

// -----------------------------------------------------------------------------
// Hops
// -----------------------------------------------------------------------------

        .section .text.hops, "ax"
        HOP     0, 1
        HOP     1, 2
        HOP     2, 3
        HOP     3, 4
        HOP     4, 5
        HOP     5, 6
        HOP     6, 7
        HOP     7, 8
        HOP     8, 9
        HOP     9, 10
        HOP     10, 11
        .balign 128
gz_kill_hop11:
        and     a2, a1, s3
        add     a2, a2, s0
        ld      a3, 0(a2)
        c.add   a5, a3
        ret

        .data
        .balign 64
gz_kill_data:
        .dword  3, 7
        .balign 64
        .globl  gz_kill_secret
gz_kill_secret:
        .dword  11
        .globl  gz_kill_secret_end
gz_kill_secret_end:
