// =============================================================================
// stale_ret_len.S: a 4-byte return rewritten as a compressed one
// =============================================================================

// M-mode makes no call, so its return stack stays empty. A 4-byte jalr
// return runs 12 times and the BTB learns it. The program then writes a
// c.jr ra and a c.addi over its four bytes and runs fence.i, which leaves
// the BTB as it is, so the slot still gives the return a length of 4. The
// c.addi after the return must never be delivered on any path.

#include "gz_test.h"

#define RET_PAIR         0x09058082

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s8, 12
first_loop:
        la      ra, first_back
        j       gz_ret_site
first_back:
        addi    s8, s8, -1
        bnez    s8, first_loop

        la      t0, gz_ret_site
        li      t1, RET_PAIR
        sw      t1, 0(t0)
        fence.i

        li      s8, 24
second_loop:
        la      ra, second_back
        j       gz_ret_site
second_back:
        addi    s8, s8, -1
        bnez    s8, second_loop

        bnez    s2, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        .balign 64
        .skip   20
        .option push
        .option norvc
gz_ret_site:
        jalr    x0, 0(ra)
        addi    s2, s2, 4
        addi    s2, s2, 8
gz_ret_end:
        .option pop
        ret
