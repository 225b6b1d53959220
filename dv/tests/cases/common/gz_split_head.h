// =============================================================================
// gz_split_head.h: head of a loop whose last line starts at +0xc0
// =============================================================================

// Used by btb_cond_remap.S and btb_cond_smc.S at a line start. Outer loop in
// the first line, inner loop head at +0x78 (label 2), and the code after the
// macro, the inner loop's last line, at +0xc0. Label 3 counts the outer loop
// down in a0 and returns. The register counter is loaded with passes.
#ifndef GZ_SPLIT_HEAD_H
#define GZ_SPLIT_HEAD_H

.macro GZ_SPLIT_HEAD counter, passes
        .option push
        .option norvc
1:      li      \counter, \passes
        j       2f
3:      addi    a0, a0, -1
        bnez    a0, 1b
        ret
        .balign 64
        .rept   14
        addi    a3, a3, 1
        .endr
2:      .rept   2
        addi    a4, a4, 1
        .endr
        .rept   16
        addi    a3, a3, 1
        .endr
        .option pop
.endm

#endif
