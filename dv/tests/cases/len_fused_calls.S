// =============================================================================
// len_fused_calls.S: fused auipc and jalr calls at every alignment
// =============================================================================

// Every call is an auipc ra and a jalr ra, which fuse into one micro-op
// whose link is eight bytes past the auipc. The pairs start at the first
// and the last word of a line and at a region end, and one pair is split
// by the line end, so that it runs as two instructions with the link four
// bytes past the jalr.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      a1, 0
        li      s8, 40
        j       loop

        .balign 64
loop:
        call    leaf_a
        c.addi  s2, 1
        call    nest
        c.addi  s2, 1

        // pairs at bytes 24 and 56 of a line
        .balign 64
        .rept   12
        c.nop
        .endr
        call    leaf_b
        .rept   12
        c.nop
        .endr
        call    leaf_a

        // a pair at byte 60, split by the line end
        .balign 64
        .rept   30
        c.nop
        .endr
        call    leaf_b
        c.addi  s8, -1
        bnez    s8, loop

        // s2 gains 2 and a1 gains 6 each pass
        li      t0, 40 * 2
        bne     s2, t0, fail
        li      t0, 40 * 6
        bne     a1, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        .balign 64
leaf_a:
        c.addi  a1, 1
        ret

        .balign 32
        c.nop
leaf_b:
        c.addi  a1, 1
        c.jr    ra

        .balign 64
nest:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        call    leaf_a
        call    leaf_b
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret
