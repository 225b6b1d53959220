// =============================================================================
// straight_line.S: cold straight-line code run twice
// =============================================================================

// About 24 KiB of independent 32-bit and compressed instructions without a
// branch, more than the micro-op cache holds, so the second pass hits in the
// L1 but decodes again. GZ_MARK_START is placed only before the second pass
// and GZ_MARK_STOP after it, to bracket the legacy throughput measurement.
// Every instruction reads only s0 and s1, which the body never writes, and
// no two adjacent instructions form a fusible pair.

#include "gz_test.h"

.macro GROUP
        addi    a0, s0, 1
        add     a1, s0, s1
        c.li    a2, 5
        xori    a3, s1, 3
        sub     a4, s1, s0
        c.mv    a5, s0
        ori     a6, s0, 0x55
        sltu    a7, s0, s1
        andi    t0, s1, 0x3f
        c.li    t1, -7
        or      t2, s0, s1
        addiw   t3, s1, -9
        xor     t4, s0, s1
        c.mv    t5, s1
        slti    t6, s0, 100
        and     a0, s0, s1
.endm

        .text
        .globl  main
main:
        li      s0, 12345
        li      s1, 678
        li      s2, 2

pass:
        addi    s2, s2, -1
        bnez    s2, body
        GZ_MARK_START

body:
        .rept   440
        GROUP
        .endr

        beqz    s2, done
        j       pass

done:
        GZ_MARK_STOP
        GZ_PASS
