// =============================================================================
// btb_cond_smc.S: conditional rewritten in place at one address
// =============================================================================

// M-mode. gz_cond_func closes its loop at gz_cond_branch, the first halfword
// of its third line, with a 4-byte bne taken on 31 passes of 32. Stores and
// fence.i then put a c.bnez with another target at the same address, and
// later a 4-byte bne with a third target. Each version runs hot, so the BTB
// meets each new branch with the length and target of the one before.
//
// gz_split_func then does the same with a c.bnez at halfword 29 of its
// fourth line, replaced by a bne at halfword 28, so the old slot lies in the
// second half of the new branch.

#include "gz_test.h"
#include "gz_split_head.h"

#define FIRST_CALLS     8
#define LATER_CALLS     12
#define INNER_PASSES    32
#define FUNC_WORDS      36
#define SPLIT_WORDS     64
#define SPLIT_OLD_CALLS 4

        .option norelax
        .text
        .globl  main
main:
        li      a2, 0
        li      s2, FIRST_CALLS
1:      call    gz_cond_func
        addi    s2, s2, -1
        bnez    s2, 1b
        li      t0, FIRST_CALLS * INNER_PASSES
        bne     a2, t0, fail

        // c.bnez over the bne
        GZ_COPY_WORDS gz_cond_short, gz_cond_func, FUNC_WORDS
        fence.i
        li      a2, 0
        li      s2, LATER_CALLS
2:      call    gz_cond_func
        addi    s2, s2, -1
        bnez    s2, 2b
        li      t0, LATER_CALLS * INNER_PASSES
        bne     a2, t0, fail

        // bne over the c.bnez
        GZ_COPY_WORDS gz_cond_long, gz_cond_func, FUNC_WORDS
        fence.i
        li      a2, 0
        li      s2, LATER_CALLS
3:      call    gz_cond_func
        addi    s2, s2, -1
        bnez    s2, 3b
        li      t0, LATER_CALLS * INNER_PASSES
        bne     a2, t0, fail

        // bne over the halfword before a c.bnez
        li      a0, SPLIT_OLD_CALLS
        li      a2, 0
        call    gz_split_func
        li      t0, SPLIT_OLD_CALLS * INNER_PASSES
        bne     a2, t0, fail
        GZ_COPY_WORDS gz_split_new, gz_split_func, SPLIT_WORDS
        fence.i
        li      a0, LATER_CALLS
        li      a2, 0
        call    gz_split_func
        li      t0, LATER_CALLS * INNER_PASSES
        bne     a2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

// -----------------------------------------------------------------------------
// Loop bodies, one layout
// -----------------------------------------------------------------------------

// Loop heads at +0x38, +0x40 and +0x48, the branch at +0x80 and a return
// behind it. Every head starts a 4-byte instruction in every version.
.macro GZ_COND_BODY
        .option push
        .option norvc
        li      a5, INNER_PASSES
        j       gz_body_38\@
        .balign 8
        .rept   12
        addi    a3, a3, 1
        .endr
gz_body_38\@:
        addi    a4, a4, 1
        addi    a4, a4, 1
gz_body_40\@:
        addi    a4, a4, 1
        addi    a4, a4, 1
gz_body_48\@:
        .rept   13
        addi    a3, a3, 1
        .endr
        .option pop
        c.addi  a2, 1
        c.addi  a5, -1
.endm

// -----------------------------------------------------------------------------
// First version, in place
// -----------------------------------------------------------------------------

        .balign 64
        .globl  gz_cond_func
gz_cond_func:
        GZ_COND_BODY
        .option push
        .option norvc
        .globl  gz_cond_branch
gz_cond_branch:
        bnez    a5, gz_cond_func + 0x38
        .option pop
        c.jr    ra
        .balign 16
        .skip   16

// -----------------------------------------------------------------------------
// Second version: c.bnez to +0x40
// -----------------------------------------------------------------------------

        .balign 64
        .globl  gz_cond_short
gz_cond_short:
        GZ_COND_BODY
        c.bnez  a5, gz_cond_short + 0x40
        c.jr    ra
        c.nop
        .balign 16
        .skip   16

// -----------------------------------------------------------------------------
// Third version: bne to +0x48
// -----------------------------------------------------------------------------

        .balign 64
        .globl  gz_cond_long
gz_cond_long:
        GZ_COND_BODY
        .option push
        .option norvc
        bnez    a5, gz_cond_long + 0x48
        .option pop
        c.jr    ra
        .balign 16
        .skip   16

// -----------------------------------------------------------------------------
// Split slot: c.bnez at halfword 29, later a bne at halfword 28
// -----------------------------------------------------------------------------

        .balign 64
        .globl  gz_split_func
gz_split_func:
        GZ_SPLIT_HEAD a5, INNER_PASSES
        .rept   27
        c.addi  a4, 1
        .endr
        c.addi  a2, 1
        c.addi  a5, -1
        .globl  gz_split_old_branch
gz_split_old_branch:
        c.bnez  a5, 2b
        .option push
        .option norvc
        j       3b
        .option pop

        .balign 64
        .globl  gz_split_new
gz_split_new:
        GZ_SPLIT_HEAD t2, INNER_PASSES
        .rept   26
        c.addi  a4, 1
        .endr
        c.addi  a2, 1
        c.addi  t2, -1
        .option push
        .option norvc
        bnez    t2, 2b
        j       3b
        .option pop
