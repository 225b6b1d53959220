// =============================================================================
// dr7_fold_alias.S: BTB tag alias at a non-branch under Sv39
// =============================================================================

// The BTB tag folds VA[63:15] into 18 bits, so a VA with bits 15 and 33 both
// flipped has the same set, bank and tag. code_a runs at its own address and
// holds taken branches. code_b, mapped at that alias, has the same layout
// with plain instructions where code_a branches. Run hot after code_a, code_b
// meets BTB entries that predict taken transfers at its non-branches.

#include "gz_test.h"

#define ALIAS_L1         0x80104000
#define ALIAS_L0         0x80105000
#define ALIAS_FLIP       ((1 << 33) | (1 << 15))

        GZ_PAGE_TABLES

        .option norelax
        .text
        .globl  main
main:
        // root and L1 entries of the alias, which lies outside the 2 MiB map
        la      s2, code_a
        li      t0, ALIAS_FLIP
        xor     s2, s2, t0
        srli    t0, s2, 30
        andi    t0, t0, 0x1ff
        slli    t0, t0, 3
        li      t1, GZ_PT_ROOT
        add     t0, t0, t1
        li      t1, ((ALIAS_L1 >> 12) << 10) | PTE_V
        sd      t1, 0(t0)
        srli    t0, s2, 21
        andi    t0, t0, 0x1ff
        slli    t0, t0, 3
        li      t1, ALIAS_L1
        add     t0, t0, t1
        li      t1, ((ALIAS_L0 >> 12) << 10) | PTE_V
        sd      t1, 0(t0)

        // the leaf points at code_b
        srli    t0, s2, 12
        andi    t0, t0, 0x1ff
        slli    t0, t0, 3
        li      t1, ALIAS_L0
        add     t0, t0, t1
        la      t1, code_b
        srli    t1, t1, 12
        slli    t1, t1, 10
        ori     t1, t1, PTE_KERNEL
        sd      t1, 0(t0)

        GZ_VM_ON
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        li      s8, 3
alias_loop:
        li      a2, 0
        call    code_a
        li      t0, 60
        bne     a2, t0, fail
        li      a2, 0
        jalr    ra, 0(s2)
        li      t0, 120
        bne     a2, t0, fail
        addi    s8, s8, -1
        bnez    s8, alias_loop
        GZ_PASS
fail:
        GZ_FAIL 1

// -----------------------------------------------------------------------------
// Two loops of one layout
// -----------------------------------------------------------------------------

        .balign 4096
code_a:
        li      t2, 30
        j       a_loop
        .balign 64
a_loop:
        c.addi  a1, 1
        xor     s3, a1, a0
        .option push
        .option norvc
        jal     x0, a_skip_one
        .option pop
        c.addi  a2, 5
a_skip_one:
        c.addi  a2, 1
        lui     s4, 0x55555
        addi    s4, s4, 0x555
        .option push
        .option norvc
        beq     x0, x0, a_skip_two
        .option pop
        c.addi  a2, 7
a_skip_two:
        c.addi  a2, 1
        c.slli  s3, 2
        addi    t2, t2, -1
        bnez    t2, a_loop
        ret

        .balign 4096
code_b:
        li      t2, 30
        j       b_loop
        .balign 64
b_loop:
        c.addi  a1, 1
        xor     s3, a1, a0
        .option push
        .option norvc
        addi    a3, a3, 1
        .option pop
        c.addi  a2, 1
b_skip_one:
        c.addi  a2, 1
        lui     s4, 0x55555
        addi    s4, s4, 0x555
        .option push
        .option norvc
        addi    a4, a4, 1
        .option pop
        c.addi  a2, 1
b_skip_two:
        c.addi  a2, 1
        c.slli  s3, 2
        addi    t2, t2, -1
        bnez    t2, b_loop
        ret
