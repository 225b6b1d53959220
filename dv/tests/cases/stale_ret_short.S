// =============================================================================
// stale_ret_short.S: compressed returns rewritten as 4-byte ones
// =============================================================================

// M-mode makes no call, so its return stack stays empty. Each of 40 lines
// ends in a c.jr ra in its last halfword and is entered one halfword in, so
// the micro-BTB cannot hold all their blocks. After four passes the BTB
// knows each return with a length of 2. The program then writes the low
// half of a 4-byte jalr return over each of them, whose high half of zero is
// the first halfword of the next line, and runs fence.i, which leaves the
// BTB as it is. Every return now crosses into the next line, and the run
// must go on through four more passes.

#include "gz_test.h"

#define JALR_LOW         0x8067

        .option norelax
        .text
        .globl  main
main:
        li      s8, 4
first_loop:
        .set    site, 0
        .rept   40
        la      ra, 1f
        j       gz_ret_lines + 64 * site + 2
1:
        .set    site, site + 1
        .endr
        addi    s8, s8, -1
        bnez    s8, first_loop

        la      t0, gz_ret_lines + 62
        li      t1, JALR_LOW
        li      t2, 40
patch_loop:
        sh      t1, 0(t0)
        addi    t0, t0, 64
        addi    t2, t2, -1
        bnez    t2, patch_loop
        fence.i

        li      s8, 4
second_loop:
        .set    site, 0
        .rept   40
        la      ra, 1f
        j       gz_ret_lines + 64 * site + 2
1:
        .set    site, site + 1
        .endr
        addi    s8, s8, -1
        bnez    s8, second_loop
        GZ_PASS

        .balign 64
gz_ret_lines:
        .rept   40
        .2byte  0
        .rept   30
        c.addi  a1, 1
        .endr
        c.jr    ra
        .endr
        .2byte  0
        .2byte  0
