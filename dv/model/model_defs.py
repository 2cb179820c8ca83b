"""LLC constants, builds and hash functions."""

from __future__ import annotations

from dataclasses import dataclass
from functools import lru_cache

# Line and bus geometry
LINE_BYTES = 64
LINE_ADDR_BITS = 42
LINE_ALL = (1 << LINE_BYTES) - 1
BUS_BYTES = 32
WORD_BYTES = 8
WORDS = 8
NUM_PORTS = 4
NUM_CORES = 32
NUM_REQUESTERS = 64
SEQ_BITS = 12
SEQ_MASK = (1 << SEQ_BITS) - 1
COUNT_MASK = 0xFFFF
MAX_TARGETS = 4
WB_ENTRIES = 16

# AXI encodings
BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2
RESP_OKAY = 0
RESP_SLVERR = 2

# Op kinds
OP_READ = 0
OP_WRITE = 1
OP_FILL = 2
OP_MAINT = 3

# Outcomes
OUT_HIT = 0
OUT_MERGE = 1
OUT_MISS = 2
OUT_SELF_FILL = 3
OUT_REPLAY = 4
OUT_FILL = 5
OUT_MAINT = 6
OUTCOME_NAMES = {
    OUT_HIT: "hit",
    OUT_MERGE: "merge",
    OUT_MISS: "miss",
    OUT_SELF_FILL: "self_fill",
    OUT_REPLAY: "replay",
    OUT_FILL: "fill",
    OUT_MAINT: "maint",
}

# Fill sources
SRC_MEM = 0
SRC_WBUF = 1
SRC_SELF = 2
SRC_FULL = 3
SRC_NAMES = {SRC_MEM: "mem", SRC_WBUF: "wbuf", SRC_SELF: "self", SRC_FULL: "full"}

# Fill kinds for cost learning
FK_TRAIN = 0
FK_IO = 1
FK_LOOKUP = 2
FK_KEEP = 3

# Policy modes
MODE_AUTO = 0
MODE_FORCE_ON = 1
MODE_FORCE_OFF = 2

# Cost learning constants and reset values
THRESH_STEP = 8
THRESH_RESET = 128
THRESH_LO_RESET = 16
THRESH_HI_RESET = 1024
BAND_LO_RESET = 512
BAND_HI_RESET = 1024
PERIOD_LOG2_RESET = 14
PERIOD_LOG2_MIN = 4
PERIOD_LOG2_MAX = 16
TOLERANCE_RESET = 1
HIST_RESET = 1
COST_MAX = 3

# Replacement LFSR
LFSR_SEED_BASE = 0xACE1

# AxUSER fields
USER_IO_BIT = 5
USER_STASH_BIT = 6
USER_STASH_COST_SHIFT = 7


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
    def set_bits(self):
        return self.sets.bit_length() - 1

    @property
    def hist_bits(self):
        return self.hist_entries.bit_length() - 1


BUILDS = {
    "default": Build("default", 8, 16, 2048, 48, 16, 16384),
    "min": Build("min", 1, 8, 16, 16, 1, 4096),
    "odd": Build("odd", 3, 12, 64, 32, 4, 8192),
    "max": Build("max", 8, 16, 128, 64, 16, 65536),
    "mid": Build("mid", 5, 10, 32, 24, 7, 4096),
}


def make_build(build):
    """Return a Build from a name, a dict or a Build."""
    if isinstance(build, Build):
        return build
    if isinstance(build, str):
        return BUILDS[build]
    fields = dict(build)
    fields.setdefault("name", "custom")
    result = Build(**fields)
    if not 1 <= result.slices <= 8 or not 8 <= result.ways <= 16 or not 16 <= result.mshrs <= 64:
        raise ValueError(f"build out of range: {result}")
    if not 1 <= result.parts <= 16 or result.sets < 16 or result.sets & (result.sets - 1):
        raise ValueError(f"build out of range: {result}")
    if result.hist_entries & (result.hist_entries - 1) or not 4096 <= result.hist_entries <= 65536:
        raise ValueError(f"build out of range: {result}")
    return result


