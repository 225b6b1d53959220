// =============================================================================
// sfence_remap.S: code page remapped under S-mode with sfence.vma
// =============================================================================

// S-mode calls code at one virtual page, points the page at other physical
// code, and calls it again after sfence.vma: first without operands, then
// with the page address, then with an address and ASID 0.

#include "gz_test.h"

        GZ_PAGE_TABLES

        .option norelax
        .text
        .globl  main
main:
        GZ_VM_ON
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        call    window
        li      t2, 1
        bne     a0, t2, fail

        GZ_PTE_SET window, code_two, PTE_KERNEL
        sfence.vma
        call    window
        li      t2, 2
        bne     a0, t2, fail

        GZ_PTE_SET window, code_three, PTE_KERNEL
        la      t0, window
        sfence.vma t0, x0
        call    window
        li      t2, 3
        bne     a0, t2, fail

        GZ_PTE_SET window, window, PTE_KERNEL
        la      t0, window
        sfence.vma t0, x0
        call    window
        li      t2, 1
        bne     a0, t2, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        .balign 4096
window:
        li      a0, 1
        ret

        .balign 4096
code_two:
        li      a0, 2
        ret

        .balign 4096
code_three:
        nop
        li      a0, 3
        ret
