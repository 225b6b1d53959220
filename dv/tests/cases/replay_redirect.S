// =============================================================================
// replay_redirect.S: untrusted loads behind a branch that skips one line
// =============================================================================

// Each pass loads a trusted word, then reaches the untrusted load through a
// branch that is taken three times in four on a pseudo-random bit. The taken
// branch skips one instruction of its own line, so both of its paths run into
// the untrusted load at the same offset of the next fetch block. The loaded
// value forms the address of a third load.

#include "gz_test.h"

#define PASSES 160

        .option norelax
        .text
        .globl  main
main:
        la      s0, gz_replay_data
        la      s1, gz_replay_secret
        li      s4, PASSES
        li      s5, 0
        li      s6, 0x2545f491

gz_replay_loop:
        // trusted load, then the step of the xorshift
        ld      a1, 0(s0)
        slli    t1, s6, 13
        xor     s6, s6, t1
        srli    t1, s6, 7
        xor     s6, s6, t1
        slli    t1, s6, 17
        xor     s6, s6, t1
        andi    t0, s6, 3
        addi    a3, a1, 5
        j       gz_replay_site

        .balign 64
        .option push
        .option norvc
        .globl  gz_replay_branch
gz_replay_site:
gz_replay_branch:
        bnez    t0, gz_replay_join
        addi    s5, s5, 1
gz_replay_join:
        .globl  gz_replay_load
gz_replay_load:
        ld      a2, 0(s1)
        add     a4, a2, a3
        andi    a4, a4, 8
        add     a4, a4, s0
        ld      a5, 0(a4)
        add     s7, s7, a5
        .option pop

        addi    s4, s4, -1
        bnez    s4, gz_replay_loop

        // s5 counts the passes whose branch was not taken
        beqz    s5, 1f
        GZ_PASS
1:      GZ_FAIL 1

        .data
        .balign 64
gz_replay_data:
        .dword  3, 7
        .balign 64
        .globl  gz_replay_secret
gz_replay_secret:
        .dword  11
        .globl  gz_replay_secret_end
gz_replay_secret_end:
