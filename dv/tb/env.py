# ============================================================================
# env.py : top-level test environment for the bridge
# ============================================================================

import logging
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, RisingEdge, Timer

from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiMasterRead, AxiMasterWrite, AxiReadBus, AxiWriteBus
from cocotbext.axi.axi_channels import AxiAWSource, AxiBSink, AxiWSource

from home import HomeConfig, HomeNode
from refmodel import (BURST_INCR, LINE_BYTES, RefModel, beat_addresses, beat_lanes,
                      lane_mask)

CLOCK_NS = 2
NODE_ID = 0x5A
RESET_CYCLES = 8

# Bits of the testbench's axi_fire summary
FIRE_AW = 1
FIRE_W = 2
FIRE_AR = 4
FIRE_B = 8
FIRE_R = 16


def pause_pattern(rng, busy):
    """Endless ready pattern, low with probability `busy`."""
    while True:
        yield rng.random() < busy


# ============================================================================
# Raw AXI writer
# ============================================================================

class Pending:
    """One raw write waiting for its B."""

    def __init__(self):
        self.event = Event()
        self.resp = None

    async def wait(self):
        await self.event.wait()
        return self.resp


class RawWriter:
    """Writes with explicit beats, driven through cocotbext-axi channel sources."""

    def __init__(self, bus, clock, reset):
        self.aw = AxiAWSource(bus.aw, clock, reset, False)
        self.w = AxiWSource(bus.w, clock, reset, False)
        self.b_channel = AxiBSink(bus.b, clock, reset, False)
        self.waiting = {}
        self.outstanding = 0
        self.idle_event = Event()
        self.idle_event.set()
        cocotb.start_soon(self._responses())

    def issue(self, awid, addr, length, size, burst, beats, user=0, lock=0):
        done = Pending()
        self.waiting.setdefault(awid, deque()).append(done)
        self.outstanding += 1
        self.idle_event.clear()
        aw = self.aw._transaction_obj()
        aw.awid = awid
        aw.awaddr = addr
        aw.awlen = length
        aw.awsize = size
        aw.awburst = burst
        aw.awlock = lock
        aw.awcache = 0b0011
        aw.awprot = 0b010
        aw.awqos = 0
        aw.awregion = 0
        aw.awuser = user
        self.aw.send_nowait(aw)

        # Source queues are unbounded, so beats stay in AW order
        for index, (data, strb) in enumerate(beats):
            w = self.w._transaction_obj()
            w.wdata = data
            w.wstrb = strb
            w.wlast = int(index == len(beats) - 1)
            self.w.send_nowait(w)
        return done

    async def _responses(self):
        while True:
            b = await self.b_channel.recv()
            queue = self.waiting.get(int(b.bid))
            if queue:
                done = queue.popleft()
                done.resp = int(b.bresp)
                done.event.set()
                self.outstanding -= 1
                if not self.outstanding:
                    self.idle_event.set()

    def idle(self):
        return self.outstanding == 0


# ============================================================================
# Pin writer
# ============================================================================

class PinWriter:
    """Single-beat writes driven straight onto the AW and W pins, BREADY held high.

    The environment steps the writer once per cycle. AWVALID stays high while
    the feed has writes, so a long stream is offered back to back. The feed
    gives (awid, addr, user, data, strb) tuples, or None when it has nothing.
    """

    def __init__(self, dut, feed):
        self.dut = dut
        self.feed = feed
        self.offered = 0
        self.accepted = 0
        self.responses = 0
        self.showing = False
        self.beats = deque()
        self.beat_shown = False

        # Fields that no write of this writer changes
        dut.s_axi_awlen.value = 0
        dut.s_axi_awsize.value = 6
        dut.s_axi_awburst.value = BURST_INCR
        dut.s_axi_awlock.value = 0
        dut.s_axi_awcache.value = 0b0011
        dut.s_axi_awprot.value = 0b010
        dut.s_axi_awqos.value = 0
        dut.s_axi_awregion.value = 0
        dut.s_axi_wlast.value = 1
        dut.s_axi_awvalid.value = 0
        dut.s_axi_wvalid.value = 0
        dut.s_axi_bready.value = 1

    def step(self, fire):
        dut = self.dut
        if fire & FIRE_AW:
            self.showing = False
            self.accepted += 1
        if fire & FIRE_W:
            self.beats.popleft()
            self.beat_shown = False
        if fire & FIRE_B:
            self.responses += 1

        # Next AW, its beat queued behind the beats already owed
        if not self.showing:
            write = self.feed()
            if write is None:
                dut.s_axi_awvalid.value = 0
            else:
                awid, addr, user, data, strb = write
                dut.s_axi_awid.value = awid
                dut.s_axi_awaddr.value = addr
                dut.s_axi_awuser.value = user
                dut.s_axi_awvalid.value = 1
                self.beats.append((data, strb))
                self.showing = True
                self.offered += 1

        if self.beats and not self.beat_shown:
            data, strb = self.beats[0]
            dut.s_axi_wdata.value = data
            dut.s_axi_wstrb.value = strb
            dut.s_axi_wvalid.value = 1
            self.beat_shown = True
        elif not self.beats and fire & FIRE_W:
            dut.s_axi_wvalid.value = 0

    def idle(self):
        return not self.showing and self.responses == self.accepted


