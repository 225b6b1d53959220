// =============================================================================
// lap_passed_corr.S: lap_hold with the predictors flushed every fourth pass
// =============================================================================

#define GZ_LAP_FLUSH 1
#include "lap_hold.S"
