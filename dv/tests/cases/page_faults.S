// =============================================================================
// page_faults.S: instruction page and access faults
// =============================================================================

// M-mode jumps to an address above 2^56 and takes an access fault. Under
// Sv39, S-mode jumps to an unmapped page and to a readable page without X,
// and U-mode jumps to a supervisor page, each giving an instruction page
// fault that the handler resumes from.

#include "gz_test.h"

        GZ_PAGE_TABLES

        .text
        .globl  main
main:
        GZ_EXPECT_FAULT machine_back
        li      t0, 0x0100000000000000
        jr      t0
machine_back:
        GZ_CHECK_CAUSE 1, 1

        GZ_PTE_CLEAR unmapped_page
        GZ_PTE_SET noexec_page, noexec_page, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D
        GZ_PTE_SET user_page, user_page, PTE_USER
        GZ_VM_ON
        GZ_ENTER GZ_PRIV_S, supervisor

supervisor:
        GZ_EXPECT_FAULT unmapped_back
        la      t0, unmapped_page
        jr      t0
unmapped_back:
        GZ_CHECK_CAUSE 12, 2
        GZ_EXPECT_FAULT noexec_back
        la      t0, noexec_page
        jalr    t0
noexec_back:
        GZ_CHECK_CAUSE 12, 3

        li      t0, 0x100
        csrc    sstatus, t0
        la      t0, user_page
        csrw    sepc, t0
        sret

supervisor_target:
        GZ_FAIL 4

        .balign 4096
unmapped_page:
        GZ_FAIL 5

        .balign 4096
noexec_page:
        GZ_FAIL 6

        .balign 4096
user_page:
        GZ_EXPECT_FAULT user_back
        la      t0, supervisor_target
        jr      t0
user_back:
        GZ_CHECK_CAUSE 12, 7
        GZ_PASS
