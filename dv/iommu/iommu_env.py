# ============================================================================
# iommu_env.py : top-level test environment for the IOMMU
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
from cocotbext.axi import AxiMasterRead, AxiMasterWrite, AxiReadBus, AxiWriteBus
from cocotbext.axi.axi_channels import AxiARSource, AxiAWSource, AxiBSink, AxiRSink, AxiWSource

import mmu_model as mm
from memory import (APB, BURST_INCR, DN_AR, DN_AW, DN_B, DN_R, DN_W, LINE_BYTES, UP_AR, UP_AW, UP_B,
                    UP_R, UP_W, WALK_AR, WALK_R, DownstreamMemory, MemoryConfig, TableConfig,
                    TableMemoryPort, beat_addresses)
from mmu_tables import TableBuilder, TableMemory
from scoreboard import Scoreboard

CLOCK_NS = 2
RESET_CYCLES = 8

DEFAULT_PARAMS = {"TXQ_DEPTH": 16, "TLB_ENTRIES": 64, "WALKS": 8, "CTX_ENTRIES": 16, "S1W_ENTRIES": 16,
                  "S2_ENTRIES": 32, "LOCAL_RSP": 8, "OUTSTANDING": 256, "FAULT_DEPTH": 16,
                  "CONTAIN_ENTRIES": 8}

# Outputs that must stay low while the IOMMU is in reset
QUIET_IN_RESET = ("s_axi_awready", "s_axi_wready", "s_axi_arready", "s_axi_bvalid", "s_axi_rvalid",
                  "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready", "m_axi_rready",
                  "w_axi_arvalid", "w_axi_rready", "apb_pready", "irq")


def pause_pattern(rng, busy):
    """Endless pause pattern for a cocotbext-axi channel, paused with probability `busy`."""
    while True:
        yield rng.random() < busy


def build_params():
    params = dict(DEFAULT_PARAMS)
    params.update(json.loads(os.environ.get("AGL_BUILD_PARAMS", "{}")))
    return params


# ============================================================================
# Registers
# ============================================================================

REGISTERS = {
    "ID": mm.REG_ID, "CTRL": mm.REG_CTRL, "DCT_BASE_LO": mm.REG_DCT_BASE_LO,
    "DCT_BASE_HI": mm.REG_DCT_BASE_HI, "DCT_LIMIT": mm.REG_DCT_LIMIT, "FLT_STATUS": mm.REG_FLT_STATUS,
    "FLT_POP": mm.REG_FLT_POP, "FLT_REC0": mm.REG_FLT_REC0, "FLT_REC1": mm.REG_FLT_REC1,
    "FLT_IOVA_LO": mm.REG_FLT_IOVA_LO, "FLT_IOVA_HI": mm.REG_FLT_IOVA_HI, "FLT_IPA_LO": mm.REG_FLT_IPA_LO,
    "FLT_IPA_HI": mm.REG_FLT_IPA_HI, "INV_CMD": mm.REG_INV_CMD, "INV_DEVICE": mm.REG_INV_DEVICE,
    "INV_VMID": mm.REG_INV_VMID, "INV_ADDR_LO": mm.REG_INV_ADDR_LO, "INV_ADDR_HI": mm.REG_INV_ADDR_HI,
    "INV_STATUS": mm.REG_INV_STATUS, "CONT_STATUS": mm.REG_CONT_STATUS, "CONT_CLEAR": mm.REG_CONT_CLEAR,
    "CONT_CLEAR_ALL": mm.REG_CONT_CLEAR_ALL, "EVT_LOOKUPS": mm.REG_EVT_LOOKUPS,
    "EVT_MISSES": mm.REG_EVT_MISSES, "EVT_WALK_READS": mm.REG_EVT_WALK_READS,
    "EVT_FAULTS": mm.REG_EVT_FAULTS, "EVT_CONTAINED": mm.REG_EVT_CONTAINED,
}
REGISTERS.update({f"CONT_DEVICE{index}": mm.REG_CONT_DEVICE0 + 4 * index for index in range(8)})
RECORD_NAMES = ("FLT_REC0", "FLT_REC1", "FLT_IOVA_LO", "FLT_IOVA_HI", "FLT_IPA_LO", "FLT_IPA_HI")


class Regs:
    """Register access by name; the monitor hands every access to the checker."""

    def __init__(self, env):
        self.env = env

    @staticmethod
    def offset(name):
        return REGISTERS[name] if isinstance(name, str) else name

    async def write(self, name, value, error=False, strb=-1):
        await self.env.apb.write(self.offset(name), value, strb=strb, error_expected=error)

    async def read(self, name, error=False):
        data = await self.env.apb.read(self.offset(name), error_expected=error)
        return int.from_bytes(data, "little")

    async def enable(self, enable=True, bypass=False, fault_irq=False, inv_irq=False):
        value = ((mm.CTRL_ENABLE if enable else 0) | (mm.CTRL_BYPASS if bypass else 0)
                 | (mm.CTRL_FAULT_IRQ_EN if fault_irq else 0) | (mm.CTRL_INV_IRQ_EN if inv_irq else 0))
        await self.write("CTRL", value)

    async def set_dct(self, base, limit):
        await self.write("DCT_BASE_LO", base & 0xFFFF_F000)
        await self.write("DCT_BASE_HI", base >> 32 & 0xFFFF)
        await self.write("DCT_LIMIT", limit)

    async def fault_count(self):
        return (await self.read("FLT_STATUS")) & 0x1F

    async def pop_record(self):
        """Read the oldest fault record and pop it; None when the queue is empty."""
        status = await self.read("FLT_STATUS")
        if not status & 0x1F:
            return None
        words = {}
        for name in RECORD_NAMES:
            words[REGISTERS[name]] = await self.read(name)
        await self.write("FLT_POP", 1)
        record = mm.record_from_registers(words)
        self.env.board.record_read(self.env.cycle, record)
        return record

    async def drain_records(self):
        records = []
        while True:
            record = await self.pop_record()
            if record is None:
                return records
            records.append(record)

    async def invalidate(self, command, device=0, vmid=0, addr=0, limit=20_000):
        """Run one invalidation command and wait until INV_STATUS shows it complete."""
        await self.write("INV_DEVICE", device)
        await self.write("INV_VMID", vmid)
        await self.write("INV_ADDR_LO", addr & 0xFFFF_F000)
        await self.write("INV_ADDR_HI", addr >> 32 & 0xFFFF_FFFF)
        await self.write("INV_CMD", command)
        start = self.env.cycle
        while (await self.read("INV_STATUS")) & mm.INV_BUSY:
            if self.env.cycle - start > limit:
                raise AssertionError(f"invalidation command {command} still busy after {limit} cycles")
        await self.write("INV_STATUS", mm.INV_DONE)

    async def clear_containment(self, device=None):
        if device is None:
            await self.write("CONT_CLEAR_ALL", 1)
        else:
            await self.write("CONT_CLEAR", device)


# ============================================================================
# Upstream, raw channels
# ============================================================================

class Pending:
    """One upstream transaction waiting for its response."""

    __slots__ = ("event", "resp", "data", "write", "axi_id", "beats", "issued", "done_cycle")

    def __init__(self, write, axi_id, beats):
        self.event = Event()
        self.resp = None
        self.data = []
        self.write = write
        self.axi_id = axi_id
        self.beats = beats
        self.issued = None
        self.done_cycle = None

    async def wait(self):
        await self.event.wait()
        return self.resp


