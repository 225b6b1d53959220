// =============================================================================
// snoop_accept.S: hot loop whose first line another agent rewrites
// =============================================================================

// The testbench rewrites the 32-bit add at gz_rewrite_site while the loop
// runs from the micro-op cache. Only t5 is written there, and nothing reads
// it, so every version leaves the trace as it is. Two xorshift bits pick one
// of two ways back to the loop head, so many passes end in a mispredict that
// restarts fetch on the decode path.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 3600
        li      s3, 0x2545f491
        li      t3, 5
        li      t4, 7
        li      a1, 0
        li      a2, 3
        j       gz_rewrite_loop

        .balign 64
gz_rewrite_loop:
        .rept   13
        c.addi  a0, 1
        .endr
        .option push
        .option norvc
        .globl  gz_rewrite_site
gz_rewrite_site:
        add     t5, t4, t3
        .option pop
        xor     a2, a2, a0

        .rept   12
        c.addi  a1, 1
        xor     a2, a2, a1
        c.add   a3, a2
        addiw   a4, a3, 5
        .endr

        slli    t0, s3, 13
        xor     s3, s3, t0
        srli    t0, s3, 7
        xor     s3, s3, t0
        slli    t0, s3, 17
        xor     s3, s3, t0
        addi    s2, s2, -1
        beqz    s2, 1f
        andi    t0, s3, 3
        beqz    t0, gz_rewrite_loop
        j       gz_rewrite_loop
1:
        GZ_PASS
