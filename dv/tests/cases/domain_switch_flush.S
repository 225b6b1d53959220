// =============================================================================
// domain_switch_flush.S: one code region run in several domains
// =============================================================================

// The same branches are trained in domain 0, then run in domain 1 without
// the flush bits of gzpolicy, back in domain 0, and in domains 2 and 3 with
// both flush bits set. No prediction may come from an entry of another
// domain, whether or not the switch flushed the predictors, and between
// gz_flushed_start and gz_flushed_end no lookup may even match one.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s3, 0
        call    work_three

        li      t0, 1
        GZ_POLICY_WRITE GZ_DOMAIN, t0
        call    work_three

        GZ_POLICY_WRITEI GZ_DOMAIN, 0
        call    work_three

        // flush the predictors and the micro-op cache on every switch
        li      t0, 0x03010000
        GZ_POLICY_WRITE GZ_POLICY, t0
        li      t0, 2
        GZ_POLICY_WRITE GZ_DOMAIN, t0
        .globl  gz_flushed_start
gz_flushed_start:
        call    work_three
        li      t0, 3
        GZ_POLICY_WRITE GZ_DOMAIN, t0
        call    work_three

        // flush bits off again, back to domain 1
        .globl  gz_flushed_end
gz_flushed_end:
        li      t0, 0x00010000
        GZ_POLICY_WRITE GZ_POLICY, t0
        li      t0, 1
        GZ_POLICY_WRITE GZ_DOMAIN, t0
        call    work_three

        li      t0, 180
        bne     s2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

work_three:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        call    work
        call    work
        call    work
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret

// -----------------------------------------------------------------------------
// Trained region
// -----------------------------------------------------------------------------

        .balign 64
work:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        li      s8, 10
work_loop:
        andi    t1, s8, 3
        beqz    t1, work_skip
        c.addi  a1, 1
work_skip:
        addi    s3, s3, 1
        andi    t1, s3, 1
        slli    t1, t1, 3
        la      t0, work_table
        add     t0, t0, t1
        ld      t1, 0(t0)
        jr      t1
work_even:
        c.addi  a2, 1
        j       work_join
work_odd:
        c.addi  a3, 1
work_join:
        call    work_leaf
        addi    s8, s8, -1
        bnez    s8, work_loop
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret

work_leaf:
        addi    s2, s2, 1
        ret

        .section .rodata
        .balign 8
work_table:
        .dword  work_even
        .dword  work_odd