class RawUpstream:
    """Writes and reads with explicit fields, through cocotbext-axi channel objects.

    Responses are matched per ID in issue order by the environment's monitor,
    which sees every handshake anyway.
    """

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
        self.outstanding = 0

    def write(self, axi_id, addr, length=0, size=6, burst=BURST_INCR, device=0, relaxed=0, prot=0b010,
              beats=None, rng=None, lock=0, cache=0b0011, qos=0, region=0):
        rng = rng or random
        if beats is None:
            beats = [(rng.getrandbits(8 * LINE_BYTES), strobes)
                     for strobes in beat_strobes(addr, length, size, burst)]
        pending = Pending(True, axi_id, beats)
        self.writes.setdefault(axi_id, deque()).append(pending)
        self.outstanding += 1
        aw = self.aw._transaction_obj()
        aw.awid = axi_id
        aw.awaddr = addr
        aw.awlen = length
        aw.awsize = size
        aw.awburst = burst
        aw.awlock = lock
        aw.awcache = cache
        aw.awprot = prot
        aw.awqos = qos
        aw.awregion = region
        aw.awuser = (int(bool(relaxed)) << 16) | device
        self.aw.send_nowait(aw)

        # Source queues are unbounded, so beats stay in AW order
        for index, (data, strb) in enumerate(beats):
            w = self.w._transaction_obj()
            w.wdata = data
            w.wstrb = strb
            w.wlast = int(index == len(beats) - 1)
            self.w.send_nowait(w)
        return pending

    def read(self, axi_id, addr, length=0, size=6, burst=BURST_INCR, device=0, prot=0b010, lock=0,
             cache=0b0011, qos=0, region=0):
        pending = Pending(False, axi_id, length + 1)
        self.reads.setdefault(axi_id, deque()).append(pending)
        self.outstanding += 1
        ar = self.ar._transaction_obj()
        ar.arid = axi_id
        ar.araddr = addr
        ar.arlen = length
        ar.arsize = size
        ar.arburst = burst
        ar.arlock = lock
        ar.arcache = cache
        ar.arprot = prot
        ar.arqos = qos
        ar.arregion = region
        ar.aruser = device
        self.ar.send_nowait(ar)
        return pending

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
        if pending.resp is None or resp > pending.resp:
            pending.resp = resp
        if last:
            if len(pending.data) != pending.beats:
                raise AssertionError(f"cycle {cycle}: RLAST on beat {len(pending.data)} of {pending.beats}, ID {axi_id}")
            queue.popleft()
            pending.done_cycle = cycle
            pending.event.set()
            self.outstanding -= 1
        elif len(pending.data) >= pending.beats:
            raise AssertionError(f"cycle {cycle}: read on ID {axi_id} has no RLAST on its last beat")

    def drop_all(self):
        """A reset drops every transaction in flight without a response."""
        for queues in (self.writes, self.reads):
            for queue in queues.values():
                for pending in queue:
                    pending.resp = None
                    pending.event.set()
            queues.clear()
        self.outstanding = 0
        for channel in (self.aw, self.w, self.ar, self.b, self.r):
            channel.clear()

    def idle(self):
        return self.outstanding == 0 and self.aw.empty() and self.ar.empty() and self.w.empty()

    def hold(self, b=None, r=None):
        """Hold BREADY or RREADY low (True) or release it (False)."""
        if b is not None:
            self.b.pause = b
        if r is not None:
            self.r.pause = r


def beat_strobes(addr, length, size, burst):
    """Strobes of every byte lane that each beat of a burst carries."""
    nbytes = 1 << size
    strobes = []
    for beat in beat_addresses(addr, length, size, burst):
        low = beat % LINE_BYTES
        high = (beat & ~(nbytes - 1)) % LINE_BYTES + nbytes
        strobes.append(((1 << high) - 1) & ~((1 << low) - 1))
    return strobes


# ============================================================================
# Environment
# ============================================================================

