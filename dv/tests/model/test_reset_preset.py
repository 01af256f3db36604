# =============================================================================
# test_reset_preset.py : reset set against its channel-class derivation
# =============================================================================

from nt_channel import Channel
from nt_floatrx import CTLE_CODE, NOISE, VGA_CODE, best_setting, quantize
from nt_ref import MODE_DFE, RESET_SET


def test_reset_set_is_rounded_mmse_of_long_reach_class():
    channel = Channel(loss_db=25.0, noise_rms=NOISE["dfe"])
    codes = quantize(best_setting(channel, CTLE_CODE, VGA_CODE))
    assert RESET_SET.mode == MODE_DFE
    assert RESET_SET.main_pos == codes["main"]
    assert RESET_SET.ffe == tuple(int(tap) for tap in codes["ffe"])
    assert RESET_SET.h1 == codes["h1"]
    assert RESET_SET.a == codes["a"]
    assert RESET_SET.level == tuple(int(level) for level in codes["levels"])
    assert (RESET_SET.vga, RESET_SET.ctle) == (VGA_CODE, CTLE_CODE)
