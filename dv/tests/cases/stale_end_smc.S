// =============================================================================
// stale_end_smc.S: new code layout under a stale taken BTB slot
// =============================================================================

// The old code of gz_smc_func ends its first line with compressed adds and
// starts its second line, gz_smc_line, with a taken c.j, which the BTB
// learns. Stores then copy the new code over the function and fence.i makes
// it visible. In the new code an addiw starts two bytes before gz_smc_line
// and crosses into it, so the stale slot at offset 0 of that line lies
// inside the addiw. Fetch must correct that block and go on behind the
// addiw, and the c.addi after it must not be skipped.

#include "gz_test.h"

#define OLD_SUM         31
#define NEW_SUM         25
#define NEW_WORDS       18

        .option norelax
        .text
        .globl  main
main:
        // old code, the c.j learnt
        li      s4, 8
1:      call    gz_smc_func
        li      t0, OLD_SUM
        bne     a0, t0, fail
        addi    s4, s4, -1
        bnez    s4, 1b

        // new layout
        GZ_COPY_WORDS gz_smc_new, gz_smc_func, NEW_WORDS
        fence.i

        li      s4, 8
3:      call    gz_smc_func
        li      t0, NEW_SUM
        bne     a0, t0, fail
        addi    s4, s4, -1
        bnez    s4, 3b
        GZ_PASS
fail:
        GZ_FAIL 1

// -----------------------------------------------------------------------------
// Old code, rewritten in place
// -----------------------------------------------------------------------------

        .balign 64
        .globl  gz_smc_func
gz_smc_func:
        c.li    a0, 0
        .rept   31
        c.addi  a0, 1
        .endr
        .globl  gz_smc_line
gz_smc_line:
        c.j     1f
        c.addi  a0, 5
1:      ret
        .balign 8
        .skip   8

// -----------------------------------------------------------------------------
// New code, copied over gz_smc_func
// -----------------------------------------------------------------------------

        .balign 64
        .globl  gz_smc_new
gz_smc_new:
        c.li    a0, 0
        .option push
        .option norvc
        .rept   15
        addi    a0, a0, 1
        .endr
        addiw   a0, a0, 3
        .option pop
        c.addi  a0, 7
        ret
        c.nop
        c.nop
        .globl  gz_smc_new_end
gz_smc_new_end:
