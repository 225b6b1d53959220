// =============================================================================
// mispredict_loop.S: loop with a random back branch
// =============================================================================

// The back branch follows bit 0 of a 16-bit LFSR, so its direction has no
// pattern that a history predictor can learn in 400 passes and about half of
// its instances are mispredicted. Both directions return to the loop head,
// the not-taken one through a direct jump, so each mispredict starts the
// same short block again and the latency of every one can be measured.

#include "gz_test.h"

        .text
        .globl  main
main:
        li      s1, 0xace1
        li      s2, 400
        li      s3, 0xb400
        li      a0, 0

loop:
        addi    a0, a0, 1
        andi    t0, s1, 1
        srli    s1, s1, 1
        neg     t0, t0
        and     t0, t0, s3
        xor     s1, s1, t0
        addi    s2, s2, -1
        beqz    s2, done
        andi    t1, s1, 1
        bnez    t1, loop
        j       loop

done:
        li      t0, 400
        beq     a0, t0, 1f
        GZ_FAIL 1
1:      GZ_PASS
