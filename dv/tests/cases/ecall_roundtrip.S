// =============================================================================
// ecall_roundtrip.S: ecall and xret between every privilege
// =============================================================================

// M enters S with mret, S calls M with ecall and gets back by mret, S drops
// to U with sret, U calls M and returns, and U exits through ecall.

#include "gz_test.h"

        .text
        .globl  main
main:
        li      s0, 0
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        addi    s0, s0, 1
        li      a7, GZ_ECALL_RETURN
        ecall
        addi    s0, s0, 1
        ecall
        li      t0, 0x100
        csrc    sstatus, t0
        la      t0, user
        csrw    sepc, t0
        sret

user:
        addi    s0, s0, 1
        li      a7, GZ_ECALL_RETURN
        ecall
        ebreak
        addi    s0, s0, 1
        li      t0, 4
        beq     s0, t0, 1f
        GZ_FAIL 1
1:      GZ_PASS
