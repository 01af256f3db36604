// =============================================================================
// nt_mon_lfsr.sv : parallel PRBS-15/31 word generator
// =============================================================================

module nt_mon_lfsr
  import nt_pkg::*;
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
  // the newest bit is bit STATE_W-1. The masks are constants of elaboration.
  typedef logic [N_BIT-1:0][STATE_W-1:0] mask_table_t;

  function automatic mask_table_t word_masks(input int length, input int tap);
    logic [STATE_W-1:0] history[N_BIT+STATE_W];
    mask_table_t table_out;
    for (int j = 0; j < STATE_W; j++) begin
      history[j] = STATE_W'(1) << j;
    end
    for (int k = 0; k < N_BIT; k++) begin
      history[k+STATE_W] = history[k+STATE_W-length] ^ history[k+STATE_W-tap];
      table_out[k] = history[k+STATE_W];
    end
    return table_out;
  endfunction

  localparam mask_table_t MASK15 = word_masks(15, 14);
  localparam mask_table_t MASK31 = word_masks(31, 28);

  // ===========================================================================
  // Word bits
  // ===========================================================================
  for (genvar k = 0; k < N_BIT; k++) begin : g_bit
    assign o_bits[k] = i_pattern ? ^(i_state & MASK31[k]) : ^(i_state & MASK15[k]);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (N_BIT >= STATE_W)
    else $fatal(1, "word shorter than the PRBS-31 state");
  end
`endif

endmodule
