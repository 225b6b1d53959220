// =============================================================================
// r3_5_empty_switch_8.S: restarts into returns on an empty stack, held lines
// =============================================================================

// As r3_5_empty_switch, but the domain is switched on every eighth pass only.
// No pass makes a call other than the one into the switch, so every return
// still meets an empty stack, and in the passes between two switches the BTB
// and the micro-op cache hold the chain's blocks, so restarts into them are
// also served from the micro-op cache.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s8, 64
        li      s7, 1
        li      a1, 0
        j       loop

        .balign 64
loop:
        andi    t1, s8, 7
        bnez    t1, stay
        call    switch
        .balign 64
stay:
        la      t0, chain_b
        .balign 64
chain_a:
        la      ra, chain_c
        c.addi  a1, 1
        jr      t0

        .balign 64
chain_b:
        la      t0, chain_d
        c.addi  a1, 1
        ret

        .balign 64
        .skip   24
chain_c:
        la      ra, chain_e
        c.addi  a1, 1
        jr      t0

        .balign 64
chain_d:
        c.addi  a1, 1
        ret

        .balign 64
chain_e:
        addi    s8, s8, -1
        bnez    s8, loop

        li      t0, 64 * 4
        bne     a1, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        .balign 64
switch:
        xori    s7, s7, 3
        GZ_POLICY_WRITE GZ_DOMAIN, s7
        ret
