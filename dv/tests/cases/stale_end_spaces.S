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

        GZ_PAGE_TABLES

        .option norelax
        .text
        .globl  main
main:
        GZ_VM_ON_TWO_SPACES window, code_two
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        li      s8, 3
        li      a1, 1
        li      a5, 0
switch_loop:
        li      t0, GZ_SATP_ONE
        csrw    satp, t0
        li      s9, 1
        li      t2, 6
        call    gz_one_head
        li      t0, GZ_SATP_TWO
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