# ============================================================================
# Environment
# ============================================================================

class Env:
    def __init__(self, dut, seed=1, home=None, writer="master", max_cycles=200_000, feed=None):
        self.dut = dut
        self.axi_fire = dut.axi_fire
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.env")
        self.merge_en = int(os.environ.get("AGL_MERGE_EN", "1"))
        self.relaxed_en = int(os.environ.get("AGL_RELAXED_EN", "1"))
        self.ref = RefModel(relaxed_en=bool(self.relaxed_en), merge_en=bool(self.merge_en))
        self.home = HomeNode(dut, self.ref, home or HomeConfig(), seed, NODE_ID,
                             bool(self.merge_en), self.log)
        self.writer_kind = writer
        self.feed = feed
        self.pins = None
        self.fire = 0
        self.watchers = []
        self.max_cycles = max_cycles
        self.cycle = 0
        self.r_beats = 0
        self.first_r = None
        self.last_r = None
        self.b_count = 0
        self.first_w = None
        self.first_ar = None
        self.bridge_out = None
        self.bridge_started = False
        self.trace = os.environ.get("AGL_TRACE") == "1"
        self.home.trace = self.trace
        for name in ("cocotb.agl_iocb_tb", "cocotb.apb_host", "cocotb.apb_host.apb"):
            logging.getLogger(name).setLevel(logging.WARNING)

    # Bring-up
    async def start(self):
        dut = self.dut
        # Every input starts random, so reset falls half a cycle before the first clock edge
        dut.rst_n.value = Immediate(1)
        dut.clk.value = Immediate(0)
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await Timer(CLOCK_NS / 4, unit="ns")
        dut.rst_n.value = 0
        dut.quiesce_req.value = 0
        dut.node_id.value = NODE_ID
        for name in ("s_axi_bready", "s_axi_rready", "s_axi_awvalid", "s_axi_wvalid",
                     "s_axi_arvalid", "apb_psel", "apb_penable"):
            getattr(dut, name).value = 0
        self.home.step(0, True)

        write_bus = AxiWriteBus.from_prefix(dut, "s_axi")
        read_bus = AxiReadBus.from_prefix(dut, "s_axi")
        if self.writer_kind == "raw":
            self.raw = RawWriter(write_bus, dut.clk, dut.rst_n)
            self.axi_write = None
            self.b_channel = self.raw.b_channel
        elif self.writer_kind == "pins":
            self.raw = None
            self.axi_write = None
            self.b_channel = None
            self.pins = PinWriter(dut, self.feed)
        else:
            self.raw = None
            self.axi_write = AxiMasterWrite(write_bus, dut.clk, dut.rst_n, reset_active_level=False)
            self.b_channel = self.axi_write.b_channel
        self.axi_read = AxiMasterRead(read_bus, dut.clk, dut.rst_n, reset_active_level=False)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk, seednum=self.seed)
        self.apb.log.setLevel(logging.WARNING)
        if self.b_channel is not None:
            self.b_channel.log.setLevel(logging.WARNING)
        for channel in (self.axi_write, self.axi_read):
            if channel is not None:
                channel.log.setLevel(logging.WARNING)

        cocotb.start_soon(self._cycles())
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await self.wait_cycles(2)

    def backpressure(self, b_busy=0.0, r_busy=0.0):
        self.b_channel.set_pause_generator(pause_pattern(random.Random(self.seed + 11), b_busy))
        self.axi_read.r_channel.set_pause_generator(pause_pattern(random.Random(self.seed + 13), r_busy))

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, condition, limit=10_000):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                raise AssertionError(f"condition not met within {limit} cycles")
            await RisingEdge(self.dut.clk)

    # Per-cycle sampling
    async def _cycles(self):
        dut = self.dut
        reset = dut.rst_n
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            self.cycle += 1
            in_reset = not int(reset.value)
            if not in_reset:
                self.fire = int(self.axi_fire.value)
                self._monitor()
                if self.pins is not None:
                    self.pins.step(self.fire)
                for watcher in self.watchers:
                    watcher()
            self.home.step(self.cycle, self._home_in_reset(in_reset))
            if self.cycle > self.max_cycles:
                msg = f"watchdog: test passed its limit of {self.max_cycles} cycles"
                self.log.error(msg)
                raise AssertionError(msg)

    def _home_in_reset(self, bridge_in_reset):
        skew = self.home.cfg.reset_skew
        if bridge_in_reset:
            self.bridge_out = None
        elif self.bridge_out is None:
            self.bridge_out = self.cycle
        if skew > 0:
            return bridge_in_reset or self.cycle < self.bridge_out + skew
        if skew < 0 and not self.bridge_started:
            # Only the first reset is skewed this way
            self.bridge_started = self.bridge_out is not None
            return self.cycle < RESET_CYCLES + skew
        return bridge_in_reset

    def _monitor(self):
        fire = self.fire
        if not fire:
            return
        dut = self.dut
        ref = self.ref
        cycle = self.cycle
        if fire & FIRE_AW:
            txn = ref.accept_aw(int(dut.s_axi_awid.value), int(dut.s_axi_awaddr.value),
                          int(dut.s_axi_awlen.value), int(dut.s_axi_awsize.value),
                          int(dut.s_axi_awburst.value), int(dut.s_axi_awlock.value),
                          int(dut.s_axi_awuser.value), cycle)
            if self.trace:
                self.log.info("cycle %d: AW %s", cycle, txn)
        if fire & FIRE_W:
            if self.first_w is None:
                self.first_w = cycle
            ref.accept_w(dut.s_axi_wdata.value.to_unsigned(), int(dut.s_axi_wstrb.value),
                         int(dut.s_axi_wlast.value), cycle)
        if fire & FIRE_AR:
            if self.first_ar is None:
                self.first_ar = cycle
            txn = ref.accept_ar(int(dut.s_axi_arid.value), int(dut.s_axi_araddr.value),
                                int(dut.s_axi_arlen.value), int(dut.s_axi_arsize.value),
                                int(dut.s_axi_arburst.value), cycle)
            if self.trace:
                self.log.info("cycle %d: AR %s", cycle, txn)
        if fire & FIRE_B:
            self.b_count += 1
            ref.on_b(int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value), cycle)
        if fire & FIRE_R:
            self.r_beats += 1
            if self.first_r is None:
                self.first_r = cycle
            self.last_r = cycle
            ref.on_r(int(dut.s_axi_rid.value), dut.s_axi_rdata.value.to_unsigned(),
                     int(dut.s_axi_rresp.value), int(dut.s_axi_rlast.value), cycle,
                     self.home.history)

    # Stimulus
    async def write(self, addr, data, awid=0, burst=BURST_INCR, size=6, user=0, lock=0):
        """Write bytes through AxiMasterWrite, return BRESP."""
        result = await self.axi_write.write(addr, data, awid=awid, burst=burst, size=size,
                                            lock=lock, user=user)
        return int(result.resp)

    def write_nowait(self, addr, data, awid=0, burst=BURST_INCR, size=6, user=0, lock=0):
        return self.axi_write.init_write(addr, data, awid=awid, burst=burst, size=size,
                                         lock=lock, user=user)

    async def read(self, addr, length, arid=0, burst=BURST_INCR, size=6, lock=0):
        result = await self.axi_read.read(addr, length, arid=arid, burst=burst, size=size, lock=lock)
        return int(result.resp)

    def read_nowait(self, addr, length, arid=0, burst=BURST_INCR, size=6, lock=0):
        return self.axi_read.init_read(addr, length, arid=arid, burst=burst, size=size, lock=lock)

    def beats_for(self, addr, length, size, burst, strobes=None, rng=None):
        """Beats for a raw write, random data, strobes inside each beat's lanes."""
        rng = rng or self.rng
        beats = []
        for index, beat_addr in enumerate(beat_addresses(addr, length, size, burst)):
            lo, hi = beat_lanes(beat_addr, size)
            lanes = lane_mask(lo, hi)
            strb = lanes if strobes is None else strobes(index, lanes) & lanes
            beats.append((rng.getrandbits(8 * LINE_BYTES), strb))
        return beats

    def raw_write(self, awid, addr, length, size, burst, beats, user=0, lock=0):
        return self.raw.issue(awid, addr, length, size, burst, beats, user, lock)

    # End of test
    def axi_idle(self):
        if self.pins is not None:
            writes_idle = self.pins.idle()
        else:
            writes_idle = self.raw.idle() if self.raw else self.axi_write.idle()
        return writes_idle and self.axi_read.idle()

    async def drain(self, limit=20_000):
        start = self.cycle
        while not self.axi_idle() or self.home.busy():
            if self.cycle - start > limit:
                raise AssertionError(f"drain: traffic still in flight after {limit} cycles")
            await RisingEdge(self.dut.clk)
        await self.wait_cycles(20)

    async def finish(self, limit=20_000):
        await self.drain(limit)
        self.home.final_check()
        self.ref.final_check(self.home.history)
        stats = self.home.stats
        self.log.info("cycles %d, commits %d, reads %d, R beats %d, B %d, snoops %d (max wait %d), retries %d",
                      self.cycle, stats["commits"], stats["reads"], self.r_beats, self.b_count,
                      stats["snoops"], stats["snoop_max"], stats["retries"])
