// =============================================================================
// lap_cross_corr.S: lap_cross with a crossing jump and predictor flushes
// =============================================================================

#define GZ_LAP_FLUSH 1
#include "lap_cross.S"
