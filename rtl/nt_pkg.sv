// =============================================================================
// nt_pkg.sv : shared sizes, formats and types
// =============================================================================

package nt_pkg;

  // ===========================================================================
  // Sizes (full-size defaults)
  // ===========================================================================
  localparam int NT_SYMS   = 320;  // symbols per word, all active in R212
  localparam int NT_SLICES = 32;   // ADC slices
  localparam int NT_TAPS   = 24;   // FFE taps
  localparam int NT_SEG    = 8;    // DFE loop segment
  localparam int NT_BLK    = 16;   // MLSE block
  localparam int NT_LEVELS = 4;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int ADC_W     = 8;    // ADC and corrected sample, signed
  localparam int DAC_W     = 7;    // DAC code, signed
  localparam int SYM_W     = 2;    // level index 0..3
  localparam int TAP_W     = 10;   // FFE tap, signed
  localparam int TAP_FRAC  = 7;    // FFE tap fraction bits
  localparam int FFE_SHIFT = 5;    // FFE sum to output LSB
  localparam int Y_W       = 10;   // FFE output, signed
  localparam int LVL_W     = 10;   // PAM4 level, signed
  localparam int H1_W      = 10;   // first DFE tap, signed
  localparam int H2_W      = 10;   // second DFE tap, signed
  localparam int A_W       = 8;    // target a, unsigned fraction
  localparam int FB_W      = 13;   // feedback value F(p1, p2), signed
  localparam int THR_W     = 12;   // doubled shifted threshold, signed
  localparam int ERR_W     = 12;   // error sample, signed
  localparam int MAIN_W    = 3;    // main-cursor position
  localparam int OFS_W     = 10;   // slice offset, signed, 2 fraction bits
  localparam int OFS_FRAC  = 2;
  localparam int GAIN_W    = 10;   // slice gain, unsigned, 9 fraction bits
  localparam int GAIN_FRAC = 9;
  localparam int PI_W      = 7;    // interpolator code
  localparam int VGA_W     = 6;
  localparam int CTLE_W    = 4;
  localparam int TXTAP_W   = 6;    // TX FIR tap, signed
  localparam int VOTE_W    = 8;    // summed CDR vote, signed
  localparam int PHASE_FRAC = 24;  // CDR phase fraction bits
  localparam int INTEG_W   = 27;   // CDR frequency integrator, signed

  // Pipeline depths in cycles
  localparam int RXFE_LATENCY    = 3;                // ADC port to corrected word
  localparam int FFE_LATENCY     = 6;                // corrected word to FFE output
  localparam int DFE_LATENCY     = 4;                // FFE output to DFE decisions
  localparam int DFE_ERR_LATENCY = DFE_LATENCY + 1;  // FFE output to error samples
  localparam int MLSE_LATENCY    = 10;               // FFE output to MLSE decisions
  localparam int TX_LATENCY      = 3;                // host word taken to DAC word

  // MLSE branch metric scale and width (fixed by the metric sweep)
  localparam int BM_SHIFT  = 3;
  localparam int BM_W      = 8;

  // ===========================================================================
  // Scalar types
  // ===========================================================================
  typedef logic [SYM_W-1:0] sym_t;
  typedef logic signed [ADC_W-1:0] sample_t;
  typedef logic signed [DAC_W-1:0] dac_t;
  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic signed [Y_W-1:0] ffe_out_t;
  typedef logic signed [LVL_W-1:0] level_t;
  typedef logic signed [H1_W-1:0] h1_t;
  typedef logic signed [H2_W-1:0] h2_t;
  typedef logic [A_W-1:0] target_t;
  typedef logic signed [FB_W-1:0] fb_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [OFS_W-1:0] ofs_t;
  typedef logic [GAIN_W-1:0] gain_t;
  typedef logic signed [TXTAP_W-1:0] txtap_t;
  typedef logic [PI_W-1:0] pi_code_t;

  typedef enum logic {
    MODE_DFE  = 1'b0,
    MODE_MLSE = 1'b1
  } det_mode_e;

  // Line rate in force: R106 uses the lower half of every word
  typedef enum logic {
    RATE_R106 = 1'b0,
    RATE_R212 = 1'b1
  } rate_e;

  typedef enum logic [1:0] {
    TXSRC_HOST   = 2'd0,
    TXSRC_PRBS15 = 2'd1,
    TXSRC_PRBS31 = 2'd2,
    TXSRC_ZERO   = 2'd3
  } tx_src_e;

  // ===========================================================================
  // Coefficient set carried with every word
  // ===========================================================================
  typedef struct packed {
    det_mode_e                mode;
    logic [MAIN_W-1:0]        main_pos;
    tap_t [NT_TAPS-1:0]       ffe;
    h1_t                      h1;
    h2_t                      h2;
    target_t                  a;
    level_t [NT_LEVELS-1:0]   level;
  } coef_t;

  // Bank entry: the carried set plus the analog codes
  typedef struct packed {
    coef_t                    coef;
    logic [VGA_W-1:0]         vga;
    logic [CTLE_W-1:0]        ctle;
  } bank_t;

  // Reset set of each rate: long-reach preset for the 25 dB channel class at
  // that rate's Nyquist, indexed by rate_e
  localparam int N_RATES = 2;
  localparam logic [MAIN_W-1:0] RST_MAIN_POS[N_RATES] = '{MAIN_W'(1), MAIN_W'(1)};
  localparam int RST_FFE[N_RATES][NT_TAPS] = '{
    '{2,  -25, 215, 47, -57, -2, -11, -5,
      -4, -3,  -3,  -2, -2,  -1, -1,  -1,
      -1, -1,  -1,  -1, -1,  -1, 0,   -1},
    '{3,  -27, 206, 46, -54, 0,  -10, -5,
      -4, -3,  -2,  -2, -1,  -1, -1,  -1,
      -1, -1,  -1,  -1, -1,  -1, 0,   -1}
  };
  localparam int RST_H1[N_RATES]     = '{51, 52};
  localparam int RST_H2[N_RATES]     = '{0, 0};
  localparam int RST_TARGET[N_RATES] = '{172, 174};
  localparam int RST_LEVEL[N_RATES][NT_LEVELS] = '{
    '{-230, -77, 77, 230},
    '{-229, -76, 76, 229}
  };
  localparam int RST_VGA[N_RATES]    = '{32, 32};
  localparam int RST_CTLE[N_RATES]   = '{8, 8};

  function automatic bank_t reset_bank(input rate_e rate);
    bank_t bank;
    logic  r;
    r = rate;
    bank = '0;
    bank.coef.mode = MODE_DFE;
    bank.coef.main_pos = RST_MAIN_POS[r];
    for (int k = 0; k < NT_TAPS; k++) begin
      bank.coef.ffe[k] = tap_t'(RST_FFE[r][k]);
    end
    bank.coef.h1 = h1_t'(RST_H1[r]);
    bank.coef.h2 = h2_t'(RST_H2[r]);
    bank.coef.a = target_t'(RST_TARGET[r]);
    for (int l = 0; l < NT_LEVELS; l++) begin
      bank.coef.level[l] = level_t'(RST_LEVEL[r][l]);
    end
    bank.vga = VGA_W'(RST_VGA[r]);
    bank.ctle = CTLE_W'(RST_CTLE[r]);
    return bank;
  endfunction

  // ===========================================================================
  // Snapshot commands from the sequencer to every owner
  // ===========================================================================
  typedef struct packed {
    logic capture;   // live to candidate
    logic promote;   // candidate to last-good
    logic restore;   // last-good to live (committed values for held fields)
    logic fallback;  // committed to live, integrator to zero
  } snap_cmd_t;

  // ===========================================================================
  // Profile (one of two, selected by CTRL.PROFILE)
  // ===========================================================================
  typedef struct packed {
    logic [4:0] kp_acq;
    logic [4:0] ki_acq;
    logic [2:0] fd_step;
    logic [2:0] fd_thr;
    logic [4:0] kp_trk;
    logic [4:0] ki_trk;
    logic [3:0] adapt_win;
    logic [7:0] dead_zone;
    logic [3:0] slice_win;
    logic [7:0] to_sd;
    logic [7:0] to_vga;
    logic [7:0] to_cdr;
    logic [7:0] to_adapt;
    logic [7:0] snap_interval;
    logic [7:0] snap_clean;
  } profile_t;

  // ===========================================================================
  // Rounding helpers
  // ===========================================================================
  // Round half away from zero, then arithmetic shift right by SHIFT
  function automatic logic signed [63:0] round_shift(input logic signed [63:0] value,
                                                     input int shift);
    logic signed [63:0] half;
    if (shift == 0) return value;
    half = 64'sd1 <<< (shift - 1);
    if (value < 0) return (value + half - 64'sd1) >>> shift;
    return (value + half) >>> shift;
  endfunction

endpackage
