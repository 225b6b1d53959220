// =============================================================================
// r3_5_empty_switch.S: restarts into returns on an empty stack
// =============================================================================

// Each pass calls a routine that switches the domain, which empties every
// return stack, and then runs a chain of returns through ra and t0. Each
// return is mispredicted, and its restart lands in a block that holds the
// next return on the still empty stack, so every restart of the chain is
// measured into such a block.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s8, 40
        li      s7, 1
        li      a1, 0
        j       loop

        .balign 64
loop:
        call    switch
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

        li      t0, 40 * 4
        bne     a1, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

        .balign 64
switch:
        xori    s7, s7, 3
        GZ_POLICY_WRITE GZ_DOMAIN, s7
        la      t0, chain_b
        ret
