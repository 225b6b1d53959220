// =============================================================================
// page_cross_fault.S: crossing instruction whose second page is unmapped
// =============================================================================

// Under Sv39, S-mode runs into a 32-bit instruction at the last halfword of
// a page whose successor is unmapped. The instruction page fault is taken at
// the crossing instruction with the address of the second page as trap
// value. A taken jal at byte 62 of a page with an unmapped successor follows.

#include "gz_test.h"

        GZ_PAGE_TABLES

        .text
        .globl  main
main:
        li      a0, 0
        GZ_PTE_CLEAR unmapped_one
        GZ_PTE_CLEAR unmapped_two
        GZ_VM_ON
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        GZ_EXPECT_FAULT first_back
        j       cross_entry
first_back:
        GZ_CHECK_CAUSE 12, 1
        GZ_EXPECT_FAULT second_back
        j       call_entry
second_back:
        GZ_CHECK_CAUSE 12, 2
        li      t0, 2
        beq     a0, t0, 1f
        GZ_FAIL 3
1:      GZ_PASS

        .balign 4096
        .skip   4096 - 6
cross_entry:
        c.addi  a0, 1
        c.addi  a0, 1
        .option push
        .option norvc
        addi    a0, a0, 1
        .option pop
unmapped_one:
        GZ_FAIL 4

        .balign 4096
        .skip   4096 - 2
        .option push
        .option norvc
call_entry:
        jal     ra, supervisor
        .option pop
unmapped_two:
        GZ_FAIL 5
