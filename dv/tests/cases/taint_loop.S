// =============================================================================
// taint_loop.S: hot loop with loads and no untrusted data
// =============================================================================

// A loop of about 40 instructions, loads among them, runs 300 times between
// the throughput markers. Nothing in it is a taint source, so the taint
// policy must not slow it down. The body is one basic block that ends in the
// back branch, and no two adjacent instructions form a fusible pair.

#include "gz_test.h"

.macro BODY
        ld      a0, 0(s1)
        addi    a1, s0, 1
        ld      a2, 8(s1)
        add     a3, s0, a0
        c.li    a4, 5
        xori    a5, a2, 3
        lw      a6, 16(s1)
        sub     a7, a1, s0
        c.mv    t0, a3
        ori     t1, s0, 0x55
        sltu    t2, a5, a6
        ld      t3, 24(s1)
        and     t4, t3, a4
        c.mv    t5, a7
        slti    t6, a0, 100
        xor     a0, a1, a2
.endm

        .text
        .globl  main
main:
        la      s1, gz_loop_data
        li      s0, 12345
        li      s2, 300
        GZ_MARK_START

        .balign 64
gz_loop:
        BODY
        BODY
        addi    s2, s2, -1
        bnez    s2, gz_loop

        GZ_MARK_STOP
        GZ_PASS

        .data
        .balign 64
gz_loop_data:
        .dword  1, 2, 3, 4
