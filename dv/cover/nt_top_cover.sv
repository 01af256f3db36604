// =============================================================================
// nt_top_cover.sv : cover points of the test plan
// =============================================================================

module nt_top_cover
  import nt_pkg::*;
#(
    parameter int N_SYM   = NT_SYMS,
    parameter int N_SLICE = NT_SLICES
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [N_SYM*ADC_W-1:0] i_adc_data,
    input logic                   i_tx_valid,
    input logic                   i_psel,
    input logic                   i_penable,
    input logic                   i_pwrite,
    input logic [           11:0] i_paddr,
    input logic                   o_pslverr,
    input logic                   o_rx_valid,
    input logic                   o_tx_ready,
    input logic [       PI_W-1:0] o_pi_code
);

  // ===========================================================================
  // Signals of the units
  // ===========================================================================
  // The units are read through their ports where the ports carry the event,
  // and through named internal signals only for requests that no port shows.
  localparam int H1_MAX = (1 << (H1_W - 1)) - 1;
  localparam int H1_MIN = -(1 << (H1_W - 1));
  localparam int H2_MAX = (1 << (H2_W - 1)) - 1;
  localparam int H2_MIN = -(1 << (H2_W - 1));
  localparam int N_EYE_BINS = 64;
  localparam int N_BURST_BINS = 16;
  localparam int PI_MAX = (1 << PI_W) - 1;

  // SEQ_STATUS.STATE encodings
  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_RESET = 4'd1;
  localparam logic [3:0] ST_SIGDET = 4'd2;
  localparam logic [3:0] ST_VGA = 4'd3;
  localparam logic [3:0] ST_CDR = 4'd4;
  localparam logic [3:0] ST_STAGE0 = 4'd5;
  localparam logic [3:0] ST_STAGE1 = 4'd6;
  localparam logic [3:0] ST_TRACK = 4'd7;
  localparam logic [3:0] ST_LOS = 4'd8;

  logic      [3:0] state;
  logic      [3:0] state_r;
  logic            restart;
  logic            seq_enable;
  logic            adapt_en;
  snap_cmd_t       snap;
  logic            timeout;
  coef_t           live;
  logic            commit;
  logic            preset_load;
  logic            search;
  logic            preset_flag;
  logic            commit_req;
  logic            restore_in;
  logic            step_valid;
  rate_e           rate;
  int              last_active;

  assign state       = nt_top.u_seq.o_state;
  assign restart     = nt_top.u_seq.i_restart;
  assign seq_enable  = nt_top.u_seq.i_enable;
  assign adapt_en    = nt_top.u_seq.o_adapt_en;
  assign snap        = nt_top.u_seq.o_snap;
  assign timeout     = nt_top.u_seq.o_timeout_event;
  assign live        = nt_top.u_adapt.o_live.coef;
  assign commit      = nt_top.u_regs.host_commit;
  assign preset_load = nt_top.u_regs.o_preset_applied;
  assign search      = nt_top.u_seq.o_search;
  assign preset_flag = nt_top.u_regs.o_preset;
  assign commit_req  = nt_top.u_regs.commit_req_r;
  assign restore_in  = nt_top.u_regs.i_restore;
  assign step_valid  = nt_top.u_adapt.step_valid;
  assign rate        = nt_top.rate;

  // Last active symbol of a word in the rate in force
  assign last_active = (rate == RATE_R212) ? N_SYM - 1 : N_SYM / 2 - 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) state_r <= '0;
    else state_r <= state;
  end

  // ===========================================================================
  // Line rate and rate change
  // ===========================================================================
  // A change is seen at the ports: out of reset o_tx_ready is low only in the
  // first cycle and from the start of a change to its end.
  logic  ready_seen_r;
  logic  changing;
  logic  changing_r;
  rate_e rate_r;
  rate_e start_rate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_seen_r <= 1'b0;
      changing_r   <= 1'b0;
      rate_r       <= RATE_R106;
      start_rate_r <= RATE_R106;
    end else begin
      ready_seen_r <= ready_seen_r || o_tx_ready;
      changing_r   <= changing;
      rate_r       <= rate;
      if (changing && !changing_r) start_rate_r <= rate;
    end
  end

  assign changing = ready_seen_r && !o_tx_ready;

  c_rate_r106_word :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rate == RATE_R106 && o_rx_valid);
  c_rate_r212_word :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rate == RATE_R212 && o_rx_valid);
  c_rate_change_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rate_r == RATE_R106 && rate == RATE_R212);
  c_rate_change_down :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rate_r == RATE_R212 && rate == RATE_R106);
  c_rate_restart_same :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    changing_r && !changing && rate == start_rate_r);
  c_rate_change_traffic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) changing && !changing_r && o_rx_valid);
  c_rate_meet_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) changing && commit_req);
  c_rate_meet_restore :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) changing && restore_in);
  c_rate_meet_fallback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) changing && nt_top.u_regs.i_fallback);
  c_rate_meet_preset_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) changing && nt_top.preset_load);
  c_rate_held_commit_applied :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) changing_r && !changing && commit);
  c_rate_meet_reset :
  cover property (@(posedge i_clk) changing_r && !i_rst_n);
  c_rate_r212_restore :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rate == RATE_R212 && snap.restore);
  c_rate_r212_fallback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rate == RATE_R212 && snap.fallback);
  c_rate_r212_link_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rate == RATE_R212 && state == ST_TRACK);
  c_rate_pi_kept :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rate_r != rate && o_pi_code != '0);

  // ===========================================================================
  // Corner cases of the requirements
  // ===========================================================================
  // Seed carried across words, one point per seed level
  logic       dec_valid_r;
  logic [1:0] last_dec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
      last_dec_r  <= '0;
    end else begin
      dec_valid_r <= nt_top.u_lbdfe.o_dec_valid;
      last_dec_r  <= nt_top.u_lbdfe.o_dec[last_active];
    end
  end

  logic seed_word;

  assign seed_word = dec_valid_r && nt_top.u_lbdfe.o_dec_valid && live.mode == MODE_DFE && live.h1 != '0;

  c_corner_seed_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) seed_word && last_dec_r == 2'd0);
  c_corner_seed_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) seed_word && last_dec_r == 2'd1);
  c_corner_seed_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) seed_word && last_dec_r == 2'd2);
  c_corner_seed_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) seed_word && last_dec_r == 2'd3);

  // Seed pair (d(-1), d(-2)) carried into a two-tap word, one point per pair
  logic [1:0] prev_dec_r;
  logic       pair_word;
  logic [3:0] seed_pair;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) prev_dec_r <= '0;
    else prev_dec_r <= nt_top.u_lbdfe.o_dec[last_active-1];
  end

  assign pair_word = seed_word && live.h2 != '0;
  assign seed_pair = {last_dec_r, prev_dec_r};

  c_corner_seed_pair_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd0);
  c_corner_seed_pair_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd1);
  c_corner_seed_pair_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd2);
  c_corner_seed_pair_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd3);
  c_corner_seed_pair_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd4);
  c_corner_seed_pair_5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd5);
  c_corner_seed_pair_6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd6);
  c_corner_seed_pair_7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd7);
  c_corner_seed_pair_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd8);
  c_corner_seed_pair_9 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd9);
  c_corner_seed_pair_10 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd10);
  c_corner_seed_pair_11 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd11);
  c_corner_seed_pair_12 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd12);
  c_corner_seed_pair_13 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd13);
  c_corner_seed_pair_14 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd14);
  c_corner_seed_pair_15 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_word && seed_pair == 4'd15);

  // Interpolator code wrapping while the coefficients adapt
  logic [PI_W-1:0] pi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pi_r <= '0;
    else pi_r <= o_pi_code;
  end

  c_corner_pi_wrap_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    adapt_en && pi_r == PI_W'(PI_MAX) && o_pi_code == '0);

  c_corner_pi_wrap_down :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    adapt_en && pi_r == '0 && o_pi_code == PI_W'(PI_MAX));

  // Maximum DFE tap in DFE mode with precoding on and off, for 16 host words
  logic max_tap;
  logic [4:0] max_words_r;

  assign max_tap = live.mode == MODE_DFE && (live.h1 == h1_t'(H1_MAX) || live.h1 == h1_t'(H1_MIN));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !max_tap) max_words_r <= '0;
    else if (o_rx_valid && max_words_r != '1) max_words_r <= max_words_r + 1'b1;
  end

  c_corner_max_tap_precode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    max_words_r == 5'd16 && nt_top.u_dec.i_precode);

  c_corner_max_tap_plain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    max_words_r == 5'd16 && !nt_top.u_dec.i_precode);

  // Second tap at its clamps in the live bank
  c_h2_clamp_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) live.h2 == h2_t'(H2_MAX));
  c_h2_clamp_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) live.h2 == h2_t'(H2_MIN));

  // Pending MLSE switch entered, and ended by the h2 drain under traffic
  c_drain_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    nt_top.u_adapt.pending_r && !$past(nt_top.u_adapt.pending_r));
  c_drain_switch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(nt_top.u_adapt.pending_r) && !nt_top.u_adapt.pending_r && live.mode == MODE_MLSE
        && o_rx_valid);

  // Commit applied while host words flow in both directions
  c_corner_commit_traffic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit && o_rx_valid && i_tx_valid);

  // Sequencer restart while the coefficients adapt
  c_corner_restart_adapting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    restart && seq_enable && adapt_en &&
    (state == ST_STAGE0 || state == ST_STAGE1 || state == ST_TRACK));

  // ===========================================================================
  // Sequencer states
  // ===========================================================================
  c_state_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state == ST_IDLE);
  c_state_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state == ST_RESET);
  c_state_sigdet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state == ST_SIGDET);
  c_state_vga :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state == ST_VGA);
  c_state_cdr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state == ST_CDR);
  c_state_stage0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state == ST_STAGE0);
  c_state_stage1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state == ST_STAGE1);
  c_state_track :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state == ST_TRACK);
  c_state_los :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state == ST_LOS);

  // ===========================================================================
  // Sequencer transitions
  // ===========================================================================
  // A decision shows on the outputs together with the new state, so each
  // transition is the pair of states with the command or event of the cycle.
  logic moved;
  logic rollback;
  logic fallback;

  assign moved    = state_r != state;
  assign rollback = snap.restore;
  assign fallback = snap.fallback;

  `define NT_TRANSITION(NAME, FROM, TO, EXTRA) \
    c_trans_``NAME : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      state_r == FROM && state == TO && (EXTRA));

  `NT_TRANSITION(idle_reset, ST_IDLE, ST_RESET, 1'b1)
  `NT_TRANSITION(reset_sigdet, ST_RESET, ST_SIGDET, 1'b1)
  `NT_TRANSITION(sigdet_vga, ST_SIGDET, ST_VGA, 1'b1)
  `NT_TRANSITION(sigdet_timeout, ST_SIGDET, ST_SIGDET, timeout)
  `NT_TRANSITION(vga_los, ST_VGA, ST_LOS, 1'b1)
  `NT_TRANSITION(vga_cdr, ST_VGA, ST_CDR, 1'b1)
  `NT_TRANSITION(vga_timeout, ST_VGA, ST_CDR, timeout && !rollback)
  `NT_TRANSITION(cdr_los, ST_CDR, ST_LOS, 1'b1)
  `NT_TRANSITION(cdr_stage0, ST_CDR, ST_STAGE0, 1'b1)
  `NT_TRANSITION(cdr_timeout, ST_CDR, ST_CDR, timeout && rollback)
  `NT_TRANSITION(stage0_los, ST_STAGE0, ST_LOS, 1'b1)
  `NT_TRANSITION(stage0_lol, ST_STAGE0, ST_CDR, rollback)
  `NT_TRANSITION(stage0_div, ST_STAGE0, ST_STAGE0, rollback && !timeout)
  `NT_TRANSITION(stage0_stage1, ST_STAGE0, ST_STAGE1, 1'b1)
  `NT_TRANSITION(stage0_timeout, ST_STAGE0, ST_STAGE0, rollback && timeout)
  `NT_TRANSITION(stage1_los, ST_STAGE1, ST_LOS, 1'b1)
  `NT_TRANSITION(stage1_lol, ST_STAGE1, ST_CDR, rollback)
  `NT_TRANSITION(stage1_div, ST_STAGE1, ST_STAGE0, rollback && !timeout)
  `NT_TRANSITION(stage1_track, ST_STAGE1, ST_TRACK, 1'b1)
  `NT_TRANSITION(stage1_timeout, ST_STAGE1, ST_STAGE0, rollback && timeout)
  `NT_TRANSITION(track_los, ST_TRACK, ST_LOS, 1'b1)
  `NT_TRANSITION(track_lol, ST_TRACK, ST_CDR, rollback)
  `NT_TRANSITION(track_div, ST_TRACK, ST_STAGE0, rollback)
  `NT_TRANSITION(los_vga, ST_LOS, ST_VGA, rollback)
  `NT_TRANSITION(los_timeout, ST_LOS, ST_LOS, timeout)

  `undef NT_TRANSITION

  // STAGE1 left by a stall before its timeout
  logic stall_early_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stall_early_r <= 1'b0;
    else stall_early_r <= nt_top.u_seq.stall && !nt_top.u_seq.time_up;
  end

  c_trans_stage1_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_STAGE1 && state == ST_STAGE0 && rollback && timeout && stall_early_r);

  c_trans_fallback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    fallback && state == ST_SIGDET && state_r != ST_SIGDET);

  c_trans_disable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) moved && state == ST_IDLE);

  c_trans_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    state == ST_RESET && state_r != ST_IDLE && state_r != ST_RESET);

  // ===========================================================================
  // Preset search
  // ===========================================================================
  // A load shows together with SIGDET, so the state before it tells a load
  // that replaced a restore in the stages or TRACK from one after a CDR try.
  logic search_r;
  logic flag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_r <= 1'b0;
      flag_r   <= 1'b0;
    end else begin
      search_r <= search;
      flag_r   <= preset_flag;
    end
  end

  c_search_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) preset_load);

  c_search_step_rollback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    nt_top.u_seq.o_preset_load && state == ST_SIGDET &&
    (state_r == ST_STAGE0 || state_r == ST_STAGE1 || state_r == ST_TRACK));

  // VGA decides a load only for a fit rejection
  c_search_fit_reject :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    nt_top.u_seq.o_preset_load && state == ST_SIGDET && state_r == ST_VGA);

  c_search_end_settle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    search_r && !search && state == ST_TRACK && preset_flag);

  c_search_end_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    search_r && !search && flag_r && !preset_flag && state != ST_IDLE);

  // ===========================================================================
  // Detector mode changes
  // ===========================================================================
  logic dfe_mode_r;
  logic dfe_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dfe_mode_r  <= 1'b0;
      dfe_valid_r <= 1'b0;
    end else begin
      dfe_mode_r  <= nt_top.u_dec.i_dfe_mode;
      dfe_valid_r <= nt_top.u_dec.i_dfe_valid;
    end
  end

  c_mode_dfe_to_mlse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dfe_valid_r && nt_top.u_dec.i_dfe_valid && dfe_mode_r == MODE_DFE &&
    nt_top.u_dec.i_dfe_mode == MODE_MLSE);

  c_mode_mlse_to_dfe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dfe_valid_r && nt_top.u_dec.i_dfe_valid && dfe_mode_r == MODE_MLSE &&
    nt_top.u_dec.i_dfe_mode == MODE_DFE);

  // ===========================================================================
  // DFE span
  // ===========================================================================
  // The engine's rule signals hold in the visit cycle, indexed like the window
  // sums, and the main position of that cycle is the live one.
  logic                            transfer_toward;
  logic                            transfer_outward;
  logic [nt_adapt_pkg::N_COEF-1:0] pair_held;
  logic [nt_adapt_pkg::N_COEF-1:0] reversal_held;

  assign transfer_toward  = nt_top.u_adapt.u_engine.transfer_toward;
  assign transfer_outward = nt_top.u_adapt.u_engine.transfer_outward;
  assign pair_held        = nt_top.u_adapt.u_engine.pair_held;
  assign reversal_held    = nt_top.u_adapt.u_engine.reversal_held;

  c_span_transfer_toward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) transfer_toward);

  c_span_transfer_outward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) transfer_outward);

  c_span_pair_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_held[live.main_pos+2]);

  c_span_pair_second :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_held[live.main_pos+3]);

  c_span_reversal_h1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reversal_held[nt_adapt_pkg::IDX_H1]);

  c_span_reversal_tap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reversal_held[NT_TAPS-1:0] != '0);

  // ===========================================================================
  // Requests that meet
  // ===========================================================================
  c_meet_restore_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) restore_in && commit_req && !step_valid);

  c_meet_restore_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    snap.restore && step_valid && !commit_req);

  c_meet_commit_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit && step_valid);

  c_meet_restore_commit_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) restore_in && commit_req && step_valid);

  c_meet_fallback_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) nt_top.u_regs.i_fallback && commit_req);

  c_meet_fallback_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) snap.fallback && step_valid);

  c_meet_commit_snapshot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit && (snap.capture || snap.promote));

  c_meet_slice_write_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (nt_top.u_rxfe.u_slice.i_we_ofs || nt_top.u_rxfe.u_slice.i_we_gain) &&
    (nt_top.u_rxfe.u_slice.offset_go || nt_top.u_rxfe.u_slice.gain_go));

  c_meet_set_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (nt_top.u_regs.int_set & nt_top.u_regs.int_clear) != '0);

  c_meet_clear_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    nt_top.u_rxfe.i_clr_cnt && nt_top.u_rxfe.rail_r != '0);

  // ===========================================================================
  // Faults
  // ===========================================================================
  // A slice is taken as stuck when all its samples of 64 words in a row hold
  // one code, which random or channel traffic does not produce.
  localparam int STUCK_WORDS = 64;

  logic [N_SLICE-1:0]            same;
  logic [N_SLICE-1:0][ADC_W-1:0] code_r;
  logic [N_SLICE-1:0][      6:0] run_r;

  for (genvar s = 0; s < N_SLICE; s++) begin : g_stuck
    always_comb begin
      same[s] = 1'b1;
      for (int k = s; k < N_SYM; k += N_SLICE) begin
        if (k <= last_active) same[s] &= i_adc_data[k*ADC_W+:ADC_W] == i_adc_data[s*ADC_W+:ADC_W];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        code_r[s] <= '0;
        run_r[s]  <= '0;
      end else begin
        code_r[s] <= i_adc_data[s*ADC_W+:ADC_W];
        if (!same[s] || i_adc_data[s*ADC_W+:ADC_W] != code_r[s]) run_r[s] <= '0;
        else if (run_r[s] != '1) run_r[s] <= run_r[s] + 1'b1;
      end
    end
  end

  c_fault_signal_loss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state == ST_LOS && state_r != ST_LOS);

  c_fault_stuck_slice :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    state != ST_IDLE && (|(run_r == {N_SLICE{7'(STUCK_WORDS)}})));

  c_fault_divergence :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) nt_top.u_adapt.o_diverged && !$past(
      nt_top.u_adapt.o_diverged
  ));

  // ===========================================================================
  // Monitors
  // ===========================================================================
  // One point per bin, written out because Verilator merges the points of
  // generate loops into one.
  logic [  N_EYE_BINS-1:0][31:0] eye_r;
  logic [N_BURST_BINS-1:0][31:0] burst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eye_r   <= '0;
      burst_r <= '0;
    end else begin
      eye_r   <= nt_top.u_mon.o_eye;
      burst_r <= nt_top.u_mon.o_burst;
    end
  end

  // A stored window of the bin with at least one sample in it
  `define NT_EYE(B) \
    c_eye_bin_``B : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      nt_top.u_mon.o_eye[B] != '0 && nt_top.u_mon.o_eye[B] != eye_r[B]);

  // A burst of the length counted
  `define NT_BURST(L) \
    c_burst_bin_``L : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      nt_top.u_mon.o_burst[L] > burst_r[L]);

  `NT_EYE(0)
  `NT_EYE(1)
  `NT_EYE(2)
  `NT_EYE(3)
  `NT_EYE(4)
  `NT_EYE(5)
  `NT_EYE(6)
  `NT_EYE(7)
  `NT_EYE(8)
  `NT_EYE(9)
  `NT_EYE(10)
  `NT_EYE(11)
  `NT_EYE(12)
  `NT_EYE(13)
  `NT_EYE(14)
  `NT_EYE(15)
  `NT_EYE(16)
  `NT_EYE(17)
  `NT_EYE(18)
  `NT_EYE(19)
  `NT_EYE(20)
  `NT_EYE(21)
  `NT_EYE(22)
  `NT_EYE(23)
  `NT_EYE(24)
  `NT_EYE(25)
  `NT_EYE(26)
  `NT_EYE(27)
  `NT_EYE(28)
  `NT_EYE(29)
  `NT_EYE(30)
  `NT_EYE(31)
  `NT_EYE(32)
  `NT_EYE(33)
  `NT_EYE(34)
  `NT_EYE(35)
  `NT_EYE(36)
  `NT_EYE(37)
  `NT_EYE(38)
  `NT_EYE(39)
  `NT_EYE(40)
  `NT_EYE(41)
  `NT_EYE(42)
  `NT_EYE(43)
  `NT_EYE(44)
  `NT_EYE(45)
  `NT_EYE(46)
  `NT_EYE(47)
  `NT_EYE(48)
  `NT_EYE(49)
  `NT_EYE(50)
  `NT_EYE(51)
  `NT_EYE(52)
  `NT_EYE(53)
  `NT_EYE(54)
  `NT_EYE(55)
  `NT_EYE(56)
  `NT_EYE(57)
  `NT_EYE(58)
  `NT_EYE(59)
  `NT_EYE(60)
  `NT_EYE(61)
  `NT_EYE(62)
  `NT_EYE(63)

  `NT_BURST(0)
  `NT_BURST(1)
  `NT_BURST(2)
  `NT_BURST(3)
  `NT_BURST(4)
  `NT_BURST(5)
  `NT_BURST(6)
  `NT_BURST(7)
  `NT_BURST(8)
  `NT_BURST(9)
  `NT_BURST(10)
  `NT_BURST(11)
  `NT_BURST(12)
  `NT_BURST(13)
  `NT_BURST(14)
  `NT_BURST(15)

  `undef NT_EYE
  `undef NT_BURST

  c_prbs_lock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) nt_top.u_mon.o_lock && !$past(
      nt_top.u_mon.o_lock
  ));

  c_prbs_loss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) nt_top.u_mon.o_lol);

  // ===========================================================================
  // PSLVERR cases
  // ===========================================================================
  logic setup;
  logic hit;
  logic ro;

  assign setup = i_psel && !i_penable;
  assign hit   = nt_top.u_regs.u_apb.i_rd_hit;
  assign ro    = nt_top.u_regs.u_apb.i_rd_ro;

  c_pslverr_unaligned_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && !i_pwrite && i_paddr[1:0] != '0 ##1 o_pslverr);

  c_pslverr_unaligned_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && i_pwrite && i_paddr[1:0] != '0 ##1 o_pslverr);

  c_pslverr_unmapped_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && !i_pwrite && i_paddr[1:0] == '0 && !hit ##1 o_pslverr);

  c_pslverr_unmapped_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && i_pwrite && i_paddr[1:0] == '0 && !hit ##1 o_pslverr);

  c_pslverr_read_only_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && i_pwrite && i_paddr[1:0] == '0 && hit && ro ##1 o_pslverr);

endmodule
