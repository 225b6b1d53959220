// =============================================================================
// page_cross_itlb.S: S-mode instructions crossing into unwalked pages
// =============================================================================

// Under Sv39, S-mode starts six bytes before the end of a page. The 32-bit
// instruction at the last halfword crosses into the next page, which is
// mapped but has not been walked, so its second half takes an ITLB miss. A
// taken jal at byte 62 of the last line of that page then crosses into a
// third page, also not walked yet.

#include "gz_test.h"

        GZ_PAGE_TABLES

        .text
        .globl  main
main:
        li      a0, 0
        GZ_VM_ON
        GZ_ENTER GZ_PRIV_S, cross_entry

        .balign 4096
        .skip   4096 - 6
cross_entry:
        c.addi  a0, 1
        c.addi  a0, 1
        .option push
        .option norvc
        addi    a0, a0, 1
        .option pop
        addi    a0, a0, 1
        j       second_cross

        .balign 4096
        .skip   4096 - 2
        .option push
        .option norvc
second_cross:
        jal     ra, far_target
        .option pop

far_target:
        addi    a0, a0, 1
        li      t0, 5
        beq     a0, t0, 1f
        GZ_FAIL 1
1:      GZ_PASS
