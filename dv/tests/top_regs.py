"""Register access, reset values and refused writes."""

import cocotb

from llc_defs import ID_VALUE, REGS
from llc_env import MODE_FORCE_OFF, LlcEnv, Registers


@cocotb.test()
async def reset_values_and_write_back(dut):
    env = LlcEnv(dut)
    await env.start()
    regs = Registers(env)
    ways = (1 << env.build.ways) - 1

    # Reset values from the specification
    expected = {
        "id": ID_VALUE,
        "policy_mode": 0,
        "thresh_init": 128,
        "thresh_limits": 16 | 1024 << 16,
        "band": 512 | 1024 << 16,
        "period": 14,
        "tolerance": 1,
    }
    for name, value in expected.items():
        seen = await regs.read(name)
        env.log.info("%s = %#x", name, seen)
        assert seen == value, f"{name} reads {seen:#x} after reset, expected {value:#x}"
    for part in range(env.build.parts):
        seen = await env.reg_read(REGS["way_mask_base"] + 4 * part)
        assert seen & 0xFFFF == ways, f"way mask {part} reads {seen:#x} after reset"
    for s in range(8):
        status = await regs.slice_status(s)
        if s < env.slices:
            assert status["thresh"] == 128 and status["init_done"], f"slice {s} status {status} after reset"
        else:
            assert status == {"thresh": 0, "cs_on": 0, "init_done": 0}, f"absent slice {s} reads {status}"
    for part in range(env.build.parts, 16):
        seen = await env.reg_read(REGS["way_mask_base"] + 4 * part)
        assert seen == 0, f"way mask of absent partition {part} reads {seen:#x}"

    # Check that the error log and interrupt status start clear
    for name in ("err_corr_count", "err_uncorr_count", "err_status", "irq_status", "tag_corr_count",
                 "tag_uncorr_count", "tag_first_loc", "tag_first_synd", "tag_err_status"):
        seen = await env.reg_read(REGS[name])
        env.log.info("%s = %#x", name, seen)
        assert seen == 0, f"{name} reads {seen:#x} after reset, expected 0"

    # Build fields
    build = env.build
    value = await regs.read("build")
    fields = {
        "slices": value & 0xF,
        "ways": value >> 4 & 0x1F,
        "sets": 1 << (value >> 9 & 0x1F),
        "mshrs": value >> 14 & 0x7F,
        "parts": value >> 21 & 0x1F,
        "hist_entries": 1 << (value >> 26 & 0x1F),
    }
    expected_fields = {"slices": build.slices, "ways": build.ways, "sets": build.sets, "mshrs": build.mshrs,
                       "parts": build.parts, "hist_entries": build.hist_entries}
    assert fields == expected_fields, f"BUILD reads {value:#x} = {fields}, expected {expected_fields}"
    env.log.info("reset values checked")

    # Writable fields read back
    writes = {
        "policy_mode": MODE_FORCE_OFF,
        "thresh_init": 200,
        "thresh_limits": 24 | 512 << 16,
        "band": 3 | 9 << 16,
        "period": 6,
        "tolerance": 7,
        "io_cost": 1,
    }
    for name, value in writes.items():
        error = await regs.write(name, value)
        assert not error, f"write of {value:#x} to {name} refused"
        seen = await regs.read(name)
        assert seen == value, f"{name} reads {seen:#x} after writing {value:#x}"
    await regs.set_way_mask(0, 0x5)
    seen = await env.reg_read(REGS["way_mask_base"])
    assert seen == 0x5, f"way mask 0 reads {seen:#x} after writing 0x5"
    await regs.set_part(13, min(3, env.build.parts - 1))
    env.log.info("write and read back checked")

    # Byte strobes
    await regs.write("thresh_limits", 16 | 1024 << 16)
    await regs.write("thresh_limits", 0x0030_0000, strb=0x4)
    seen = await regs.read("thresh_limits")
    assert seen == (16 | 0x430 << 16), f"PSTRB 0x4 write gives {seen:#x}"
    await env.end()


