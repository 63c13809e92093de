# ============================================================================
# env2.py : test environment for two bridges on one home
# ============================================================================

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import RisingEdge, Timer

from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiMasterRead, AxiMasterWrite, AxiReadBus, AxiWriteBus

from env import CLOCK_NS, FIRE_AR, FIRE_AW, FIRE_B, FIRE_R, FIRE_W, RESET_CYCLES, pause_pattern
from home import HomeConfig, Link
from home_faults import FaultRefModel
from home_shared import Prefixed, SharedHome
from refmodel import RefModel
from regs import HDR

NODE_IDS = (0x21, 0x42)
NAMES = ("A", "B")


# ============================================================================
# One bridge
# ============================================================================

class Side:
    """AXI and APB masters, AXI monitor and reference model of one bridge."""

    def __init__(self, env, index, ref, depth=None):
        self.env = env
        self.index = index
        self.name = NAMES[index]
        self.prefix = NAMES[index].lower() + "_"
        self.sig = Prefixed(env.dut, self.prefix)
        self.ref = ref
        self.node_id = NODE_IDS[index]
        self.link = Link(index, self.name, self.sig, ref, self.node_id, depth)
        self.r_beats = 0
        self.b_count = 0
        self.axi_write = None
        self.axi_read = None
        self.apb = None

    def drive_reset(self):
        sig = self.sig
        sig.quiesce_req.value = 0
        sig.node_id.value = self.node_id
        for name in ("s_axi_bready", "s_axi_rready", "s_axi_awvalid", "s_axi_wvalid",
                     "s_axi_arvalid", "apb_psel", "apb_penable"):
            getattr(sig, name).value = 0

    def attach(self):
        dut = self.env.dut
        clock = dut.clk
        reset = dut.rst_n
        self.axi_write = AxiMasterWrite(AxiWriteBus.from_prefix(dut, self.prefix + "s_axi"), clock,
                                        reset, reset_active_level=False)
        self.axi_read = AxiMasterRead(AxiReadBus.from_prefix(dut, self.prefix + "s_axi"), clock,
                                      reset, reset_active_level=False)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, self.prefix + "apb"), clock,
                             seednum=self.env.seed + self.index)
        for channel in (self.axi_write, self.axi_read, self.apb, self.axi_write.b_channel):
            channel.log.setLevel(logging.WARNING)

    def monitor(self, cycle):
        sig = self.sig
        fire = int(sig.axi_fire.value)
        if not fire:
            return
        ref = self.ref
        if fire & FIRE_AW:
            txn = ref.accept_aw(int(sig.s_axi_awid.value), int(sig.s_axi_awaddr.value),
                                int(sig.s_axi_awlen.value), int(sig.s_axi_awsize.value),
                                int(sig.s_axi_awburst.value), int(sig.s_axi_awlock.value),
                                int(sig.s_axi_awuser.value), cycle)
            if self.env.trace:
                self.env.log.info("cycle %d: %s AW %s", cycle, self.name, txn)
        if fire & FIRE_W:
            ref.accept_w(sig.s_axi_wdata.value.to_unsigned(), int(sig.s_axi_wstrb.value),
                         int(sig.s_axi_wlast.value), cycle)
        if fire & FIRE_AR:
            txn = ref.accept_ar(int(sig.s_axi_arid.value), int(sig.s_axi_araddr.value),
                                int(sig.s_axi_arlen.value), int(sig.s_axi_arsize.value),
                                int(sig.s_axi_arburst.value), cycle)
            if self.env.trace:
                self.env.log.info("cycle %d: %s AR %s", cycle, self.name, txn)
        if fire & FIRE_B:
            self.b_count += 1
            ref.on_b(int(sig.s_axi_bid.value), int(sig.s_axi_bresp.value), cycle)
        if fire & FIRE_R:
            self.r_beats += 1
            ref.on_r(int(sig.s_axi_rid.value), sig.s_axi_rdata.value.to_unsigned(),
                     int(sig.s_axi_rresp.value), int(sig.s_axi_rlast.value), cycle,
                     self.env.home.history)

    # Stimulus
    def write_nowait(self, addr, data, awid=0, size=6, relaxed=False):
        return self.axi_write.init_write(addr, data, awid=awid, size=size, user=int(relaxed))

    def read_nowait(self, addr, length, arid=0, size=6):
        return self.axi_read.init_read(addr, length, arid=arid, size=size)

    async def write_reg(self, name, value):
        await self.apb.write(HDR[f"{name}_OFFSET"], value)

    async def read_reg(self, name):
        data = await self.apb.read(HDR[f"{name}_OFFSET"])
        return int.from_bytes(data, "little")

    def backpressure(self, b_busy, r_busy):
        seed = self.env.seed * 17 + self.index
        self.axi_write.b_channel.set_pause_generator(pause_pattern(random.Random(seed), b_busy))
        self.axi_read.r_channel.set_pause_generator(pause_pattern(random.Random(seed + 1), r_busy))

    def idle(self):
        return self.axi_write.idle() and self.axi_read.idle()


