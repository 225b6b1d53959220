// =============================================================================
// stale_end_spaces.S: not-taken block end with a stale branch length
// =============================================================================

// A second set of Sv39 tables maps the page of window to code_two. Under
// ASID 1 the line at window holds two 4-byte conditional branches, taken in
// the first pass of every call only, so the BTB learns both, the second at
// halfword 26. The loop there is entered at window + 2. Under ASID 2 the
// same line holds a conditional at the same place and a c.bnez at halfword
// 26 that is never taken, and its loop starts at window, so every block that
// starts at window comes from the second space. Predicted from the first
// space's entries, such a block ends at the c.bnez, not taken, with a length
// of 4, and the c.addi behind the c.bnez must still be delivered. satp is
// switched with a refetch and no sfence.vma, three times over.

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
        li      a1, 1
        li      a5, 0
switch_loop:
        li      t0, SATP_ONE
        csrw    satp, t0
        li      s9, 1
        li      t2, 6
        call    gz_one_head
        li      t0, SATP_TWO
        csrw    satp, t0
        li      s9, 0
        li      t2, 6
        call    window
        addi    s8, s8, -1
        bnez    s8, switch_loop
        GZ_PASS
fail:
        GZ_FAIL 1

// -----------------------------------------------------------------------------
// The same VA in two spaces
// -----------------------------------------------------------------------------

        .balign 4096
        .globl  window
window:
        c.nop
        .globl  gz_one_head
gz_one_head:
        beq     s9, a1, 1f
        c.addi  a2, 1
1:
        .option push
        .option norvc
        .rept   11
        addi    a3, a3, 1
        .endr
        .globl  gz_one_second
gz_one_second:
        beq     s9, a1, 2f
        .option pop
        c.addi  a2, 1
2:      c.li    s9, 0
        c.addi  t2, -1
        c.nop
        .option push
        .option norvc
        bnez    t2, gz_one_head
        .option pop
        ret

        .balign 4096
        .globl  code_two
code_two:
        c.addi  a4, 1
        .option push
        .option norvc
        beq     s9, a1, 1f
        .option pop
        c.addi  a2, 1
1:
        .rept   22
        c.addi  a3, 2
        .endr
        .globl  gz_two_second
gz_two_second:
        c.bnez  a5, 3f
        .globl  gz_two_behind
gz_two_behind:
        c.addi  a2, 3
        c.addi  a2, 1
        c.addi  t2, -1
        c.nop
        c.nop
        .option push
        .option norvc
        bnez    t2, code_two
        .option pop
3:      ret
