# =============================================================================
# nt_regmap.py : register addresses and fields from the C header
# =============================================================================

import re
from dataclasses import dataclass
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "sw" / "nt_regs.h"

DEFINE = re.compile(r"^\s*#define\s+(NT_\w+)(\((\w+)\))?\s+(.+?)\s*$")
LITERAL = re.compile(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uU]\b")
FIELD_PREFIX = {"INT_STATUS": "INT", "INT_ENABLE": "INT"}


class RegMap:
    """Names without the NT_ prefix, as in the header."""

    def __init__(self, path=HEADER):
        self.path = Path(path)
        self.values = {}
        self.functions = {}
        for line in self.path.read_text().splitlines():
            match = DEFINE.match(line)
            if not match or match.group(1) == "NT_REGS_H":
                continue
            name = match.group(1)[3:]
            body = LITERAL.sub(r"\1", match.group(4))
            if match.group(2):
                argument = match.group(3)
                self.functions[name] = eval(f"lambda {argument}: {body}")
            else:
                self.values[name] = eval(body)
        if not self.values:
            raise RuntimeError(f"no register definitions in {self.path}")

    def addr(self, name, *index):
        if index:
            if name not in self.functions:
                raise KeyError(f"no indexed register {name}")
            return self.functions[name](*index)
        if name not in self.values:
            raise KeyError(f"no register {name}")
        return self.values[name]

    def const(self, name):
        return self.values[name]

    def _field_name(self, reg, field):
        for prefix in (reg, FIELD_PREFIX.get(reg)):
            if prefix and f"{prefix}_{field}_MASK" in self.values:
                return f"{prefix}_{field}"
        raise KeyError(f"no field {reg}.{field}")

    def field(self, reg, field):
        """(shift, mask) of a field, the mask in place."""
        name = self._field_name(reg, field)
        mask = self.values[f"{name}_MASK"]
        shift = self.values.get(f"{name}_SHIFT",
                                (mask & -mask).bit_length() - 1)
        return shift, mask

    def mask(self, reg, field):
        return self.field(reg, field)[1]

    def get(self, reg, field, word):
        shift, mask = self.field(reg, field)
        return (word & mask) >> shift

    def put(self, reg, field, value, word=0):
        shift, mask = self.field(reg, field)
        return (word & ~mask) | ((value << shift) & mask)

    def bank(self, bank, offset_name=None, *index):
        """Address of a bank register, or the bank base without a name."""
        base = self.values[f"BANK_{bank}"]
        if offset_name is None:
            return base
        return base + self.addr(f"BANK_{offset_name}", *index)


# =============================================================================
# Access types and reset values of the register map
# =============================================================================
PROFILE_RESET = {
    0: {"PROF_CDR": 0x020A866E, "PROF_ADAPT": 0x21080806,
        "PROF_TIMEOUT": 0x80402040, "PROF_SNAP": 0x00002010},
    1: {"PROF_CDR": 0x040C888F, "PROF_ADAPT": 0x412A0804,
        "PROF_TIMEOUT": 0x40201020, "PROF_SNAP": 0x00001008},
}

# CDR fields of each profile in R212, each gain two less than in R106, in
# the header as NT_PROF_CDR212(n) with the fields of PROF_CDR
PROFILE_RESET_R212 = {0: {"PROF_CDR212": 0x0008846C},
                      1: {"PROF_CDR212": 0x020A868D}}
if "NT_PROF_CDR212" in HEADER.read_text():
    for _profile, _values in PROFILE_RESET_R212.items():
        PROFILE_RESET[_profile].update(_values)

# fields of a register held by another register's field definitions
FIELD_SOURCE = {"PROF_CDR212": "PROF_CDR"}

