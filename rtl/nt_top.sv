// =============================================================================
// nt_top.sv : PAM4 lane DSP top level
// =============================================================================

module nt_top
  import nt_pkg::*;
  import nt_regs_pkg::*;
#(
    parameter int N_SYM   = NT_SYMS,
    parameter int N_SLICE = NT_SLICES,
    parameter int SEG     = NT_SEG,
    parameter int BLK     = NT_BLK
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // PHY
    input  logic [  N_SYM*ADC_W-1:0] i_adc_data,
    output logic [  N_SYM*DAC_W-1:0] o_dac_data,
    output logic [         PI_W-1:0] o_pi_code,
    output logic [        VGA_W-1:0] o_vga_code,
    output logic [       CTLE_W-1:0] o_ctle_code,
    output logic                     o_rate,
    // Host
    input  logic [      2*N_SYM-1:0] i_tx_data,
    input  logic                     i_tx_valid,
    output logic                     o_tx_ready,
    output logic [      2*N_SYM-1:0] o_rx_data,
    output logic                     o_rx_valid,
    output logic                     o_link_up,
    // APB4
    input  logic                     i_psel,
    input  logic                     i_penable,
    input  logic                     i_pwrite,
    input  logic [       ADDR_W-1:0] i_paddr,
    input  logic [       DATA_W-1:0] i_pwdata,
    input  logic [       STRB_W-1:0] i_pstrb,
    input  logic [       PROT_W-1:0] i_pprot,
    output logic [       DATA_W-1:0] o_prdata,
    output logic                     o_pready,
    output logic                     o_pslverr,
    output logic                     o_irq
);

  localparam int SLICE_IDX_W = $clog2(N_SLICE);

  // ===========================================================================
  // Registers and banks
  // ===========================================================================
  // Every unit but nt_regs takes the lane reset, which the first cycle of a
  // rate change adds to the block reset. nt_cdr also takes the block reset,
  // which alone clears its phase.
  rate_e                              rate;
  rate_e                              lane_rate;
  logic                               rate_busy;
  logic                               restart;
  logic                               tx_open;
  logic                               lane_rst_n;

  assign lane_rst_n = i_rst_n && !restart;
  assign o_rate     = rate;

  // The rate register still holds the old rate in the first cycle of a block
  // reset, so the units see R106 under i_rst_n and reset into its values.
  assign lane_rate = i_rst_n ? rate : RATE_R106;

  cfg_t                               cfg;
  cmd_t                               cmd;
  sts_t                               sts;

  logic                               commit;
  bank_t                              commit_bank;
  bank_t                              live_bank;
  bank_t                              lastgood_bank;

  logic                               slice_wr_offset;
  logic                               slice_wr_gain;
  logic          [ SLICE_IDX_W-1:0]   slice_index;
  ofs_t                               slice_offset;
  gain_t                              slice_gain;
  ofs_t          [     N_SLICE-1:0]   slice_live_offset;
  gain_t         [     N_SLICE-1:0]   slice_live_gain;
  ofs_t          [     N_SLICE-1:0]   slice_lg_offset;
  gain_t         [     N_SLICE-1:0]   slice_lg_gain;

  word_t         [       N_EYE-1:0]   eye_counts;
  word_t         [     N_BURST-1:0]   burst_counts;

  // Sequencer controls
  snap_cmd_t                          snap;
  snap_cmd_t                          cdr_snap;
  logic                               preset_load;
  logic                               preset_applied;
  logic                               preset_flag;
  logic                               seq_search;
  logic                               seq_cdr_en;
  logic                               seq_cdr_track;
  logic                               seq_hold;
  logic                               seq_adapt_en;
  logic          [             1:0]   seq_adapt_stage;
  logic                               seq_slice_adapt_en;
  logic                               seq_link_up;
  logic                               host_valid;
  logic                               irq;
  logic          [ SEQ_STATE_W-1:0]   seq_state;
  logic          [ SEQ_COUNT_W-1:0]   seq_rollbacks;
  logic          [ SEQ_COUNT_W-1:0]   seq_fallbacks;
  logic          [ SEQ_COUNT_W-1:0]   seq_timeouts;
  logic                               seq_timeout_event;
  logic                               seq_link_event;

  // Transmit
  dac_t          [       N_SYM-1:0]   dac_word;
  logic                               tx_underrun;
  word_t                              tx_underrun_cnt;

  // Receive datapath
  sample_t       [       N_SYM-1:0]   adc_word;
  sample_t       [       N_SYM-1:0]   rx_word;
  logic                               rx_valid;
  coef_t                              rx_coef_next;
  ffe_out_t      [       N_SYM-1:0]   ffe_y;
  logic                               ffe_valid;
  coef_t                              ffe_coef_next;
  sym_t          [       N_SYM-1:0]   dfe_dec;
  logic                               dfe_valid;
  det_mode_e                          dfe_mode;
  err_t          [       N_SYM-1:0]   err;
  sym_t          [       N_SYM-1:0]   err_dec;
  ffe_out_t      [       N_SYM-1:0]   err_y;
  logic                               err_valid;
  coef_t                              err_coef;
  sym_t          [       N_SYM-1:0]   mlse_dec;
  logic                               mlse_valid;
  det_mode_e                          mlse_mode;

  // Front-end status
  logic                               sig_det;
  word_t                              adc_sat_cnt;
  logic                               adc_sat_event;

  // Clock recovery
  logic                               cdr_lock;
  logic                               cdr_loop_lock;
  logic                               cdr_lol;
  logic signed   [     INTEG_W-1:0]   cdr_integ;

  // Monitors
  logic                               chk_lock;
  logic                               chk_lol;
  word_t                              chk_err_bits;
  word_t                              chk_err_words;

  logic          [       MSE_W-1:0]   mse;
  logic                               mse_valid;
  logic          [       SNR_W-1:0]   snr;

  // Adaptation
  logic                               diverged;
  logic                               vga_settled;
  logic                               seq_vga_en;
  logic          [             3:0]   slice_win;

  // The DAC word of the lane reset cycle would be a word of the old rate, so
  // it is replaced by zero codes.
  assign adc_word   = i_adc_data;
  assign o_dac_data = restart ? '0 : dac_word;

  nt_regs #(
      .N_SLICE(N_SLICE)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_rate            (rate),
      .o_rate_busy       (rate_busy),
      .o_restart         (restart),
      .o_tx_open         (tx_open),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_prdata          (o_prdata),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .o_irq             (irq),
      .o_cfg             (cfg),
      .o_cmd             (cmd),
      .i_sts             (sts),
      .i_restore         (snap.restore),
      .i_fallback        (snap.fallback),
      .o_commit          (commit),
      .o_commit_bank     (commit_bank),
      .i_live            (live_bank),
      .i_lastgood        (lastgood_bank),
      .i_preset_load     (preset_load),
      .i_search          (seq_search),
      .o_preset          (preset_flag),
      .o_preset_applied  (preset_applied),
      .o_slice_wr_offset (slice_wr_offset),
      .o_slice_wr_gain   (slice_wr_gain),
      .o_slice_index     (slice_index),
      .o_slice_offset    (slice_offset),
      .o_slice_gain      (slice_gain),
      .i_slice_offset    (slice_live_offset),
      .i_slice_gain      (slice_live_gain),
      .i_slice_lg_offset (slice_lg_offset),
      .i_slice_lg_gain   (slice_lg_gain),
      .i_eye             (eye_counts),
      .i_burst           (burst_counts)
  );

  nt_adapt #(
      .N_SYM(N_SYM)
  ) u_adapt (
      .i_clk         (i_clk),
      .i_rst_n       (lane_rst_n),
      .i_rate        (lane_rate),
      .i_commit      (commit),
      .i_commit_bank (commit_bank),
      .i_snap        (snap),
      .i_adapt_en    (seq_adapt_en),
      .i_adapt_stage (seq_adapt_stage),
      .i_vga_en      (seq_vga_en),
      .i_cdr_en      (seq_cdr_en),
      .i_link_up     (seq_link_up),
      .i_hold        (seq_hold),
      .i_freeze      (cfg.freeze),
      .i_adapt_ctrl  (cfg.adapt_ctrl),
      .i_guard       (cfg.guard),
      .i_adapt_win   (cfg.profile.adapt_win),
      .i_dead_zone   (cfg.profile.dead_zone),
      .i_gear        (cfg.gear),
      .i_slice_win   (cfg.profile.slice_win),
      .i_word        (rx_word),
      .i_word_valid  (rx_valid),
      .i_err         (err),
      .i_err_dec     (err_dec),
      .i_err_y       (err_y),
      .i_err_valid   (err_valid),
      .i_err_coef    (err_coef),
      .i_mse         (mse),
      .i_mse_valid   (mse_valid),
      .o_diverged    (diverged),
      .o_vga_settled (vga_settled),
      .o_slice_win   (slice_win),
      .o_live        (live_bank),
      .o_candidate   (),
      .o_lastgood    (lastgood_bank)
  );

  assign o_vga_code  = live_bank.vga;
  assign o_ctle_code = live_bank.ctle;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  // Committed VGA code, loaded with the committed bank of nt_regs
  logic [VGA_W-1:0] committed_vga_r;

  always_ff @(posedge i_clk) begin
    if (!lane_rst_n) begin
      committed_vga_r <= VGA_W'(RST_VGA[int'(lane_rate)]);
    end else begin
      committed_vga_r <= commit_bank.vga;
    end
  end

  nt_seq u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (lane_rst_n),
      .i_rate           (lane_rate),
      .i_enable         (cfg.ctrl.seq_en),
      .i_restart        (cmd.seq_restart),
      .i_clear          (cmd.clr_cnt),
      .i_profile        (cfg.profile),
      .i_max_rollback   (cfg.max_rollback),
      .i_search_en      (cfg.search_en),
      .i_search_tries   (cfg.search_tries),
      .i_preset         (preset_flag),
      .i_vga_code       (live_bank.vga),
      .i_committed_vga  (committed_vga_r),
      .i_manual_cdr_en  (cfg.ctrl.cdr_en),
      .i_manual_track   (cfg.ctrl.cdr_track),
      .i_manual_adapt   (cfg.ctrl.adapt_en),
      .i_manual_slice   (cfg.ctrl.slice_adapt_en),
      .i_sig_det        (sig_det),
      .i_loop_lock      (cdr_loop_lock),
      .i_cdr_lock       (cdr_lock),
      .i_diverged       (diverged),
      .i_vga_settled    (vga_settled),
      .i_mse            (mse),
      .i_mse_valid      (mse_valid),
      .i_mse_limit      (cfg.guard.mse_limit),
      .i_mse_win        (cfg.mon_ctrl.mse_win),
      .i_lock_win       (cfg.cdr_lock.win),
      .i_sd_win         (cfg.sigdet.win),
      .o_cdr_en         (seq_cdr_en),
      .o_cdr_track      (seq_cdr_track),
      .o_hold           (seq_hold),
      .o_adapt_en       (seq_adapt_en),
      .o_adapt_stage    (seq_adapt_stage),
      .o_vga_en         (seq_vga_en),
      .o_slice_adapt_en (seq_slice_adapt_en),
      .o_snap           (snap),
      .o_preset_load    (preset_load),
      .o_search         (seq_search),
      .o_link_up        (seq_link_up),
      .o_state          (seq_state),
      .o_rollbacks      (seq_rollbacks),
      .o_fallbacks      (seq_fallbacks),
      .o_timeouts       (seq_timeouts),
      .o_timeout_event  (seq_timeout_event),
      .o_link_event     (seq_link_event)
  );

  // A preset load zeroes the integrator the way a fallback does
  always_comb begin
    cdr_snap          = snap;
    cdr_snap.fallback = snap.fallback || preset_applied;
  end

  // The status outputs are low from the first reset cycle, ahead of their flops
  assign o_link_up = seq_link_up && lane_rst_n;
  assign o_irq     = irq && i_rst_n;

  // ===========================================================================
  // Transmit path
  // ===========================================================================
  // The host handshake is closed from the first cycle of a rate change to the
  // end of its RESTART, so no word is taken in that time and none is sent twice
  logic tx_ready;
  logic tx_valid;
  logic tx_open_r;

  assign o_tx_ready = tx_ready && tx_open;
  assign tx_valid   = i_tx_valid && tx_open;

  // The transmitter reports an underrun one cycle late, and one from a cycle
  // with the handshake closed is not the host's, so it sets no interrupt
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_open_r <= 1'b1;
    end else begin
      tx_open_r <= tx_open;
    end
  end

  nt_tx #(
      .N_SYM(N_SYM)
  ) u_tx (
      .i_clk        (i_clk),
      .i_rst_n      (lane_rst_n),
      .i_rate       (lane_rate),
      .i_tx_data    (i_tx_data),
      .i_tx_valid   (tx_valid),
      .o_tx_ready   (tx_ready),
      .i_src        (cfg.ctrl.tx_src),
      .i_precode    (cfg.ctrl.tx_precode),
      .i_fir_pre    (cfg.tx_fir.pre),
      .i_fir_main   (cfg.tx_fir.main),
      .i_fir_post1  (cfg.tx_fir.post1),
      .i_fir_post2  (cfg.tx_fir.post2),
      .i_clr_cnt    (cmd.clr_cnt),
      .o_dac_word   (dac_word),
      .o_underrun   (tx_underrun),
      .o_underrun_cnt(tx_underrun_cnt)
  );

  // ===========================================================================
  // Receive datapath
  // ===========================================================================
  nt_rxfe #(
      .N_SYM  (N_SYM),
      .N_SLICE(N_SLICE)
  ) u_rxfe (
      .i_clk           (i_clk),
      .i_rst_n         (lane_rst_n),
      .i_rate          (lane_rate),
      .i_adc_word      (adc_word),
      .i_dac_word      (dac_word),
      .i_loopback      (cfg.ctrl.loopback),
      .i_live_coef     (live_bank.coef),
      .o_word          (rx_word),
      .o_valid         (rx_valid),
      .o_coef_next     (rx_coef_next),
      .i_slice_we_ofs  (slice_wr_offset),
      .i_slice_we_gain (slice_wr_gain),
      .i_slice_idx     (slice_index),
      .i_slice_ofs     (slice_offset),
      .i_slice_gain    (slice_gain),
      .o_slice_ofs     (slice_live_offset),
      .o_slice_gain    (slice_live_gain),
      .o_slice_ofs_lg  (slice_lg_offset),
      .o_slice_gain_lg (slice_lg_gain),
      .i_snap          (snap),
      .i_adapt_en      (seq_slice_adapt_en),
      .i_adapt_hold    (seq_hold),
      .i_slice_win     (slice_win),
      .i_offset_freeze (cfg.slice_ctrl.offset_freeze),
      .i_gain_freeze   (cfg.slice_ctrl.gain_freeze),
      .i_sd_win        (cfg.sigdet.win),
      .i_sd_on         (cfg.sigdet.on),
      .i_sd_off        (cfg.sigdet.off),
      .o_sig_det       (sig_det),
      .i_clr_cnt       (cmd.clr_cnt),
      .o_sat_cnt       (adc_sat_cnt),
      .o_sat_event     (adc_sat_event)
  );

  nt_ffe #(
      .N_SYM(N_SYM)
  ) u_ffe (
      .i_clk       (i_clk),
      .i_rst_n     (lane_rst_n),
      .i_rate      (lane_rate),
      .i_word      (rx_word),
      .i_valid     (rx_valid),
      .i_coef_next (rx_coef_next),
      .o_y         (ffe_y),
      .o_valid     (ffe_valid),
      .o_coef_next (ffe_coef_next)
  );

  nt_lbdfe #(
      .N_SYM(N_SYM),
      .SEG  (SEG)
  ) u_lbdfe (
      .i_clk       (i_clk),
      .i_rst_n     (lane_rst_n),
      .i_rate      (lane_rate),
      .i_y         (ffe_y),
      .i_valid     (ffe_valid),
      .i_coef_next (ffe_coef_next),
      .o_dec       (dfe_dec),
      .o_dec_valid (dfe_valid),
      .o_dec_mode  (dfe_mode),
      .o_err       (err),
      .o_err_dec   (err_dec),
      .o_err_y     (err_y),
      .o_err_valid (err_valid),
      .o_err_coef  (err_coef)
  );

  nt_mlse #(
      .N_SYM(N_SYM),
      .BLK  (BLK)
  ) u_mlse (
      .i_clk       (i_clk),
      .i_rst_n     (lane_rst_n),
      .i_rate      (lane_rate),
      .i_y         (ffe_y),
      .i_valid     (ffe_valid),
      .i_coef_next (ffe_coef_next),
      .o_dec       (mlse_dec),
      .o_valid     (mlse_valid),
      .o_mode      (mlse_mode)
  );

  nt_dec #(
      .N_SYM(N_SYM)
  ) u_dec (
      .i_clk        (i_clk),
      .i_rst_n      (lane_rst_n),
      .i_rate       (lane_rate),
      .i_dfe_dec    (dfe_dec),
      .i_dfe_valid  (dfe_valid),
      .i_dfe_mode   (dfe_mode),
      .i_mlse_dec   (mlse_dec),
      .i_mlse_valid (mlse_valid),
      .i_mlse_mode  (mlse_mode),
      .i_invert     (cfg.ctrl.rx_invert),
      .i_precode    (cfg.ctrl.rx_precode),
      .o_bits       (o_rx_data),
      .o_valid      (host_valid),
      .o_seam       ()
  );

  assign o_rx_valid = host_valid && lane_rst_n;

  // ===========================================================================
  // Clock recovery
  // ===========================================================================
  nt_cdr #(
      .N_SYM(N_SYM)
  ) u_cdr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_lane_rst_n (lane_rst_n),
      .i_rate       (lane_rate),
      .i_err        (err),
      .i_dec        (err_dec),
      .i_valid      (err_valid),
      .i_enable     (seq_cdr_en),
      .i_track      (seq_cdr_track),
      .i_hold       (seq_hold),
      .i_kp_acq     (cfg.profile.kp_acq),
      .i_ki_acq     (cfg.profile.ki_acq),
      .i_kp_trk     (cfg.profile.kp_trk),
      .i_ki_trk     (cfg.profile.ki_trk),
      .i_fd_step    (cfg.profile.fd_step),
      .i_fd_thr     (cfg.profile.fd_thr),
      .i_bal_lock   (cfg.cdr_lock.bal_lock),
      .i_bal_unlock (cfg.cdr_lock.bal_unlock),
      .i_mov_lock   (cfg.cdr_lock.mov_lock),
      .i_mov_unlock (cfg.cdr_lock.mov_unlock),
      .i_lock_win   (cfg.cdr_lock.win),
      .i_eye_thr    (cfg.cdr_lock.eye_thr),
      .i_eye_lock   (cfg.cdr_lock.eye_lock),
      .i_eye_unlock (cfg.cdr_lock.eye_unlock),
      .i_snap       (cdr_snap),
      .o_pi_code    (o_pi_code),
      .o_loop_lock  (cdr_loop_lock),
      .o_lock       (cdr_lock),
      .o_lol        (cdr_lol),
      .o_integ      (cdr_integ),
      .o_vote       ()
  );

  // ===========================================================================
  // Monitors
  // ===========================================================================
  // The checker and the burst histogram take the host valid as the port shows
  // it. The decoder still holds a word of the old rate in the lane reset cycle,
  // and the checker would judge it with the new rate.
  nt_mon #(
      .N_SYM(N_SYM)
  ) u_mon (
      .i_clk       (i_clk),
      .i_rst_n     (lane_rst_n),
      .i_rate      (lane_rate),
      .i_bits      (o_rx_data),
      .i_valid     (o_rx_valid),
      .i_enable    (cfg.ctrl.chk_en),
      .i_pattern   (cfg.ctrl.chk_pat),
      .i_limit     (cfg.chk_limit),
      .i_reseed    (cmd.chk_reseed),
      .i_clr       (cmd.clr_cnt),
      .o_lock      (chk_lock),
      .o_lol       (chk_lol),
      .o_err_bits  (chk_err_bits),
      .o_err_words (chk_err_words),
      .i_err       (err),
      .i_err_valid (err_valid),
      .i_mse_win   (cfg.mon_ctrl.mse_win),
      .o_mse       (mse),
      .o_mse_valid (mse_valid),
      .i_level     (live_bank.coef.level),
      .o_snr       (snr),
      .i_y         (ffe_y),
      .i_y_valid   (ffe_valid),
      .i_eye_enable(cfg.ctrl.eye_en),
      .i_eye_dwell (cfg.mon_ctrl.eye_dwell),
      .o_eye       (eye_counts),
      .o_burst     (burst_counts)
  );

  // ===========================================================================
  // Status
  // ===========================================================================
  logic sig_det_r;
  logic diverged_r;
  logic los_event;
  logic diverge_event;

  always_ff @(posedge i_clk) begin
    if (!lane_rst_n) begin
      sig_det_r  <= 1'b0;
      diverged_r <= 1'b0;
    end else begin
      sig_det_r  <= sig_det;
      diverged_r <= diverged;
    end
  end

  assign los_event     = sig_det_r && !sig_det;
  assign diverge_event = diverged && !diverged_r;

  always_comb begin
    sts                    = '0;
    sts.sig_det            = sig_det;
    sts.cdr_lock           = cdr_lock;
    sts.link_up            = seq_link_up;
    sts.chk_lock           = chk_lock;
    sts.diverged           = diverged;
    sts.seq_state          = seq_state;
    sts.rollbacks          = seq_rollbacks;
    sts.fallbacks          = seq_fallbacks;
    sts.timeouts           = seq_timeouts;
    sts.pi_code            = o_pi_code;
    sts.cdr_integ          = cdr_integ;
    sts.adc_sat_cnt        = adc_sat_cnt;
    sts.tx_underrun_cnt    = tx_underrun_cnt;
    sts.chk_err_bits       = chk_err_bits;
    sts.chk_err_words      = chk_err_words;
    sts.mse                = mse;
    sts.snr                = snr;
    sts.events.adc_sat     = adc_sat_event;
    sts.events.link_up     = seq_link_event;
    sts.events.chk_lol     = chk_lol;
    sts.events.tx_underrun = tx_underrun && tx_open_r;
    sts.events.timeout     = seq_timeout_event;
    sts.events.diverge     = diverge_event;
    sts.events.lol         = cdr_lol;
    sts.events.los         = los_event;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Host receive valid never rises in reset
  a_rx_valid_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rx_valid && !o_link_up && !o_irq);

  a_lane_reset :
  assert property (@(posedge i_clk) !lane_rst_n |-> !o_rx_valid && !o_link_up && !o_tx_ready);

  // The PI code moves at most one step per cycle, through a rate change too
  a_pi_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |->
      (o_pi_code == $past(o_pi_code)) || (o_pi_code == $past(o_pi_code) + 1'b1)
      || (o_pi_code == $past(o_pi_code) - 1'b1));

  // No host word is taken during a rate change
  a_tx_closed_in_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rate_busy |-> !o_tx_ready);

  // The rate on the port changes only in the lane reset cycle
  a_rate_at_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && o_rate != $past(o_rate) |-> restart && !lane_rst_n);

  a_dac_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart |-> o_dac_data == '0);

  // No host word reaches the checker in the lane reset cycle
  a_chk_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart |-> !chk_lol);

  // A commit never reaches the live bank during a rate change
  a_commit_after_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rate_busy |-> !u_regs.host_commit);
`endif

endmodule
