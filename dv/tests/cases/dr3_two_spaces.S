// =============================================================================
// dr3_two_spaces.S: two address spaces at one VA without sfence.vma
// =============================================================================

// A second set of Sv39 tables maps the page of window to other code. S-mode
// runs a hot loop at window under ASID 1, switches satp to the second tables
// under ASID 2 without sfence.vma, and runs window again, three times over.
// The two loops have the same layout, so a micro-op cache hit on the other
// space's lines would deliver the wrong micro-ops.

#include "gz_test.h"

        GZ_PAGE_TABLES

        .option norelax
        .text
        .globl  main
main:
        GZ_VM_ON_TWO_SPACES window, code_two
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        li      s8, 3
switch_loop:
        li      t0, GZ_SATP_ONE
        csrw    satp, t0
        call    window
        li      t0, 1
        bne     a0, t0, fail
        li      t0, GZ_SATP_TWO
        csrw    satp, t0
        call    window
        li      t0, 2
        bne     a0, t0, fail
        addi    s8, s8, -1
        bnez    s8, switch_loop
        GZ_PASS
fail:
        GZ_FAIL 1

// -----------------------------------------------------------------------------
// The same VA in two spaces
// -----------------------------------------------------------------------------

        .balign 4096
window:
        li      a0, 1
        li      t2, 30
1:
        c.addi  a1, 1
        c.addi  a2, 2
        xor     a3, a1, a2
        c.mv    a4, a3
        lui     a5, 0x11111
        addi    a5, a5, 0x111
        c.add   a4, a5
        c.slli  a4, 3
        c.srli  a4, 1
        sub     a6, a4, a1
        c.and   a3, a4
        c.or    a3, a2
        xori    s2, a6, 0x55
        c.addi  a1, -1
        addi    t2, t2, -1
        bnez    t2, 1b
        ret

        .balign 4096
code_two:
        li      a0, 2
        li      t2, 30
1:
        c.addi  a1, 3
        c.addi  a2, 4
        or      a3, a1, a2
        c.mv    a5, a3
        lui     a4, 0x22222
        addi    a4, a4, 0x222
        c.add   a5, a4
        c.slli  a5, 2
        c.srli  a5, 2
        add     a6, a5, a1
        c.xor   a3, a5
        c.and   a3, a2
        ori     s2, a6, 0x2a
        c.addi  a1, -3
        addi    t2, t2, -1
        bnez    t2, 1b
        ret
