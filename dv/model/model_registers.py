"""LLC register file model."""

from __future__ import annotations

from model_defs import (
    BAND_HI_RESET,
    BAND_LO_RESET,
    MODE_AUTO,
    MODE_FORCE_OFF,
    NUM_REQUESTERS,
    PERIOD_LOG2_MAX,
    PERIOD_LOG2_MIN,
    PERIOD_LOG2_RESET,
    THRESH_HI_RESET,
    THRESH_LO_RESET,
    THRESH_RESET,
    TOLERANCE_RESET,
    make_build,
)

# Register offsets
REG_ID = 0x0000
REG_BUILD = 0x0004
REG_INIT_STATUS = 0x0008
REG_POLICY_MODE = 0x0010
REG_THRESH_INIT = 0x0014
REG_THRESH_LIMITS = 0x0018
REG_BAND = 0x001C
REG_PERIOD = 0x0020
REG_TOLERANCE = 0x0024
REG_IO_COST = 0x0028
REG_STASH_ENABLE = 0x002C
REG_IRQ_STATUS = 0x0030
REG_IRQ_ENABLE = 0x0034
REG_THRESH_SCOPE = 0x0038
REG_THRESH_SELECT = 0x003C
REG_WAY_MASK_BASE = 0x0040
REG_PART_MAP_BASE = 0x0080
REG_SLICE_STATUS_BASE = 0x00C0
REG_MAINT_CMD = 0x0100
REG_MAINT_ADDR_LO = 0x0104
REG_MAINT_ADDR_HI = 0x0108
REG_MAINT_END_LO = 0x010C
REG_MAINT_END_HI = 0x0110
REG_MAINT_STATUS = 0x0114
REG_ERR_CORR_COUNT = 0x0140
REG_ERR_UNCORR_COUNT = 0x0144
REG_ERR_FIRST_LOC = 0x0148
REG_ERR_FIRST_SYND = 0x014C
REG_ERR_STATUS = 0x0150
REG_WB_ERR_ADDR_LO = 0x0154
REG_WB_ERR_ADDR_HI = 0x0158
REG_TAG_CORR_COUNT = 0x0160
REG_TAG_UNCORR_COUNT = 0x0164
REG_TAG_FIRST_LOC = 0x0168
REG_TAG_FIRST_SYND = 0x016C
REG_TAG_ERR_STATUS = 0x0170
REG_STRAY_COUNT = 0x0174
REG_STRAY_FIRST = 0x0178
REG_STRAY_STATUS = 0x017C
REG_PART_CNT_BASE = 0x1000
PART_CNT_STRIDE = 32
PART_CNT_WORDS = 7
REG_STASH_CNT_BASE = 0x1200
REG_WAY_FAULT = 0x0194
REG_QDEPTH_WEIGHT = 0x000C
QDEPTH_WEIGHT_MASK = 0xFF
STATUS_IN_FLIGHT_SHIFT = 18
STATUS_IN_FLIGHT_MASK = 0x7F
STASH_CNT_STRIDE = 8
ID_VALUE = 0x42574C43
PART_MAP_PER_REG = 8
IRQ_BITS = 0x7F
MAINT_CMD_FIELDS = 0x0F33
MAINT_LO_FIELDS = 0xFFFF_FFC0
MAINT_HI_FIELDS = 0x0000_FFFF
MAINT_BOUNDS = {REG_MAINT_ADDR_LO: MAINT_LO_FIELDS, REG_MAINT_ADDR_HI: MAINT_HI_FIELDS,
                REG_MAINT_END_LO: MAINT_LO_FIELDS, REG_MAINT_END_HI: MAINT_HI_FIELDS}
SCOPE_RANGE = 0
SCOPE_PART = 1

READ_ONLY = {REG_ID, REG_BUILD, REG_INIT_STATUS, REG_ERR_FIRST_LOC, REG_ERR_FIRST_SYND, REG_WB_ERR_ADDR_LO, REG_WB_ERR_ADDR_HI,
             REG_TAG_FIRST_LOC, REG_TAG_FIRST_SYND, REG_STRAY_FIRST}
