// =============================================================================
// xpage_loop.S: hot loop with an instruction across a page, in two spaces
// =============================================================================

// The loop starts in the last two lines of a page and goes on in the next
// one, and a 32-bit addi straddles the boundary. S-mode runs it under ASID 1,
// then under ASID 2, whose tables map the second page to other code of the
// same layout, and repeats both. There the straddling addi gets another
// upper half, so the bytes delivered must come from the new page.

#include "gz_test.h"

#define PASSES           60

        GZ_PAGE_TABLES

        .option norelax
        .text
        .globl  main
main:
        GZ_VM_ON_TWO_SPACES window, code_two
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        li      s9, 2
switch_loop:
        li      t0, GZ_SATP_ONE
        csrw    satp, t0
        li      s8, PASSES
        call    gz_khead_xpage
        li      t0, GZ_SATP_TWO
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
