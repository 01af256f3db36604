# =============================================================================
# test_ref_regmap.py : register header reader checks
# =============================================================================

import re
from pathlib import Path

from nt_ref import LOOPBACK_SET, CoefSet
from nt_regmap import CONTROL_RESET, RegMap

SPEC = Path(__file__).resolve().parents[3] / "doc" / "interface.rst"
FIELD_ROW = re.compile(r"^\s+([A-Z][A-Z0-9_]*)\s+(\d+)(?::(\d+))?\s+"
                       r"([A-Z][A-Z0-9_]*)\s+(\d+)\s")


def test_addresses_and_fields():
    regs = RegMap()
    assert regs.addr("ID") == 0x000 and regs.const("ID_VALUE") == 0x4E540100
    assert regs.addr("PROF_SNAP", 1) == 0x04C
    assert regs.addr("SLICE", 31) == 0x47C and regs.addr("BURST", 15) == 0x73C
    assert regs.field("CTRL", "TX_SRC") == (4, 0x30)
    assert regs.field("INT_STATUS", "COMMIT_DONE") == (0, 0x1)
    assert regs.field("STATUS", "COMMIT_PEND") == (3, 0x8)
    assert regs.bank("SHADOW", "LEVEL", 3) == 0x100 + 0x74
    assert regs.bank("LIVE", "CFG") == 0x1FC
    assert regs.put("CTRL", "TX_SRC", 2, 0xFFFF) == 0xFFEF


def test_bank_words_round_trip():
    regs = RegMap()
    coef = CoefSet(mode=1, main_pos=5, h1=-512, a=255,
                   level=(-512, -3, 7, 511), vga=63, ctle=15,
                   ffe=tuple(range(-12, 12)))
    words = coef.bank_words()
    assert len(words) == 32
    assert regs.addr("BANK_CFG") // 4 == 31 and regs.addr("BANK_DFE") // 4 == 24
    assert CoefSet.from_bank_words(words) == coef


def test_shadow_writes_and_commit():
    from nt_ref import COMMIT_DELAY, Banks
    banks = Banks()
    banks.write_set(LOOPBACK_SET)
    banks.commit(0)
    banks.write_shadow(24, 0xFFFFF9FF, strobe=0x2)   # H1 byte 1 only
    assert banks.shadow[24] == 0x100
    banks.write_shadow(31, 0x1FF)
    banks.commit(40)
    assert banks.live_at(40 + COMMIT_DELAY - 1) == CoefSet()
    live = banks.live_at(40 + COMMIT_DELAY)
    assert live.h1 == 256 and live.mode == 1 and live.main_pos == 7


def test_register_table():
    from nt_regmap import mapped_addresses, register_table
    table = register_table()
    addresses = [register.addr for register in table]
    assert len(addresses) == len(set(addresses))
    assert all(addr % 4 == 0 and addr < 0x1000 for addr in addresses)
    for register in table:
        if register.reset is not None:
            assert register.reset & ~register.mask == 0, register.name
    by_name = {register.name: register for register in table}
    assert by_name["TX_FIR"].reset == 0x1500
    assert by_name["TX_FIR"].mask == 0x3F3F3F3F
    assert by_name["SIGDET"].reset == 0x00081004
    assert by_name["PROF_CDR1"].addr == 0x040
    assert by_name["SHADOW[31]"].mask == 0x107
    assert by_name["LIVE[0]"].access == "RO"
    assert 0x028 in mapped_addresses() and 0x02C not in mapped_addresses()


def test_committed_bank_keeps_the_committed_mode():
    """An MLSE set with h2 not zero is live in DFE mode, while the committed
    and last-good banks hold it as committed."""
    from dataclasses import replace

    from nt_ref import COMMIT_DELAY, MODE_DFE, MODE_MLSE, RESET_SET, Banks
    banks = Banks()
    draining = CoefSet(mode=MODE_MLSE, h2=4)
    banks.write_set(draining)
    banks.commit(10)
    assert banks.committed_at(10 + COMMIT_DELAY - 1) == RESET_SET
    assert banks.committed_at(10 + COMMIT_DELAY) == draining
    assert banks.live_at(10 + COMMIT_DELAY) == replace(draining, mode=MODE_DFE)


def spec_resets():
    """Reset words of the registers whose field rows name the register.

    Each row gives the register, its bits, the field and its reset value.
    """
    words = {}
    for line in SPEC.read_text().splitlines():
        match = FIELD_ROW.match(line)
        if not match or match.group(1) not in CONTROL_RESET:
            continue
        name, high, low, _, reset = match.groups()
        low = int(high) if low is None else int(low)
        words[name] = words.get(name, 0) | int(reset) << low
    return words


def test_reset_values_follow_the_register_map():
    """ADAPT_FREEZE resets to 0, so h2 adapts from reset."""
    words = spec_resets()
    assert {"ADAPT_FREEZE", "ADAPT_CTRL", "GUARD", "SEQ_CTRL"} <= set(words)
    for name, word in words.items():
        assert CONTROL_RESET[name] == word, name
    freeze = CONTROL_RESET["ADAPT_FREEZE"]
    assert RegMap().get("ADAPT_FREEZE", "H2", freeze) == 0
