"""Register header against the register guide and the RTL package."""

import re
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[2]
HEADER = REPO / "sw" / "bw_llc_regs.h"
GUIDE = REPO / "doc" / "registers.rst"
PACKAGE = REPO / "rtl" / "pkg" / "bw_pkg.sv"
PREFIX = "BW_LLC_"


def read_header():
    values = {}
    for name, text in re.findall(r"^#define\s+(BW_\w+)[ \t]+(\S.*)$", HEADER.read_text(), re.M):
        number = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)u?", text.strip())
        if number:
            values[name] = int(number.group(1), 0)
    return values


def read_package():
    pattern = r"localparam\s+logic\s*\[15:0\]\s+REG_(\w+)\s*=\s*16'h([0-9A-Fa-f_]+);"
    return {name: int(value.replace("_", ""), 16) for name, value in re.findall(pattern, PACKAGE.read_text())}


def read_tables():
    """Every list-table of the guide as its title and rows, the heading row first."""
    tables = []
    for block in re.split(r"^\.\. list-table::", GUIDE.read_text(), flags=re.M)[1:]:
        lines = block.split("\n")
        rows = []
        for line in lines[1:]:
            if line and not line[0].isspace():
                break
            item = re.match(r"\s*(\*)?\s+- (.*)", line)
            if item:
                if item.group(1):
                    rows.append([])
                rows[-1].append(item.group(2).strip())
            elif line.strip() and rows:
                rows[-1][-1] += " " + line.strip()
        tables.append((lines[0].strip(), rows))
    return tables


TABLES = read_tables()


def table(title="", first=None):
    found = [rows for name, rows in TABLES if name == title and (first is None or rows[0][0] == first)]
    assert len(found) == 1, f"no single table {title or first!r} in {GUIDE.name}"
    return found[0][1:]


def register_map():
    registers = {}
    for offset, name, _, reset, description in table(first="Offset"):
        match = re.fullmatch(r"``(\w+)(?:\[\w\])?``", name)
        if match:
            registers[match.group(1)] = (offset, reset, description)
    return registers


def mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def bits(text):
    high, _, low = text.partition(":")
    return mask(int(high), int(low or high))


HEADER_VALUES = read_header()
REGISTERS = register_map()


def header(name):
    assert name in HEADER_VALUES, f"{name} is not in {HEADER.name}"
    return HEADER_VALUES[name]


def check_field(name, field_mask):
    """A field is a _MASK macro, with a _SHIFT at its low bit when one is defined, or a single-bit macro."""
    if PREFIX + name + "_MASK" in HEADER_VALUES:
        value = header(PREFIX + name + "_MASK")
        shift = HEADER_VALUES.get(PREFIX + name + "_SHIFT")
        if shift is not None:
            assert value >> shift & 1, f"{name}_SHIFT is {shift}, its mask is {value:#x}"
    else:
        value = header(PREFIX + name)
    assert value == field_mask, f"{PREFIX}{name} is {value:#010x}, the guide gives {field_mask:#010x}"


def test_guide_lists_registers():
    print(f"{len(REGISTERS)} registers in the guide: {' '.join(REGISTERS)}")
    assert len(REGISTERS) > 30


@pytest.mark.parametrize("name", sorted(REGISTERS))
def test_offset(name):
    offset_text = REGISTERS[name][0]
    base = int(offset_text.split()[0], 16)
    suffix = "_BASE" if "+" in offset_text else ""
    assert header(PREFIX + name + suffix) == base, f"{name}{suffix} differs from {offset_text} in the guide"
    assert read_package().get(name + suffix) == base, f"REG_{name}{suffix} of the RTL package differs"


@pytest.mark.parametrize("name", sorted(REGISTERS))
def test_reset(name):
    reset_text = REGISTERS[name][1]
    if not re.fullmatch(r"0x[0-9A-Fa-f_]+|\d+", reset_text):
        pytest.skip(f"the guide gives the reset of {name} as '{reset_text}', which the header cannot hold")
    macro = PREFIX + ("ID_VALUE" if name == "ID" else name + "_RESET")
    assert header(macro) == int(reset_text.replace("_", ""), 0), f"{macro} differs from {reset_text} in the guide"