# ============================================================================
# Environment
# ============================================================================

class TwoBridgeEnv:
    def __init__(self, dut, seed=1, home=None, faults=False, depth=None, max_cycles=200_000):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.env2")
        self.merge_en = int(os.environ.get("AGL_MERGE_EN", "1"))
        self.relaxed_en = int(os.environ.get("AGL_RELAXED_EN", "1"))
        model = FaultRefModel if faults else RefModel
        depth = depth or {}
        self.sides = [Side(self, index, model(relaxed_en=bool(self.relaxed_en),
                                              merge_en=bool(self.merge_en)), depth.get(index))
                      for index in range(2)]
        self.home = SharedHome([side.link for side in self.sides], home or HomeConfig(), seed,
                               bool(self.merge_en), self.log)
        self.max_cycles = max_cycles
        self.cycle = 0
        self.trace = os.environ.get("AGL_TRACE") == "1"
        self.home.trace = self.trace
        for name in ("cocotb.agl_iocb_tb2", "cocotb.apb_host", "cocotb.apb_host.apb"):
            logging.getLogger(name).setLevel(logging.WARNING)

    @property
    def a(self):
        return self.sides[0]

    @property
    def b(self):
        return self.sides[1]

    # Bring-up
    async def start(self):
        dut = self.dut
        # Every input starts random, so reset falls half a cycle before the first clock edge
        dut.rst_n.value = Immediate(1)
        dut.clk.value = Immediate(0)
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await Timer(CLOCK_NS / 4, unit="ns")
        dut.rst_n.value = 0
        for side in self.sides:
            side.drive_reset()
        self.home.step(0, True)
        for side in self.sides:
            side.attach()

        cocotb.start_soon(self._cycles())
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await self.wait_cycles(2)

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, condition, limit, what):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                raise AssertionError(f"{what}: not reached within {limit} cycles")
            await RisingEdge(self.dut.clk)

    async def _cycles(self):
        dut = self.dut
        reset = dut.rst_n
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            self.cycle += 1
            in_reset = not int(reset.value)
            if not in_reset:
                for side in self.sides:
                    side.monitor(self.cycle)
            self.home.step(self.cycle, in_reset)
            if self.cycle > self.max_cycles:
                msg = f"watchdog: test passed its limit of {self.max_cycles} cycles"
                self.log.error(msg)
                raise AssertionError(msg)

    # End of test
    def axi_idle(self):
        return all(side.idle() for side in self.sides)

    async def drain(self, limit=20_000):
        await self.until(lambda: self.axi_idle() and not self.home.busy(), limit,
                         "drain of both bridges and the home")
        await self.wait_cycles(20)

    async def finish(self, limit=20_000):
        await self.drain(limit)
        self.home.final_check()
        for side in self.sides:
            side.ref.final_check(self.home.history)
        stats = self.home.stats
        self.log.info("cycles %d, commits %d, reads %d, snoops %d (peer %d, reclaim %d, phantom %d, "
                      "max wait %d), retries %d (resource %d, random %d), cancels %d",
                      self.cycle, stats["commits"], stats["reads"], stats["snoops"],
                      stats["peer_snoops"], stats["reclaim_snoops"], stats["phantom_snoops"],
                      stats["snoop_max"], stats["retries"], stats["resource_retries"],
                      stats["random_retries"], stats["cancels"])
        for side in self.sides:
            self.log.info("bridge %s: %d writes, %d reads, %d B, %d R beats, %d commits", side.name,
                          len(side.ref.writes), len(side.ref.reads), side.b_count, side.r_beats,
                          side.ref.commits)
