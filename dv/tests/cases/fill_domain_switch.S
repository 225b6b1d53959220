// =============================================================================
// fill_domain_switch.S: wrong-path fills that return after a domain switch
// =============================================================================

// The testbench holds commit at the gzdomain write, so fetch runs past it
// into an always-taken branch predicted not taken and on into cold lines.
// The L2 answers late, so those lines return after the write has committed
// and switched the domain. They belong only to squashed blocks and must not
// be installed.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      a0, 0
        .globl  gz_switch
gz_switch:
        GZ_POLICY_WRITEI GZ_DOMAIN, 3
        beq     x0, x0, gz_after

        .balign 64
        .option push
        .option norvc
        .rept   12 * 16
        addi    a0, a0, 1
        .endr
        .option pop

        .balign 64
gz_after:
        GZ_POLICY_WRITEI GZ_DOMAIN, 0
        bnez    a0, 1f
        GZ_PASS
1:      GZ_FAIL 1
