// =============================================================================
// carry_mix.S: loop of lines that mix crossing and plain line ends
// =============================================================================

// The loop runs 24 lines of straight code, one block a line. A line ends in
// a 32-bit addi at byte 62 that crosses into the next line and falls
// through (X), in a jal at byte 62 that crosses and jumps to the
// instruction behind it (T), or at the line end on an instruction boundary
// (N). Three lines end in a conditional on a bit of an xorshift value that
// skips the next line, so restarts land behind crossing instructions. The
// testbench snoops the lines of the loop in turn, so blocks leave the
// micro-op cache and come back to it while crossing blocks are held, and
// rewinds meet decode-path blocks that carry the first half of an addi.

#include "gz_test.h"

        .option norelax
        .option norvc

// bytes of 4-byte addi, and one c.addi for a remainder of 2
.macro GZ_FILL bytes
        .rept   (\bytes) / 4
        addi    a1, a1, 1
        .endr
        .if     (\bytes) % 4
        .option rvc
        c.addi  a2, 1
        .option norvc
        .endif
.endm

// X, T and N lines starting at byte \start of their line
.macro GZ_LINE_X start
        GZ_FILL 62 - \start
        addi    a3, a3, 1
.endm

.macro GZ_LINE_T start
        GZ_FILL 62 - \start
        jal     x0, 1f
1:
.endm

.macro GZ_LINE_N start
        GZ_FILL 64 - \start
.endm

// N line whose last instruction skips the next line when \bit is set
.macro GZ_LINE_B start, bit, target
        GZ_FILL 60 - \start
        bnez    \bit, \target
.endm

        .text
        .globl  main
main:
        li      s8, 200
        li      t2, 0x2545f4914f6cdd1d
        j       gz_carry_start

        .balign 64
gz_carry_start:
        // xorshift step and the three skip bits
        slli    t0, t2, 13
        xor     t2, t2, t0
        srli    t0, t2, 7
        xor     t2, t2, t0
        slli    t0, t2, 17
        xor     t2, t2, t0
        andi    t3, t2, 1
        andi    t4, t2, 2
        andi    t5, t2, 4
        GZ_FILL 28
        GZ_LINE_X 0
        GZ_LINE_X 2
        GZ_LINE_N 2
        GZ_LINE_X 0
        GZ_LINE_T 2
        GZ_LINE_N 2
        GZ_LINE_B 0, t3, gz_carry_l9
        GZ_LINE_X 0
gz_carry_l9:
        GZ_LINE_X 2
        GZ_LINE_X 2
        GZ_LINE_X 2
        GZ_LINE_N 2
        GZ_LINE_T 0
        GZ_LINE_X 2
        GZ_LINE_B 2, t4, gz_carry_l17
        GZ_LINE_X 0
gz_carry_l17:
        GZ_LINE_N 2
        GZ_LINE_X 0
        GZ_LINE_T 2
        GZ_LINE_X 2
        GZ_LINE_B 2, t5, gz_carry_l23
        GZ_LINE_N 0
gz_carry_l23:
        // loop end on a line of its own
        GZ_FILL 56
        addi    s8, s8, -1
        bnez    s8, gz_carry_start
gz_carry_end:

        GZ_PASS
