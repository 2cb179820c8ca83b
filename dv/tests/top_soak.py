"""Cases found by the soak run, each on the build and seed that found it."""

import cocotb

from top_basic import random_mix


@cocotb.test()
async def random_mix_seed_2_write_after_fifth_read(dut):
    # Seed 2 on the min build replays a partial write two cycles after the fifth read of its line hit
    await random_mix(dut, 2176, seed=2)
