// ============================================================================
// vfw_csr_dpi.cpp : register header DPI functions for Verilator
// ============================================================================

// Verilator compiles every user source as C++, so the register testbench's C
// functions are included here to keep the C linkage of their DPI imports
extern "C" {
#include "regs_dpi.c"
}