@cocotb.test()
async def refused_writes_answer_pslverr(dut):
    env = LlcEnv(dut)
    await env.start()
    regs = Registers(env)

    # Values that break a rule
    refused = [
        ("thresh_limits", 300 | 200 << 16),
        ("band", 9 | 3 << 16),
        ("period", 3),
        ("period", 17),
        ("policy_mode", 3),
    ]
    for name, value in refused:
        before = await regs.read(name)
        assert await regs.write(name, value), f"write of {value:#x} to {name} accepted"
        after = await regs.read(name)
        assert after == before, f"refused write changed {name} from {before:#x} to {after:#x}"
    if env.build.parts < 16:
        assert await env.reg_write(REGS["part_map_base"], env.build.parts), "partition beyond NUM_PARTS accepted"
        assert await regs.set_way_mask(env.build.parts, 0x1), "way mask of an absent partition accepted"
    if env.build.ways < 16:
        assert await regs.set_way_mask(0, 1 << env.build.ways), "mask without an implemented way accepted"
    assert await env.reg_write(REGS["thresh_init"] + 2, 5), "unaligned write accepted"

    # Empty way mask
    error = await regs.set_way_mask(0, 0)
    assert error, "empty way mask accepted"

    # Read-only and unmapped offsets
    assert await env.reg_write(REGS["id"], 0x1234), "write to ID accepted"
    assert await env.reg_write(REGS["init_status"], 0), "write to INIT_STATUS accepted"
    for addr in (0x0FFC, 0x0E00, 0x0124, 0x0198, 0x101C, 0x1280, 0x0016):
        assert await env.reg_write(addr, 0xFFFF_FFFF), f"write to unmapped {addr:#06x} accepted"
        request = env.apb.submit(False, addr)
        await env._apb_wait(request)
        assert request["pslverr"], f"read of unmapped {addr:#06x} answered without PSLVERR"

    # Maintenance commands that break a field rule
    for name in ("maint_cmd", "maint_addr_lo", "maint_addr_hi", "maint_end_lo", "maint_end_hi", "maint_status"):
        seen = await env.reg_read(REGS[name])
        assert seen == 0, f"{name} reads {seen:#x} after reset"
    bad_commands = [0x00, 0x20, 0x31, 0x32]
    if env.build.parts < 16:
        bad_commands.append(0x11 | env.build.parts << 8)
    for value in bad_commands:
        assert await env.reg_write(REGS["maint_cmd"], value), f"maintenance command {value:#x} accepted"
    await env.reg_write(REGS["maint_addr_lo"], 0x0000_1040)
    await env.reg_write(REGS["maint_end_lo"], 0x0000_1000)
    assert await env.reg_write(REGS["maint_cmd"], 0x01), "range with its end below its start accepted"
    seen = await env.reg_read(REGS["maint_cmd"])
    assert seen == 0, f"refused commands changed MAINT_CMD to {seen:#x}"
    status = await env.reg_read(REGS["maint_status"])
    assert status == 0, f"refused commands changed MAINT_STATUS to {status:#x}"

    # Bound registers keep only their fields
    for name, mask in (("maint_addr_lo", 0xFFFF_FFC0), ("maint_addr_hi", 0xFFFF), ("maint_end_lo", 0xFFFF_FFC0),
                       ("maint_end_hi", 0xFFFF)):
        assert not await env.reg_write(REGS[name], 0xFFFF_FFFF), f"write to {name} refused"
        seen = await env.reg_read(REGS[name])
        assert seen == mask, f"{name} reads {seen:#x} after writing all ones"
        assert not await env.reg_write(REGS[name], 0), f"write to {name} refused"
    env.log.info("refused writes checked")
    await env.end()


@cocotb.test()
async def threshold_readback_follows_limits(dut):
    env = LlcEnv(dut)
    await env.start()
    regs = Registers(env)

    # The live threshold is clamped into the limits at once
    cases = [((200, 1024), 200), ((16, 1024), 128), ((16, 64), 64), ((128, 128), 128), ((16, 1024), 128)]
    for (lower, upper), expected in cases:
        assert not await regs.set_limits(lower, upper)
        for s in range(env.slices):
            status = await regs.slice_status(s)
            assert status["thresh"] == expected, (
                f"limits {lower}..{upper}: slice {s} threshold {status['thresh']}, expected {expected}")
        env.log.info("limits %d..%d: threshold %d in every slice", lower, upper, expected)

    # THRESH_INIT loads every slice
    await regs.write("thresh_init", 400)
    await env.cycles(4)
    for s in range(env.slices):
        status = await regs.slice_status(s)
        assert status["thresh"] == 400, f"slice {s} threshold {status['thresh']} after THRESH_INIT 400"
    await env.end()
