# ============================================================================
# system_env.py : test environment for the IOMMU in front of the bridge
# ============================================================================

import json
import logging
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, RisingEdge, Timer

from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiReadBus, AxiWriteBus
from cocotbext.axi.axi_channels import AxiARSource, AxiAWSource, AxiBSink, AxiRSink, AxiWSource

import mmu_model as mm
from home import HomeConfig, HomeNode
from memory import (APB, DN_AR, DN_AW, DN_B, DN_R, DN_W, UP_AR, UP_AW, UP_B, UP_R, UP_W,
                    TableConfig, TableMemoryPort)
from mmu_tables import TableBuilder, TableMemory
from refmodel import BURST_INCR, LINE_BYTES, RefModel
from regs import HDR as IOCB_REGS
from scoreboard import Scoreboard

CLOCK_NS = 2
NODE_ID = 0x5A
RESET_CYCLES = 8

IOMMU_DEFAULTS = {"TXQ_DEPTH": 16, "TLB_ENTRIES": 64, "WALKS": 8, "CTX_ENTRIES": 16, "S1W_ENTRIES": 16,
                  "S2_ENTRIES": 32, "LOCAL_RSP": 8, "OUTSTANDING": 256, "FAULT_DEPTH": 16,
                  "CONTAIN_ENTRIES": 8}
BRIDGE_DEFAULTS = {"WR_TRACKERS": 128, "RD_TRACKERS": 128, "LINE_RECORDS": 256, "B_SLOTS": 256,
                   "AR_QUEUE": 128, "MERGE_EN": 1, "RELAXED_EN": 1}

RELAXED_SHIFT = 16
PROT_UNPRIVILEGED = 0b010


def build_params():
    params = {**IOMMU_DEFAULTS, **BRIDGE_DEFAULTS}
    params.update(json.loads(os.environ.get("AGL_BUILD_PARAMS", "{}")))
    return params


def pause_pattern(rng, busy):
    """Endless pause pattern for a cocotbext-axi channel, paused with probability `busy`."""
    while True:
        yield rng.random() < busy


# ============================================================================
# Upstream master
# ============================================================================

class Pending:
    """One upstream transaction waiting for its response."""

    __slots__ = ("event", "resp", "data", "write", "axi_id", "beats", "accepted", "done_cycle")

    def __init__(self, write, axi_id, beats):
        self.event = Event()
        self.resp = None
        self.data = []
        self.write = write
        self.axi_id = axi_id
        self.beats = beats
        self.accepted = None
        self.done_cycle = None

    async def wait(self):
        await self.event.wait()
        return self.resp

    @property
    def done(self):
        return self.done_cycle is not None


