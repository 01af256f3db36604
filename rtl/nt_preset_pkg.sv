// =============================================================================
// nt_preset_pkg.sv : channel-class presets of the bring-up ladder
// =============================================================================

package nt_preset_pkg;

  import nt_pkg::*;

  // ===========================================================================
  // Ladder
  // ===========================================================================
  localparam int N_PRESETS = 3;
  localparam int PRESET_IDX_W = 2;
  localparam int VGA_TARGET_W = 8;

  typedef logic [PRESET_IDX_W-1:0] preset_idx_t;
  typedef logic [VGA_TARGET_W-1:0] vga_target_t;

  localparam preset_idx_t PRESET_FIRST = preset_idx_t'(0);
  localparam preset_idx_t PRESET_LAST = preset_idx_t'(N_PRESETS - 1);

  // Every preset is solved at VGA code 32 with the target of its class at that
  // code, so a VGA that settles farther than these from the code of the preset
  // marks a channel of another class. In R106 five codes below and seven above
  // make the ranges of the three targets tile 21.5 to 55.4 ADC LSB with no
  // gap, and reject P0 on the 20 dB class, whose code settles 6 or 7 below.
  localparam int PRESET_FIT_BELOW[N_RATES] = '{5, 5};
  localparam int PRESET_FIT_ABOVE[N_RATES] = '{7, 7};

  // ===========================================================================
  // Preset tables, one ladder per rate
  // ===========================================================================
  // Rows P0 (25 dB, the reset set of the rate), P1 (20 dB) and P2 (15 dB) at
  // the rate's Nyquist, typed in from the output of
  // dv/tests/cases/solve_presets.py.
  // verilog_format: off
  localparam int PRESET_MAIN_POS[N_RATES][N_PRESETS] = '{
    '{1, 1, 0},                                               // R106
    '{1, 1, 1}                                                // R212
  };

  localparam int PRESET_FFE[N_RATES][N_PRESETS][NT_TAPS] = '{
    '{                                                        // R106
      '{ 2,  -25, 215,  47, -57,  -2, -11,  -5,
        -4,   -3,  -3,  -2,  -2,  -1,  -1,  -1,
        -1,   -1,  -1,  -1,  -1,  -1,   0,  -1},
      '{ 1,  -13, 162,  46, -25,  -5,  -7,  -5,
        -3,   -3,  -2,  -2,  -1,  -1,  -1,  -1,
        -1,   -1,  -1,  -1,  -1,   0,   0,  -1},
      '{-5,  121,  36,  -9,  -4,  -4,  -3,  -2,
        -2,   -1,  -1,  -1,  -1,  -1,  -1,   0,
         0,    0,   0,   0,   0,   0,   0,   0}
    },
    '{                                                        // R212
      '{ 3,  -27, 206,  46, -54,   0, -10,  -5,
        -4,   -3,  -2,  -2,  -1,  -1,  -1,  -1,
        -1,   -1,  -1,  -1,  -1,  -1,   0,  -1},
      '{ 1,  -13, 161,  54, -20,  -2,  -6,  -4,
        -3,   -3,  -2,  -2,  -1,  -1,  -1,  -1,
        -1,   -1,  -1,  -1,  -1,   0,   0,  -1},
      '{ 0,   -6, 117,  36,  -9,  -3,  -4,  -3,
        -2,   -2,  -1,  -1,  -1,  -1,  -1,   0,
         0,    0,   0,   0,   0,   0,   0,   0}
    }
  };

  localparam int PRESET_H1[N_RATES][N_PRESETS]       = '{'{ 51,  46,  39}, '{ 52,  48,  40}};
  localparam int PRESET_TARGET_A[N_RATES][N_PRESETS] = '{'{172, 146, 114}, '{174, 151, 118}};

  localparam int PRESET_LEVEL[N_RATES][N_PRESETS][NT_LEVELS] = '{
    '{'{-230, -77, 77, 230}, '{-243, -81, 81, 243}, '{-265, -88, 88, 265}},   // R106
    '{'{-229, -76, 76, 229}, '{-242, -81, 81, 242}, '{-262, -87, 87, 262}}    // R212
  };

  localparam int PRESET_VGA[N_RATES][N_PRESETS]        = '{'{ 32,  32,  32}, '{ 32,  32,  32}};
  localparam int PRESET_CTLE[N_RATES][N_PRESETS]       = '{'{  8,   8,   7}, '{  8,   9,   7}};
  localparam int PRESET_VGA_TARGET[N_RATES][N_PRESETS] = '{'{ 26,  33,  47}, '{ 27,  32,  48}};
  // verilog_format: on

  // ===========================================================================
  // Lookup
  // ===========================================================================
  function automatic preset_idx_t preset_next(preset_idx_t index);
    return (index == PRESET_LAST) ? PRESET_FIRST : index + 1'b1;
  endfunction

  function automatic bank_t preset_row(rate_e rate, preset_idx_t row);
    bank_t bank;
    logic  r;
    r = rate;
    bank = '0;
    bank.coef.mode = MODE_DFE;
    bank.coef.main_pos = MAIN_W'(PRESET_MAIN_POS[r][row]);
    for (int k = 0; k < NT_TAPS; k++) begin
      bank.coef.ffe[k] = tap_t'(PRESET_FFE[r][row][k]);
    end
    bank.coef.h1 = h1_t'(PRESET_H1[r][row]);
    bank.coef.h2 = '0;
    bank.coef.a  = target_t'(PRESET_TARGET_A[r][row]);
    for (int q = 0; q < NT_LEVELS; q++) begin
      bank.coef.level[q] = level_t'(PRESET_LEVEL[r][row][q]);
    end
    bank.vga  = VGA_W'(PRESET_VGA[r][row]);
    bank.ctle = CTLE_W'(PRESET_CTLE[r][row]);
    return bank;
  endfunction

  // Index 3 is never held, and it reads as P0
  function automatic bank_t preset_bank(rate_e rate, preset_idx_t index);
    bank_t bank;
    bank = preset_row(rate, PRESET_FIRST);
    for (int row = 1; row < N_PRESETS; row++) begin
      if (int'(index) == row) bank = preset_row(rate, preset_idx_t'(row));
    end
    return bank;
  endfunction

  function automatic vga_target_t preset_vga_target(rate_e rate, preset_idx_t index);
    vga_target_t target;
    logic        r;
    r = rate;
    target = vga_target_t'(PRESET_VGA_TARGET[r][0]);
    for (int row = 1; row < N_PRESETS; row++) begin
      if (int'(index) == row) target = vga_target_t'(PRESET_VGA_TARGET[r][row]);
    end
    return target;
  endfunction

endpackage
