// =============================================================================
// trap_order_taint.S: U-mode ecalls under Sv39 into a handler that reads a0
// =============================================================================

// Sixteen rounds of U-mode code under Sv39 each set a0 from a constant and
// make an ecall at gz_order_start, with plain instructions behind it in the
// same fetch block. The M handler starts with addi x5, a0, 1 and then loads
// through a0. With TAINT_TRAP_ARGS set, every ecall from U into M taints a0
// to a7, so that addi carries taint and the load gets the no-allocate fence
// of M. The back end takes these ecalls with +trap_order.
//
// With GZ_LOAD_FIRST defined (trap_order_fence.S) the fences are serializing
// and the handler starts with ld x7, 0(a0), so its first micro-op must be
// the serializing fence of that load.

#include "gz_test.h"

#define ROUNDS 16

        GZ_PAGE_TABLES

        .option norelax
        .text
        .globl  main
main:
#ifdef GZ_LOAD_FIRST
        // fences serializing in U and M, trap arguments tainted
        li      t0, 0x00010122
#else
        // fences no-allocate in U and M, trap arguments tainted
        li      t0, 0x00010111
#endif
        GZ_POLICY_WRITE GZ_POLICY, t0
        la      t0, gz_order_handler
        csrw    mtvec, t0
        li      s5, 0
        GZ_PTE_SET gz_user_code, gz_user_code, PTE_USER
        GZ_PTE_SET gz_user_data, gz_user_data, PTE_USER
        GZ_VM_ON
        GZ_ENTER GZ_PRIV_U, gz_user_code

// -----------------------------------------------------------------------------
// Handler
// -----------------------------------------------------------------------------

        .balign 64
gz_order_handler:
#ifdef GZ_LOAD_FIRST
        ld      x7, 0(a0)
        addi    x5, a0, 1
        li      t1, 2
        beq     a7, t1, gz_order_done
        add     s5, s5, x7
#else
        addi    x5, a0, 1
        li      t2, 2
        beq     a7, t2, gz_order_done
        ld      t1, 0(a0)
        add     s5, s5, t1
#endif
        csrr    t0, mepc
        addi    t0, t0, 4
        csrw    mepc, t0
        mret

        // the last ecall ends the run from M-mode
gz_order_done:
        la      t0, gz_trap_entry
        csrw    mtvec, t0
        li      t0, ROUNDS * 10
        bne     s4, t0, 1f
        li      t0, ROUNDS * 7
        bne     s5, t0, 1f
        GZ_PASS
1:      GZ_FAIL 1

// -----------------------------------------------------------------------------
// U-mode rounds
// -----------------------------------------------------------------------------

        .balign 4096
gz_user_code:
        li      s3, ROUNDS
        li      s4, 0
        j       gz_round

        .balign 64
gz_round:
        la      a0, gz_user_data
        li      a7, GZ_ECALL_RETURN
        addi    s4, s4, 1
        .globl  gz_order_start
gz_order_start:
        ecall
        .globl  gz_order_end
gz_order_end:
        addi    s4, s4, 2
        addi    s4, s4, 3
        addi    s4, s4, 4
        addi    s3, s3, -1
        bnez    s3, gz_round

        la      a0, gz_user_data
        li      a7, 2
        ecall

// -----------------------------------------------------------------------------
// Data
// -----------------------------------------------------------------------------

        .data
        .balign 4096
gz_user_data:
        .dword  7, 0, 0, 0
