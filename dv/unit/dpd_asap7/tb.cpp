// ============================================================================
// tb.cpp : predistortion actuator testbench on ASAP7 macro models
// ============================================================================

#define TB_NAME "dpd_asap7"
#include "../dpd/tb.cpp"
