// =============================================================================
// fill_strand.S: a cold kernel of 20 lines with stores into its code lines
// =============================================================================

// Every line of the kernel is one block that ends in a jump to the next
// line. With deferred fill and late commits, the FTQ fills up and more
// lines wait in the fill buffer than it holds, so it drops its oldest. In
// the first two passes the kernel stores to a word of two of its own lines,
// whose snoops remove those lines while their blocks are between the read
// and the build.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s8, 40
        li      s9, 39
        la      s10, gz_poke_first
        la      s11, gz_poke_second
        j       gz_khead_strand

        .balign 64
gz_khead_strand:
        .set    site, 0
        .rept   20
        addi    s2, s2, 1
        xor     a1, a1, s2
        .if     site == 4
        bltu    s8, s9, 3f
        sw      zero, 0(s10)
3:
        .endif
        .if     site == 13
        bltu    s8, s9, 3f
        sw      zero, 0(s11)
3:
        .endif
        j       1f
        .if     site == 7
gz_poke_first:
        .word   0
        .endif
        .if     site == 16
gz_poke_second:
        .word   0
        .endif
        .balign 64
1:
        .set    site, site + 1
        .endr
        addi    s8, s8, -1
        bnez    s8, gz_khead_strand
gz_ktail_strand:

        li      t0, 800
        bne     s2, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1