# Fields given in the descriptions of the register map, each with the words that place it there
DESCRIBED_FIELDS = [
    ("INIT_STATUS", "INIT_STATUS_DONE", 0, 0, "Bit 0: every slice"),
    ("INIT_STATUS", "INIT_STATUS_WAYS_ON", 1, 1, "Bit 1: every way is on after reset"),
    ("INIT_STATUS", "INIT_STATUS_SLICE_DONE", 15, 8, "Bits 8 + s: slice s"),
    ("QDEPTH_WEIGHT", "QDEPTH_WEIGHT", 7, 0, "Bits 7:0, discount of a core read miss"),
    ("POLICY_MODE", "POLICY_MODE", 1, 0, "Bits 1:0:"),
    ("THRESH_INIT", "THRESH_INIT", 15, 0, "Bits 15:0."),
    ("THRESH_LIMITS", "THRESH_LIMITS_LOWER", 15, 0, "Bits 15:0 lower limit"),
    ("THRESH_LIMITS", "THRESH_LIMITS_UPPER", 31, 16, "bits 31:16 upper limit"),
    ("BAND", "BAND_LOW", 15, 0, "Bits 15:0 low edge"),
    ("BAND", "BAND_HIGH", 31, 16, "bits 31:16 high edge"),
    ("PERIOD", "PERIOD_LOG2", 4, 0, "Bits 4:0, log2"),
    ("TOLERANCE", "TOLERANCE", 15, 0, "Bits 15:0,"),
    ("IO_COST", "IO_COST_HIGH", 0, 0, "Bit 0: I/O read misses are high cost (1)"),
    ("STASH_ENABLE", "STASH_ENABLE_ON", 0, 0, "Bit 0: I/O writes may ask for a stash"),
    ("THRESH_SCOPE", "THRESH_SCOPE_PARTITION", 0, 0, "Bit 0: the threshold controller of a fill"),
    ("THRESH_SELECT", "THRESH_SELECT", 3, 0, "Bits 3:0, the partition whose controller"),
    ("WAY_MASK", "WAY_MASK", 15, 0, "Bits ``NUM_WAYS``-1:0"),
    ("PART_MAP", "PART_MAP_FIELD", 3, 0, "Bits 4f+3:4f"),
    ("SLICE_STATUS", "SLICE_STATUS_THRESH", 15, 0, "Bits 15:0 live threshold"),
    ("SLICE_STATUS", "SLICE_STATUS_CS_ON", 16, 16, "bit 16 effective CS state"),
    ("SLICE_STATUS", "SLICE_STATUS_INIT_DONE", 17, 17, "bit 17 reset walk finished"),
    ("SLICE_STATUS", "SLICE_STATUS_IN_FLIGHT", 24, 18, "bits 24:18 in-flight count"),
    ("MAINT_ADDR_LO", "MAINT_LO", 31, 6, "Bits 5:0 read as zero"),
    ("MAINT_END_LO", "MAINT_LO", 31, 6, "Bits 5:0 read as zero"),
    ("MAINT_ADDR_HI", "MAINT_HI", 15, 0, "Bits 15:0 hold"),
    ("MAINT_END_HI", "MAINT_HI", 15, 0, "Bits 15:0 hold"),
    ("MAINT_STATUS", "MAINT_STATUS_BUSY", 0, 0, "Bit 0 ``BUSY``"),
    ("MAINT_STATUS", "MAINT_STATUS_DONE", 1, 1, "bit 1 ``DONE``"),
    ("ERR_FIRST_LOC", "ERR_FIRST_LOC_SET", 15, 0, "bits 15:0 set"),
    ("ERR_FIRST_LOC", "ERR_FIRST_LOC_WAY", 19, 16, "19:16 way"),
    ("ERR_FIRST_LOC", "ERR_FIRST_LOC_WORD", 22, 20, "22:20 word"),
    ("ERR_FIRST_LOC", "ERR_FIRST_LOC_SLICE", 26, 24, "26:24 slice"),
    ("ERR_FIRST_SYND", "ERR_FIRST_SYND", 7, 0, "Bits 7:0, syndrome"),
    ("WB_ERR_ADDR_LO", "WB_ERR_ADDR_LO", 31, 6, "bits 5:0 read as zero"),
    ("WB_ERR_ADDR_HI", "WB_ERR_ADDR_HI", 15, 0, "Bits 15:0 hold"),
    ("TAG_FIRST_LOC", "TAG_FIRST_LOC_SET", 15, 0, "bits 15:0 set"),
    ("TAG_FIRST_LOC", "TAG_FIRST_LOC_WAY", 19, 16, "19:16 way"),
    ("TAG_FIRST_LOC", "TAG_FIRST_LOC_SLICE", 26, 24, "26:24 slice"),
    ("TAG_FIRST_LOC", "TAG_FIRST_LOC_DIRTY", 28, 28, "bit 28 the dropped line was dirty"),
    ("TAG_FIRST_SYND", "TAG_FIRST_SYND", 7, 0, "Bits 7:0, syndrome"),
    ("STRAY_FIRST", "STRAY_FIRST_ID", 5, 0, "bits 5:0 ID"),
    ("STRAY_FIRST", "STRAY_FIRST_B", 8, 8, "bit 8 channel (0 R,"),
    ("STRAY_FIRST", "STRAY_FIRST_SLICE", 14, 12, "bits 14:12 slice"),
    ("WAY_ENABLE", "WAY_ENABLE", 15, 0, "Bits ``NUM_WAYS``-1:0, ways that you want on"),
    ("WAY_STATUS", "WAY_STATUS_BUSY", 0, 0, "Bit 0 ``BUSY``"),
    ("WAY_STATUS", "WAY_STATUS_DONE", 1, 1, "Bit 1 ``DONE``"),
    ("WAY_STATE", "WAY_STATE_FIELD", 1, 0, "Bits 2w+1:2w, state of way w"),
    ("WAY_POWER", "WAY_POWER_REQ", 15, 0, "Bits 15:0 ``way_power_req``"),
    ("WAY_POWER", "WAY_POWER_GOOD", 31, 16, "bits 31:16 synchronized power-good"),
    ("WAY_WAKE", "WAY_WAKE", 15, 0, "Bits 15:0, settle time"),
    ("WAY_FAULT", "WAY_FAULT", 15, 0, "Bits ``NUM_WAYS``-1:0, one per way"),
]


