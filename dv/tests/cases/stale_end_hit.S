// =============================================================================
// stale_end_hit.S: stale end behind a crossing block of the micro-op cache
// =============================================================================

// gz_hit_func runs four lines. Its first line ends in a conditional on a
// random bit and a jump, both to gz_hit_wide, so about half of the passes
// restart there on the decode path. gz_hit_wide holds 32 compressed
// additions, two packets. The old code of gz_hit_cross ends at the line end,
// and gz_hit_line starts with a taken c.j, which the BTB learns. Stores and
// fence.i then put the new code in place, in which gz_hit_cross is one
// packet of 16 micro-ops from 30 instructions (13 fused c.lui and c.addi
// pairs) whose addiw starts at byte 62 and crosses into gz_hit_line, under
// the stale slot. The cache delivers gz_hit_cross in every pass, while its
// decoded copy takes about eight cycles at the aligner before the addiw is
// picked and corrected.

#include "gz_test.h"

#define OLD_SUM         61
#define NEW_SUM         56
#define NEW_WORDS       32
#define OLD_PASSES      8
#define NEW_PASSES      400

        .option norelax
        .text
        .globl  main
main:
        li      s1, 0xace1
        li      s3, 0xb400

        // old code, the c.j learnt
        li      s4, OLD_PASSES
1:      call    gz_next_bit
        call    gz_hit_func
        li      t0, OLD_SUM
        bne     a0, t0, fail
        addi    s4, s4, -1
        bnez    s4, 1b

        // new layout
        GZ_COPY_WORDS gz_hit_new, gz_hit_cross, NEW_WORDS
        fence.i

        li      s4, NEW_PASSES
3:      call    gz_next_bit
        call    gz_hit_func
        li      t0, NEW_SUM
        bne     a0, t0, fail
        addi    s4, s4, -1
        bnez    s4, 3b
        GZ_PASS
fail:
        GZ_FAIL 1

// one step of a 16-bit LFSR, its low bit in a1
gz_next_bit:
        andi    t0, s1, 1
        srli    s1, s1, 1
        neg     t0, t0
        and     t0, t0, s3
        xor     s1, s1, t0
        andi    a1, s1, 1
        ret

// -----------------------------------------------------------------------------
// Four lines, the last two rewritten
// -----------------------------------------------------------------------------

        .balign 64
        .globl  gz_hit_func
gz_hit_func:
        .option push
        .option norvc
        li      a0, 0
        .rept   13
        addi    a0, a0, 1
        .endr
        beqz    a1, gz_hit_wide
        j       gz_hit_wide
        .option pop

        .globl  gz_hit_wide
gz_hit_wide:
        .rept   32
        c.addi  a0, 1
        .endr

        .globl  gz_hit_cross
gz_hit_cross:
        .option push
        .option norvc
        .rept   16
        addi    a0, a0, 1
        .endr
        .option pop
        .globl  gz_hit_line
gz_hit_line:
        c.j     1f
        c.addi  a0, 5
1:      ret
        .balign 64

// -----------------------------------------------------------------------------
// New code, copied over gz_hit_cross and gz_hit_line
// -----------------------------------------------------------------------------

        .balign 64
        .globl  gz_hit_new
gz_hit_new:
        .option push
        .option norvc
        .option rvc
        .rept   13
        c.lui   a2, 1
        c.addi  a2, 1
        .endr
        .option norvc
        lui     a3, 0x23
        addi    a3, a3, 0x456
        .option rvc
        c.addi  a0, 1
        .option norvc
        addiw   a0, a0, 3
        .option pop
        c.addi  a0, 7
        ret
        .balign 64
        .globl  gz_hit_new_end
gz_hit_new_end:
