// =============================================================================
// corr_pair.S: an unpredicted jump in a cold block before a stale hot block
// =============================================================================

// Each chunk has a cold line C and hot lines O and H, O followed by H. C
// ends in a jal to X and H holds a jal to its own tail. Warm-up calls run C,
// and O with H, so that all three are built into the micro-op cache, then a
// write of gzflush clears the predictors and leaves the cache. The last call
// runs nine ladder lines, whose jal to C has no BTB entry. C, a cache hit on
// the decode path, is corrected by the aligner for its jal, and O, a hit
// after more than eight decoded blocks, turns H to the micro-op cache path,
// which corrects H for its jal. The chunks put 0 to 28 compressed
// instructions before the jal of C, so the aligner raises its correction at
// a different cycle in each.

#include "gz_test.h"

#define WARM_CALLS  6

.macro CHUNK n, lead
        .balign 64
        .globl  gz_corr_r\n
gz_corr_r\n:
        .rept   9 * 32 - 2
        c.addi  a0, 1
        .endr
        .option push
        .option norvc
        jal     x0, gz_corr_c\n
        .option pop

        .balign 64
        .globl  gz_corr_c\n
gz_corr_c\n:
        .rept   \lead
        c.addi  a1, 1
        .endr
        .option push
        .option norvc
        jal     x0, gz_corr_x\n
        .option pop

        .balign 64
gz_corr_o\n:
        .rept   32
        c.addi  a2, 1
        .endr
        .globl  gz_corr_h\n
gz_corr_h\n:
        c.addi  a3, 1
        c.addi  a4, 1
        .option push
        .option norvc
        jal     x0, gz_corr_tail\n
        .option pop
        c.addi  a5, 3
        .org    gz_corr_h\n + 32
gz_corr_tail\n:
        addi    s6, s6, 1
        ret
gz_corr_x\n:
        addi    s7, s7, 1
        ret
.endm

.macro DRIVE n
        li      s5, WARM_CALLS
1:      call    gz_corr_c\n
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
        .irp    n, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28
        DRIVE   \n
        .endr

        // every chunk took the jal of C and that of H on every call
        li      t0, 29 * (WARM_CALLS + 1)
        bne     s7, t0, 3f
        li      t0, 29 * WARM_CALLS
        bne     s6, t0, 3f
        GZ_PASS
3:      GZ_FAIL 1

        .section .text.chunks, "ax"
        .irp    n, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28
        CHUNK   \n, \n
        .endr
