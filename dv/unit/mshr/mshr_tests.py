"""MSHR file against a Python model: random allocation, merges, releases and lookups."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

INFO_FIELDS = [("line", 42), ("requester", 5), ("io", 1), ("snapshot", 16), ("part", 4), ("way", 4),
               ("kind", 2), ("src", 2), ("write", 1), ("stash", 1), ("stash_cost", 2)]
TARGET_FIELDS = [("tag", 10), ("seq", 12), ("words", 8)]
MAX_TARGETS = 4


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def random_info(rng, lines):
    info = {name: rng.getrandbits(width) for name, width in INFO_FIELDS}
    info["line"] = rng.choice(lines)
    return info


def random_target(rng):
    return {name: rng.getrandbits(width) for name, width in TARGET_FIELDS}


def idle(dut):
    dut.alloc.value = 0
    dut.add_target.value = 0
    dut.set_merged.value = 0
    dut.release_valid.value = 0


@cocotb.test()
async def random_ops(dut):
    """Every cycle one legal update, and every read port compared with the model."""
    entries = int(dut.NUM_MSHRS.value)
    rng = random.Random(entries)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    idle(dut)
    dut.lookup_line.value = 0
    dut.info_idx.value = 0
    dut.entry_idx.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    model = {}
    lines = [rng.getrandbits(42) for _ in range(3 * entries)]
    cycles = 20000
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        if cycle % 5000 == 0:
            dut._log.info("cycle %d of %d, %d entries live", cycle, cycles, len(model))
        idle(dut)

        # Check the read ports against the model
        probe = rng.choice(lines)
        dut.lookup_line.value = probe
        index = rng.randrange(entries)
        dut.entry_idx.value = index
        dut.info_idx.value = index
        await Timer(1, unit="ns")
        assert int(dut.free_count.value) == entries - len(model), "free count"
        holders = [i for i, e in model.items() if e["info"]["line"] == probe]
        assert int(dut.lookup_hit.value) == bool(holders), f"lookup hit for {probe:#x}"
        if holders:
            assert int(dut.lookup_idx.value) == holders[0], "lookup index"
        assert int(dut.entry_valid.value) == (index in model), f"entry {index} valid"
        if index in model:
            entry = model[index]
            assert int(dut.info.value) == pack(INFO_FIELDS, entry["info"]), f"entry {index} info"
            assert int(dut.entry_count.value) == len(entry["targets"]), f"entry {index} count"
            assert int(dut.entry_merged.value) == entry["merged"], f"entry {index} merged"
            valid_mask = (1 << len(entry["targets"])) - 1
            assert int(dut.entry_target_valid.value) == valid_mask, f"entry {index} target valid"
            targets = int(dut.entry_targets.value)
            for slot, target in enumerate(entry["targets"]):
                got = (targets >> (30 * slot)) & ((1 << 30) - 1)
                assert got == pack(TARGET_FIELDS, target), f"entry {index} target {slot}"

        # Pick one legal update
        choice = rng.random()
        live = list(model)
        free_lines = [line for line in lines if all(e["info"]["line"] != line for e in model.values())]
        if choice < 0.35 and len(model) < entries and free_lines:
            offered = int(dut.alloc_idx.value)
            assert offered not in model, "offered entry is live"
            assert offered == min(set(range(entries)) - set(model)), "lowest free entry offered"
            info = random_info(rng, free_lines)
            target = random_target(rng)
            with_target = rng.random() < 0.7
            dut.alloc.value = 1
            dut.alloc_info.value = pack(INFO_FIELDS, info)
            dut.alloc_target_valid.value = int(with_target)
            dut.alloc_target.value = pack(TARGET_FIELDS, target)
            model[offered] = {"info": info, "targets": [target] if with_target else [], "merged": 0}
        elif choice < 0.6 and live:
            index = rng.choice(live)
            if len(model[index]["targets"]) < MAX_TARGETS:
                target = random_target(rng)
                dut.add_target.value = 1
                dut.add_idx.value = index
                dut.add_data.value = pack(TARGET_FIELDS, target)
                model[index]["targets"].append(target)
        elif choice < 0.7 and live:
            index = rng.choice(live)
            dut.set_merged.value = 1
            dut.merged_idx.value = index
            model[index]["merged"] = 1
        elif live:
            index = rng.choice(live)
            dut.release_valid.value = 1
            dut.release_idx.value = index
            del model[index]
    await FallingEdge(dut.clk)
    idle(dut)
    dut._log.info("done, %d entries live at the end", len(model))
