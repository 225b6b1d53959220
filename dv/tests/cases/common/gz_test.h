// =============================================================================
// gz_test.h: test program constants and macros
// =============================================================================

#ifndef GZ_TEST_H
#define GZ_TEST_H

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------

#define GZ_ECALL_EXIT    93
#define GZ_ECALL_RETURN  1

#define GZ_PRIV_U        0
#define GZ_PRIV_S        1
#define GZ_PRIV_M        3

#define GZ_PT_ROOT       0x80100000
#define GZ_PT_L1         0x80101000
#define GZ_PT_L0         0x80102000
#define GZ_RAM_BASE      0x80000000

// second address space of GZ_VM_ON_TWO_SPACES
#define GZ_PT2_ROOT      0x80104000
#define GZ_PT2_L1        0x80105000
#define GZ_PT2_L0        0x80106000

#define PTE_V            0x01
#define PTE_R            0x02
#define PTE_W            0x04
#define PTE_X            0x08
#define PTE_U            0x10
#define PTE_G            0x20
#define PTE_A            0x40
#define PTE_D            0x80
#define PTE_KERNEL       (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define PTE_USER         (PTE_KERNEL | PTE_U)

#define SATP_SV39        (8 << 60)
#define GZ_SATP_ONE      (SATP_SV39 | (1 << 44) | (GZ_PT_ROOT >> 12))
#define GZ_SATP_TWO      (SATP_SV39 | (2 << 44) | (GZ_PT2_ROOT >> 12))

#define GZ_POLICY        0x5c0
#define GZ_DOMAIN        0x5c1
#define GZ_TAINTARG      0x5c2
#define GZ_FLUSH         0x5c3

// throughput markers, custom-use hints that the testbench recognizes
#define GZ_MARK_START    slli x0, x0, 1
#define GZ_MARK_STOP     slli x0, x0, 2

#ifdef __ASSEMBLER__

// -----------------------------------------------------------------------------
// Exit
// -----------------------------------------------------------------------------

// Exits from any privilege through the trap handler.
.macro GZ_PASS
        li      a0, 0
        li      a7, GZ_ECALL_EXIT
        ecall
.endm

.macro GZ_FAIL code
        li      a0, \code
        li      a7, GZ_ECALL_EXIT
        ecall
.endm

// -----------------------------------------------------------------------------
// Policy CSR writes
// -----------------------------------------------------------------------------

// The ISA simulator has no policy CSRs, so these writes trap to an emulation
// path of the handler, and the trace converter folds the trap back into one
// committed write. Only these two forms are allowed.
.macro GZ_POLICY_WRITE csr, reg
        csrrw   x0, \csr, \reg
.endm

.macro GZ_POLICY_WRITEI csr, value
        csrrwi  x0, \csr, \value
.endm

// -----------------------------------------------------------------------------
// Privilege changes
// -----------------------------------------------------------------------------

// From M-mode: continue at label in the given privilege.
.macro GZ_ENTER priv, label
        li      t0, 0x1800
        csrc    mstatus, t0
        li      t0, (\priv << 11)
        csrs    mstatus, t0
        la      t0, \label
        csrw    mepc, t0
        mret
.endm

// Expected fault: the handler resumes at label in the faulting privilege
// and leaves the cause in s10.
.macro GZ_EXPECT_FAULT label
        la      s11, \label
        li      s10, 0
.endm

.macro GZ_CHECK_CAUSE cause, code
        li      t0, \cause
        beq     s10, t0, 1f
        GZ_FAIL \code
1:
.endm

// -----------------------------------------------------------------------------
// Sv39 tables
// -----------------------------------------------------------------------------

// Identity map of 0x80000000 to 0x801fffff in 4 KiB supervisor pages.
.macro GZ_PAGE_TABLES
        .pushsection .pagetables, "aw", @progbits
        .balign 4096
gz_pt_root:
        .dword  0, 0
        .dword  ((GZ_PT_L1 >> 12) << 10) | PTE_V
        .fill   509, 8, 0
gz_pt_l1:
        .dword  ((GZ_PT_L0 >> 12) << 10) | PTE_V
        .fill   511, 8, 0
gz_pt_l0:
        .set    gz_page, 0
        .rept   512
        .dword  (((GZ_RAM_BASE >> 12) + gz_page) << 10) | PTE_KERNEL
        .set    gz_page, gz_page + 1
        .endr
        .popsection
.endm

// Points the leaf of page va_label at page pa_label (0 unmaps it), in the
// leaf table of the identity map unless another one is given.
.macro GZ_PTE_SET va_label, pa_label, flags, table=GZ_PT_L0
        la      t0, \va_label
        li      t1, GZ_RAM_BASE
        sub     t0, t0, t1
        srli    t0, t0, 12
        slli    t0, t0, 3
        li      t1, \table
        add     t0, t0, t1
        la      t1, \pa_label
        srli    t1, t1, 12
        slli    t1, t1, 10
        ori     t1, t1, \flags
        sd      t1, 0(t0)
.endm

.macro GZ_PTE_CLEAR va_label
        la      t0, \va_label
        li      t1, GZ_RAM_BASE
        sub     t0, t0, t1
        srli    t0, t0, 12
        slli    t0, t0, 3
        li      t1, GZ_PT_L0
        add     t0, t0, t1
        sd      x0, 0(t0)
.endm

// Copies count words from src_label to dst_label, as code is rewritten in
// place before a fence.i.
.macro GZ_COPY_WORDS src_label, dst_label, count
        la      t0, \src_label
        la      t1, \dst_label
        li      t2, \count
9:      lw      t3, 0(t0)
        sw      t3, 0(t1)
        addi    t0, t0, 4
        addi    t1, t1, 4
        addi    t2, t2, -1
        bnez    t2, 9b
.endm

.macro GZ_VM_ON
        li      t0, SATP_SV39 | (GZ_PT_ROOT >> 12)
        csrw    satp, t0
        sfence.vma
.endm

// Builds second tables at GZ_PT2_ROOT, a copy of the identity map with the
// page of va_label pointed at pa_label, and turns translation on with the
// first tables under ASID 1. GZ_SATP_TWO then selects the second space
// under ASID 2.
.macro GZ_VM_ON_TWO_SPACES va_label, pa_label
        li      t0, GZ_PT_L0
        li      t1, GZ_PT2_L0
        li      t2, 512
1:
        ld      t3, 0(t0)
        sd      t3, 0(t1)
        addi    t0, t0, 8
        addi    t1, t1, 8
        addi    t2, t2, -1
        bnez    t2, 1b
        li      t0, GZ_PT2_ROOT
        li      t1, ((GZ_PT2_L1 >> 12) << 10) | PTE_V
        sd      t1, 16(t0)
        li      t0, GZ_PT2_L1
        li      t1, ((GZ_PT2_L0 >> 12) << 10) | PTE_V
        sd      t1, 0(t0)
        GZ_PTE_SET \va_label, \pa_label, PTE_KERNEL, GZ_PT2_L0

        li      t0, GZ_SATP_ONE
        csrw    satp, t0
        sfence.vma
.endm

#endif
#endif
