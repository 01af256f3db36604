// =============================================================================
// nt_adapt_pkg.sv : adaptation engine sizes and indices
// =============================================================================

package nt_adapt_pkg;
  import nt_pkg::*;

  // ===========================================================================
  // Coefficient indices (bit positions of coef_mask_t)
  // ===========================================================================
  localparam int N_COEF = 32;  // coef_mask_t bits
  localparam int MASK_W = NT_TAPS + NT_LEVELS + 4;
  localparam int IDX_H1 = NT_TAPS;
  localparam int IDX_A = NT_TAPS + 1;
  localparam int IDX_LEVEL = NT_TAPS + 2;
  localparam int IDX_VGA = NT_TAPS + 2 + NT_LEVELS;
  localparam int IDX_H2 = IDX_VGA + 1;

  // ===========================================================================
  // Update engine groups
  // ===========================================================================
  localparam int GROUP_SIZE = 4;
  localparam int N_GROUPS = N_COEF / GROUP_SIZE;
  localparam int GROUP_W = $clog2(N_GROUPS);

  // ===========================================================================
  // Windows and weights
  // ===========================================================================
  localparam int WIN_BASE = 4;  // window is 2^(WIN+4) words
  localparam int WIN_EXP_MAX = 19;  // WIN = 15
  localparam int WIN_EXP_W = 5;
  localparam int DECIM = NT_SEG;  // inactive tap uses one symbol per segment
  localparam int DECIM_SHIFT = $clog2(DECIM);
  localparam int LEVEL_SHIFT = 2;  // level terms weighted by 4
  localparam int VGA_SHIFT = 4;  // word-level VGA vote weighted by 16

  // ===========================================================================
  // Loop depths
  // ===========================================================================
  // Every depth that runs through a detector follows from the nt_pkg
  // latencies, so a DFE with one more stage moves them all together.
  localparam int CORR_LATENCY = 3;  // error word to window sums
  localparam int VGA_LATENCY = 2;  // corrected word to window sums

  // Error word of FFE word w leaves the DFE error stage this many cycles
  // after the corrected word w leaves nt_rxfe
  localparam int ERR_DELAY = FFE_LATENCY + DFE_ERR_LATENCY;

  // Cycles after a bank request whose terms still come from older sets
  localparam int SETTLE = RXFE_LATENCY + ERR_DELAY + CORR_LATENCY;
  localparam int SETTLE_W = $clog2(SETTLE + 1);

  // Accumulator holds the largest level sum over the longest window
  localparam int TERM_W = $clog2((NT_LEVELS * NT_SYMS) + 1) + 1;
  localparam int ACC_W = TERM_W + WIN_EXP_MAX;

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [ACC_W-1:0] acc_t;

endpackage
