// =============================================================================
// itlb_global.S: a global and a non-global mapping of one page
// =============================================================================

// Two address spaces map one page of the region at 0x40000000: ASID 2
// non-global onto the original code, ASID 1 global onto a copy. S-mode runs
// the page in ASID 2, switches satp to ASID 1 and runs it again, which walks
// and installs the global entry, then switches back to ASID 2 without
// sfence.vma. The global entry matches every ASID, so both entries can hit.
// Either mapping gives the same instructions, and any mix of the two gives
// another page that holds no code.

#include "gz_test.h"

#define GZ_REMOTE_BASE  0x40000000
#define SATP_ASID1      (SATP_SV39 | (1 << 44))
#define SATP_ASID2      (SATP_SV39 | (2 << 44))

.macro REMOTE_BODY
        addi    s5, s5, 1
        xori    t4, s5, 3
        ret
.endm

// pte = (address of label >> 12 << 10) | flags, into reg
.macro GZ_PTE_OF reg, label, flags
        la      \reg, \label
        srli    \reg, \reg, 12
        slli    \reg, \reg, 10
        ori     \reg, \reg, \flags
.endm

// leaf of the remote page in the 4 KiB table l0 onto label
.macro GZ_REMOTE_LEAF l0, label, flags
        la      t2, gz_remote_page
        li      t3, GZ_RAM_BASE
        sub     t2, t2, t3
        srli    t2, t2, 12
        slli    t2, t2, 3
        la      t0, \l0
        add     t0, t0, t2
        GZ_PTE_OF t1, \label, \flags
        sd      t1, 0(t0)
.endm

        GZ_PAGE_TABLES

        .option norelax
        .text
        .globl  main
main:
        // ASID 1: the common root, region entry onto a global copy
        li      t0, GZ_PT_ROOT + 8
        GZ_PTE_OF t1, gz_l1_one, PTE_V
        sd      t1, 0(t0)
        la      t0, gz_l1_one
        GZ_PTE_OF t1, gz_l0_one, PTE_V
        sd      t1, 0(t0)
        GZ_REMOTE_LEAF gz_l0_one, gz_remote_copy, PTE_KERNEL | PTE_G

        // ASID 2: a second root sharing the identity map, region non-global
        la      t0, gz_root_two
        li      t1, ((GZ_PT_L1 >> 12) << 10) | PTE_V
        sd      t1, 16(t0)
        GZ_PTE_OF t1, gz_l1_two, PTE_V
        sd      t1, 8(t0)
        la      t0, gz_l1_two
        GZ_PTE_OF t1, gz_l0_two, PTE_V
        sd      t1, 0(t0)
        GZ_REMOTE_LEAF gz_l0_two, gz_remote_page, PTE_KERNEL

        la      t0, gz_root_two
        srli    t0, t0, 12
        li      s6, SATP_ASID2
        or      s6, s6, t0
        li      s7, SATP_ASID1 | (GZ_PT_ROOT >> 12)
        csrw    satp, s6
        sfence.vma
        li      s5, 0
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        la      s2, gz_remote_page
        li      t0, GZ_RAM_BASE - GZ_REMOTE_BASE
        sub     s2, s2, t0

        // non-global entry in ASID 2
        li      s4, 3
1:      jalr    ra, 0(s2)
        addi    s4, s4, -1
        bnez    s4, 1b

        // global entry from ASID 1
        csrw    satp, s7
        li      s4, 3
2:      jalr    ra, 0(s2)
        addi    s4, s4, -1
        bnez    s4, 2b

        // back in ASID 2 with both entries held
        csrw    satp, s6
        li      s4, 6
3:      jalr    ra, 0(s2)
        addi    s4, s4, -1
        bnez    s4, 3b

        li      t0, 12
        beq     s5, t0, 4f
        GZ_FAIL 1
4:      GZ_PASS

// -----------------------------------------------------------------------------
// Remote code: the original page, and the copy next to the page tables
// -----------------------------------------------------------------------------

        .balign 4096
        .globl  gz_remote_page
gz_remote_page:
        REMOTE_BODY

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
        .globl  gz_remote_copy
gz_remote_copy:
        REMOTE_BODY
        .popsection
