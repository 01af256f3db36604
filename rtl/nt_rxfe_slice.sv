// =============================================================================
// nt_rxfe_slice.sv : slice offset and gain banks
// =============================================================================

module nt_rxfe_slice
  import nt_pkg::*;
#(
    parameter int N_SYM   = NT_SYMS,
    parameter int N_SLICE = NT_SLICES
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  rate_e                   i_rate,
    input  sample_t   [  N_SYM-1:0] i_word,
    input  logic                    i_valid,
    input  logic                    i_enable,
    input  logic                    i_hold,
    input  logic      [        3:0] i_win,
    input  logic                    i_offset_freeze,
    input  logic                    i_gain_freeze,
    input  logic                    i_we_ofs,
    input  logic                    i_we_gain,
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

  // Adaptation clamps
  localparam ofs_t OFS_MIN = -ofs_t'(128);
  localparam ofs_t OFS_MAX = ofs_t'(128);
  localparam gain_t GAIN_MIN = gain_t'(448);
  localparam gain_t GAIN_MAX = gain_t'(576);

  localparam int SLICE_SHIFT = $clog2(N_SLICE);
  localparam int DEV_W = GAIN_W + SLICE_SHIFT + 1;
  localparam int SHIFTED_W = GAIN_W + 2;

  typedef struct packed {
    ofs_t  ofs;
    gain_t gain;
  } slice_t;

  localparam slice_t RST_SLICE = '{ofs: RST_OFS, gain: RST_GAIN};

  localparam int PHASES = N_SYM / N_SLICE;
  localparam int WIN_MIN = 4;
  localparam int WIN_MAX = WIN_MIN + 15;
  localparam int COUNT_W = WIN_MAX + 1;
  localparam int SHIFT_W = 5;
  localparam int WORD_W = ADC_W + $clog2(PHASES + 1);
  localparam int TOTAL_WORD_W = WORD_W + SLICE_SHIFT;
  localparam int ACC_W = WORD_W + WIN_MAX;
  localparam int TOTAL_W = ACC_W + SLICE_SHIFT;
  localparam int CMP_W = TOTAL_W + 1;
  localparam int GAIN_DEAD_SHIFT = 7;
  localparam int OFFSET_DEAD_SHIFT = 3;

  typedef logic signed [WORD_W-1:0] word_sum_t;
  typedef logic [WORD_W-1:0] word_mag_t;

  // A restore or fallback changes every slice, so the open window restarts.
  logic restart;
  logic clear;
  logic active;
  logic take;

  assign restart = i_snap.restore || i_snap.fallback;
  assign clear   = !i_enable || restart;
  assign active  = i_enable && !i_hold && !restart;
  assign take    = i_valid && active;

  // ===========================================================================
  // Stage 1: per-slice word sums and window count
  // ===========================================================================
  word_sum_t [N_SLICE-1:0] sum_nxt;
  word_mag_t [N_SLICE-1:0] mag_nxt;
  word_sum_t [N_SLICE-1:0] sum_r;
  word_mag_t [N_SLICE-1:0] mag_r;
  logic                    take_r;
  logic                    last_r;
  logic      [SHIFT_W-1:0] shift_r;
  logic      [COUNT_W-1:0] count_r;
  logic      [SHIFT_W-1:0] win_shift;
  logic      [COUNT_W-1:0] count_last;
  logic                    last;

  always_comb begin
    for (int s = 0; s < N_SLICE; s++) begin
      sum_nxt[s] = '0;
      mag_nxt[s] = '0;
      for (int phase = 0; phase < PHASES; phase++) begin
        word_sum_t wide;
        wide = WORD_W'(i_word[phase*N_SLICE+s]);
        sum_nxt[s] += wide;
        mag_nxt[s] += (wide < 0) ? -wide : wide;
      end
    end
  end

  assign win_shift  = SHIFT_W'(i_win) + SHIFT_W'(WIN_MIN);
  assign count_last = (COUNT_W'(1) << win_shift) - COUNT_W'(1);
  assign last       = count_r >= count_last;

  always_ff @(posedge i_clk) begin
    sum_r   <= sum_nxt;
    mag_r   <= mag_nxt;
    shift_r <= win_shift;
    if (!i_rst_n || clear) begin
      take_r  <= 1'b0;
      last_r  <= 1'b0;
      count_r <= '0;
    end else begin
      take_r <= take;
      last_r <= take && last;
      if (take) count_r <= last ? '0 : count_r + COUNT_W'(1);
    end
  end

  // ===========================================================================
  // Stage 2: all-slice magnitude of the word
  // ===========================================================================
  logic      [TOTAL_WORD_W-1:0] total_nxt;
  word_sum_t [     N_SLICE-1:0] sum_d_r;
  word_mag_t [     N_SLICE-1:0] mag_d_r;
  logic      [TOTAL_WORD_W-1:0] total_d_r;
  logic                         take_d_r;
  logic                         last_d_r;
  logic      [     SHIFT_W-1:0] shift_d_r;

  always_comb begin
    total_nxt = '0;
    for (int s = 0; s < N_SLICE; s++) total_nxt += TOTAL_WORD_W'(mag_r[s]);
  end

  always_ff @(posedge i_clk) begin
    sum_d_r   <= sum_r;
    mag_d_r   <= mag_r;
    total_d_r <= total_nxt;
    shift_d_r <= shift_r;
    if (!i_rst_n || clear) begin
      take_d_r <= 1'b0;
      last_d_r <= 1'b0;
    end else begin
      take_d_r <= take_r;
      last_d_r <= last_r;
    end
  end

  // ===========================================================================
  // Stage 3: window accumulators
  // ===========================================================================
  // The sums of a closed window stay in place for one cycle while they are
  // compared, and the next word starts the new window from zero.
  logic signed [  ACC_W-1:0] sum_acc_r      [N_SLICE];
  logic        [  ACC_W-1:0] mag_acc_r      [N_SLICE];
  logic        [TOTAL_W-1:0] total_acc_r;
  logic                      restart_r;
  logic                      closed_r;
  logic        [SHIFT_W-1:0] closed_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      for (int s = 0; s < N_SLICE; s++) begin
        sum_acc_r[s] <= '0;
        mag_acc_r[s] <= '0;
      end
      total_acc_r    <= '0;
      restart_r      <= 1'b0;
      closed_r       <= 1'b0;
      closed_shift_r <= SHIFT_W'(WIN_MIN);
    end else begin
      closed_r <= take_d_r && last_d_r;
      if (take_d_r) begin
        for (int s = 0; s < N_SLICE; s++) begin
          sum_acc_r[s] <= (restart_r ? '0 : sum_acc_r[s]) + ACC_W'(sum_d_r[s]);
          mag_acc_r[s] <= (restart_r ? '0 : mag_acc_r[s]) + ACC_W'(mag_d_r[s]);
        end
        total_acc_r    <= (restart_r ? '0 : total_acc_r) + TOTAL_W'(total_d_r);
        restart_r      <= last_d_r;
        closed_shift_r <= shift_d_r;
      end
    end
  end

  // ===========================================================================
  // Stage 4: step decisions
  // ===========================================================================
  // Gain: N_SLICE M(s) against M +/- floor(M / 128). Offset: the sample sum
  // against P 2^(n-3), a mean of 1/8 ADC LSB, with P the active samples of a
  // slice in a word (PHASES / 2 in R106, PHASES in R212). Idle samples are
  // zero, so the sums hold the active samples.
  logic signed [  CMP_W-1:0] gain_high;
  logic signed [  CMP_W-1:0] gain_low;
  logic        [SHIFT_W-1:0] dead_shift;
  logic signed [  ACC_W-1:0] offset_dead;
  logic        [N_SLICE-1:0] offset_up_r;
  logic        [N_SLICE-1:0] offset_down_r;
  logic        [N_SLICE-1:0] gain_up_r;
  logic        [N_SLICE-1:0] gain_down_r;
  logic                      step_r;

  assign gain_high   = CMP_W'(total_acc_r) + CMP_W'(total_acc_r >> GAIN_DEAD_SHIFT);
  assign gain_low    = CMP_W'(total_acc_r) - CMP_W'(total_acc_r >> GAIN_DEAD_SHIFT);
  assign dead_shift  = closed_shift_r - SHIFT_W'(OFFSET_DEAD_SHIFT) + SHIFT_W'(i_rate == RATE_R212);
  assign offset_dead = ACC_W'(PHASES / 2) <<< dead_shift;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_SLICE; s++) begin
      logic signed [CMP_W-1:0] scaled;
      scaled = CMP_W'(mag_acc_r[s]) <<< SLICE_SHIFT;
      offset_up_r[s]   <= sum_acc_r[s] > offset_dead;
      offset_down_r[s] <= sum_acc_r[s] < -offset_dead;
      gain_up_r[s]     <= scaled < gain_low;
      gain_down_r[s]   <= scaled > gain_high;
    end
    if (!i_rst_n || clear) step_r <= 1'b0;
    else step_r <= closed_r;
  end

  // ===========================================================================
  // Stage 5: steps, mean deviation one cycle later, re-centering the next
  // ===========================================================================
  logic               offset_go;
  logic               gain_go;
  logic               mean_due_r;
  logic               recenter_due_r;
  logic [N_SLICE-1:0] offset_up;
  logic [N_SLICE-1:0] offset_down;
  logic [N_SLICE-1:0] gain_up;
  logic [N_SLICE-1:0] gain_down;
  logic               mean_take;
  logic               recenter;

  assign offset_go = step_r && active && !i_offset_freeze;
  assign gain_go   = step_r && active && !i_gain_freeze;
  assign mean_take = mean_due_r && active && !i_gain_freeze;
  assign recenter  = recenter_due_r && active && !i_gain_freeze;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mean_due_r     <= 1'b0;
      recenter_due_r <= 1'b0;
    end else begin
      mean_due_r     <= gain_go;
      recenter_due_r <= mean_take;
    end
  end

  assign offset_up   = offset_go ? offset_up_r : '0;
  assign offset_down = offset_go ? offset_down_r : '0;
  assign gain_up     = gain_go ? gain_up_r : '0;
  assign gain_down   = gain_go ? gain_down_r : '0;

  slice_t      [  N_SLICE-1:0] live_r;
  slice_t      [  N_SLICE-1:0] host_r;
  slice_t      [  N_SLICE-1:0] cand_r;
  slice_t      [  N_SLICE-1:0] lastgood_r;

  // ===========================================================================
  // Gain re-centering
  // ===========================================================================
  // The mean deviation r = rnd(D / N_SLICE), with D the sum of the gain
  // deviations from 1.0, is registered in the cycle after the gain steps and
  // taken from every gain in the cycle after that, so the sum over all slices
  // and the move of every slice fall in separate cycles. A gain written in
  // between is moved by r from its written value.
  logic signed [    DEV_W-1:0] deviation;
  logic signed [SHIFTED_W-1:0] mean_nxt;
  logic signed [SHIFTED_W-1:0] mean_r;
  gain_t       [  N_SLICE-1:0] recentered;

  always_comb begin
    deviation = '0;
    for (int s = 0; s < N_SLICE; s++) begin
      deviation += DEV_W'({1'b0, live_r[s].gain}) - DEV_W'({1'b0, RST_GAIN});
    end
  end

  assign mean_nxt = SHIFTED_W'(round_shift(64'(deviation), SLICE_SHIFT));

  always_ff @(posedge i_clk) begin
    mean_r <= mean_nxt;
  end

  // A gain never moves further outside the clamps than it already is, so a
  // written gain outside them can only come back toward them.
  always_comb begin
    for (int s = 0; s < N_SLICE; s++) begin
      logic signed [SHIFTED_W-1:0] moved;
      logic signed [SHIFTED_W-1:0] low;
      logic signed [SHIFTED_W-1:0] high;
      logic signed [SHIFTED_W-1:0] gain;
      gain  = SHIFTED_W'({1'b0, live_r[s].gain});
      moved = gain - mean_r;
      low   = (live_r[s].gain < GAIN_MIN) ? gain : SHIFTED_W'({1'b0, GAIN_MIN});
      high  = (live_r[s].gain > GAIN_MAX) ? gain : SHIFTED_W'({1'b0, GAIN_MAX});
      if (moved < low) recentered[s] = gain_t'(low);
      else if (moved > high) recentered[s] = gain_t'(high);
      else recentered[s] = gain_t'(moved);
    end
  end

  // ===========================================================================
  // Adaptation steps
  // ===========================================================================
  slice_t [N_SLICE-1:0] adapted;

  always_comb begin
    for (int s = 0; s < N_SLICE; s++) begin
      adapted[s] = live_r[s];

      if (offset_up[s] && (live_r[s].ofs < OFS_MAX)) adapted[s].ofs = live_r[s].ofs + ofs_t'(1);
      else if (offset_down[s] && (live_r[s].ofs > OFS_MIN))
        adapted[s].ofs = live_r[s].ofs - ofs_t'(1);

      if (recenter) adapted[s].gain = recentered[s];
      else if (gain_up[s] && (live_r[s].gain < GAIN_MAX))
        adapted[s].gain = live_r[s].gain + gain_t'(1);
      else if (gain_down[s] && (live_r[s].gain > GAIN_MIN))
        adapted[s].gain = live_r[s].gain - gain_t'(1);
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================
  // An APB write of a field loads the live, host, candidate and last-good
  // copies of that field of its slice and wins over every other update of the
  // field in the same cycle. The field it does not write keeps its own update.
  // The host copy is what a fallback restores.
  slice_t [N_SLICE-1:0] live_nxt;
  slice_t [N_SLICE-1:0] host_nxt;
  slice_t [N_SLICE-1:0] cand_nxt;
  slice_t [N_SLICE-1:0] lastgood_nxt;

  always_comb begin
    for (int s = 0; s < N_SLICE; s++) begin
      logic hit;
      hit = 32'(i_idx) == s;

      host_nxt[s] = host_r[s];
      cand_nxt[s] = i_snap.capture ? live_r[s] : cand_r[s];
      lastgood_nxt[s] = i_snap.promote ? cand_r[s] : lastgood_r[s];
      if (i_snap.fallback) live_nxt[s] = host_r[s];
      else if (i_snap.restore) live_nxt[s] = lastgood_r[s];
      else live_nxt[s] = adapted[s];

      if (i_we_ofs && hit) begin
        live_nxt[s].ofs     = i_ofs;
        host_nxt[s].ofs     = i_ofs;
        cand_nxt[s].ofs     = i_ofs;
        lastgood_nxt[s].ofs = i_ofs;
      end
      if (i_we_gain && hit) begin
        live_nxt[s].gain     = i_gain;
        host_nxt[s].gain     = i_gain;
        cand_nxt[s].gain     = i_gain;
        lastgood_nxt[s].gain = i_gain;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r     <= {N_SLICE{RST_SLICE}};
      host_r     <= {N_SLICE{RST_SLICE}};
      cand_r     <= {N_SLICE{RST_SLICE}};
      lastgood_r <= {N_SLICE{RST_SLICE}};
    end else begin
      live_r     <= live_nxt;
      host_r     <= host_nxt;
      cand_r     <= cand_nxt;
      lastgood_r <= lastgood_nxt;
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
  initial begin
    assert (N_SYM % (2 * N_SLICE) == 0)
    else $fatal(1, "nt_rxfe_slice: N_SYM must be a multiple of 2 N_SLICE");
    assert (N_SLICE == (1 << SLICE_SHIFT))
    else $fatal(1, "nt_rxfe_slice: N_SLICE must be a power of two");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {offset_up, offset_down, gain_up, gain_down, recenter}
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (offset_up & offset_down) == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (gain_up & gain_down) == '0);

  // Step, mean and re-centering cycles of one window never meet those of another
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r |-> !mean_due_r && !recenter_due_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) mean_due_r |-> !recenter_due_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      closed_r |-> !step_r && !mean_due_r && !recenter_due_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_we_ofs, i_we_gain, i_snap, i_enable, i_hold}
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) recenter |-> ((gain_up | gain_down) == '0));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) recenter |-> $past(mean_take));

  logic [N_SLICE-1:0] gain_written;

  always_comb begin
    for (int s = 0; s < N_SLICE; s++) gain_written[s] = i_we_gain && 32'(i_idx) == s;
  end

  // A slice left alone by the host and the sequencer keeps inside its clamps
  for (genvar s = 0; s < N_SLICE; s++) begin : g_clamp_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_we_gain && !i_snap.fallback && !i_snap.restore && live_r[s].gain >= GAIN_MIN
        && live_r[s].gain <= GAIN_MAX |=> live_r[s].gain >= GAIN_MIN && live_r[s].gain <= GAIN_MAX);

    // The registered mean applies to the gains it was taken from, except a
    // gain the host wrote in between
    assert property (@(posedge i_clk) disable iff (!i_rst_n) recenter && !$past(
        gain_written[s]
    ) |-> $stable(
        live_r[s].gain
    ));
  end
`endif

endmodule