CONTROL_RESET = {
    "CTRL":         0x00000000,
    "INT_ENABLE":   0x00000000,
    "TX_FIR":       0x00001500,
    "SIGDET":       0x00081004,
    "CDR_LOCK0":    0x80102010,
    "CDR_LOCK1":    0x00000004,
    "ADAPT_FREEZE": 0x00000000,
    "ADAPT_CTRL":   0x00001A00,
    "GUARD":        0x00201000,
    "SEQ_CTRL":     0x00000114,
    "MON_CTRL":     0x00000406,
    "CHK_CTRL":     0x00000004,
    "SLICE_CTRL":   0x00000000,
    "CDR_EYE":      0x00402028,
}

FIELD_GROUP = {"INT_ENABLE": "INT"}

# Read-only registers with a value fixed while the sequencer is idle after
# reset: SEQ_STATUS has only PRESET_FLAG set
STATUS_RESET = {"SEQ_STATUS": 0x00000080}

SLICE_RESET = 0x02000000

RO_SINGLE = ("ID", "STATUS", "ADC_SAT_CNT", "TX_UNDERRUN_CNT", "CDR_STATUS",
             "CDR_INTEG", "SEQ_STATUS", "MSE", "SNR", "CHK_STATUS",
             "CHK_ERR_BITS", "CHK_ERR_WORDS")

BANK_REGS = 32


@dataclass(frozen=True)
class Register:
    name: str
    addr: int
    access: str
    reset: int = 0
    mask: int = 0xFFFFFFFF


def field_union(regs, group):
    """Union of the field masks of a register in the header."""
    prefix = f"{group}_"
    total = 0
    for name, value in regs.values.items():
        if name.startswith(prefix) and name.endswith("_MASK"):
            total |= value
    return total


def register_table(regs=None):
    """Every register of the map with its access, reset and field mask."""
    from nt_ref import BANK_MASKS, RESET_SET

    regs = regs or RegMap()
    table = []
    for name, reset in CONTROL_RESET.items():
        mask = field_union(regs, FIELD_GROUP.get(name, name))
        table.append(Register(name, regs.addr(name), "RW", reset, mask))
    for profile, values in PROFILE_RESET.items():
        for name, reset in values.items():
            table.append(Register(f"{name}{profile}", regs.addr(name, profile),
                                  "RW", reset,
                                  field_union(regs, FIELD_SOURCE.get(name, name))))
    for index, word in enumerate(RESET_SET.bank_words()):
        table.append(Register(f"SHADOW[{index}]",
                              regs.bank("SHADOW") + 4 * index, "RW", word,
                              BANK_MASKS[index]))
    slice_mask = regs.mask("SLICE", "OFFSET") | regs.mask("SLICE", "GAIN")
    for index in range(32):
        table.append(Register(f"SLICE[{index}]", regs.addr("SLICE", index),
                              "RW", SLICE_RESET, slice_mask))

    table.append(Register("CMD", regs.addr("CMD"), "WO", 0,
                          field_union(regs, "CMD")))
    table.append(Register("INT_STATUS", regs.addr("INT_STATUS"), "W1C", 0,
                          field_union(regs, "INT")))
    for name in RO_SINGLE:
        reset = STATUS_RESET.get(name)
        if name == "ID":
            reset = regs.const("ID_VALUE")
        table.append(Register(name, regs.addr(name), "RO", reset))
    for bank in ("LIVE", "COMMITTED", "LASTGOOD"):
        for index, word in enumerate(RESET_SET.bank_words()):
            table.append(Register(f"{bank}[{index}]",
                                  regs.bank(bank) + 4 * index, "RO", word,
                                  BANK_MASKS[index]))
    for name, count in (("SLICE_LG", 32), ("EYE", 64), ("BURST", 16)):
        for index in range(count):
            reset = SLICE_RESET if name == "SLICE_LG" else None
            table.append(Register(f"{name}[{index}]", regs.addr(name, index),
                                  "RO", reset))
    return table


def mapped_addresses(regs=None):
    regs = regs or RegMap()
    return {register.addr for register in register_table(regs)}
