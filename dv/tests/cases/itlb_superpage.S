// =============================================================================
// itlb_superpage.S: superpage written over a held 4 KiB ITLB entry
// =============================================================================

// S-mode calls code at a page of the region at 0x40000000, mapped by a 4 KiB
// leaf to a copy of the code. The second-level entry of the region is then
// made a 2 MiB leaf onto 0x80000000, where the original of the same code
// lies. The only sfence.vma that follows names the next page, so the 4 KiB
// entry of the first page stays valid in the ITLB. A call to the next page
// walks and installs the superpage, and later calls to the first page can
// hit both entries. Either mapping gives the same instructions, and any mix
// of the two gives another page that holds no code. The ISA simulator keeps
// non-leaf entries across a page-table write, so the fence is needed for
// its walk of the next page.

#include "gz_test.h"

#define GZ_REMOTE_BASE  0x40000000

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

        GZ_PAGE_TABLES

        .option norelax
        .text
        .globl  main
main:
        // region 0x40000000: root entry 1, then a 4 KiB table
        li      t0, GZ_PT_ROOT + 8
        GZ_PTE_OF t1, gz_l1_remote, PTE_V
        sd      t1, 0(t0)
        la      t0, gz_l1_remote
        GZ_PTE_OF t1, gz_l0_remote, PTE_V
        sd      t1, 0(t0)

        // the first page points at the copy
        la      t2, gz_remote_page
        li      t3, GZ_RAM_BASE
        sub     t2, t2, t3
        srli    t2, t2, 12
        slli    t2, t2, 3
        la      t0, gz_l0_remote
        add     t0, t0, t2
        GZ_PTE_OF t1, gz_remote_copy, PTE_KERNEL
        sd      t1, 0(t0)

        GZ_VM_ON
        li      s5, 0
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        la      s2, gz_remote_page
        li      t0, GZ_RAM_BASE - GZ_REMOTE_BASE
        sub     s2, s2, t0
        li      t0, 4096
        add     s3, s2, t0

        // warm the 4 KiB entry
        li      s4, 4
1:      jalr    ra, 0(s2)
        addi    s4, s4, -1
        bnez    s4, 1b

        // 2 MiB leaf over it, fenced only at the next page
        la      t0, gz_l1_remote
        li      t1, ((GZ_RAM_BASE >> 12) << 10) | PTE_KERNEL
        sd      t1, 0(t0)
        sfence.vma s3, x0
        jalr    ra, 0(s3)

        // both entries cover the first page now
        li      s4, 6
2:      jalr    ra, 0(s2)
        jalr    ra, 0(s3)
        addi    s4, s4, -1
        bnez    s4, 2b

        li      t0, 17
        beq     s5, t0, 3f
        GZ_FAIL 1
3:      GZ_PASS

// -----------------------------------------------------------------------------
// Remote code: the original pages, and the copy next to the page tables
// -----------------------------------------------------------------------------

        .balign 4096
        .globl  gz_remote_page
gz_remote_page:
        REMOTE_BODY
        .balign 4096
        .globl  gz_remote_next
gz_remote_next:
        REMOTE_BODY
        .globl  gz_remote_end
gz_remote_end:

        .pushsection .pagetables, "aw", @progbits
        .balign 4096
gz_l1_remote:
        .fill   512, 8, 0
gz_l0_remote:
        .fill   512, 8, 0
        .globl  gz_remote_copy
gz_remote_copy:
        REMOTE_BODY
        .popsection
