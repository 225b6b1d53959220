// =============================================================================
// icache_evict.S: I-cache evictions of a line the micro-op cache streams
// =============================================================================

// The hot loop at gz_evict_loop calls nine functions placed 4 KiB apart,
// all in the I-cache set of the loop, so the 8-way set evicts the loop's own
// line while the micro-op cache still holds it. Between the calls the loop
// runs an inner hot loop from that line.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s8, 24
        li      a0, 0
        li      a1, 0
        j       gz_evict_loop

        .balign 4096
        .globl  gz_evict_loop
gz_evict_loop:
        li      s9, 12
evict_inner:
        c.addi  a0, 1
        c.mv    a2, a0
        c.add   a3, a2
        xor     a4, a3, a0
        c.addi  a5, 3
        lui     s2, 0x35791
        addi    s2, s2, 0x357
        c.add   s2, a4
        addi    s9, s9, -1
        bnez    s9, evict_inner
        call    evict_one
        call    evict_two
        call    evict_three
        call    evict_four
        call    evict_five
        call    evict_six
        call    evict_seven
        call    evict_eight
        call    evict_nine
        addi    s8, s8, -1
        bnez    s8, gz_evict_loop

        li      t0, 288
        bne     a0, t0, fail
        li      t0, 216
        bne     a1, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

// one function at the same line offset of each following page
        .irp    name, one, two, three, four, five, six, seven, eight, nine
        .balign 4096
evict_\name:
        c.addi  a1, 1
        ret
        .endr
