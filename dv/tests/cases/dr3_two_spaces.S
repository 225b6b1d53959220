// =============================================================================
// dr3_two_spaces.S: two address spaces at one VA without sfence.vma
// =============================================================================

// A second set of Sv39 tables maps the page of window to other code. S-mode
// runs a hot loop at window under ASID 1, switches satp to the second tables
// under ASID 2 without sfence.vma, and runs window again, three times over.
// The two loops have the same layout, so a micro-op cache hit on the other
// space's lines would deliver the wrong micro-ops.

#include "gz_test.h"

#define PT2_ROOT         0x80104000
#define PT2_L1           0x80105000
#define PT2_L0           0x80106000
#define SATP_ONE         (SATP_SV39 | (1 << 44) | (GZ_PT_ROOT >> 12))
#define SATP_TWO         (SATP_SV39 | (2 << 44) | (PT2_ROOT >> 12))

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
        li      s8, 3
switch_loop:
        li      t0, SATP_ONE
        csrw    satp, t0
        call    window
        li      t0, 1
        bne     a0, t0, fail
        li      t0, SATP_TWO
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