class MmuEnv:
    def __init__(self, dut, seed=1, memory=None, table=None, upstream="raw", max_cycles=100_000,
                 dct_base=0x0000_7F00_0000, check=True):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.env")
        self.params = build_params()
        self.tables = TableMemory()
        self.builder = TableBuilder(self.tables, dct_base=dct_base)
        self.board = Scoreboard(self, check)
        self.mem_cfg = memory or MemoryConfig()
        self.table_cfg = table or TableConfig()
        self.down = DownstreamMemory(dut, self.mem_cfg, seed, self.board)
        self.walk = TableMemoryPort(dut, self.tables, self.table_cfg, seed, self.params["WALKS"], self.board)
        self.upstream_kind = upstream
        self.max_cycles = max_cycles
        self.cycle = 0
        self.in_reset = True
        self.resets = 0
        self.walk_reads_since_reset = 0
        self.watchers = []
        self.counts = {name: 0 for name in ("aw", "w", "b", "ar", "r", "dn_aw", "dn_w", "dn_b", "dn_ar",
                                            "dn_r", "walk_ar", "walk_r")}
        self.first = {}
        self.last = {}
        self.trace = os.environ.get("AGL_TRACE") == "1"
        self.regs = Regs(self)
        for name in ("cocotb.agl_iommu_tb", "cocotb.apb_host", "cocotb.apb_host.apb"):
            logging.getLogger(name).setLevel(logging.WARNING)

    @property
    def model(self):
        """The reference model of the current reset period."""
        return self.board.model

    # ------------------------------------------------------------------ bring-up
    async def start(self, enable=True, limit=None, bypass=False):
        dut = self.dut

        # Every input starts random, so reset falls a quarter cycle before the first clock edge
        dut.rst_n.value = Immediate(1)
        dut.clk.value = Immediate(0)
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await Timer(CLOCK_NS / 4, unit="ns")
        dut.rst_n.value = 0
        for name in ("s_axi_bready", "s_axi_rready", "s_axi_awvalid", "s_axi_wvalid", "s_axi_arvalid",
                     "apb_psel", "apb_penable"):
            getattr(dut, name).value = 0
        self.down.drive_idle()
        self.walk.drive_idle()

        if self.upstream_kind == "master":
            write_bus = AxiWriteBus.from_prefix(dut, "s_axi")
            read_bus = AxiReadBus.from_prefix(dut, "s_axi")
            self.axi_write = AxiMasterWrite(write_bus, dut.clk, dut.rst_n, reset_active_level=False)
            self.axi_read = AxiMasterRead(read_bus, dut.clk, dut.rst_n, reset_active_level=False)
            for channel in (self.axi_write, self.axi_read, self.axi_write.b_channel,
                            self.axi_read.r_channel):
                channel.log.setLevel(logging.WARNING)
            self.up = None
        elif self.upstream_kind == "raw":
            self.up = RawUpstream(dut, dut.clk, dut.rst_n)
            self.axi_write = None
            self.axi_read = None
        else:
            self.up = None
            self.axi_write = None
            self.axi_read = None
            dut.s_axi_bready.value = 1
            dut.s_axi_rready.value = 1
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
        self.apb.log.setLevel(logging.WARNING)

        cocotb.start_soon(self._cycles())
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await self.wait_cycles(2)
        if limit is not None:
            # The old DCT values stay usable until an ALL command written after the change completes
            await self.regs.set_dct(self.builder.dct_base, limit)
            await self.regs.invalidate(mm.INV_ALL)
        if enable or bypass:
            await self.regs.enable(enable=enable, bypass=bypass)

    async def reset(self, cycles=RESET_CYCLES):
        """Assert reset for `cycles` cycles in the middle of whatever is running."""
        dut = self.dut
        dut.rst_n.value = 0
        if self.up is not None:
            self.up.drop_all()
        for name in ("s_axi_awvalid", "s_axi_wvalid", "s_axi_arvalid"):
            getattr(dut, name).value = 0
        self.apb.clear()
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        await self.wait_cycles(cycles)
        dut.rst_n.value = 1

    def backpressure(self, b_busy=0.0, r_busy=0.0):
        if self.up is not None:
            self.up.b.set_pause_generator(pause_pattern(random.Random(self.seed + 11), b_busy))
            self.up.r.set_pause_generator(pause_pattern(random.Random(self.seed + 13), r_busy))
        else:
            self.axi_write.b_channel.set_pause_generator(pause_pattern(random.Random(self.seed + 11), b_busy))
            self.axi_read.r_channel.set_pause_generator(pause_pattern(random.Random(self.seed + 13), r_busy))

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
        irq_signal = dut.irq
        irq_value = 0
        edge = RisingEdge(dut.clk)
        board = self.board
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            if not int(reset.value):
                irq_value = 0
                if not self.in_reset:
                    self.in_reset = True
                    self.resets += 1
                    self.walk_reads_since_reset = 0
                    board.reset(cycle)
                    self.down.reset()
                    self.walk.reset()
                # From random initial state the reset synchronizer can start high, so outputs
                # are checked from the second edge in reset
                if cycle > 2:
                    self._check_quiet(cycle)
                self.down.drive_idle()
                self.walk.drive_idle()
            else:
                if self.in_reset:
                    self.in_reset = False
                    board.reset_released(cycle)
                fire = int(fire_signal.value)
                if fire:
                    self._monitor(cycle, fire)
                irq_now = int(irq_signal.value)
                if irq_now != irq_value:
                    irq_value = irq_now
                    board.irq(cycle, irq_now)
                self.down.step(cycle, fire)
                self.walk.step(cycle, fire)
                if fire & (UP_B | UP_R):
                    self._responses(cycle, fire)
                for watcher in self.watchers:
                    watcher(cycle, fire)
                if self.up is not None and cycle % 256 == 0:
                    self.up.b.clear()
                    self.up.r.clear()
            if cycle > self.max_cycles:
                message = f"watchdog: test passed its limit of {self.max_cycles} cycles"
                self.log.error(message)
                raise AssertionError(message)

    def _check_quiet(self, cycle):
        for name in QUIET_IN_RESET:
            if int(getattr(self.dut, name).value):
                raise AssertionError(f"cycle {cycle}: {name} high during reset")

    def _responses(self, cycle, fire):
        dut = self.dut
        board = self.board
        if fire & UP_B:
            self._mark("b", cycle)
            axi_id = int(dut.s_axi_bid.value)
            resp = int(dut.s_axi_bresp.value)
            board.up_b(cycle, axi_id, resp)
            if self.up is not None:
                self.up.on_b(cycle, axi_id, resp)
        if fire & UP_R:
            self._mark("r", cycle)
            axi_id = int(dut.s_axi_rid.value)
            data = dut.s_axi_rdata.value.to_unsigned()
            resp = int(dut.s_axi_rresp.value)
            last = int(dut.s_axi_rlast.value)
            board.up_r(cycle, axi_id, data, resp, last)
            if self.up is not None:
                self.up.on_r(cycle, axi_id, data, resp, last)

    def _mark(self, name, cycle):
        self.counts[name] += 1
        if name not in self.first:
            self.first[name] = cycle
        self.last[name] = cycle

    def _monitor(self, cycle, fire):
        dut = self.dut
        board = self.board
        if fire & UP_AW:
            self._mark("aw", cycle)
            fields = {
                "id": int(dut.s_axi_awid.value), "addr": int(dut.s_axi_awaddr.value),
                "len": int(dut.s_axi_awlen.value), "size": int(dut.s_axi_awsize.value),
                "burst": int(dut.s_axi_awburst.value), "lock": int(dut.s_axi_awlock.value),
                "cache": int(dut.s_axi_awcache.value), "prot": int(dut.s_axi_awprot.value),
                "qos": int(dut.s_axi_awqos.value), "region": int(dut.s_axi_awregion.value),
                "user": int(dut.s_axi_awuser.value)}
            board.up_aw(cycle, fields)
        if fire & UP_W:
            self._mark("w", cycle)
            board.up_w(cycle, dut.s_axi_wdata.value.to_unsigned(), int(dut.s_axi_wstrb.value),
                       int(dut.s_axi_wlast.value))
        if fire & UP_AR:
            self._mark("ar", cycle)
            fields = {
                "id": int(dut.s_axi_arid.value), "addr": int(dut.s_axi_araddr.value),
                "len": int(dut.s_axi_arlen.value), "size": int(dut.s_axi_arsize.value),
                "burst": int(dut.s_axi_arburst.value), "lock": int(dut.s_axi_arlock.value),
                "cache": int(dut.s_axi_arcache.value), "prot": int(dut.s_axi_arprot.value),
                "qos": int(dut.s_axi_arqos.value), "region": int(dut.s_axi_arregion.value),
                "user": int(dut.s_axi_aruser.value)}
            board.up_ar(cycle, fields)
        for bit, name in ((DN_AW, "dn_aw"), (DN_W, "dn_w"), (DN_B, "dn_b"), (DN_AR, "dn_ar"),
                          (DN_R, "dn_r"), (WALK_AR, "walk_ar"), (WALK_R, "walk_r")):
            if fire & bit:
                self._mark(name, cycle)
        if fire & WALK_AR:
            self.walk_reads_since_reset += 1
        if fire & APB:
            write = int(dut.apb_pwrite.value)
            board.apb(cycle, write, int(dut.apb_paddr.value), int(dut.apb_pwdata.value),
                      int(dut.apb_pstrb.value), int(dut.apb_prdata.value) if not write else 0,
                      int(dut.apb_pslverr.value))

    # ------------------------------------------------------------------ stimulus
    def write(self, addr, length=0, axi_id=0, device=0, relaxed=0, **kwargs):
        kwargs.setdefault("rng", self.rng)
        return self.up.write(axi_id, addr, length, device=device, relaxed=relaxed, **kwargs)

    def read(self, addr, length=0, axi_id=0, device=0, **kwargs):
        return self.up.read(axi_id, addr, length, device=device, **kwargs)

    async def write_master(self, addr, data, axi_id=0, device=0, relaxed=0, prot=0b010):
        """Write through cocotbext-axi's AxiMasterWrite; returns BRESP."""
        result = await self.axi_write.write(addr, data, awid=axi_id, prot=prot,
                                            user=(int(bool(relaxed)) << 16) | device)
        return int(result.resp)

    async def read_master(self, addr, length, axi_id=0, device=0, prot=0b010):
        result = await self.axi_read.read(addr, length, arid=axi_id, prot=prot, user=device)
        return int(result.resp), bytes(result.data)

    # ------------------------------------------------------------------ end of test
    def axi_idle(self):
        if self.up is not None:
            upstream = self.up.idle()
        elif self.axi_write is not None:
            upstream = self.axi_write.idle() and self.axi_read.idle()
        else:
            upstream = True
        return upstream and not self.down.busy() and not self.walk.busy()

    async def drain(self, limit=20_000):
        await self.until(self.axi_idle, limit, "drain of every transaction")
        await self.wait_cycles(10)

    async def finish(self, limit=20_000, records=True):
        """Drain, read every fault record, and let the checker close its books."""
        await self.drain(limit)
        if records:
            await self.regs.drain_records()

        # Counters are compared with the IOMMU idle; the monitor hands each value to the model
        counters = {}
        for name in ("EVT_LOOKUPS", "EVT_MISSES", "EVT_WALK_READS", "EVT_FAULTS", "EVT_CONTAINED"):
            counters[name] = await self.regs.read(name)
        walk_reads = self.walk_reads_since_reset & 0xFFFF_FFFF
        if counters["EVT_WALK_READS"] != walk_reads:
            raise AssertionError(f"EVT_WALK_READS {counters['EVT_WALK_READS']}, the walk port saw {walk_reads} reads")
        if counters["EVT_MISSES"] > counters["EVT_LOOKUPS"]:
            raise AssertionError(f"EVT_MISSES {counters['EVT_MISSES']} above EVT_LOOKUPS {counters['EVT_LOOKUPS']}")
        await self.apb.wait()
        await self.wait_cycles(4)
        self.board.final(self.cycle)
        self.log.info("cycles %d, handshakes %s, walk reads %d", self.cycle, self.counts, self.walk.reads)
