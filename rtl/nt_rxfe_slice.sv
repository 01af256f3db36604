// =============================================================================
// nt_rxfe_slice.sv : slice offset and gain banks
// =============================================================================

module nt_rxfe_slice
  import nt_pkg::*;
#(
    parameter int N_SLICE = NT_SLICES
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_we,
    input  logic      [        4:0] i_idx,
    input  ofs_t                    i_ofs,
    input  gain_t                   i_gain,
    input  snap_cmd_t               i_snap,
    output ofs_t      [N_SLICE-1:0] o_ofs,
    output gain_t     [N_SLICE-1:0] o_gain,
    output ofs_t      [N_SLICE-1:0] o_ofs_lg,
    output gain_t     [N_SLICE-1:0] o_gain_lg
);

  localparam ofs_t RST_OFS = '0;
  localparam gain_t RST_GAIN = gain_t'(1 << GAIN_FRAC);

  typedef struct packed {
    ofs_t  ofs;
    gain_t gain;
  } slice_t;

  localparam slice_t RST_SLICE = '{ofs: RST_OFS, gain: RST_GAIN};

  // ===========================================================================
  // Banks
  // ===========================================================================
  // An APB write loads the live, host, candidate and last-good copies of its
  // slice and wins over every other update of that slice in the same cycle.
  // The host copy is what a fallback restores.
  slice_t [N_SLICE-1:0] live_r;
  slice_t [N_SLICE-1:0] host_r;
  slice_t [N_SLICE-1:0] cand_r;
  slice_t [N_SLICE-1:0] lastgood_r;
  slice_t               write_value;

  assign write_value = '{ofs: i_ofs, gain: i_gain};

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_SLICE; s++) begin
      if (!i_rst_n) begin
        live_r[s]     <= RST_SLICE;
        host_r[s]     <= RST_SLICE;
        cand_r[s]     <= RST_SLICE;
        lastgood_r[s] <= RST_SLICE;
      end else if (i_we && (32'(i_idx) == s)) begin
        live_r[s]     <= write_value;
        host_r[s]     <= write_value;
        cand_r[s]     <= write_value;
        lastgood_r[s] <= write_value;
      end else begin
        if (i_snap.fallback) live_r[s] <= host_r[s];
        else if (i_snap.restore) live_r[s] <= lastgood_r[s];

        if (i_snap.capture) cand_r[s] <= live_r[s];
        if (i_snap.promote) lastgood_r[s] <= cand_r[s];
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    for (int s = 0; s < N_SLICE; s++) begin
      o_ofs[s]     = live_r[s].ofs;
      o_gain[s]    = live_r[s].gain;
      o_ofs_lg[s]  = lastgood_r[s].ofs;
      o_gain_lg[s] = lastgood_r[s].gain;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_we, i_snap}));
`endif

endmodule