class Upstream:
    """DMA master on the IOMMU's slave port, driven through cocotbext-axi
    channel sources. The environment's monitor sees every response and
    matches it per ID in issue order."""

    def __init__(self, dut, clock, reset):
        write_bus = AxiWriteBus.from_prefix(dut, "s_axi")
        read_bus = AxiReadBus.from_prefix(dut, "s_axi")
        self.aw = AxiAWSource(write_bus.aw, clock, reset, False)
        self.w = AxiWSource(write_bus.w, clock, reset, False)
        self.b = AxiBSink(write_bus.b, clock, reset, False)
        self.ar = AxiARSource(read_bus.ar, clock, reset, False)
        self.r = AxiRSink(read_bus.r, clock, reset, False)
        for channel in (self.aw, self.w, self.b, self.ar, self.r):
            channel.log.setLevel(logging.WARNING)
        self.writes = {}
        self.reads = {}
        self.unaccepted = {True: deque(), False: deque()}
        self.outstanding = 0

    def write(self, axi_id, addr, beats, size=6, burst=BURST_INCR, device=0, relaxed=0,
              prot=PROT_UNPRIVILEGED, cache=0b0011):
        """Queue one write of the given (data, strobe) beats."""
        pending = Pending(True, axi_id, len(beats))
        self.writes.setdefault(axi_id, deque()).append(pending)
        self.unaccepted[True].append(pending)
        self.outstanding += 1
        aw = self.aw._transaction_obj()
        aw.awid = axi_id
        aw.awaddr = addr
        aw.awlen = len(beats) - 1
        aw.awsize = size
        aw.awburst = burst
        aw.awlock = 0
        aw.awcache = cache
        aw.awprot = prot
        aw.awqos = 0
        aw.awregion = 0
        aw.awuser = (int(bool(relaxed)) << RELAXED_SHIFT) | device
        self.aw.send_nowait(aw)

        # Source queues are unbounded, so beats stay in AW order
        for index, (data, strb) in enumerate(beats):
            w = self.w._transaction_obj()
            w.wdata = data
            w.wstrb = strb
            w.wlast = int(index == len(beats) - 1)
            self.w.send_nowait(w)
        return pending

    def read(self, axi_id, addr, length=0, size=6, burst=BURST_INCR, device=0, prot=PROT_UNPRIVILEGED,
             cache=0b0011):
        pending = Pending(False, axi_id, length + 1)
        self.reads.setdefault(axi_id, deque()).append(pending)
        self.unaccepted[False].append(pending)
        self.outstanding += 1
        ar = self.ar._transaction_obj()
        ar.arid = axi_id
        ar.araddr = addr
        ar.arlen = length
        ar.arsize = size
        ar.arburst = burst
        ar.arlock = 0
        ar.arcache = cache
        ar.arprot = prot
        ar.arqos = 0
        ar.arregion = 0
        ar.aruser = device
        self.ar.send_nowait(ar)
        return pending

    def on_accept(self, cycle, write):
        """Each source sends in issue order, so a handshake belongs to the oldest unaccepted request."""
        queue = self.unaccepted[write]
        if not queue:
            raise AssertionError(f"cycle {cycle}: {'AW' if write else 'AR'} handshake with nothing issued")
        queue.popleft().accepted = cycle

    def on_b(self, cycle, axi_id, resp):
        queue = self.writes.get(axi_id)
        if not queue:
            raise AssertionError(f"cycle {cycle}: B on ID {axi_id} with no write outstanding")
        pending = queue.popleft()
        pending.resp = resp
        pending.done_cycle = cycle
        pending.event.set()
        self.outstanding -= 1

    def on_r(self, cycle, axi_id, data, resp, last):
        queue = self.reads.get(axi_id)
        if not queue:
            raise AssertionError(f"cycle {cycle}: R on ID {axi_id} with no read outstanding")
        pending = queue[0]
        pending.data.append((data, resp))
        pending.resp = resp if pending.resp is None else max(pending.resp, resp)
        if len(pending.data) > pending.beats or bool(last) != (len(pending.data) == pending.beats):
            raise AssertionError(f"cycle {cycle}: RLAST {last} on beat {len(pending.data)} of "
                                 f"{pending.beats}, ID {axi_id}")
        if last:
            queue.popleft()
            pending.done_cycle = cycle
            pending.event.set()
            self.outstanding -= 1

    def idle(self):
        return self.outstanding == 0 and self.aw.empty() and self.ar.empty() and self.w.empty()


# ============================================================================
# IOMMU registers
# ============================================================================

class MmuRegisters:
    """IOMMU register access; the monitor hands every access to the IOMMU checker."""

    def __init__(self, env):
        self.env = env

    async def write(self, offset, value, error=False):
        await self.env.mmu_apb.write(offset, value, error_expected=error)

    async def read(self, offset, error=False):
        data = await self.env.mmu_apb.read(offset, error_expected=error)
        return int.from_bytes(data, "little")

    async def setup(self, dct_base, limit, enable=True):
        """Table base and limit, an ALL command so that only they are used, then CTRL."""
        await self.write(mm.REG_DCT_BASE_LO, dct_base & 0xFFFF_F000)
        await self.write(mm.REG_DCT_BASE_HI, dct_base >> 32 & 0xFFFF)
        await self.write(mm.REG_DCT_LIMIT, limit)
        await self.invalidate(mm.INV_ALL)
        if enable:
            await self.write(mm.REG_CTRL, mm.CTRL_ENABLE)

    async def invalidate(self, command, device=0, vmid=0, addr=0, limit=20_000):
        await self.write(mm.REG_INV_DEVICE, device)
        await self.write(mm.REG_INV_VMID, vmid)
        await self.write(mm.REG_INV_ADDR_LO, addr & 0xFFFF_F000)
        await self.write(mm.REG_INV_ADDR_HI, addr >> 32 & 0xFFFF_FFFF)
        await self.write(mm.REG_INV_CMD, command)
        start = self.env.cycle
        while (await self.read(mm.REG_INV_STATUS)) & mm.INV_BUSY:
            if self.env.cycle - start > limit:
                raise AssertionError(f"invalidation command {command} still busy after {limit} cycles")
        await self.write(mm.REG_INV_STATUS, mm.INV_DONE)

    async def pop_record(self):
        """Oldest fault record, popped, or None when the queue is empty."""
        status = await self.read(mm.REG_FLT_STATUS)
        if not status & 0x1F:
            return None
        words = {}
        for offset in mm.RECORD_REGISTERS:
            words[offset] = await self.read(offset)
        await self.write(mm.REG_FLT_POP, 1)
        return mm.record_from_registers(words)

    async def drain_records(self):
        records = []
        while True:
            record = await self.pop_record()
            if record is None:
                return records
            records.append(record)

    async def clear_containment(self, device=None):
        if device is None:
            await self.write(mm.REG_CONT_CLEAR_ALL, 1)
        else:
            await self.write(mm.REG_CONT_CLEAR, device)


