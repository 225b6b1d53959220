// =============================================================================
// cut_patch.S: cut_corners with a stale BTB slot in every eighth line
// =============================================================================

#define GZ_CUT_PATCH 1
#include "cut_corners.S"
