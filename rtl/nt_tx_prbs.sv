// =============================================================================
// nt_tx_prbs.sv : parallel PRBS generator
// =============================================================================

module nt_tx_prbs #(
    parameter int ORDER = 15,
    parameter int TAP   = 14,
    parameter int WIDTH = 320
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_advance,
    output logic [WIDTH-1:0] o_word
);

  // ===========================================================================
  // Closed-form masks
  // ===========================================================================
  localparam int STREAM_W = ORDER + WIDTH;

  typedef logic [ORDER-1:0] mask_t;
  typedef mask_t [STREAM_W-1:0] mask_table_t;

  // Stream bit j is s(n - ORDER + j), where state bit j holds the same value
  // for j < ORDER. Every later bit is the XOR of the state bits in its mask.
  function automatic mask_table_t build_masks();
    mask_table_t masks;
    for (int j = 0; j < STREAM_W; j++) begin
      if (j < ORDER) begin
        masks[j] = mask_t'(1) << j;
      end else begin
        masks[j] = masks[j-ORDER] ^ masks[j-TAP];
      end
    end
    return masks;
  endfunction

  localparam mask_table_t MASKS = build_masks();

  // ===========================================================================
  // Word and next state
  // ===========================================================================
  logic [ORDER-1:0] state_r;
  logic [ORDER-1:0] state_nxt;

  always_comb begin
    for (int k = 0; k < WIDTH; k++) begin
      o_word[k] = ^(state_r & MASKS[ORDER+k]);
    end
    for (int j = 0; j < ORDER; j++) begin
      state_nxt[j] = ^(state_r & MASKS[WIDTH+j]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '1;
    end else if (i_advance) begin
      state_r <= state_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_state_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> state_r == '1);

  a_state_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_advance |=> $stable(state_r));

  // An all-zero state never leaves zero, and a maximal-length LFSR never
  // reaches it from all ones.
  a_state_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != '0);
`endif

endmodule
