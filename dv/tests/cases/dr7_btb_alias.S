// =============================================================================
// dr7_btb_alias.S: stale BTB entries at non-branches of a hot loop
// =============================================================================

// A hot loop holds a taken jump and an always-taken conditional branch. Once
// the BTB has learned both, the program overwrites them with plain additions
// and runs fence.i, which leaves the predictors as they are. The loop then
// runs hot again, so the micro-op cache path meets BTB entries that predict
// taken transfers at instructions that are not branches.

#include "gz_test.h"

#define ADDI_A4          0x00170713
#define ADDI_A5          0x00178793

        .option norelax
        .text
        .globl  main
main:
        li      a2, 0
        li      a3, 0
        li      a4, 0
        li      a5, 0
        call    hot

        la      t0, patch_jump
        li      t1, ADDI_A4
        sh      t1, 0(t0)
        srli    t1, t1, 16
        sh      t1, 2(t0)
        la      t0, patch_cond
        li      t1, ADDI_A5
        sh      t1, 0(t0)
        srli    t1, t1, 16
        sh      t1, 2(t0)
        fence.i
        call    hot

        li      t0, 40
        bne     a4, t0, fail
        bne     a5, t0, fail
        li      t0, 280
        bne     a2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

hot:
        li      t2, 40
        j       hot_loop

        .balign 64
        .skip   12
hot_loop:
        c.addi  a1, 1
        xor     s2, a1, a0
        c.mv    s3, s2
        .option push
        .option norvc
patch_jump:
        jal     x0, hot_skip_one
        .option pop
        c.addi  a2, 7
hot_skip_one:
        lui     s4, 0x44444
        addi    s4, s4, 0x444
        c.add   s3, s4
        .option push
        .option norvc
patch_cond:
        beq     x0, x0, hot_skip_two
        .option pop
        c.addi  a3, 5
hot_skip_two:
        c.slli  s3, 2
        sub     s5, s3, a1
        c.addi  a0, 2
        addi    t2, t2, -1
        bnez    t2, hot_loop
        ret
