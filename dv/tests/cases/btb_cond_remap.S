// =============================================================================
// btb_cond_remap.S: remapped hot loop under a stale conditional slot
// =============================================================================

// S-mode under Sv39. The old code of the page at window closes its loop with
// a c.bnez at halfword 29 of the line at window + 0xc0, taken on 31 passes
// of 32, so the BTB holds a taken conditional there. The page is then
// pointed at code_two with sfence.vma. The new loop closes with a bne that
// starts at halfword 28 of the same VA line, so the stale slot lies in its
// second half. The bne is taken 31 times in 32 to window + 0x78, two lines
// back, and the jal behind it returns to the outer loop.

#include "gz_test.h"
#include "gz_split_head.h"

#define OLD_CALLS       4
#define NEW_CALLS       12
#define INNER_PASSES    32

        GZ_PAGE_TABLES

        .option norelax
        .text
        .globl  main
main:
        GZ_VM_ON
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        li      a0, OLD_CALLS
        li      a2, 0
        call    window
        li      t0, OLD_CALLS * INNER_PASSES
        bne     a2, t0, fail

        GZ_PTE_SET window, code_two, PTE_KERNEL
        sfence.vma
        li      a0, NEW_CALLS
        li      a2, 0
        call    window
        li      t0, NEW_CALLS * INNER_PASSES
        bne     a2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

// -----------------------------------------------------------------------------
// Old code at window
// -----------------------------------------------------------------------------

        .balign 4096
        .globl  window
window:
        GZ_SPLIT_HEAD a5, INNER_PASSES
        .globl  gz_old_line
gz_old_line:
        .rept   27
        c.addi  a4, 1
        .endr
        c.addi  a2, 1
        c.addi  a5, -1
        .globl  gz_old_branch
gz_old_branch:
        c.bnez  a5, 2b
        .option push
        .option norvc
        j       3b
        .option pop
        .globl  gz_old_end
gz_old_end:

// -----------------------------------------------------------------------------
// New code, mapped at window after the remap
// -----------------------------------------------------------------------------

        .balign 4096
        .globl  code_two
code_two:
        GZ_SPLIT_HEAD t2, INNER_PASSES
        .globl  gz_new_line
gz_new_line:
        .rept   26
        c.addi  a4, 1
        .endr
        c.addi  a2, 1
        c.addi  t2, -1
        .option push
        .option norvc
        .globl  gz_new_branch
gz_new_branch:
        bnez    t2, 2b
        j       3b
        .option pop
        .globl  gz_new_end
gz_new_end:
