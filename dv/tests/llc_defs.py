"""Basswood LLC constants and address helpers for the testbench."""

import re
from dataclasses import dataclass
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
PKG_FILE = REPO / "rtl" / "pkg" / "bw_pkg.sv"


def _read_package():
    values = {}
    pattern = re.compile(r"localparam\s+(?:int\s+unsigned|logic\s*\[[^\]]*\])\s+(\w+)\s*=\s*([^;]+);")
    for match in pattern.finditer(PKG_FILE.read_text()):
        text = match.group(2).strip()
        sized = re.fullmatch(r"\d+'([hdb])([0-9a-fA-F_]+)", text)
        if sized:
            base = {"h": 16, "d": 10, "b": 2}[sized.group(1)]
            values[match.group(1)] = int(sized.group(2).replace("_", ""), base)
            continue
        try:
            values[match.group(1)] = int(eval(text, {}, dict(values)))
        except Exception:
            pass
    return values


PKG = _read_package()

NUM_PORTS = PKG["NUM_PORTS"]
NUM_CORES = PKG["NUM_CORES"]
ADDR_W = PKG["ADDR_W"]
DATA_BYTES = PKG["DATA_W"] // 8
LINE_BYTES = PKG["LINE_BYTES"]
LINE_ADDR_W = PKG["LINE_ADDR_W"]
CNT_W = PKG["CNT_W"]
SEQ_W = PKG["SEQ_W"]
ROB_W = PKG["ROB_W"]
WAY_W = PKG["WAY_W"]
MSHR_W = PKG["MSHR_W"]
PORT_W = PKG["PORT_W"]
MEM_ID_W = PKG["MEM_ID_W"]
LFSR_SEED_BASE = PKG["LFSR_SEED_BASE"]

# AWUSER fields of a stash request
USER_IO = 0x20
USER_STASH = 0x40
USER_STASH_COST_SHIFT = 7

RESP_OKAY = 0
RESP_SLVERR = 2
BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2

OP_KINDS = {0: "read", 1: "write", 2: "fill", 3: "maint"}
OUTCOMES = {0: "hit", 1: "merge", 2: "miss", 3: "self_fill", 4: "replay", 5: "fill", 6: "maint"}
SOURCES = {0: "mem", 1: "wbuf", 2: "self", 3: "full"}

# Register offsets
REGS = {name[4:].lower(): value for name, value in PKG.items() if name.startswith("REG_")}
ID_VALUE = PKG["ID_VALUE"]

# Commit record fields, most significant first
COMMIT_FIELDS = [
    ("kind", 3),
    ("outcome", 3),
    ("src", 2),
    ("evict", 1),
    ("line", LINE_ADDR_W),
    ("tag_port", PORT_W),
    ("tag_write", 1),
    ("tag_entry", ROB_W),
    ("seq", SEQ_W),
    ("way", WAY_W),
    ("mshr", MSHR_W),
    ("stash", 1),
]
COMMIT_W = sum(width for _, width in COMMIT_FIELDS)


def resolve_bits(text):
    """Value of a bit string with every unknown bit read as 0, and the mask of those bits."""
    value = int("".join("1" if bit == "1" else "0" for bit in text), 2)
    unknown = int("".join("0" if bit in "01" else "1" for bit in text), 2)
    return value, unknown


def commit_fields_unknown(unknown):
    """Names of the record fields that hold an unknown bit."""
    names = []
    shift = COMMIT_W
    for name, width in COMMIT_FIELDS:
        shift -= width
        if (unknown >> shift) & ((1 << width) - 1):
            names.append(name)
    return names


def decode_commit(value):
    fields = {}
    shift = COMMIT_W
    for name, width in COMMIT_FIELDS:
        shift -= width
        fields[name] = (value >> shift) & ((1 << width) - 1)
    fields["kind_name"] = OP_KINDS.get(fields["kind"], "?")
    fields["outcome_name"] = OUTCOMES.get(fields["outcome"], "?")
    fields["src_name"] = SOURCES.get(fields["src"], "?")
    return fields


@dataclass(frozen=True)
class Build:
    name: str
    slices: int
    ways: int
    sets: int
    mshrs: int
    parts: int
    hist_entries: int

    @property
    def parameters(self):
        return {
            "NUM_SLICES": self.slices,
            "NUM_WAYS": self.ways,
            "NUM_SETS": self.sets,
            "NUM_MSHRS": self.mshrs,
            "NUM_PARTS": self.parts,
            "HIST_ENTRIES": self.hist_entries,
        }


def stash_user(requester, cost, io=True):
    """AWUSER of a write that asks for a stash at the given cost."""
    return requester & 0x1F | (USER_IO if io else 0) | USER_STASH | (cost & 0x3) << USER_STASH_COST_SHIFT


def home_slice(line, slices):
    fold = 0
    for shift in range(0, LINE_ADDR_W, 8):
        fold ^= (line >> shift) & 0xFF
    return (fold * slices) >> 8


def set_index(line, sets):
    return line & (sets - 1)


def line_of(addr):
    return addr >> 6


def burst_supported(addr, length, size, burst):
    """True when the burst stays inside one 64-byte line with a legal shape."""
    if size > 5 or burst not in (BURST_FIXED, BURST_INCR, BURST_WRAP):
        return False
    beats = length + 1
    aligned = addr & ~((1 << size) - 1)
    if burst == BURST_FIXED:
        return beats == 1
    if burst == BURST_WRAP:
        if beats not in (2, 4, 8, 16) or addr != aligned:
            return False
        return beats << size <= LINE_BYTES
    return (aligned & (LINE_BYTES - 1)) + (beats << size) <= LINE_BYTES


def beat_lanes(addr, length, size, burst):
    """Byte addresses carried by each beat, per the AXI4 address rules."""
    beats = length + 1
    number = 1 << size
    aligned = addr & ~(number - 1)
    wrap_size = beats * number
    lower_wrap = addr & ~(wrap_size - 1)
    result = []
    for beat in range(beats):
        if burst == BURST_FIXED or beat == 0:
            start = addr
            base = aligned
        else:
            base = aligned + beat * number
            if burst == BURST_WRAP and base >= lower_wrap + wrap_size:
                base -= wrap_size
            start = base
        result.append(list(range(start, base + number)))
    return result


def pattern_line(line, salt=0):
    """Initial memory content of a line that was never written."""
    out = bytearray()
    for word in range(8):
        value = ((line * 8 + word) ^ salt) * 0x9E3779B97F4A7C15
        value ^= value >> 29
        out += (value & 0xFFFF_FFFF_FFFF_FFFF).to_bytes(8, "little")
    return out
