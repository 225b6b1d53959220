// =============================================================================
// dr8_evict_second.S: long line-crossing loop for periodic snoops
// =============================================================================

// The loop of dr8_cross_loop, run 600 times, so that a snoop of its second
// line every few hundred cycles meets the loop many times while it streams
// from the micro-op cache. The loop starts at byte 36 of a line, and a 32-bit
// instruction at byte 62 crosses into the line gz_dr8_second.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      a0, 0
        li      s8, 600
        j       loop

        .balign 64
first_line:
        .skip   36
        .set    gz_dr8_second, first_line + 64
        .globl  gz_dr8_second
loop:
        c.addi  a0, 1
        c.mv    a1, a0
        c.add   a2, a1
        c.xor   a3, a2
        c.addi  a4, 3
        c.or    a4, a3
        c.sub   a5, a4
        c.addi  s2, -1
        c.mv    s3, s2
        c.and   a3, a5
        c.add   s4, a3
        c.addi  a1, 2
        c.mv    s5, a1
        .option push
        .option norvc
        xor     s6, s5, a0
        .option pop
        c.addi  a2, 1
        lui     s7, 0x13579
        addi    s7, s7, 0x246
        c.add   s7, s6
        c.slli  a5, 4
        c.srli  a5, 2
        xori    s3, s7, 0x3c
        c.sub   a4, a5
        c.mv    s2, s3
        addi    s8, s8, -1
        bnez    s8, loop

        li      t0, 600
        bne     a0, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1
