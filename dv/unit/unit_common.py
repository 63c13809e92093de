# ============================================================================
# unit_common.py : clock, reset and checks shared by the unit benches
# ============================================================================

import os
import random
import zlib
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

CLOCK_NS = 10
FULL_MASK = (1 << 64) - 1


class CheckFailure(AssertionError):
    pass


def expect(condition, message):
    if not condition:
        raise CheckFailure(message)


def test_rng(name):
    """Python random source fixed by the simulation seed and the test name."""
    return random.Random(cocotb.RANDOM_SEED * 1000 + zlib.crc32(name.encode()))


def write_figure(name, text):
    folder = os.environ.get("AGL_FIGURES_DIR")
    if not folder:
        return
    path = Path(folder)
    path.mkdir(parents=True, exist_ok=True)
    (path / f"{name}.txt").write_text(text.rstrip() + "\n")


def signal_int(handle, default=0):
    """Value of a signal, with unknown bits read as the default."""
    value = handle.value
    if value.is_resolvable:
        return int(value)
    return default


class CycleBench:
    """Cycle loop: drive inputs after the edge, settle, sample, step."""

    def __init__(self, dut, limit):
        self.dut = dut
        self.limit = limit
        self.now = 0

    async def start(self, inputs):
        # Reset is asserted before the first edge, because the flops start random
        self.dut.rst_ni.value = 0
        self.dut.clk_i.value = 0
        for name, value in inputs.items():
            getattr(self.dut, name).value = value
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False))
        for _ in range(5):
            await RisingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        await RisingEdge(self.dut.clk_i)

    async def settle(self):
        await Timer(1, unit="ns")

    async def sample(self):
        await ReadOnly()

    async def step(self):
        await RisingEdge(self.dut.clk_i)
        self.now += 1
        expect(self.now <= self.limit, f"watchdog: test still running after {self.limit} cycles")
