# =============================================================================
# retire_mispredict_edge.S : retire_mispredict at the edge build width
# =============================================================================

#define RETIRE_WIDTH 4
#include "retire_mispredict.S"
