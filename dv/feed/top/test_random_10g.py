"""The random run at 10G, shorter than the 25G one."""

import cocotb

from test_random import run_random


@cocotb.test()
async def test_random_10g(dut):
    await run_random(dut, False, 12, share=0.2)
