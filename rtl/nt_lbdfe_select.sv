// =============================================================================
// nt_lbdfe_select.sv : seed loop and loop-break select cell
// =============================================================================

module nt_lbdfe_select
  import nt_pkg::*;
#(
    parameter  int N_SYM = NT_SYMS,
    parameter  int SEG   = NT_SEG,
    localparam int NSEG  = N_SYM / SEG
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  sym_t [ NSEG-1:0][NT_LEVELS-1:0][SEG-1:0] i_chain,
    input  sym_t [ NSEG-1:0][NT_LEVELS-1:0]          i_overlap,
    input  logic                                     i_valid,
    output sym_t [N_SYM-1:0]                         o_dec,
    output sym_t                                     o_seed
);

  // ===========================================================================
  // Sizes and local types
  // ===========================================================================
  // The seed stage walks the seed of the word through the first SPLIT
  // segments. The maps of the remaining TAIL segments are composed beside it,
  // so the decision stage resolves each of their seeds with one mux.
  localparam int SPLIT = NSEG / 2;
  localparam int TAIL = NSEG - 1 - SPLIT;
  localparam int TREE_DEPTH = $clog2(NSEG);

  typedef sym_t [NT_LEVELS-1:0] seed_map_t;

  // Map of the segment pair: the first map applied, then the second
  function automatic seed_map_t compose(input seed_map_t first, input seed_map_t second);
    seed_map_t both;
    for (int seed = 0; seed < NT_LEVELS; seed++) begin
      both[seed] = second[first[seed]];
    end
    return both;
  endfunction

  // Nodes of one tree level, and the index of its first node
  function automatic int tree_width(input int level);
    return (NSEG + (1 << level) - 1) >> level;
  endfunction

  function automatic int tree_base(input int level);
    int base;
    base = 0;
    for (int below = 0; below < level; below++) begin
      base += tree_width(below);
    end
    return base;
  endfunction

  localparam int TREE_NODES = tree_base(TREE_DEPTH + 1);

  seed_map_t [TREE_NODES-1:0]                         tree;
  seed_map_t                                          word_map;
  sym_t                                               seed_r;
  sym_t                                               seed_nxt;

  // Pre-cell and post-cell
  sym_t      [       SPLIT:0]                         head_seed;
  sym_t      [       SPLIT:0]                         head_seed_r;
  sym_t      [      NSEG-1:0]                         seg_seed;
  sym_t      [     N_SYM-1:0]                         dec_nxt;
  sym_t      [     N_SYM-1:0]                         dec_r;
  sym_t                                               word_seed_r;

  // Sub-chains held for the decision stage
  sym_t      [      NSEG-1:0][NT_LEVELS-1:0][SEG-1:0] chain_r;

  // ===========================================================================
  // Look-ahead tree
  // ===========================================================================
  // Leaves are the overlap maps in segment order. Each level composes
  // neighbouring pairs and passes an odd node through, so the root is the
  // map from the word seed to the last decision of the word.
  always_comb begin
    for (int j = 0; j < NSEG; j++) begin
      tree[j] = i_overlap[j];
    end
    for (int level = 1; level <= TREE_DEPTH; level++) begin
      for (int j = 0; j < tree_width(level); j++) begin
        if (2 * j + 1 < tree_width(level - 1)) begin
          tree[tree_base(level)+j] =
              compose(tree[tree_base(level-1)+2*j], tree[tree_base(level-1)+2*j+1]);
        end else begin
          tree[tree_base(level)+j] = tree[tree_base(level-1)+2*j];
        end
      end
    end
  end

  assign word_map = tree[TREE_NODES-1];

  // ===========================================================================
  // Seed loop
  // ===========================================================================
  assign seed_nxt = i_valid ? word_map[seed_r] : seed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_r <= '0;
    end else begin
      seed_r <= seed_nxt;
    end
  end

  // ===========================================================================
  // Pre-cell, seed stage
  // ===========================================================================
  always_comb begin
    sym_t seed;
    seed         = seed_r;
    head_seed[0] = seed;
    for (int j = 0; j < SPLIT; j++) begin
      seed           = i_overlap[j][seed];
      head_seed[j+1] = seed;
    end
  end

  always_ff @(posedge i_clk) begin
    head_seed_r <= head_seed;
    chain_r     <= i_chain;
  end

  assign seg_seed[SPLIT:0] = head_seed_r;

  // ===========================================================================
  // Pre-cell, tail segments
  // ===========================================================================
  if (TAIL > 0) begin : g_tail
    seed_map_t [TAIL-1:0] tail_map;
    seed_map_t [TAIL-1:0] tail_map_r;

    always_comb begin
      seed_map_t map;
      map         = i_overlap[SPLIT];
      tail_map[0] = map;
      for (int t = 1; t < TAIL; t++) begin
        map         = compose(map, i_overlap[SPLIT+t]);
        tail_map[t] = map;
      end
    end

    always_ff @(posedge i_clk) begin
      tail_map_r <= tail_map;
    end

    for (genvar t = 0; t < TAIL; t++) begin : g_seed
      assign seg_seed[SPLIT+1+t] = tail_map_r[t][head_seed_r[SPLIT]];
    end
  end

  // ===========================================================================
  // Post-cell
  // ===========================================================================
  always_comb begin
    for (int j = 0; j < NSEG; j++) begin
      for (int i = 0; i < SEG; i++) begin
        dec_nxt[j*SEG+i] = chain_r[j][seg_seed[j]][i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    dec_r       <= dec_nxt;
    word_seed_r <= head_seed_r[0];
  end

  assign o_dec  = dec_r;
  assign o_seed = word_seed_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_seed_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> seed_r == '0);

  a_seed_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |=> $stable(seed_r));

  // The loop register and the pre-cell chain agree on the last decision
  a_word_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> dec_nxt[N_SYM-1] == seed_r);

  for (genvar j = 1; j < NSEG; j++) begin : g_seam
    a_seed_is_last_dec :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_seed[j] == dec_nxt[j*SEG-1]);
  end
`endif

endmodule
