// =============================================================================
// xpage_loop.S: hot loop with an instruction across a page, in two spaces
// =============================================================================

// The loop starts in the last two lines of a page and goes on in the next
// one, and a 32-bit addi straddles the boundary. S-mode runs it under ASID 1,
// then under ASID 2, whose tables map the second page to other code of the
// same layout, and repeats both. There the straddling addi gets another
// upper half, so the bytes delivered must come from the new page.

#include "gz_test.h"

#define PT2_ROOT         0x80104000
#define PT2_L1           0x80105000
#define PT2_L0           0x80106000
#define SATP_ONE         (SATP_SV39 | (1 << 44) | (GZ_PT_ROOT >> 12))
#define SATP_TWO         (SATP_SV39 | (2 << 44) | (PT2_ROOT >> 12))
#define PASSES           60

        GZ_PAGE_TABLES

        .option norelax
        .text
        .globl  main
main:
        // second tables: a copy of the leaves, window pointed at code_two
        li      t0, GZ_PT_L0
        li      t1, PT2_L0
        li      t2, 512
copy_leaves:
        ld      t3, 0(t0)
        sd      t3, 0(t1)
        addi    t0, t0, 8
        addi    t1, t1, 8
        addi    t2, t2, -1
        bnez    t2, copy_leaves
        li      t0, PT2_ROOT
        li      t1, ((PT2_L1 >> 12) << 10) | PTE_V
        sd      t1, 16(t0)
        li      t0, PT2_L1
        li      t1, ((PT2_L0 >> 12) << 10) | PTE_V
        sd      t1, 0(t0)
        la      t0, window
        li      t1, GZ_RAM_BASE
        sub     t0, t0, t1
        srli    t0, t0, 12
        slli    t0, t0, 3
        li      t1, PT2_L0
        add     t0, t0, t1
        la      t1, code_two
        srli    t1, t1, 12
        slli    t1, t1, 10
        ori     t1, t1, PTE_KERNEL
        sd      t1, 0(t0)

        li      t0, SATP_ONE
        csrw    satp, t0
        sfence.vma
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        li      s9, 2
switch_loop:
        li      t0, SATP_ONE
        csrw    satp, t0
        li      s8, PASSES
        call    gz_khead_xpage
        li      t0, SATP_TWO
        csrw    satp, t0
        li      s8, PASSES
        call    gz_khead_xpage
        addi    s9, s9, -1
        bnez    s9, switch_loop

        // a4 gains 1 a pass under ASID 1 and 3 under ASID 2
        li      t0, 2 * PASSES * (1 + 3)
        bne     a4, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

// -----------------------------------------------------------------------------
// Loop head, the last 128 bytes of its page
// -----------------------------------------------------------------------------

        .balign 4096
        .skip   4096 - 128
        .option push
        .option norvc
        .globl  gz_khead_xpage
gz_khead_xpage:
        .rept   10
        addi    a1, a1, 1
        xor     a2, a2, a1
        add     a3, a3, a2
        .endr
        addi    a5, a5, 2
        .option pop
        c.addi  a6, 1
        // addi a4, a4, 1 (0x00170713), low half here, high half in window
        .half   0x0713

// -----------------------------------------------------------------------------
// Second page, mapped to window or to code_two
// -----------------------------------------------------------------------------

        .option push
        .option norvc
window:
        .half   0x0017
        sub     a2, a2, a3
        or      a3, a3, a1
        addi    s8, s8, -1
        bnez    s8, gz_khead_xpage
        .globl  gz_ktail_xpage
gz_ktail_xpage:
        ret
        .option pop

        // addi a4, a4, 3 (0x00370713) with the same low half, and the same
        // layout. The branch offset is written out, 128 bytes back to the
        // head and 14 into this page, so it reaches the head at its VA.
        .balign 4096
        .option push
        .option norvc
code_two:
        .half   0x0037
        and     a2, a2, a3
        xor     a3, a3, a1
        addi    s8, s8, -1
        bnez    s8, . - 142
        ret
        .option pop
