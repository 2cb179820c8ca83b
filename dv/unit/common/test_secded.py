"""SECDED encoder and decoder: code distance, correction, detection and poison."""

import random

import cocotb
import pytest
from cocotb.triggers import Timer

import common_sim as sim

POISON_FLIP = 0x03


def check_width(data_width):
    hamming = 1
    while (1 << hamming) < data_width + hamming + 1:
        hamming += 1
    return hamming + 1


def data_classes(width, rng):
    ones = (1 << width) - 1
    values = [0, ones]
    values += [1 << i for i in range(width)]
    values += [ones ^ (1 << i) for i in range(width)]
    for pattern in (0x55, 0xAA, 0x33, 0xCC, 0x0F, 0xF0):
        values.append(int.from_bytes(bytes([pattern]) * ((width + 7) // 8), "little") & ones)
    values += [0xFF << (8 * i) & ones for i in range((width + 7) // 8)]
    values += [rng.getrandbits(width) for _ in range(200)]
    return values


async def apply(dut, data, data_flip=0, check_flip=0):
    dut.data.value = data
    dut.data_flip.value = data_flip
    dut.check_flip.value = check_flip
    await Timer(1, unit="ns")
    return (int(dut.check.value), int(dut.data_out.value), int(dut.syndrome.value),
            int(dut.corrected.value), int(dut.uncorrectable.value))


@cocotb.test()
async def code_columns(dut):
    """Columns read back from the encoder are distinct, odd and of weight 3 or more."""
    width = sim.params()["DATA_W"]
    columns = []
    for index in range(width):
        check, *_ = await apply(dut, 1 << index)
        columns.append(check)
    assert len(set(columns)) == width, "two data bits share a column"
    for index, column in enumerate(columns):
        weight = bin(column).count("1")
        assert weight >= 3 and weight % 2 == 1, f"bit {index}: column {column:#x}"
    dut._log.info("DATA_W=%d: %d columns form a Hsiao code", width, width)


@cocotb.test()
async def correct_and_detect(dut):
    width = sim.params()["DATA_W"]
    checks = check_width(width)
    rng = random.Random(width)
    values = data_classes(width, rng)
    for count, data in enumerate(values):
        # Clean word
        check, out, syndrome, single, double = await apply(dut, data)
        assert (out, syndrome, single, double) == (data, 0, 0, 0), f"clean {data:#x}"

        # Every single data-bit error is corrected
        positions = range(width) if count < 8 else rng.sample(range(width), min(width, 8))
        for position in positions:
            _, out, syndrome, single, double = await apply(dut, data, data_flip=1 << position)
            assert (out, single, double) == (data, 1, 0), f"data bit {position} of {data:#x}"
            assert syndrome != 0

        # Every single check-bit error is reported and leaves the data alone
        for position in range(checks):
            _, out, syndrome, single, double = await apply(dut, data, check_flip=1 << position)
            assert (out, single, double) == (data, 1, 0), f"check bit {position} of {data:#x}"

        # Double errors are uncorrectable
        for _ in range(6):
            total = width + checks
            first, second = rng.sample(range(total), 2)
            flips = [0, 0]
            for position in (first, second):
                if position < width:
                    flips[0] ^= 1 << position
                else:
                    flips[1] ^= 1 << (position - width)
            _, _, _, single, double = await apply(dut, data, flips[0], flips[1])
            assert (single, double) == (0, 1), f"bits {first},{second} of {data:#x}"
    dut._log.info("DATA_W=%d: %d data values checked", width, len(values))


@cocotb.test()
async def poison(dut):
    """A word stored with its check bits XOR the poison pattern reads as uncorrectable."""
    width = sim.params()["DATA_W"]
    if width != 64:
        dut._log.info("poison applies to 64-bit words only")
        return
    rng = random.Random(64)
    values = data_classes(width, rng) + [rng.getrandbits(64) for _ in range(2000)]
    for data in values:
        _, _, syndrome, single, double = await apply(dut, data, check_flip=POISON_FLIP)
        assert (single, double) == (0, 1), f"poisoned {data:#x}: syndrome {syndrome:#x}"
    dut._log.info("%d poisoned words all read as uncorrectable", len(values))


@pytest.mark.parametrize("data_width", [8, 26, 39, 64, 128])
def test_secded(data_width):
    sources = sim.primitive_sources() + [sim.ROOT / "dv" / "unit" / "common" / "secded_tb.sv"]
    sim.run(f"secded_{data_width}", "secded_tb", "test_secded", sources,
            parameters={"DATA_W": data_width})
