// =============================================================================
// nt_tx_prbs.sv : parallel PRBS generator
// =============================================================================

module nt_tx_prbs
  import nt_pkg::*;
  import nt_prbs_pkg::PRBS_WORD_BITS;
  import nt_prbs_pkg::PRBS15_ORDER;
  import nt_prbs_pkg::PRBS15_STREAM;
#(
    parameter int               ORDER                        = PRBS15_ORDER,
    parameter logic [ORDER-1:0] STREAM[ORDER+PRBS_WORD_BITS] = PRBS15_STREAM,
    parameter int               WIDTH                        = 2 * NT_SYMS
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  rate_e             i_rate,
    input  logic              i_advance,
    output logic  [WIDTH-1:0] o_word
);

  // ===========================================================================
  // Stream rows
  // ===========================================================================
  // Stream bit j is s(n - ORDER + j), where state bit j holds the same value
  // for j < ORDER. Output bit k is stream row ORDER + k, and the state after
  // an advance of B bits is rows B to B + ORDER - 1, with B = WIDTH / 2 in
  // R106 and B = WIDTH in R212.
  localparam int HALF = WIDTH / 2;

  // ===========================================================================
  // Word and next state
  // ===========================================================================
  logic [ORDER-1:0] state_r;
  logic [ORDER-1:0] next_r106;
  logic [ORDER-1:0] next_r212;
  logic [ORDER-1:0] state_nxt;

  always_comb begin
    for (int k = 0; k < WIDTH; k++) begin
      o_word[k] = ^(state_r & STREAM[ORDER+k]);
    end
    for (int j = 0; j < ORDER; j++) begin
      next_r106[j] = ^(state_r & STREAM[HALF+j]);
      next_r212[j] = ^(state_r & STREAM[WIDTH+j]);
    end
  end

  assign state_nxt = (i_rate == RATE_R212) ? next_r212 : next_r106;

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
  initial begin
    assert (WIDTH % 2 == 0 && WIDTH <= PRBS_WORD_BITS)
    else $fatal(1, "word wider than the PRBS stream tables");
  end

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
