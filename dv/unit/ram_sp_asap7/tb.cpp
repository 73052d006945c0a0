// ============================================================================
// tb.cpp : single-port RAM wrapper testbench on the ASAP7 macro model
// ============================================================================

#define TB_NAME "ram_sp_asap7"
#include "../ram_sp/tb.cpp"
