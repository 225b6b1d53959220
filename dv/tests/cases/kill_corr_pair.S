// =============================================================================
// kill_corr_pair.S: decode corrections ahead of chains in the micro-op cache
// =============================================================================

// Each variant has a long block that only decode delivers, ending at a jump,
// and a chain of short blocks in the lines after it, each ending at a jump
// to the next line. The chain is run until the micro-op cache holds it, and
// the long block until the I-cache does. The predictors are then flushed,
// which keeps the micro-op cache, and the long block runs once more, so that
// decode corrects it while fetch runs on into the chain. The variants differ
// in the length of the long block and of the chain. The chain lines are then
// entered sequentially behind a decoded block, which the micro-op cache does
// not take as a hit, so no cache correction comes from them.

#include "gz_test.h"

#define WARM_PASSES 12

        .option norelax
        .text
        .globl  main
main:
        li      s2, 0
        li      s5, 0

        .irp    variant, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
        li      s3, WARM_PASSES
        li      s4, 0
gz_pair_warm_\variant:
        jal     x0, gz_pair_y1_\variant
gz_pair_back_\variant:
        jal     x0, gz_pair_b1_\variant
gz_pair_done_\variant:
        bnez    s4, gz_pair_next_\variant
        addi    s3, s3, -1
        bnez    s3, gz_pair_warm_\variant
        li      s4, 1
        GZ_POLICY_WRITEI GZ_FLUSH, 2
        jal     x0, gz_pair_b1_\variant
gz_pair_next_\variant:
        addi    s5, s5, 1
        .endr

        li      t0, 16
        bne     s5, t0, fail
        GZ_PASS
fail:
        GZ_FAIL 1

// -----------------------------------------------------------------------------
// Variants
// -----------------------------------------------------------------------------

// one chain line, ending at a jump to the next line or back to the driver
.macro  CHAIN variant, line, lines
        .if     \line <= \lines
gz_pair_y\line\()_\variant:
        c.addi  a2, 1
        c.addi  a3, 1
        .option push
        .option norvc
        .if     \line == \lines
        jal     x0, gz_pair_back_\variant
        .else
        jal     x0, 1f
        .endif
        .option pop
        .balign 64
1:
        .endif
.endm

// length of the long block in compressed instructions before its jump, and
// the number of chain lines
.macro  VARIANT variant, before, lines
        .balign 64
gz_pair_b1_\variant:
        .rept   \before
        c.addi  a1, 1
        .endr
        .option push
        .option norvc
        jal     x0, gz_pair_done_\variant
        .option pop
        .balign 64
        CHAIN   \variant, 1, \lines
        CHAIN   \variant, 2, \lines
        CHAIN   \variant, 3, \lines
        CHAIN   \variant, 4, \lines
        CHAIN   \variant, 5, \lines
.endm

        VARIANT 0, 17, 2
        VARIANT 1, 18, 2
        VARIANT 2, 19, 3
        VARIANT 3, 20, 3
        VARIANT 4, 21, 3
        VARIANT 5, 22, 4
        VARIANT 6, 23, 4
        VARIANT 7, 24, 4
        VARIANT 8, 25, 5
        VARIANT 9, 26, 5
        VARIANT 10, 27, 5
        VARIANT 11, 28, 5
        VARIANT 12, 17, 5
        VARIANT 13, 19, 5
        VARIANT 14, 21, 5
        VARIANT 15, 23, 5