# ============================================================================
# Light link check
# ============================================================================

class PassThrough:
    """Link against upstream for traffic that must all be forwarded.

    The k-th AW or AR on the link is the k-th accepted upstream, at the PA
    that `translate(device, iova, write)` gives and with every other field
    unchanged. W beats pass in order, and B and R pass in order per ID.
    """

    ATTRIBUTES = ("id", "len", "size", "burst", "lock", "cache", "prot", "qos", "region")

    def __init__(self, translate):
        self.translate = translate
        self.requests = {True: deque(), False: deque()}
        self.beats = deque()
        self.responses = {True: {}, False: {}}

    def up_request(self, write, fields):
        self.requests[write].append(fields)

    def link_request(self, cycle, write, fields):
        queue = self.requests[write]
        if not queue:
            raise AssertionError(f"cycle {cycle}: link {'AW' if write else 'AR'} with no upstream request left")
        upstream = queue.popleft()
        device = upstream["user"] & 0xFFFF
        expected = self.translate(device, upstream["addr"], write)
        changed = [name for name in self.ATTRIBUTES if fields[name] != upstream[name]]
        if write and fields["user"] != upstream["user"] >> RELAXED_SHIFT & 1:
            changed.append("user")
        if fields["addr"] != expected or changed:
            raise AssertionError(f"cycle {cycle}: link {'AW' if write else 'AR'} addr 0x{fields['addr']:x} "
                                 f"for upstream 0x{upstream['addr']:x} of device {device}, expected "
                                 f"0x{expected:x}, fields changed {changed}")

    def up_beat(self, beat):
        self.beats.append(beat)

    def link_beat(self, cycle, beat):
        if not self.beats or self.beats.popleft() != beat:
            raise AssertionError(f"cycle {cycle}: link W beat differs from the upstream beat in its place")

    def link_response(self, write, axi_id, response):
        self.responses[write].setdefault(axi_id, deque()).append(response)

    def up_response(self, cycle, write, axi_id, response):
        queue = self.responses[write].get(axi_id)
        if not queue or queue.popleft() != response:
            raise AssertionError(f"cycle {cycle}: upstream {'B' if write else 'R'} on ID {axi_id} differs "
                                 "from the link response in its place")

    def finish(self):
        left = [len(queue) for queue in self.requests.values()] + [len(self.beats)]
        left += [len(queue) for by_id in self.responses.values() for queue in by_id.values()]
        if any(left):
            raise AssertionError(f"end of test: {sum(left)} requests, beats or responses never passed")


# ============================================================================
# Environment
# ============================================================================

