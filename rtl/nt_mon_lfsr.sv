// =============================================================================
// nt_mon_lfsr.sv : parallel PRBS-15/31 word generator
// =============================================================================

module nt_mon_lfsr
  import nt_pkg::*;
  import nt_prbs_pkg::*;
#(
    parameter  int N_BIT   = 2 * NT_SYMS,
    localparam int STATE_W = 31
) (
    input  logic [STATE_W-1:0] i_state,
    input  logic               i_pattern,
    output logic [  N_BIT-1:0] o_bits
);

  // ===========================================================================
  // Bit masks
  // ===========================================================================
  // Bit k of the word is the parity of the state bits selected by its mask.
  // State bit j holds the bit STATE_W - j places before bit 0 of the word, so
  // the newest bit is bit STATE_W-1. The masks are the output rows of the
  // stream tables, and the PRBS-15 rows sit on the newest 15 state bits.
  localparam int PRBS15_SHIFT = STATE_W - PRBS15_ORDER;

  // ===========================================================================
  // Word bits
  // ===========================================================================
  for (genvar k = 0; k < N_BIT; k++) begin : g_bit
    localparam logic [STATE_W-1:0] MASK15 = {PRBS15_STREAM[PRBS15_ORDER+k], PRBS15_SHIFT'(0)};
    localparam logic [STATE_W-1:0] MASK31 = PRBS31_STREAM[PRBS31_ORDER+k];

    assign o_bits[k] = i_pattern ? ^(i_state & MASK31) : ^(i_state & MASK15);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (N_BIT >= STATE_W && N_BIT <= PRBS_WORD_BITS)
    else $fatal(1, "word shorter than the PRBS-31 state or wider than the stream tables");
  end
`endif

endmodule
