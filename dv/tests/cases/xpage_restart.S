// =============================================================================
// xpage_restart.S: mispredicts into a block whose line ends a page
// =============================================================================

// A branch on a pseudo-random bit ends the line before the last line of a
// page. Both of its paths start a block in that last line, which ends in a
// 32-bit addi across the page boundary, so every mispredict restarts into
// such a block. S-mode runs the loop under Sv39.

#include "gz_test.h"

#define PASSES 600

        GZ_PAGE_TABLES

        .option norelax
        .text
        .globl  main
main:
        li      t0, SATP_SV39 | (GZ_PT_ROOT >> 12)
        csrw    satp, t0
        sfence.vma
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        li      s0, 0x2545F4914F6CDD1D
        li      s8, PASSES
        call    hot_loop
        li      t0, PASSES
        bne     a4, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        .balign 4096
        .skip   4096 - 128
        .option push
        .option norvc
hot_loop:
        slli    t2, s0, 13
        xor     s0, s0, t2
        srli    t2, s0, 7
        xor     s0, s0, t2
        slli    t2, s0, 17
        xor     s0, s0, t2
        andi    t2, s0, 1
        addi    a1, a1, 1
        xor     a2, a2, a1
        add     a3, a3, a2
        addi    a1, a1, 1
        xor     a2, a2, a1
        add     a3, a3, a2
        addi    a5, a5, 1
        addi    a6, a6, 1
        beqz    t2, 1f
        .option pop

        // last line of the page
        .globl  gz_xpage_line
gz_xpage_line:
        c.addi  a2, 1
        c.addi  a3, 1
        c.addi  a5, 1
        c.addi  a6, 1
        .option push
        .option norvc
1:
        .rept   13
        addi    a1, a1, 1
        .endr
        .option pop
        c.addi  a2, 1
        .option push
        .option norvc
        .globl  gz_xpage_cross
gz_xpage_cross:
        addi    a4, a4, 1
        addi    s8, s8, -1
        bnez    s8, hot_loop
        ret
        .option pop
