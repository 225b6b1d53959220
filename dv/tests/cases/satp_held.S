// =============================================================================
// satp_held.S: satp written while the next page waits for its walk
// =============================================================================

// Two address spaces, ASID 1 and ASID 2, share the identity map and map four
// pages from 0x40000000 (R0 to R3). R0 and R2 map to the same code in both,
// R1 and R3 to different copies. The write of satp into ASID 2 is the last
// instruction of R0, so the block after it starts in R1, which has not been
// walked. The write back into ASID 1 sits in R2 just before an addi that
// crosses into R3, whose second half differs between the copies. Each pass
// starts with sfence.vma, so both pages are walked again in every pass.

#include "gz_test.h"

#define GZ_REMOTE_BASE  0x40000000
#define SATP_ASID1      (SATP_SV39 | (1 << 44))
#define SATP_ASID2      (SATP_SV39 | (2 << 44))
#define PASSES          4

// addi s5, s5, imm across a page: the low half, then the high half for imm
#define ADDI_S5_LOW     0x8a93
#define ADDI_S5_HIGH(imm) (((imm) << 4) | 0xa)

// pte = (address of label >> 12 << 10) | flags, into reg
.macro GZ_PTE_OF reg, label, flags
        la      \reg, \label
        srli    \reg, \reg, 12
        slli    \reg, \reg, 10
        ori     \reg, \reg, \flags
.endm

// entry index of table onto label
.macro GZ_ENTRY table, index, label, flags
        la      t0, \table
        GZ_PTE_OF t1, \label, \flags
        sd      t1, (8 * \index)(t0)
.endm

        GZ_PAGE_TABLES

        .option norelax
        .text
        .globl  main
main:
        // ASID 1: the common root
        li      t0, GZ_PT_ROOT + 8
        GZ_PTE_OF t1, gz_l1_one, PTE_V
        sd      t1, 0(t0)
        GZ_ENTRY gz_l1_one, 0, gz_l0_one, PTE_V
        GZ_ENTRY gz_l0_one, 0, gz_r0, PTE_KERNEL
        GZ_ENTRY gz_l0_one, 1, gz_r1_one, PTE_KERNEL
        GZ_ENTRY gz_l0_one, 2, gz_r2, PTE_KERNEL
        GZ_ENTRY gz_l0_one, 3, gz_r3_one, PTE_KERNEL

        // ASID 2: a second root sharing the identity map
        la      t0, gz_root_two
        li      t1, ((GZ_PT_L1 >> 12) << 10) | PTE_V
        sd      t1, 16(t0)
        GZ_ENTRY gz_root_two, 1, gz_l1_two, PTE_V
        GZ_ENTRY gz_l1_two, 0, gz_l0_two, PTE_V
        GZ_ENTRY gz_l0_two, 0, gz_r0, PTE_KERNEL
        GZ_ENTRY gz_l0_two, 1, gz_r1_two, PTE_KERNEL
        GZ_ENTRY gz_l0_two, 2, gz_r2, PTE_KERNEL
        GZ_ENTRY gz_l0_two, 3, gz_r3_two, PTE_KERNEL

        la      t0, gz_root_two
        srli    t0, t0, 12
        li      s7, SATP_ASID2
        or      s7, s7, t0
        li      s6, SATP_ASID1 | (GZ_PT_ROOT >> 12)
        csrw    satp, s6
        sfence.vma
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        li      s4, PASSES
        li      s5, 0
        la      s3, gz_satp_back
        li      s2, GZ_REMOTE_BASE
        li      s1, GZ_REMOTE_BASE + 0x2000
gz_satp_pass:
        sfence.vma
        jr      s2
gz_satp_back:
        addi    s4, s4, -1
        bnez    s4, gz_satp_pass

        li      t0, PASSES * 15
        beq     s5, t0, 1f
        GZ_FAIL 1
1:      GZ_PASS

// -----------------------------------------------------------------------------
// Remote pages, entered at their VA
// -----------------------------------------------------------------------------

        .option push
        .option norvc

        // R0, the same in both spaces: into ASID 2 at the page end
        .balign 4096
        .globl  gz_r0
gz_r0:
        addi    s5, s5, 1
        j       gz_r0_switch
        .org    gz_r0 + 4092
gz_r0_switch:
        csrw    satp, s7

        // R1 of ASID 1, reached only on the path killed by the refetch
        .balign 4096
        .globl  gz_r1_one
gz_r1_one:
        addi    s5, s5, 256
        jr      s1

        // R2, the same in both spaces: back into ASID 1 before the crossing
        .balign 4096
        .globl  gz_r2
gz_r2:
        addi    s5, s5, 4
        j       gz_r2_switch
        .org    gz_r2 + 4090
gz_r2_switch:
        csrw    satp, s6
        .half   ADDI_S5_LOW

        // R3 of ASID 1: the high half for 8, then the way back
        .balign 4096
        .globl  gz_r3_one
gz_r3_one:
        .half   ADDI_S5_HIGH(8)
        jr      s3

        // R1 of ASID 2
        .balign 4096
        .globl  gz_r1_two
gz_r1_two:
        addi    s5, s5, 2
        jr      s1

        // R3 of ASID 2, reached only on the path killed by the refetch
        .balign 4096
        .globl  gz_r3_two
gz_r3_two:
        .half   ADDI_S5_HIGH(64)
        jr      s3

        .option pop

        .pushsection .pagetables, "aw", @progbits
        .balign 4096
gz_l1_one:
        .fill   512, 8, 0
gz_l0_one:
        .fill   512, 8, 0
gz_root_two:
        .fill   512, 8, 0
gz_l1_two:
        .fill   512, 8, 0
gz_l0_two:
        .fill   512, 8, 0
        .popsection
