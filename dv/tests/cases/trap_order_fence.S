// =============================================================================
// trap_order_fence.S: trap-order rounds with a handler that loads first
// =============================================================================

#define GZ_LOAD_FIRST
#include "trap_order_taint.S"