STATUS_ONLY = {REG_IRQ_STATUS, REG_ERR_CORR_COUNT, REG_ERR_UNCORR_COUNT, REG_ERR_STATUS, REG_MAINT_STATUS,
               REG_TAG_CORR_COUNT, REG_TAG_UNCORR_COUNT, REG_TAG_ERR_STATUS, REG_STRAY_COUNT, REG_STRAY_STATUS,
               REG_WAY_FAULT}


def counter_place(addr):
    """Partition, counter name and half (0 low, 1 high) of a counter offset."""
    if addr >= REG_STASH_CNT_BASE:
        part, offset = divmod(addr - REG_STASH_CNT_BASE, STASH_CNT_STRIDE)
        return part, "stashes", offset // 4
    part, offset = divmod(addr - REG_PART_CNT_BASE, PART_CNT_STRIDE)
    if offset == 0x18:
        return part, "occupancy", 0
    return part, ("hits", "misses", "high_fills")[offset // 8], offset % 8 // 4


def _merge(old, data, strb):
    value = old
    for lane in range(4):
        if strb >> lane & 1:
            value = (value & ~(0xFF << (8 * lane))) | (data & (0xFF << (8 * lane)))
    return value & 0xFFFFFFFF


class RegisterFile:
    """Register contents and the checks that refuse a write.

    Registers whose value depends on events the model does not follow (the
    interrupt status, the error log, the walk in progress, the maintenance
    command and status) read as None. A maintenance command that breaks no
    field rule may still be refused while the engine is busy or the slices
    are initializing, so its write answers None.
    """

    def __init__(self, build="default"):
        self.build = make_build(build)
        self.reset()

    def reset(self):
        self.values = {
            REG_POLICY_MODE: MODE_AUTO,
            REG_THRESH_INIT: THRESH_RESET,
            REG_THRESH_LIMITS: THRESH_LO_RESET | THRESH_HI_RESET << 16,
            REG_BAND: BAND_LO_RESET | BAND_HI_RESET << 16,
            REG_PERIOD: PERIOD_LOG2_RESET,
            REG_TOLERANCE: TOLERANCE_RESET,
            REG_IO_COST: 0,
            REG_STASH_ENABLE: 1,
            REG_IRQ_ENABLE: 0,
            REG_THRESH_SCOPE: 0,
            REG_THRESH_SELECT: 0,
            REG_QDEPTH_WEIGHT: 0,
        }
        for part in range(16):
            self.values[REG_WAY_MASK_BASE + 4 * part] = (1 << self.build.ways) - 1 if part < self.build.parts else 0
        for index in range(NUM_REQUESTERS // PART_MAP_PER_REG):
            self.values[REG_PART_MAP_BASE + 4 * index] = 0
        for addr in MAINT_BOUNDS:
            self.values[addr] = 0

    def build_value(self):
        build = self.build
        return (
            build.slices
            | build.ways << 4
            | build.set_bits << 9
            | build.mshrs << 14
            | build.parts << 21
            | build.hist_bits << 26
        )

    def block(self, addr):
        """Kind of an offset: config, read-only, status, slice, counter or unmapped."""
        if addr % 4 or addr > 0xFFFF:
            return "unmapped"
        if addr == REG_MAINT_CMD:
            return "command"
        if addr in self.values:
            return "config"
        if addr in READ_ONLY:
            return "read-only"
        if addr in STATUS_ONLY:
            return "status"
        if REG_SLICE_STATUS_BASE <= addr < REG_SLICE_STATUS_BASE + 32:
            return "slice"
        if REG_PART_CNT_BASE <= addr < REG_PART_CNT_BASE + PART_CNT_STRIDE * 16:
            if (addr - REG_PART_CNT_BASE) % PART_CNT_STRIDE // 4 < PART_CNT_WORDS:
                return "counter"
        if REG_STASH_CNT_BASE <= addr < REG_STASH_CNT_BASE + STASH_CNT_STRIDE * 16:
            return "counter"
        return "unmapped"

    def read(self, addr):
        """Expected read data of a register with a fixed or stored value, else None."""
        if addr == REG_ID:
            return ID_VALUE
        if addr == REG_BUILD:
            return self.build_value()
        if self.block(addr) == "counter" and counter_place(addr)[0] >= self.build.parts:
            return 0
        return self.values.get(addr)

    def read_error(self, addr):
        return self.block(addr) == "unmapped"

    def write(self, addr, data, strb=0xF, stable_ways=None):
        """Return (refused, changes) for an APB write.

        changes maps Config field names to their new values, for the model
        to apply when the write takes effect. Writes to status registers are
        accepted and not modelled. stable_ways is the set of ways that are on
        and not draining in the setup phase (every way when None), which a
        way mask must meet.
        """
        block = self.block(addr)
        if block in ("read-only", "slice", "counter", "unmapped"):
            return True, {}
        if block == "status":
            return False, {}
        if block == "command":
            return (self._maint_command(data) if strb == 0xF else None), {}
        value = _merge(self.values[addr], data, strb)
        changes = {}

        if addr == REG_POLICY_MODE:
            value &= 0x3
            if value > MODE_FORCE_OFF:
                return True, {}
            changes["mode"] = value
        elif addr == REG_THRESH_INIT:
            value &= 0xFFFF
            changes["thresh_init"] = value
        elif addr == REG_THRESH_LIMITS:
            low, high = value & 0xFFFF, value >> 16
            if low > high:
                return True, {}
            changes["thresh_lo"] = low
            changes["thresh_hi"] = high
        elif addr == REG_BAND:
            low, high = value & 0xFFFF, value >> 16
            if low > high:
                return True, {}
            changes["band_lo"] = low
            changes["band_hi"] = high
        elif addr == REG_PERIOD:
            value &= 0x1F
            if not PERIOD_LOG2_MIN <= value <= PERIOD_LOG2_MAX:
                return True, {}
            changes["period_log2"] = value
        elif addr == REG_TOLERANCE:
            value &= 0xFFFF
            changes["tolerance"] = value
        elif addr == REG_IO_COST:
            value &= 0x1
            changes["io_high"] = value
        elif addr == REG_STASH_ENABLE:
            value &= 0x1
            changes["stash_enable"] = value
        elif addr == REG_THRESH_SCOPE:
            # Every accepted write restarts the controllers, also with the value already held
            value &= 0x1
            changes["scope"] = value
        elif addr == REG_THRESH_SELECT:
            value &= 0xF
            if value >= self.build.parts:
                return True, {}
            changes["select"] = value
        elif addr == REG_QDEPTH_WEIGHT:
            value &= QDEPTH_WEIGHT_MASK
            changes["qdepth_weight"] = value
        elif addr == REG_IRQ_ENABLE:
            value &= IRQ_BITS
        elif addr in MAINT_BOUNDS:
            value &= MAINT_BOUNDS[addr]
        elif REG_WAY_MASK_BASE <= addr < REG_PART_MAP_BASE:
            part = (addr - REG_WAY_MASK_BASE) // 4
            value &= (1 << self.build.ways) - 1
            stable = (1 << self.build.ways) - 1 if stable_ways is None else stable_ways
            if part >= self.build.parts or not value & stable:
                return True, {}
            changes["way_mask"] = (part, value)
        else:
            fields = [(value >> (4 * slot)) & 0xF for slot in range(PART_MAP_PER_REG)]
            if max(fields) >= self.build.parts:
                return True, {}
            first = (addr - REG_PART_MAP_BASE) // 4 * PART_MAP_PER_REG
            changes["part_map"] = {first + slot: field for slot, field in enumerate(fields)}

        self.values[addr] = value
        return False, changes

    def maint_line(self, lo, hi):
        return self.values[hi] << 26 | self.values[lo] >> 6

    def _maint_command(self, value):
        """True when the fields break a rule, else None (busy and initialization are not followed).

        Bytes with a low strobe keep the last accepted command, which the
        model does not follow, so only a write with every strobe set is judged.
        """
        op, scope, part = value & 0x3, value >> 4 & 0x3, value >> 8 & 0xF
        if op == 0 or scope == 3:
            return True
        if scope == SCOPE_PART and part >= self.build.parts:
            return True
        if scope == SCOPE_RANGE and (self.maint_line(REG_MAINT_END_LO, REG_MAINT_END_HI)
                                     < self.maint_line(REG_MAINT_ADDR_LO, REG_MAINT_ADDR_HI)):
            return True
        return None
