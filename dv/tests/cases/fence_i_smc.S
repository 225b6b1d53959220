// =============================================================================
// fence_i_smc.S: self-modifying code ordered by fence.i
// =============================================================================

// A function is called, one 32-bit and one compressed instruction of it are
// rewritten by stores, fence.i is executed, and the function is called again
// and must return the new value. The rewrite is done twice.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        call    patched
        li      t0, 1 + 3
        bne     a0, t0, fail

        la      t1, patch_word
        li      t0, 0x00200513
        sw      t0, 0(t1)
        la      t1, patch_half
        li      t0, 0x0591
        sh      t0, 0(t1)
        fence.i
        call    patched
        li      t0, 2 + 4
        bne     a0, t0, fail

        la      t1, patch_word
        li      t0, 0x00700513
        sw      t0, 0(t1)
        fence.i
        call    patched
        li      t0, 7 + 4
        bne     a0, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        .balign 64
patched:
        .option push
        .option norvc
patch_word:
        addi    a0, x0, 1
        .option pop
        li      a1, 0
patch_half:
        c.addi  a1, 3
        add     a0, a0, a1
        ret
