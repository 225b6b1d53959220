// =============================================================================
// sv48_fetch.S: supervisor code under four-level translation
// =============================================================================

// The Sv48 root points its first entry at the Sv39 root, which then serves
// as the second level, so the code runs through four-level walks to 4 KiB
// leaves. A second root entry is a 512 GiB leaf onto physical address 0, and
// S-mode calls code through that alias at 0x80_8000_0000 and above, which is
// canonical in Sv48 but not in Sv39. A jump to an address that is not
// canonical in Sv48 then takes a page fault.

#include "gz_test.h"

#define SATP_SV48       (9 << 60)
#define GZ_ALIAS_BASE   0x8000000000

        GZ_PAGE_TABLES

        .option norelax
        .text
        .globl  main
main:
        la      t0, gz_sv48_root
        li      t1, ((GZ_PT_ROOT >> 12) << 10) | PTE_V
        sd      t1, 0(t0)
        li      t1, PTE_KERNEL
        sd      t1, 8(t0)
        srli    t0, t0, 12
        li      t1, SATP_SV48
        or      t0, t0, t1
        csrw    satp, t0
        sfence.vma
        li      s5, 0
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        // alias calls, each through a new 512 GiB translation
        li      s4, 4
        li      s3, GZ_ALIAS_BASE
        la      t0, gz_alias_code
        add     s3, s3, t0
1:      jalr    ra, 0(s3)
        addi    s4, s4, -1
        bnez    s4, 1b

        // a leaf two pages on, walked at run time
        call    gz_far_code

        GZ_EXPECT_FAULT noncanonical_back
        li      t0, 0x0001000000001000
        jr      t0
noncanonical_back:
        GZ_CHECK_CAUSE 12, 1

        li      t0, 9
        beq     s5, t0, 2f
        GZ_FAIL 2
2:      GZ_PASS

// -----------------------------------------------------------------------------
// Code reached through the alias and through a later page
// -----------------------------------------------------------------------------

        .balign 4096
        .globl  gz_alias_code
gz_alias_code:
        addi    s5, s5, 1
        auipc   t1, 0
        srli    t1, t1, 39
        beqz    t1, 1f
        addi    s5, s5, 1
1:      ret

        .balign 4096
        .skip   4096
        .globl  gz_far_code
gz_far_code:
        addi    s5, s5, 1
        ret

        .pushsection .pagetables, "aw", @progbits
        .balign 4096
gz_sv48_root:
        .fill   512, 8, 0
        .popsection
