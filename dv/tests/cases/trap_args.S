// =============================================================================
// trap_args.S: trap-argument taint on ecall into S and into M
// =============================================================================

// With TAINT_TRAP_ARGS set, an ecall from U into S (delegated) and from S into
// M taints a0 to a7 from the first handler instruction on. Both handlers load
// through a0, so the fence kind of their privilege is placed before the load:
// no-allocate in S and serializing in M, while U fences are off.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      t0, 0x00010124
        GZ_POLICY_WRITE GZ_POLICY, t0
        li      t0, 0x100
        csrs    medeleg, t0
        la      t0, gz_s_handler
        csrw    stvec, t0
        la      t0, gz_m_handler
        csrw    mtvec, t0
        li      s5, 0
        GZ_ENTER GZ_PRIV_S, supervisor

// -----------------------------------------------------------------------------
// S-mode: one call into M, then down to U
// -----------------------------------------------------------------------------

supervisor:
        la      a0, gz_data
        li      a7, 2
        ecall
        ld      t1, 8(a0)
        add     s5, s5, t1
        la      a0, gz_data
        ld      t1, 16(a0)
        add     s5, s5, t1
        li      t0, 0x100
        csrc    sstatus, t0
        la      t0, user
        csrw    sepc, t0
        sret

// -----------------------------------------------------------------------------
// U-mode: two calls into S, then exit through S
// -----------------------------------------------------------------------------

user:
        la      a0, gz_data
        li      a7, 1
        ecall
        ld      t1, 0(a0)
        add     s5, s5, t1
        la      a1, gz_data
        li      a7, 1
        ecall
        add     s4, a1, a2
        li      t0, 9
        beq     s5, t0, 1f
        GZ_FAIL 1
1:      GZ_PASS

// -----------------------------------------------------------------------------
// Handlers
// -----------------------------------------------------------------------------

        .balign 4
gz_s_handler:
        li      t0, GZ_ECALL_EXIT
        beq     a7, t0, 2f
        ld      t1, 0(a0)
        add     s5, s5, t1
        xor     t2, a1, a2
        csrr    t0, sepc
        addi    t0, t0, 4
        csrw    sepc, t0
        sret

        // exit: the ecall from S reaches the common handler in M
2:      ecall

        // one use, then the common handler is back for the exit
        .balign 4
gz_m_handler:
        ld      t1, 0(a0)
        add     s5, s5, t1
        and     t2, a3, a4
        la      t0, gz_trap_entry
        csrw    mtvec, t0
        csrr    t0, mepc
        addi    t0, t0, 4
        csrw    mepc, t0
        mret

// -----------------------------------------------------------------------------
// Data
// -----------------------------------------------------------------------------

        .data
        .balign 8
gz_data:
        .dword  1, 2, 3, 4
