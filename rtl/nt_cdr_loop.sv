// =============================================================================
// nt_cdr_loop.sv : CDR vote sum and second-order loop filter
// =============================================================================

module nt_cdr_loop
  import nt_pkg::*;
#(
    parameter  int N_SYM   = NT_SYMS,
    parameter  int GROUP   = 16,
    localparam int N_GROUP = N_SYM / GROUP,
    localparam int GROUP_W = $clog2(GROUP) + 2
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_lane_rst_n,
    input  rate_e                                  i_rate,
    input  logic signed [N_GROUP-1:0][GROUP_W-1:0] i_group,
    input  logic                                   i_valid,
    input  logic                                   i_enable,
    input  logic                                   i_track,
    input  logic                                   i_hold,
    input  logic        [        4:0]              i_kp_acq,
    input  logic        [        4:0]              i_ki_acq,
    input  logic        [        4:0]              i_kp_trk,
    input  logic        [        4:0]              i_ki_trk,
    input  logic        [        2:0]              i_fd_step,
    input  logic        [        2:0]              i_fd_thr,
    input  logic                                   i_lock,
    input  snap_cmd_t                              i_snap,
    output pi_code_t                               o_pi_code,
    output logic signed [INTEG_W-1:0]              o_integ,
    output logic signed [ VOTE_W-1:0]              o_vote,
    output logic                                   o_vote_valid
);

  // ===========================================================================
  // Widths and limits
  // ===========================================================================
  localparam int SUM_W = ($clog2(N_SYM) + 2 > VOTE_W + 1) ? $clog2(N_SYM) + 2 : VOTE_W + 1;
  localparam int PHASE_W = PI_W + PHASE_FRAC;
  localparam int SHIFT_W = VOTE_W + 32;

  // P saturates at 2^28, well past the clamp, so that the clamp decision is
  // unchanged. dI saturates at 2^27, past the whole integrator range.
  localparam int PROP_W = INTEG_W + 2;
  localparam int DINT_W = INTEG_W + 1;
  localparam int INC_W = PROP_W + 1;

  // The vote keeps its range per symbol, so R106 saturates one bit narrower
  localparam logic signed [SUM_W-1:0] VOTE_MAX = SUM_W'((1 <<< (VOTE_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] VOTE_MIN = -SUM_W'(1 <<< (VOTE_W - 1));
  localparam logic signed [SUM_W-1:0] HALF_VOTE_MAX = SUM_W'((1 <<< (VOTE_W - 2)) - 1);
  localparam logic signed [SUM_W-1:0] HALF_VOTE_MIN = -SUM_W'(1 <<< (VOTE_W - 2));
  localparam logic signed [SHIFT_W-1:0] PROP_MAX = (SHIFT_W'(1) <<< (PROP_W - 1)) - 1;
  localparam logic signed [SHIFT_W-1:0] PROP_MIN = -(SHIFT_W'(1) <<< (PROP_W - 1));
  localparam logic signed [SHIFT_W-1:0] DINT_MAX = (SHIFT_W'(1) <<< (DINT_W - 1)) - 1;
  localparam logic signed [SHIFT_W-1:0] DINT_MIN = -(SHIFT_W'(1) <<< (DINT_W - 1));
  localparam logic signed [DINT_W:0] INTEG_MAX = ((DINT_W + 1)'(1) <<< (INTEG_W - 1)) - 1;
  localparam logic signed [DINT_W:0] INTEG_MIN = -((DINT_W + 1)'(1) <<< (INTEG_W - 1));
  localparam logic signed [INC_W-1:0] STEP = INC_W'(1) <<< PHASE_FRAC;
  localparam logic [PHASE_W-1:0] PHASE_STEP = PHASE_W'(1) <<< PHASE_FRAC;

  // ===========================================================================
  // Saturation
  // ===========================================================================
  // Every saturated term is sign-extended to the shifted width, the widest
  // of them, and cut back to its own width after the clip.
  function automatic logic signed [SHIFT_W-1:0] clip(input logic signed [SHIFT_W-1:0] value,
                                                     input logic signed [SHIFT_W-1:0] low,
                                                     input logic signed [SHIFT_W-1:0] high);
    if (value > high) begin
      return high;
    end else if (value < low) begin
      return low;
    end
    return value;
  endfunction

  // ===========================================================================
  // Sum stage
  // ===========================================================================
  logic signed [  SUM_W-1:0] vote_sum;
  logic signed [  SUM_W-1:0] vote_max;
  logic signed [  SUM_W-1:0] vote_min;
  logic signed [ VOTE_W-1:0] vote_nxt;
  logic        [        4:0] kp;
  logic        [        4:0] ki;
  logic signed [SHIFT_W-1:0] prop_wide;
  logic signed [SHIFT_W-1:0] dinteg_wide;
  logic signed [ PROP_W-1:0] prop_nxt;
  logic signed [ DINT_W-1:0] dinteg_nxt;

  logic signed [ VOTE_W-1:0] vote_r;
  logic signed [ PROP_W-1:0] prop_r;
  logic signed [ DINT_W-1:0] dinteg_r;
  logic                      valid_r;
  logic                      track_r;

  always_comb begin
    vote_sum = '0;
    for (int g = 0; g < N_GROUP; g++) begin
      vote_sum = vote_sum + SUM_W'($signed(i_group[g]));
    end
  end

  assign vote_max    = (i_rate == RATE_R212) ? VOTE_MAX : HALF_VOTE_MAX;
  assign vote_min    = (i_rate == RATE_R212) ? VOTE_MIN : HALF_VOTE_MIN;
  assign vote_nxt    = VOTE_W'(clip(SHIFT_W'(vote_sum), SHIFT_W'(vote_min), SHIFT_W'(vote_max)));

  // Gain shifts
  assign kp          = i_track ? i_kp_trk : i_kp_acq;
  assign ki          = i_track ? i_ki_trk : i_ki_acq;
  assign prop_wide   = SHIFT_W'(vote_nxt) <<< kp;
  assign dinteg_wide = SHIFT_W'(vote_nxt) <<< ki;

  assign prop_nxt    = PROP_W'(clip(prop_wide, PROP_MIN, PROP_MAX));
  assign dinteg_nxt  = DINT_W'(clip(dinteg_wide, DINT_MIN, DINT_MAX));

  always_ff @(posedge i_clk) begin
    if (!i_lane_rst_n) begin
      vote_r   <= '0;
      prop_r   <= '0;
      dinteg_r <= '0;
      valid_r  <= 1'b0;
      track_r  <= 1'b0;
    end else begin
      vote_r   <= vote_nxt;
      prop_r   <= prop_nxt;
      dinteg_r <= dinteg_nxt;
      valid_r  <= i_valid;
      track_r  <= i_track;
    end
  end

  // ===========================================================================
  // Update stage
  // ===========================================================================
  logic signed [INTEG_W-1:0] integ_r;
  logic        [PHASE_W-1:0] phase_r;
  logic signed [  INC_W-1:0] inc;
  logic                      update;
  logic                      clamp_up;
  logic                      clamp_down;
  logic                      dinteg_keep;
  logic                      fstep_keep;
  logic        [PHASE_W-1:0] phase_free;
  logic        [PHASE_W-1:0] phase_nxt;
  logic signed [INTEG_W-1:0] fstep;
  logic signed [   DINT_W:0] sum_both;
  logic signed [   DINT_W:0] sum_dinteg;
  logic signed [   DINT_W:0] sum_fstep;
  logic signed [   DINT_W:0] integ_sat;
  logic signed [INTEG_W-1:0] integ_nxt;

  logic signed [INTEG_W-1:0] candidate_r;
  logic signed [INTEG_W-1:0] lastgood_r;

  assign update     = valid_r && i_enable && !i_hold;
  assign inc        = INC_W'(prop_r) + INC_W'(integ_r);
  assign clamp_up   = inc > STEP;
  assign clamp_down = inc < -STEP;

  // The unclamped phase is one three-input sum, so the clamp decision runs
  // beside it rather than ahead of it.
  assign phase_free = phase_r + PHASE_W'(prop_r) + PHASE_W'(integ_r);

  always_comb begin
    phase_nxt = phase_r;
    if (update) begin
      if (clamp_up) begin
        phase_nxt = phase_r + PHASE_STEP;
      end else if (clamp_down) begin
        phase_nxt = phase_r - PHASE_STEP;
      end else begin
        phase_nxt = phase_free;
      end
    end
  end

  // ===========================================================================
  // Slip detector
  // ===========================================================================
  nt_cdr_slip u_slip (
      .i_clk   (i_clk),
      .i_rst_n (i_lane_rst_n),
      .i_rate  (i_rate),
      .i_vote  (vote_r),
      .i_update(update),
      .i_clear (!i_enable || track_r || i_lock),
      .i_step  (i_fd_step),
      .i_thr   (i_fd_thr),
      .o_step  (fstep)
  );

  // ===========================================================================
  // Integrator with anti-windup
  // ===========================================================================
  // Each term is dropped on its own sign while the clamp pushes the same way.
  // The three sums are saturated beside the clamp decision, which only selects.
  assign dinteg_keep = (clamp_up && dinteg_r > 0) || (clamp_down && dinteg_r < 0);
  assign fstep_keep  = (clamp_up && fstep > 0) || (clamp_down && fstep < 0);
  assign sum_both    = (DINT_W + 1)'(integ_r) + (DINT_W + 1)'(dinteg_r) + (DINT_W + 1)'(fstep);
  assign sum_dinteg  = (DINT_W + 1)'(integ_r) + (DINT_W + 1)'(dinteg_r);
  assign sum_fstep   = (DINT_W + 1)'(integ_r) + (DINT_W + 1)'(fstep);

  function automatic logic signed [DINT_W:0] integ_clip(input logic signed [DINT_W:0] value);
    return (DINT_W + 1)'(clip(SHIFT_W'(value), SHIFT_W'(INTEG_MIN), SHIFT_W'(INTEG_MAX)));
  endfunction

  always_comb begin
    case ({
      dinteg_keep, fstep_keep
    })
      2'b00:   integ_sat = integ_clip(sum_both);
      2'b01:   integ_sat = integ_clip(sum_dinteg);
      2'b10:   integ_sat = integ_clip(sum_fstep);
      default: integ_sat = (DINT_W + 1)'(integ_r);
    endcase
  end

  always_comb begin
    integ_nxt = integ_r;
    if (i_snap.fallback) begin
      integ_nxt = '0;
    end else if (i_snap.restore) begin
      integ_nxt = lastgood_r;
    end else if (update) begin
      integ_nxt = INTEG_W'(integ_sat);
    end
  end

  // The interpolator step is the same time in both rates, so the phase is
  // cleared by the block reset alone. The lane reset holds it and drops the
  // update of its cycle, so the code never jumps at a rate change.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (i_lane_rst_n) begin
      phase_r <= phase_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_lane_rst_n) begin
      integ_r <= '0;
    end else begin
      integ_r <= integ_nxt;
    end
  end

  // ===========================================================================
  // Integrator snapshots
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_lane_rst_n) begin
      candidate_r <= '0;
      lastgood_r  <= '0;
    end else begin
      if (i_snap.capture) begin
        candidate_r <= integ_r;
      end
      if (i_snap.promote) begin
        lastgood_r <= candidate_r;
      end
    end
  end

  assign o_pi_code    = phase_r[PHASE_W-1:PHASE_FRAC];
  assign o_integ      = integ_r;
  assign o_vote       = vote_r;
  assign o_vote_valid = valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_pi_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (o_pi_code == $past(
      o_pi_code
  )) || (o_pi_code == $past(
      o_pi_code
  ) + 1'b1) || (o_pi_code == $past(
      o_pi_code
  ) - 1'b1));

  a_lane_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_lane_rst_n |=> $stable(phase_r));

  a_hold_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_enable || i_hold) |=> $stable(
      phase_r
  ));

  a_hold_integ :
  assert property (@(posedge i_clk) disable iff (!i_lane_rst_n)
    ((!i_enable || i_hold) && !i_snap.restore && !i_snap.fallback) |=> $stable(
      integ_r
  ));

  a_integ_range :
  assert property (@(posedge i_clk) integ_sat >= INTEG_MIN && integ_sat <= INTEG_MAX);

  a_windup_up :
  assert property (@(posedge i_clk) disable iff (!i_lane_rst_n)
    (update && clamp_up && !i_snap.restore && !i_snap.fallback) |=> integ_r <= $past(
      integ_r
  ));

  a_windup_down :
  assert property (@(posedge i_clk) disable iff (!i_lane_rst_n)
    (update && clamp_down && !i_snap.restore && !i_snap.fallback) |=> integ_r >= $past(
      integ_r
  ));
`endif

endmodule