@pytest.mark.parametrize("register, name, high, low, words", DESCRIBED_FIELDS,
                         ids=[f"{row[0]}-{row[1]}" for row in DESCRIBED_FIELDS])
def test_described_field(register, name, high, low, words):
    description = REGISTERS[register][2]
    assert words in description, f"the guide no longer says '{words}' of {register}: {description}"
    check_field(name, mask(high, low))


def test_policy_modes():
    description = REGISTERS["POLICY_MODE"][2]
    assert "0 automatic, 1 CS forced on, 2 CS forced off. 3 is refused." in description
    assert [header(PREFIX + "POLICY_MODE_" + mode) for mode in ("AUTO", "FORCE_ON", "FORCE_OFF")] == [0, 1, 2]


def test_register_arrays():
    assert "r = 0 to 7" in REGISTERS["PART_MAP"][2] and header(PREFIX + "PART_MAP_COUNT") == 8
    assert "s = 0 to 7" in REGISTERS["SLICE_STATUS"][2] and header(PREFIX + "SLICE_STATUS_COUNT") == 8
    assert header(PREFIX + "PART_MAP_FIELDS") * 4 == 32
    ways = header(PREFIX + "WAY_MASK_COUNT")
    assert header(PREFIX + "WAY_MASK_BASE") + 4 * ways == header(PREFIX + "PART_MAP_BASE")


BUILD_NAMES = {"``NUM_SLICES``": "SLICES", "``NUM_WAYS``": "WAYS", "log2(``NUM_SETS``)": "SETS_LOG2",
               "``NUM_MSHRS``": "MSHRS", "``NUM_PARTS``": "PARTS", "log2(``HIST_ENTRIES``)": "HIST_LOG2"}


def test_way_states():
    description = REGISTERS["WAY_STATE"][2]
    names = {"off": "OFF", "waking": "WAKING", "draining": "DRAINING", "on": "ON"}
    found = re.findall(r"(\d+) (off|waking|draining|on)\b", description)
    assert len(found) == 4, f"the guide no longer lists four way states: {description}"
    for number, word in found:
        assert header(PREFIX + "WAY_STATE_" + names[word]) == int(number), f"way state {word} differs"
    assert REGISTERS["WAY_STATE"][1] == "waking", "WAY_STATE resets to waking in the guide"


def test_build_fields():
    rows = table("``BUILD`` fields")
    assert {value for _, value in rows} == set(BUILD_NAMES)
    for field_bits, value in rows:
        check_field("BUILD_" + BUILD_NAMES[value], bits(field_bits))