class SystemEnv:
    """Upstream DMA master, IOMMU table memory and the bridge's home node.

    The IOMMU checker follows the upstream port, the walk port and the link
    to the bridge. The bridge's ordering model follows the link and the home.
    """

    def __init__(self, dut, seed=1, home=None, table=None, max_cycles=200_000,
                 dct_base=0x0000_7F00_0000):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.env")
        self.params = build_params()
        self.merge_en = bool(self.params["MERGE_EN"])
        self.relaxed_en = bool(self.params["RELAXED_EN"])

        # IOMMU side
        self.tables = TableMemory()
        self.builder = TableBuilder(self.tables, dct_base=dct_base)
        self.board = Scoreboard(self)
        self.table_cfg = table or TableConfig(latency=(20, 100))
        self.walk = TableMemoryPort(dut, self.tables, self.table_cfg, seed, self.params["WALKS"], self.board)

        # Bridge side
        self.ref = RefModel(relaxed_en=self.relaxed_en, merge_en=self.merge_en)
        self.home = HomeNode(dut, self.ref, home or HomeConfig(), seed, NODE_ID, self.merge_en, self.log)

        self.max_cycles = max_cycles
        self.cycle = 0
        self.in_reset = True
        self.watchers = []
        self.counts = {}
        self.first = {}
        self.last = {}
        self.link_log = {"aw": [], "ar": []}
        self.passthrough = None
        self.regs = MmuRegisters(self)
        self.trace = os.environ.get("AGL_TRACE") == "1"
        self.home.trace = self.trace
        for name in ("cocotb.agl_system_tb", "cocotb.apb_host", "cocotb.apb_host.mmu_apb",
                     "cocotb.apb_host.iocb_apb"):
            logging.getLogger(name).setLevel(logging.WARNING)

    @property
    def model(self):
        return self.board.model

    def light_check(self, translate):
        """From now on check the link with PassThrough instead of the IOMMU
        model, whose walk enumeration is too slow for runs of 20,000 lines.
        Every transaction so far must have completed."""
        if not self.up.idle():
            raise AssertionError("the light check starts with transactions in flight")
        self.board.check = False
        self.passthrough = PassThrough(translate)

    # ------------------------------------------------------------------ bring-up
    async def start(self):
        dut = self.dut

        # Every input starts random, so reset falls a quarter cycle before the first clock edge
        dut.rst_n.value = Immediate(1)
        dut.clk.value = Immediate(0)
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await Timer(CLOCK_NS / 4, unit="ns")
        dut.rst_n.value = 0
        dut.quiesce_req.value = 0
        dut.node_id.value = NODE_ID
        for name in ("s_axi_bready", "s_axi_rready", "s_axi_awvalid", "s_axi_wvalid", "s_axi_arvalid",
                     "mmu_apb_psel", "mmu_apb_penable", "iocb_apb_psel", "iocb_apb_penable"):
            getattr(dut, name).value = 0
        self.walk.drive_idle()
        self.home.step(0, True)

        self.up = Upstream(dut, dut.clk, dut.rst_n)
        self.mmu_apb = ApbMaster(ApbBus.from_prefix(dut, "mmu_apb"), dut.clk)
        self.iocb_apb = ApbMaster(ApbBus.from_prefix(dut, "iocb_apb"), dut.clk)
        for master in (self.mmu_apb, self.iocb_apb):
            master.log.setLevel(logging.WARNING)

        cocotb.start_soon(self._cycles())
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await self.wait_cycles(2)

    def backpressure(self, b_busy=0.0, r_busy=0.0):
        self.up.b.set_pause_generator(pause_pattern(random.Random(self.seed + 11), b_busy))
        self.up.r.set_pause_generator(pause_pattern(random.Random(self.seed + 13), r_busy))

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, condition, limit=10_000, what="condition"):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                raise AssertionError(f"{what} not met within {limit} cycles")
            await RisingEdge(self.dut.clk)

    # ------------------------------------------------------------------ per-cycle sampling
    async def _cycles(self):
        dut = self.dut
        reset = dut.rst_n
        fire_signal = dut.fire
        irq_signal = dut.mmu_irq
        irq_value = 0
        edge = RisingEdge(dut.clk)
        board = self.board
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            in_reset = not int(reset.value)
            if in_reset:
                self.walk.drive_idle()
            else:
                self.in_reset = False
                fire = int(fire_signal.value)
                if fire:
                    self._monitor(cycle, fire)
                irq_now = int(irq_signal.value)
                if irq_now != irq_value:
                    irq_value = irq_now
                    board.irq(cycle, irq_now)
                self.walk.step(cycle, fire)
                if fire & (UP_B | UP_R):
                    self._responses(cycle, fire)
                if cycle % 256 == 0:
                    self.up.b.clear()
                    self.up.r.clear()
            self.home.step(cycle, in_reset)
            for watcher in self.watchers:
                watcher(cycle)
            if cycle > self.max_cycles:
                message = f"watchdog: test passed its limit of {self.max_cycles} cycles"
                self.log.error(message)
                raise AssertionError(message)

    def _mark(self, name, cycle):
        self.counts[name] = self.counts.get(name, 0) + 1
        if name not in self.first:
            self.first[name] = cycle
        self.last[name] = cycle

    def restart_counts(self):
        """Start the handshake counts and first and last cycles afresh."""
        self.counts = {}
        self.first = {}
        self.last = {}

    def _monitor(self, cycle, fire):
        dut = self.dut
        board = self.board
        ref = self.ref

        # Upstream requests and IOMMU registers
        light = self.passthrough
        if fire & UP_AW:
            self._mark("aw", cycle)
            self.up.on_accept(cycle, True)
            fields = {
                "id": int(dut.s_axi_awid.value), "addr": int(dut.s_axi_awaddr.value),
                "len": int(dut.s_axi_awlen.value), "size": int(dut.s_axi_awsize.value),
                "burst": int(dut.s_axi_awburst.value), "lock": int(dut.s_axi_awlock.value),
                "cache": int(dut.s_axi_awcache.value), "prot": int(dut.s_axi_awprot.value),
                "qos": int(dut.s_axi_awqos.value), "region": int(dut.s_axi_awregion.value),
                "user": int(dut.s_axi_awuser.value)}
            board.up_aw(cycle, fields)
            if light:
                light.up_request(True, fields)
        if fire & UP_W:
            self._mark("w", cycle)
            beat = (dut.s_axi_wdata.value.to_unsigned(), int(dut.s_axi_wstrb.value), int(dut.s_axi_wlast.value))
            board.up_w(cycle, *beat)
            if light:
                light.up_beat(beat)
        if fire & UP_AR:
            self._mark("ar", cycle)
            self.up.on_accept(cycle, False)
            fields = {
                "id": int(dut.s_axi_arid.value), "addr": int(dut.s_axi_araddr.value),
                "len": int(dut.s_axi_arlen.value), "size": int(dut.s_axi_arsize.value),
                "burst": int(dut.s_axi_arburst.value), "lock": int(dut.s_axi_arlock.value),
                "cache": int(dut.s_axi_arcache.value), "prot": int(dut.s_axi_arprot.value),
                "qos": int(dut.s_axi_arqos.value), "region": int(dut.s_axi_arregion.value),
                "user": int(dut.s_axi_aruser.value)}
            board.up_ar(cycle, fields)
            if light:
                light.up_request(False, fields)
        if fire & APB:
            write = int(dut.mmu_apb_pwrite.value)
            board.apb(cycle, write, int(dut.mmu_apb_paddr.value), int(dut.mmu_apb_pwdata.value),
                      int(dut.mmu_apb_pstrb.value), 0 if write else int(dut.mmu_apb_prdata.value),
                      int(dut.mmu_apb_pslverr.value))

        # Link into the bridge, for both models
        if fire & DN_AW:
            self._mark("link_aw", cycle)
            fields = {
                "id": int(dut.m_axi_awid.value), "addr": int(dut.m_axi_awaddr.value),
                "len": int(dut.m_axi_awlen.value), "size": int(dut.m_axi_awsize.value),
                "burst": int(dut.m_axi_awburst.value), "lock": int(dut.m_axi_awlock.value),
                "cache": int(dut.m_axi_awcache.value), "prot": int(dut.m_axi_awprot.value),
                "qos": int(dut.m_axi_awqos.value), "region": int(dut.m_axi_awregion.value),
                "user": int(dut.m_axi_awuser.value)}
            self.link_log["aw"].append((cycle, fields))
            board.down_aw(cycle, fields)
            if light:
                light.link_request(cycle, True, fields)
            ref.accept_aw(fields["id"], fields["addr"], fields["len"], fields["size"], fields["burst"],
                          fields["lock"], fields["user"], cycle)
        if fire & DN_W:
            self._mark("link_w", cycle)
            data = dut.m_axi_wdata.value.to_unsigned()
            strb = int(dut.m_axi_wstrb.value)
            last = int(dut.m_axi_wlast.value)
            board.down_w(cycle, data, strb, last)
            if light:
                light.link_beat(cycle, (data, strb, last))
            ref.accept_w(data, strb, last, cycle)
        if fire & DN_AR:
            self._mark("link_ar", cycle)
            fields = {
                "id": int(dut.m_axi_arid.value), "addr": int(dut.m_axi_araddr.value),
                "len": int(dut.m_axi_arlen.value), "size": int(dut.m_axi_arsize.value),
                "burst": int(dut.m_axi_arburst.value), "lock": int(dut.m_axi_arlock.value),
                "cache": int(dut.m_axi_arcache.value), "prot": int(dut.m_axi_arprot.value),
                "qos": int(dut.m_axi_arqos.value), "region": int(dut.m_axi_arregion.value)}
            self.link_log["ar"].append((cycle, fields))
            board.down_ar(cycle, fields)
            if light:
                light.link_request(cycle, False, fields)
            ref.accept_ar(fields["id"], fields["addr"], fields["len"], fields["size"], fields["burst"], cycle)
        if fire & DN_B:
            self._mark("link_b", cycle)
            axi_id = int(dut.m_axi_bid.value)
            resp = int(dut.m_axi_bresp.value)
            board.down_b(cycle, axi_id, resp)
            if light:
                light.link_response(True, axi_id, resp)
            ref.on_b(axi_id, resp, cycle)
        if fire & DN_R:
            self._mark("link_r", cycle)
            axi_id = int(dut.m_axi_rid.value)
            data = dut.m_axi_rdata.value.to_unsigned()
            resp = int(dut.m_axi_rresp.value)
            last = int(dut.m_axi_rlast.value)
            board.down_r(cycle, axi_id, data, resp, last)
            if light:
                light.link_response(False, axi_id, (data, resp, last))
            ref.on_r(axi_id, data, resp, last, cycle, self.home.history)

    def _responses(self, cycle, fire):
        dut = self.dut
        if fire & UP_B:
            self._mark("b", cycle)
            axi_id = int(dut.s_axi_bid.value)
            resp = int(dut.s_axi_bresp.value)
            self.board.up_b(cycle, axi_id, resp)
            if self.passthrough:
                self.passthrough.up_response(cycle, True, axi_id, resp)
            self.up.on_b(cycle, axi_id, resp)
        if fire & UP_R:
            self._mark("r", cycle)
            axi_id = int(dut.s_axi_rid.value)
            data = dut.s_axi_rdata.value.to_unsigned()
            resp = int(dut.s_axi_rresp.value)
            last = int(dut.s_axi_rlast.value)
            self.board.up_r(cycle, axi_id, data, resp, last)
            if self.passthrough:
                self.passthrough.up_response(cycle, False, axi_id, (data, resp, last))
            self.up.on_r(cycle, axi_id, data, resp, last)

    # ------------------------------------------------------------------ stimulus
    def write(self, addr, beats, axi_id=0, device=0, relaxed=0, **fields):
        return self.up.write(axi_id, addr, beats, device=device, relaxed=relaxed, **fields)

    def read(self, addr, length=0, axi_id=0, device=0, **fields):
        return self.up.read(axi_id, addr, length, device=device, **fields)

    def full_lines(self, count, rng=None):
        """Beats of `count` full random lines."""
        rng = rng or self.rng
        return [(rng.getrandbits(8 * LINE_BYTES), (1 << LINE_BYTES) - 1) for _ in range(count)]

    # ------------------------------------------------------------------ end of test
    def idle(self):
        return self.up.idle() and not self.walk.busy() and not self.home.busy()

    async def drain(self, limit=40_000):
        await self.until(self.idle, limit, "drain of every transaction")
        await self.wait_cycles(20)

    async def bridge_clean(self):
        """The home model injects no errors, so the bridge must have logged none."""
        ident = int.from_bytes(await self.iocb_apb.read(IOCB_REGS["ID_OFFSET"]), "little")
        if ident != IOCB_REGS["ID_RESET"]:
            raise AssertionError(f"bridge ID register 0x{ident:08x}, expected 0x{IOCB_REGS['ID_RESET']:08x}")
        logged = int.from_bytes(await self.iocb_apb.read(IOCB_REGS["ERR_LOG_COUNT_OFFSET"]), "little")
        if logged:
            raise AssertionError(f"the bridge logged {logged} errors")

    async def finish(self, limit=40_000):
        """Drain, read every fault record, and close the books of both models."""
        await self.drain(limit)
        await self.regs.drain_records()
        await self.mmu_apb.wait()
        await self.wait_cycles(4)
        await self.bridge_clean()
        self.board.final(self.cycle)
        if self.passthrough:
            self.passthrough.finish()
        self.home.final_check()
        self.ref.final_check(self.home.history)
        stats = self.home.stats
        self.log.info("cycles %d, handshakes %s, walk reads %d, IOMMU outcomes %s", self.cycle, self.counts,
                      self.walk.reads, self.board.summary())
        self.log.info("home: commits %d, reads %d, snoops %d, retries %d", stats["commits"], stats["reads"],
                      stats["snoops"], stats["retries"])
