/* =============================================================================
 * gz_ifu_csr.h: policy CSR addresses, fields and reset values
 * ========================================================================== */

#ifndef GZ_IFU_CSR_H
#define GZ_IFU_CSR_H

/* =============================================================================
 * Addresses
 * ========================================================================== */

#define GZ_CSR_GZPOLICY                         0x5C0u
#define GZ_CSR_GZDOMAIN                         0x5C1u
#define GZ_CSR_GZTAINTARG                       0x5C2u
#define GZ_CSR_GZFLUSH                          0x5C3u

/* =============================================================================
 * gzpolicy
 * ========================================================================== */

/* A write of GZ_FENCE_KEEP to a fence field leaves that field unchanged. */
#define GZ_FENCE_OFF                            0x0u
#define GZ_FENCE_NO_ALLOCATE                    0x1u
#define GZ_FENCE_SERIALIZING                    0x2u
#define GZ_FENCE_KEEP                           0x3u

#define GZPOLICY_FENCE_U_SHIFT                  0u
#define GZPOLICY_FENCE_U_MASK                   0x00000003u
#define GZPOLICY_FENCE_S_SHIFT                  2u
#define GZPOLICY_FENCE_S_MASK                   0x0000000Cu
#define GZPOLICY_FENCE_M_SHIFT                  4u
#define GZPOLICY_FENCE_M_MASK                   0x00000030u
#define GZPOLICY_TAINT_TRAP_ARGS_SHIFT          8u
#define GZPOLICY_TAINT_TRAP_ARGS_MASK           0x00000100u
#define GZPOLICY_TAINT_UNTRUSTED_LOAD_SHIFT     9u
#define GZPOLICY_TAINT_UNTRUSTED_LOAD_MASK      0x00000200u
#define GZPOLICY_DEFERRED_FILL_SHIFT            16u
#define GZPOLICY_DEFERRED_FILL_MASK             0x00010000u
#define GZPOLICY_FLUSH_PRED_ON_SWITCH_SHIFT     24u
#define GZPOLICY_FLUSH_PRED_ON_SWITCH_MASK      0x01000000u
#define GZPOLICY_FLUSH_UOPC_ON_SWITCH_SHIFT     25u
#define GZPOLICY_FLUSH_UOPC_ON_SWITCH_MASK      0x02000000u

/* Bits outside this mask read 0 and ignore writes. */
#define GZPOLICY_WRITABLE_MASK                  0x0301033Fu
#define GZPOLICY_RESET                          0x00010000u

/* =============================================================================
 * gzdomain
 * ========================================================================== */

/* A write that changes the domain is a domain switch. */
#define GZDOMAIN_DOMAIN_SHIFT                   0u
#define GZDOMAIN_DOMAIN_MASK                    0x0000000Fu
#define GZDOMAIN_RESET                          0x00000000u

/* =============================================================================
 * gztaintarg
 * ========================================================================== */

/* Bit n taints register xn on a trap from a lower privilege, n from 1 to 31. */
#define GZTAINTARG_REGS_SHIFT                   1u
#define GZTAINTARG_REGS_MASK                    0xFFFFFFFEu
#define GZTAINTARG_REG(n)                       (1u << (n))
#define GZTAINTARG_RESET                        0x0003FC00u

/* =============================================================================
 * gzflush
 * ========================================================================== */

/* Write-one bits, read as 0. */
#define GZFLUSH_UOPC_SHIFT                      0u
#define GZFLUSH_UOPC_MASK                       0x00000001u
#define GZFLUSH_PRED_SHIFT                      1u
#define GZFLUSH_PRED_MASK                       0x00000002u
#define GZFLUSH_ITLB_SHIFT                      2u
#define GZFLUSH_ITLB_MASK                       0x00000004u
#define GZFLUSH_RESET                           0x00000000u

#endif /* GZ_IFU_CSR_H */