IRQ_NAMES = {"write-back": "WB_ERR", "uncorrectable data error": "ECC_UNCORR",
             "maintenance operation is done": "MAINT_DONE", "uncorrectable tag error": "TAG_UNCORR",
             "unexpected memory response": "STRAY", "way power transition has completed": "WAY_DONE",
             "supply fault": "WAY_FAULT"}


def test_irq_bits():
    rows = table("``IRQ_STATUS`` and ``IRQ_ENABLE`` bits")
    assert len(rows) == len(IRQ_NAMES)
    for bit, cause in rows:
        names = [name for words, name in IRQ_NAMES.items() if words in cause]
        assert len(names) == 1, f"IRQ bit {bit} ({cause}) matches {names}"
        check_field("IRQ_" + names[0], bits(bit))


MAINT_VALUES = {"clean": "OP_CLEAN", "invalidate": "OP_INV", "clean-invalidate": "OP_CLEAN_INV",
                "range": "SCOPE_RANGE", "partition": "SCOPE_PART", "all": "SCOPE_ALL"}


def test_maint_cmd_fields():
    rows = table("``MAINT_CMD`` fields")
    assert [name for _, name, _ in rows] == ["``OP``", "``SCOPE``", "``PART``"]
    for field_bits, name, values in rows:
        check_field("MAINT_CMD_" + name.strip("`"), bits(field_bits))
        for number, word in re.findall(r"(\d+) ([\w-]+)", values):
            assert header(PREFIX + "MAINT_" + MAINT_VALUES[word]) == int(number), f"MAINT_CMD {word} differs"


@pytest.mark.parametrize("register, drop", [("ERR_STATUS", ""), ("TAG_ERR_STATUS", "TAG_"),
                                            ("STRAY_STATUS", "STRAY_")])
def test_status_bits(register, drop):
    rows = table(f"``{register}`` bits")
    for bit, name, _, _ in rows:
        check_field(register + "_" + name.strip("`").removeprefix(drop), bits(bit))


def test_partition_counters():
    block = [row for row in table(first="Offset") if row[1] == "partition counters"]
    assert len(block) == 1 and block[0][0] == "0x1000 + 32p"
    assert header(PREFIX + "PART_CNT_BASE") == 0x1000 and header(PREFIX + "PART_CNT_STRIDE") == 32
    assert header(PREFIX + "PART_CNT_RESET") == int(block[0][3])
    words = {}
    for offsets, names in table(first="Offset in block"):
        for offset, name in zip(re.findall(r"0x[0-9A-F]+", offsets), re.findall(r"``(\w+)``", names)):
            words[name] = int(offset, 16)
    assert set(words) == {"HIT_LO", "HIT_HI", "MISS_LO", "MISS_HI", "HCF_LO", "HCF_HI", "OCCUPANCY"}
    for name, offset in words.items():
        assert header(PREFIX + "PART_CNT_" + name) == offset, f"PART_CNT_{name} differs from the guide"
    assert "(bits 15:0)" in table(first="Offset in block")[0][1]
    check_field("PART_CNT_HI", mask(15, 0))


def test_stash_counters():
    block = [row for row in table(first="Offset") if row[1] == "``STASH_LO[p]``, ``STASH_HI[p]``"]
    assert len(block) == 1 and block[0][0] == "0x1200 + 8p"
    assert header(PREFIX + "STASH_CNT_BASE") == 0x1200 and header(PREFIX + "STASH_CNT_STRIDE") == 8
    assert read_package().get("STASH_CNT_BASE") == 0x1200, "REG_STASH_CNT_BASE of the RTL package differs"
    assert header(PREFIX + "STASH_CNT_RESET") == int(block[0][3])
    text = GUIDE.read_text()
    assert "with ``STASH_LO`` at offset 0 and ``STASH_HI`` (bits 15:0) at offset 4" in " ".join(text.split())
    assert header(PREFIX + "STASH_CNT_LO") == 0 and header(PREFIX + "STASH_CNT_HI") == 4
    check_field("STASH_CNT_HI", mask(15, 0))


def test_fields_are_contiguous():
    for name, value in HEADER_VALUES.items():
        if name.endswith("_MASK") and value:
            low = value & -value
            assert (value + low) & value == 0, f"{name} {value:#x} is not one run of bits"
