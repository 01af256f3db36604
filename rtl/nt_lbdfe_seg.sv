// =============================================================================
// nt_lbdfe_seg.sv : loop segment with sixteen seeded sub-chains
// =============================================================================

module nt_lbdfe_seg
  import nt_pkg::*;
#(
    parameter  int SEG    = NT_SEG,
    localparam int STATES = NT_LEVELS * NT_LEVELS,
    localparam int PAIR_W = 2 * SYM_W
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  sym_t [   SEG-1:0][STATES-1:0] i_cand,
    output sym_t [STATES-1:0][   SEG-1:0] o_chain,
    output logic [STATES-1:0][PAIR_W-1:0] o_overlap
);

  sym_t [STATES-1:0][SEG-1:0] chain_nxt;
  sym_t [STATES-1:0][SEG-1:0] chain_r;

  // ===========================================================================
  // Sub-chains
  // ===========================================================================
  // Sub-chain {a, b} assumes d(-1) = a and d(-2) = b before the segment. The
  // decision two symbols back is known a step early, so it first cuts the 16
  // candidates of a symbol to 4, and the decision one symbol back then picks
  // one of them. The chain carries one 4:1 mux per symbol.
  always_comb begin
    sym_t [NT_LEVELS-1:0] reduced;
    sym_t                 first;
    sym_t                 second;
    for (int seed = 0; seed < STATES; seed++) begin
      first  = sym_t'(seed >> SYM_W);
      second = sym_t'(seed);
      for (int i = 0; i < SEG; i++) begin
        for (int p1 = 0; p1 < NT_LEVELS; p1++) begin
          reduced[p1] = i_cand[i][{sym_t'(p1), second}];
        end
        chain_nxt[seed][i] = reduced[first];
        second             = first;
        first              = chain_nxt[seed][i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    chain_r <= chain_nxt;
  end

  // ===========================================================================
  // Overlap map
  // ===========================================================================
  always_comb begin
    for (int seed = 0; seed < STATES; seed++) begin
      o_overlap[seed] = {chain_r[seed][SEG-1], chain_r[seed][SEG-2]};
    end
  end

  assign o_chain = chain_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // A sub-chain that meets sub-chain 0 on two decisions stays with it
  for (genvar seed = 1; seed < STATES; seed++) begin : g_merge_seed
    for (genvar i = 1; i + 1 < SEG; i++) begin : g_merge_sym
      a_chains_merge :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chain_r[seed][i] == chain_r[0][i] && chain_r[seed][i-1] == chain_r[0][i-1]
            |-> chain_r[seed][i+1] == chain_r[0][i+1]);
    end
  end
`endif

endmodule
