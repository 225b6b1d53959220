// =============================================================================
// walk_access_fault.S: a page table outside memory
// =============================================================================

// Under Sv39 the root entry for 0x40000000 to 0x7fffffff points at a second
// level at physical 0x40000000, where no memory answers. S-mode jumps into
// that range twice, and each walk reads its entry there and ends in an
// instruction access fault, which the handler resumes from. The code around
// the jumps runs through the identity map.

#include "gz_test.h"

#define GZ_HOLE_TABLE   0x40000000

        GZ_PAGE_TABLES

        .option norelax
        .text
        .globl  main
main:
        li      t0, GZ_PT_ROOT + 8
        li      t1, ((GZ_HOLE_TABLE >> 12) << 10) | PTE_V
        sd      t1, 0(t0)
        GZ_VM_ON
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        GZ_EXPECT_FAULT first_back
        li      t0, 0x40001000
        jr      t0
first_back:
        GZ_CHECK_CAUSE 1, 1

        li      s4, 3
1:      addi    s4, s4, -1
        bnez    s4, 1b

        GZ_EXPECT_FAULT second_back
        li      t0, 0x7ffff000
        jalr    t0
second_back:
        GZ_CHECK_CAUSE 1, 2
        GZ_PASS
