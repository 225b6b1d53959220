// =============================================================================
// corr_pair.S: an unpredicted jump in a cold block before a stale hot block
// =============================================================================

// Each chunk has eight ladder lines that run straight into a line C, then
// lines O, P and H. C holds a jal to X after 0 to 15 addi instructions, and
// H a jal to its own tail. Warm-up calls run the ladder with C, and O with P
// and H, so that the lines can be built into the micro-op cache, then a
// write of gzflush clears the predictors and leaves the cache. The last call
// runs the ladder into C once more. Its jal now has no BTB entry, so the
// aligner corrects C, while O, a hit after eight decoded blocks, is meant to
// turn P and H to the micro-op cache path, which corrects H for its jal. The
// number of instructions before the jal of C moves the aligner correction
// from one cycle to the next across the chunks.

#include "gz_test.h"

#define WARM_CALLS  20

.macro CHUNK n, lead
        .option push
        .option norvc
        .balign 64
        .globl  gz_corr_r\n
gz_corr_r\n:
        .rept   8 * 16
        addi    a0, a0, 1
        .endr
        .globl  gz_corr_c\n
gz_corr_c\n:
        .rept   \lead
        addi    a1, a1, 1
        .endr
        jal     x0, gz_corr_x\n
        .balign 64
gz_corr_o\n:
        .rept   2 * 16
        addi    a2, a2, 1
        .endr
        .globl  gz_corr_h\n
gz_corr_h\n:
        addi    a3, a3, 1
        addi    a4, a4, 1
        jal     x0, gz_corr_tail\n
        addi    a5, a5, 3
        .org    gz_corr_h\n + 32
gz_corr_tail\n:
        addi    s6, s6, 1
        ret
gz_corr_x\n:
        addi    s7, s7, 1
        ret
        .option pop
.endm

.macro DRIVE n
        li      s5, WARM_CALLS
1:      call    gz_corr_r\n
        call    gz_corr_o\n
        addi    s5, s5, -1
        bnez    s5, 1b
        GZ_POLICY_WRITEI GZ_FLUSH, 2
        call    gz_corr_r\n
.endm

        .option norelax
        .text
        .globl  main
main:
        li      s6, 0
        li      s7, 0
        .irp    n, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15
        DRIVE   \n
        .endr

        // every chunk took the jal of C and that of H on every call
        li      t0, 16 * (WARM_CALLS + 1)
        bne     s7, t0, 3f
        li      t0, 16 * WARM_CALLS
        bne     s6, t0, 3f
        GZ_PASS
3:      GZ_FAIL 1

        .section .text.chunks, "ax"
        CHUNK   0, 0
        CHUNK   1, 1
        CHUNK   2, 2
        CHUNK   3, 3
        CHUNK   4, 4
        CHUNK   5, 5
        CHUNK   6, 6
        CHUNK   7, 7
        CHUNK   8, 8
        CHUNK   9, 9
        CHUNK   10, 10
        CHUNK   11, 11
        CHUNK   12, 12
        CHUNK   13, 13
        CHUNK   14, 14
        CHUNK   15, 15
