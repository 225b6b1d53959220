// =============================================================================
// pair_split_stale.S: stale taken prediction at the first half of a pair
// =============================================================================

// gz_site first holds an always-taken branch, which the predictors learn. The
// site is then rewritten into lui and addi to the same register, a fusible
// pair, and fence.i follows. The stale prediction still names the lui as a
// taken branch, so decode ends the block at the lui, and the pair must come
// as two micro-ops in consecutive blocks on the next calls.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s4, 8
1:      call    gz_site
        addi    s4, s4, -1
        bnez    s4, 1b

        // rewrite the jump into the pair
        la      t0, gz_site
        la      t1, gz_template
        lw      t2, 0(t1)
        sw      t2, 0(t0)
        lw      t2, 4(t1)
        sw      t2, 4(t0)
        fence.i

        li      s4, 4
        li      s5, 0
2:      li      a0, 0
        call    gz_site
        add     s5, s5, a0
        addi    s4, s4, -1
        bnez    s4, 2b

        li      t0, 4 * 0x12345067
        beq     s5, t0, 3f
        GZ_FAIL 1
3:      GZ_PASS

// -----------------------------------------------------------------------------
// Site and template
// -----------------------------------------------------------------------------

        .balign 64
        .option push
        .option norvc
        .globl  gz_site
gz_site:
        beq     x0, x0, gz_site_end
        addi    x0, x0, 0
gz_site_end:
        ret

gz_template:
        lui     a0, 0x12345
        addi    a0, a0, 0x67
        .option pop
