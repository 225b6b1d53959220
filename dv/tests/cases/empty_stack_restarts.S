// =============================================================================
// empty_stack_restarts.S: returns on an empty stack after each restart
// =============================================================================

// No section makes a call, so every return meets an empty return stack. Each
// section puts its returns in the first block after one kind of restart: a
// mispredict, a trap (an ecall's mret and a domain switch's refetch), a
// decode correction of a jal that runs once, and a P2 override of a jump
// that the micro-BTB cannot hold, because the loop has more blocks than it
// has entries. Every return there must stop fetch until it resolves.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s0, 0x2545f491
        li      s7, 1
        li      a1, 0

        // ---------------------------------------------------------------------
        // Mispredicts
        // ---------------------------------------------------------------------

        li      s8, 12
        j       mis_loop
        .balign 64
gz_empty_mispredict_start:
mis_loop:
        .set    site, 0
        .rept   40
        slli    t2, s0, 13
        xor     s0, s0, t2
        srli    t2, s0, 7
        xor     s0, s0, t2
        andi    t2, s0, 1
        la      t0, 2f
        beqz    t2, 1f
        c.addi  a1, 1
        jr      t0
        .balign 32
1:
        c.addi  a1, 1
        jr      t0
        .balign 32
2:
        .set    site, site + 1
        .endr
        addi    s8, s8, -1
        bnez    s8, mis_loop
        j       mis_done
gz_empty_mispredict_end:
mis_done:

        // ---------------------------------------------------------------------
        // Traps
        // ---------------------------------------------------------------------

        li      s8, 16
        j       trap_loop
        .balign 64
gz_empty_trap_start:
trap_loop:
        la      t0, trap_switch
        li      a7, GZ_ECALL_RETURN
        ecall
        jr      t0
        .balign 64
trap_switch:
        xori    s7, s7, 3
        GZ_POLICY_WRITE GZ_DOMAIN, s7
        la      t0, trap_next
        c.addi  a1, 1
        jr      t0
        .balign 64
trap_next:
        addi    s8, s8, -1
        bnez    s8, trap_loop
gz_empty_trap_end:

        // ---------------------------------------------------------------------
        // Decode corrections
        // ---------------------------------------------------------------------

        j       corr_sites
        .balign 64
gz_empty_correction_start:
        .rept   40

        c.addi  a1, 1
        jr      t0
        .balign 32
        .endr
gz_empty_correction_end:

        .balign 64
corr_sites:
        .set    site, 0
        .rept   400
        la      t0, 1f
        j       gz_empty_correction_start + 32 * (site % 40)
1:
        .set    site, site + 1
        .endr

        // ---------------------------------------------------------------------
        // Overrides
        // ---------------------------------------------------------------------

        li      s8, 12
        j       over_loop
        .balign 64
gz_empty_override_start:
        .rept   40
        c.addi  a1, 1
        jr      t0
        .balign 32
        .endr
gz_empty_override_end:

        .balign 64
over_loop:
        .set    site, 0
        .rept   40
        la      t0, 1f
        j       gz_empty_override_start + 32 * site
        .balign 64
1:
        .set    site, site + 1
        .endr
        addi    s8, s8, -1
        bnez    s8, over_loop

        // a1 gains 12 * 40 + 16 + 400 + 12 * 40
        li      t0, 480 + 16 + 400 + 480
        bne     a1, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1
