// =============================================================================
// ras_overflow_trap.S: deep recursion with an ecall at the bottom
// =============================================================================

// U-mode recursion to 40, 33 and 64 levels overflows the 32-entry return
// stack. At the bottom an ecall traps to M-mode and returns, and the
// recursion then returns through every level. A shallow call chain after
// each run shows that prediction recovers.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        GZ_ENTER GZ_PRIV_U, user

user:
        li      s2, 0
        li      a0, 40
        call    recurse
        call    shallow
        li      a0, 33
        call    recurse
        call    shallow
        li      a0, 64
        call    recurse
        call    shallow
        li      a0, 40
        call    recurse

        li      t0, 177
        bne     s2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

// -----------------------------------------------------------------------------
// Recursion
// -----------------------------------------------------------------------------

recurse:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        addi    s2, s2, 1
        addi    a0, a0, -1
        beqz    a0, bottom
        call    recurse
        j       unwind
bottom:
        li      a7, GZ_ECALL_RETURN
        ecall
unwind:
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret

// three levels, well inside the return stack
shallow:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        call    shallow_two
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret
shallow_two:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        call    shallow_three
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret
shallow_three:
        c.addi  a1, 1
        ret
