// =============================================================================
// dr8_cross_loop.S: hot loop with an instruction crossing a line end
// =============================================================================

// The loop starts at byte 36 of a line, and a 32-bit instruction at byte 62
// crosses into the next line of the same page. The loop runs long enough to
// be measured from the micro-op cache. gz_dr8_second names the second line
// for the tests that snoop it while the loop runs.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      a0, 0
        li      s8, 120
        j       gz_khead_dr8_cross

        .balign 64
gz_dr8_line:
        .skip   36
        .set    gz_dr8_second, gz_dr8_line + 64
        .globl  gz_dr8_second
gz_khead_dr8_cross:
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
        bnez    s8, gz_khead_dr8_cross
gz_ktail_dr8_cross:

        li      t0, 120
        bne     a0, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1
