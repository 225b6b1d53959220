/* =============================================================================
 * csr_header.c: compile check of the policy CSR header
 * ========================================================================== */

#include "gz_ifu_csr.h"

_Static_assert((GZPOLICY_RESET & ~GZPOLICY_WRITABLE_MASK) == 0u, "gzpolicy reset outside its fields");
