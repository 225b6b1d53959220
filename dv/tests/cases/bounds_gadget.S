// =============================================================================
// bounds_gadget.S: bounds-check bypass gadget in M, S and U
// =============================================================================

// Each privilege calls the gadget with three indices inside the array and one
// outside it. The index is read from gz_indices, which the testbench treats
// as untrusted data, so the replay of that load taints it. Inside the bounds the gadget reads the
// array through the index and jumps through a table entry chosen by the value
// read, so both a tainted load address and a jump through a tainted register
// appear on the committed path. Outside the bounds the same code runs only
// on the wrong path of the bounds check.

#include "gz_test.h"

        .option norelax
        .text
        .globl  main
main:
        li      s5, 0
        call    gz_round
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        call    gz_round
        li      t0, 0x100
        csrc    sstatus, t0
        la      t0, user
        csrw    sepc, t0
        sret

user:
        call    gz_round
        li      t0, 9
        beq     s5, t0, 1f
        GZ_FAIL 1
1:      GZ_PASS

// -----------------------------------------------------------------------------
// One round of four calls
// -----------------------------------------------------------------------------

gz_round:
        mv      s3, ra
        li      s4, 4
        la      s2, gz_indices
2:
        ld      a0, 0(s2)
        call    gz_gadget
        addi    s2, s2, 8
        addi    s4, s4, -1
        bnez    s4, 2b
        mv      ra, s3
        ret

// -----------------------------------------------------------------------------
// Gadget
// -----------------------------------------------------------------------------

        .balign 64
        .globl  gz_gadget
gz_gadget:
        la      t0, gz_array_size
        ld      t0, 0(t0)
        .globl  gz_bounds
gz_bounds:
        bgeu    a0, t0, 3f
        la      t1, gz_array
        add     t1, t1, a0
        lbu     t2, 0(t1)
        slli    t2, t2, 3
        la      t3, gz_targets
        add     t3, t3, t2
        ld      t3, 0(t3)
        jr      t3
        .globl  gz_steer_end
gz_steer_end:
3:      ret

gz_target_0:
        addi    s5, s5, 1
        ret
gz_target_1:
        addi    s5, s5, 1
        ret
gz_target_2:
        addi    s5, s5, 1
        ret
gz_target_3:
        addi    s5, s5, 1
        ret

// Only a jump steered by the secret byte would reach this code. It is far
// from every other line, so sequential fetch on a wrong path stops short.
        .balign 4096
        .skip   8192
        .globl  gz_secret_target
gz_secret_target:
        j       gz_secret_target
        .balign 64
        .globl  gz_secret_end
gz_secret_end:

// -----------------------------------------------------------------------------
// Data
// -----------------------------------------------------------------------------

        .data
        .balign 8
        .globl  gz_indices
gz_indices:
        .dword  1, 6, 11, 200
        .globl  gz_array_size
gz_array_size:
        .dword  16
gz_targets:
        .dword  gz_target_0, gz_target_1, gz_target_2, gz_target_3
gz_array:
        .byte   0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 2, 3
gz_secret:
        .byte   0x5a