def home_slice(line, slices):
    fold = 0
    for shift in range(0, LINE_ADDR_BITS, 8):
        fold ^= (line >> shift) & 0xFF
    return (fold * slices) >> 8


def hist_index(line, index_bits):
    piece_mask = (1 << index_bits) - 1
    fold = 0
    for shift in range(0, LINE_ADDR_BITS, index_bits):
        fold ^= (line >> shift) & piece_mask
    return fold


def lfsr_next(value):
    feedback = ((value >> 15) ^ (value >> 13) ^ (value >> 12) ^ (value >> 10)) & 1
    return ((value << 1) & 0xFFFF) | feedback


def lfsr_start_way(value, ways):
    return ((value & 0xFF) * ways) >> 8


@lru_cache(maxsize=4096)
def byte_mask_bits(mask):
    """Expand a 64-bit byte mask into a 512-bit bit mask."""
    bits = 0
    index = 0
    while mask:
        if mask & 1:
            bits |= 0xFF << (8 * index)
        mask >>= 1
        index += 1
    return bits


@lru_cache(maxsize=4096)
def words_touched(mask):
    """Word mask of the 64-bit words that a byte mask touches at all."""
    words = 0
    for word in range(WORDS):
        if (mask >> (8 * word)) & 0xFF:
            words |= 1 << word
    return words


@lru_cache(maxsize=4096)
def words_covered(mask):
    """Word mask of the 64-bit words whose eight bytes are all in the mask."""
    words = 0
    for word in range(WORDS):
        if (mask >> (8 * word)) & 0xFF == 0xFF:
            words |= 1 << word
    return words


@lru_cache(maxsize=256)
def word_mask_bytes(words):
    """Byte mask of a word mask."""
    mask = 0
    for word in range(WORDS):
        if words >> word & 1:
            mask |= 0xFF << (8 * word)
    return mask


def stash_request(user, write, enable):
    """Stash flag and cost of a request from its AxUSER and the enable seen at its handshake."""
    stash = write and user >> USER_IO_BIT & 1 and user >> USER_STASH_BIT & 1 and enable & 1
    return (True, user >> USER_STASH_COST_SHIFT & 0x3) if stash else (False, 0)


@dataclass
class CommitRecord:
    kind: int
    outcome: int
    src: int
    evict: int
    line: int
    tag_port: int
    tag_write: int
    tag_entry: int
    seq: int
    way: int
    mshr: int
    stash: int = 0

    def describe(self):
        return (
            f"kind={self.kind} outcome={OUTCOME_NAMES.get(self.outcome, self.outcome)} "
            f"src={SRC_NAMES.get(self.src, self.src)} evict={self.evict} line={self.line:#x} "
            f"tag=(port {self.tag_port}, write {self.tag_write}, entry {self.tag_entry}) "
            f"seq={self.seq} way={self.way} mshr={self.mshr} stash={self.stash}"
        )


# Packed commit_t field positions, least significant first
COMMIT_FIELDS = (
    ("stash", 1),
    ("mshr", 6),
    ("way", 4),
    ("seq", 12),
    ("tag_entry", 7),
    ("tag_write", 1),
    ("tag_port", 2),
    ("line", 42),
    ("evict", 1),
    ("src", 2),
    ("outcome", 3),
    ("kind", 3),
)
COMMIT_BITS = sum(width for _, width in COMMIT_FIELDS)


def decode_commit(value):
    fields = {}
    for name, width in COMMIT_FIELDS:
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return CommitRecord(**fields)


def encode_commit(record):
    value = 0
    shift = 0
    for name, width in COMMIT_FIELDS:
        value |= (getattr(record, name) & ((1 << width) - 1)) << shift
        shift += width
    return value
