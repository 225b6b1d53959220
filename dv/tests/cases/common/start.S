// =============================================================================
// start.S: reset entry, trap handler and exit
// =============================================================================

#include "gz_test.h"

// -----------------------------------------------------------------------------
// Reset entry
// -----------------------------------------------------------------------------

        .section .text.init, "ax"
        .globl  _start
_start:
        la      t0, gz_trap_entry
        csrw    mtvec, t0
        la      t0, gz_trap_frame
        csrw    mscratch, t0

        // whole memory to S and U, as no matching PMP entry faults them
        li      t0, -1
        csrw    pmpaddr0, t0
        li      t0, 0x1f
        csrw    pmpcfg0, t0

        // floating point on
        li      t0, 0x2000
        csrs    mstatus, t0
        csrwi   fcsr, 0

        la      sp, gz_stack_top
        li      s10, 0
        li      s11, 0
        j       main

// -----------------------------------------------------------------------------
// Trap handler
// -----------------------------------------------------------------------------

        .balign 4
        .globl  gz_trap_entry
gz_trap_entry:
        csrrw   t6, mscratch, t6
        sd      t0, 0(t6)
        sd      t1, 8(t6)
        sd      t2, 16(t6)
        csrr    t0, mcause
        li      t1, 2
        bne     t0, t1, gz_trap_other

        // policy CSR write: csrrw or csrrwi, rd x0, address 0x5c0 to 0x5c3
        csrr    t1, mtval
        li      t2, 0xffc03fff
        and     t1, t1, t2
        li      t2, 0x5c001073
        bne     t1, t2, gz_trap_skip

        .globl  gz_csr_emulate
gz_csr_emulate:
        csrr    t0, mepc
        addi    t0, t0, 4
        csrw    mepc, t0
        j       gz_trap_return

gz_trap_other:
        li      t1, 8
        beq     t0, t1, gz_trap_ecall
        li      t1, 9
        beq     t0, t1, gz_trap_ecall
        li      t1, 11
        beq     t0, t1, gz_trap_ecall
        li      t1, 3
        beq     t0, t1, gz_trap_skip

        // faults resume where the program asked, once
        mv      s10, t0
        beqz    s11, gz_trap_unexpected
        csrw    mepc, s11
        li      s11, 0
        j       gz_trap_return

        // illegal instruction or breakpoint: step over it
gz_trap_skip:
        mv      s10, t0
        csrr    t0, mepc
        lhu     t1, 0(t0)
        andi    t1, t1, 3
        li      t2, 3
        addi    t0, t0, 2
        bne     t1, t2, 1f
        addi    t0, t0, 2
1:      csrw    mepc, t0
        j       gz_trap_return

gz_trap_ecall:
        li      t1, GZ_ECALL_EXIT
        beq     a7, t1, gz_exit
        csrr    t0, mepc
        addi    t0, t0, 4
        csrw    mepc, t0

gz_trap_return:
        ld      t0, 0(t6)
        ld      t1, 8(t6)
        ld      t2, 16(t6)
        csrrw   t6, mscratch, t6
        mret

gz_trap_unexpected:
        li      a0, 0x100
        add     a0, a0, s10

        // tohost holds 1 for a pass, (code << 1) | 1 for a failure
gz_exit:
        slli    a0, a0, 1
        ori     a0, a0, 1
        la      t0, tohost
        sd      a0, 0(t0)
1:      j       1b

// -----------------------------------------------------------------------------
// Data
// -----------------------------------------------------------------------------

        .section .tohost, "aw", @progbits
        .balign 64
        .globl  tohost
tohost:
        .dword  0
        .balign 64
        .globl  fromhost
fromhost:
        .dword  0

        .section .bss
        .balign 16
gz_trap_frame:
        .zero   64
gz_stack:
        .zero   4096
gz_stack_top:
