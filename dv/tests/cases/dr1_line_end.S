// =============================================================================
// dr1_line_end.S: taken call and jump at byte 62 of a page's last line
// =============================================================================

// A 32-bit call and a 32-bit jump each start in the last halfword of a page,
// so their second halves lie in the next page. That page is unmapped first,
// so the first pass takes a page fault. It is then mapped, and the branches
// run often enough for the BTB to predict them taken, with and without the
// next page in the ITLB.

#include "gz_test.h"

        GZ_PAGE_TABLES

        .option norelax
        .text
        .globl  main
main:
        li      a0, 0
        GZ_PTE_CLEAR gz_call_next
        GZ_PTE_CLEAR gz_jump_next
        GZ_VM_ON
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        // first pass faults on the unmapped second half
        GZ_EXPECT_FAULT call_fault
        j       gz_call_site
call_fault:
        GZ_CHECK_CAUSE 12, 1
        GZ_PTE_SET gz_call_next, gz_call_next, PTE_KERNEL
        sfence.vma

        // warm: the next page stays in the ITLB
        li      s2, 12
        li      s3, 0
call_loop:
        j       gz_call_site
call_done:
        addi    s2, s2, -1
        bnez    s2, call_loop

        // predicted taken with the next page walked again each time
        li      s2, 6
        li      s3, 1
call_walk_loop:
        sfence.vma
        j       gz_call_site
call_walk_done:
        addi    s2, s2, -1
        bnez    s2, call_walk_loop

        // the jump, with the same three phases
        GZ_EXPECT_FAULT jump_fault
        j       gz_jump_site
jump_fault:
        GZ_CHECK_CAUSE 12, 2
        GZ_PTE_SET gz_jump_next, gz_jump_next, PTE_KERNEL
        sfence.vma
        li      s2, 12
        li      s3, 0
jump_loop:
        j       gz_jump_site
jump_done:
        addi    s2, s2, -1
        bnez    s2, jump_loop
        li      s2, 6
        li      s3, 1
jump_walk_loop:
        sfence.vma
        j       gz_jump_site
jump_walk_done:
        addi    s2, s2, -1
        bnez    s2, jump_walk_loop

        li      t0, 36
        bne     a0, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 3

callee:
        addi    a0, a0, 1
        ret

jump_target:
        addi    a0, a0, 1
        beqz    s3, jump_done
        j       jump_walk_done

// -----------------------------------------------------------------------------
// Branches at the end of a page
// -----------------------------------------------------------------------------

        .balign 4096
        .skip   4096 - 2
        .option push
        .option norvc
gz_call_site:
        jal     ra, callee
        .option pop
gz_call_next:
        beqz    s3, call_done
        j       call_walk_done

        .balign 4096
        .skip   4096 - 2
        .option push
        .option norvc
gz_jump_site:
        jal     x0, jump_target
        .option pop
gz_jump_next:
        nop
