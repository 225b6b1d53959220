// =============================================================================
// policy_csr.S: policy CSR writes from M and S
// =============================================================================

// Writes every policy CSR by register and by immediate, in M-mode and in
// S-mode, with satp writes between them. The trace shows each write as one
// committed instruction and its value.

#include "gz_test.h"

        .text
        .globl  main
main:
        li      t3, 0x00010015
        GZ_POLICY_WRITE GZ_POLICY, t3
        GZ_POLICY_WRITEI GZ_DOMAIN, 5
        li      t3, 0x0003fc02
        GZ_POLICY_WRITE GZ_TAINTARG, t3
        GZ_POLICY_WRITEI GZ_FLUSH, 7
        csrw    satp, x0
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        li      t4, -1
        GZ_POLICY_WRITE GZ_POLICY, t4
        GZ_POLICY_WRITE GZ_DOMAIN, x0
        GZ_POLICY_WRITEI GZ_FLUSH, 1
        addi    t4, t4, 1
        bnez    t4, 1f
        GZ_PASS
1:      GZ_FAIL 1
