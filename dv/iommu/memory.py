# ============================================================================
# memory.py : downstream memory and walk-port table memory
# ============================================================================

import heapq
import random
from collections import deque
from dataclasses import dataclass, field

LINE_BYTES = 64
LINE_MASK = (1 << (8 * LINE_BYTES)) - 1
BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

# Bits of the testbench's fire summary
UP_AW = 1 << 0
UP_W = 1 << 1
UP_B = 1 << 2
UP_AR = 1 << 3
UP_R = 1 << 4
DN_AW = 1 << 5
DN_W = 1 << 6
DN_B = 1 << 7
DN_AR = 1 << 8
DN_R = 1 << 9
WALK_AR = 1 << 10
WALK_R = 1 << 11
APB = 1 << 12

# Fixed attributes of every walk-port read
WALK_ARLEN = 0
WALK_ARSIZE = 6
WALK_ARBURST = BURST_INCR
WALK_ARCACHE = 0b0010
WALK_ARPROT = 0b001


class PortError(AssertionError):
    pass


def beat_addresses(addr, length, size, burst):
    """Byte address of every beat of one AXI burst."""
    nbytes = 1 << size
    beats = length + 1
    aligned = addr & ~(nbytes - 1)
    if burst == BURST_FIXED:
        return [addr] * beats
    if burst == BURST_WRAP:
        span = nbytes * beats
        low = addr & ~(span - 1)
        return [addr] + [low + (aligned + index * nbytes - low) % span for index in range(1, beats)]
    return [addr] + [aligned + index * nbytes for index in range(1, beats)]


def pattern_line(address, seed):
    """Contents of a line that was never written."""
    return random.Random(seed * 1_000_003 + (address // LINE_BYTES)).getrandbits(8 * LINE_BYTES)


# ============================================================================
# Downstream memory
# ============================================================================

@dataclass
class MemoryConfig:
    read_latency: tuple = (100, 100)
    write_latency: tuple = (100, 100)

    # Chance per cycle that a ready is low or a response is held back
    busy: dict = field(default_factory=lambda: {"aw": 0.0, "w": 0.0, "b": 0.0, "ar": 0.0, "r": 0.0})

    # Read beats of different IDs may alternate beat by beat
    interleave: bool = False

    # Response code per line address, for writes and reads that touch it
    errors: dict = field(default_factory=dict)


class DownRead:
    __slots__ = ("serial", "cycle", "fields", "due", "beats", "sent", "resp", "data")

    def __init__(self, serial, cycle, fields, due):
        self.serial = serial
        self.cycle = cycle
        self.fields = fields
        self.due = due
        self.beats = beat_addresses(fields["addr"], fields["len"], fields["size"], fields["burst"])
        self.sent = 0
        self.resp = RESP_OKAY
        self.data = []


class DownWrite:
    __slots__ = ("serial", "cycle", "fields", "data", "due", "resp")

    def __init__(self, serial, cycle, fields):
        self.serial = serial
        self.cycle = cycle
        self.fields = fields
        self.data = []
        self.due = None
        self.resp = RESP_OKAY


class DownstreamMemory:
    """AXI4 slave on the m_axi port, stepped once per cycle by the environment.

    Every AW, W and AR handshake is kept with its cycle in `log`, and the
    environment hands each one to the checker through `sink`.
    """

    def __init__(self, dut, config, seed, sink=None):
        self.dut = dut
        self.cfg = config
        self.seed = seed
        self.rng = random.Random(seed * 7 + 3)
        self.sink = sink
        self.lines = {}
        self.log = []
        self.stats = {"aw": 0, "w": 0, "ar": 0, "r": 0, "b": 0}
        self.serial = 0
        self.held = {"b": False, "r": False, "aw": False, "w": False, "ar": False}
        self._clear()

    def _clear(self):
        self.awaiting_data = deque()
        self.write_queues = {}
        self.read_queues = {}
        self.reads_due = []
        self.b_shown = None
        self.r_shown = None
        self.r_current = None
        self.outstanding_reads = 0
        self.outstanding_writes = 0

    def reset(self):
        """The memory is reset with the IOMMU and forgets every transaction in flight."""
        self._clear()
        self.drive_idle()

    def drive_idle(self):
        dut = self.dut
        for name in ("m_axi_awready", "m_axi_wready", "m_axi_bvalid", "m_axi_arready", "m_axi_rvalid"):
            getattr(dut, name).value = 0

    def busy(self):
        return bool(self.awaiting_data or self.outstanding_reads or self.outstanding_writes)

    # Memory image
    def read_line(self, address):
        line = address & ~(LINE_BYTES - 1)
        if line not in self.lines:
            return pattern_line(line, self.seed)
        return self.lines[line]

    def write_beat(self, address, data, strb):
        line = address & ~(LINE_BYTES - 1)
        old = self.read_line(line)
        mask = 0
        for lane in range(LINE_BYTES):
            if strb >> lane & 1:
                mask |= 0xFF << (8 * lane)
        self.lines[line] = (old & ~mask) | (data & mask)

    def _resp_for(self, addresses):
        for address in addresses:
            resp = self.cfg.errors.get(address & ~(LINE_BYTES - 1))
            if resp:
                return resp
        return RESP_OKAY

    def _latency(self, span):
        low, high = span
        return low if low == high else self.rng.randint(low, high)

    # Per-cycle step: sample handshakes of the cycle that ended, then drive the next
    def step(self, cycle, fire):
        dut = self.dut
        if fire & DN_AW:
            self._take_aw(cycle)
        if fire & DN_W:
            self._take_w(cycle)
        if fire & DN_AR:
            self._take_ar(cycle)
        if fire & DN_B:
            if self.sink:
                self.sink.down_b(cycle, self.b_shown.fields["id"], self.b_shown.resp)
            self.b_shown = None
            self.stats["b"] += 1
            self.outstanding_writes -= 1
        if fire & DN_R:
            self._beat_sent(cycle)

        busy = self.cfg.busy
        rng = self.rng
        dut.m_axi_awready.value = int(not self.held["aw"] and rng.random() >= busy["aw"])
        dut.m_axi_wready.value = int(not self.held["w"] and rng.random() >= busy["w"])
        dut.m_axi_arready.value = int(not self.held["ar"] and rng.random() >= busy["ar"])
        self._drive_b(cycle)
        self._drive_r(cycle)

    def _take_aw(self, cycle):
        dut = self.dut
        fields = {
            "id": int(dut.m_axi_awid.value),
            "addr": int(dut.m_axi_awaddr.value),
            "len": int(dut.m_axi_awlen.value),
            "size": int(dut.m_axi_awsize.value),
            "burst": int(dut.m_axi_awburst.value),
            "lock": int(dut.m_axi_awlock.value),
            "cache": int(dut.m_axi_awcache.value),
            "prot": int(dut.m_axi_awprot.value),
            "qos": int(dut.m_axi_awqos.value),
            "region": int(dut.m_axi_awregion.value),
            "user": int(dut.m_axi_awuser.value),
        }
        self.serial += 1
        write = DownWrite(self.serial, cycle, fields)
        self.awaiting_data.append(write)
        self.outstanding_writes += 1
        self.stats["aw"] += 1
        self.log.append(("aw", cycle, fields))
        if self.sink:
            self.sink.down_aw(cycle, fields)

    def _take_w(self, cycle):
        dut = self.dut
        data = dut.m_axi_wdata.value.to_unsigned()
        strb = int(dut.m_axi_wstrb.value)
        last = int(dut.m_axi_wlast.value)
        self.stats["w"] += 1
        self.log.append(("w", cycle, {"strb": strb, "last": last}))
        if self.sink:
            self.sink.down_w(cycle, data, strb, last)
        if not self.awaiting_data:
            raise PortError(f"cycle {cycle}: downstream W beat with no write address before it")
        write = self.awaiting_data[0]
        write.data.append((data, strb))
        expected = write.fields["len"] + 1
        count = len(write.data)
        if bool(last) != (count == expected):
            raise PortError(f"cycle {cycle}: downstream WLAST {last} on beat {count} of {expected}")
        if not last:
            return
        self.awaiting_data.popleft()
        fields = write.fields
        addresses = beat_addresses(fields["addr"], fields["len"], fields["size"], fields["burst"])
        for address, (beat, strobes) in zip(addresses, write.data):
            self.write_beat(address, beat, strobes)
        write.resp = self._resp_for(addresses)
        write.due = cycle + self._latency(self.cfg.write_latency)
        self.write_queues.setdefault(fields["id"], deque()).append(write)

    def _take_ar(self, cycle):
        dut = self.dut
        fields = {
            "id": int(dut.m_axi_arid.value),
            "addr": int(dut.m_axi_araddr.value),
            "len": int(dut.m_axi_arlen.value),
            "size": int(dut.m_axi_arsize.value),
            "burst": int(dut.m_axi_arburst.value),
            "lock": int(dut.m_axi_arlock.value),
            "cache": int(dut.m_axi_arcache.value),
            "prot": int(dut.m_axi_arprot.value),
            "qos": int(dut.m_axi_arqos.value),
            "region": int(dut.m_axi_arregion.value),
        }
        self.serial += 1
        read = DownRead(self.serial, cycle, fields, cycle + self._latency(self.cfg.read_latency))
        read.resp = self._resp_for(read.beats)
        self.read_queues.setdefault(fields["id"], deque()).append(read)
        self.outstanding_reads += 1
        self.stats["ar"] += 1
        self.log.append(("ar", cycle, fields))
        if self.sink:
            self.sink.down_ar(cycle, fields)

    # Write responses, in order within each ID
    def _drive_b(self, cycle):
        dut = self.dut
        if self.b_shown is not None:
            return
        candidates = [queue[0] for queue in self.write_queues.values() if queue and queue[0].due <= cycle]
        if not candidates or self.held["b"] or self.rng.random() < self.cfg.busy["b"]:
            dut.m_axi_bvalid.value = 0
            return
        write = min(candidates, key=lambda item: (item.due, item.serial))
        self.write_queues[write.fields["id"]].popleft()
        self.b_shown = write
        dut.m_axi_bid.value = write.fields["id"]
        dut.m_axi_bresp.value = write.resp
        dut.m_axi_bvalid.value = 1

    # Read data, in order within each ID, optionally interleaved across IDs
    def _beat_sent(self, cycle):
        read, data, last = self.r_shown
        self.r_shown = None
        if self.sink:
            self.sink.down_r(cycle, read.fields["id"], data, read.resp, last)
        read.sent += 1
        read.data.append(data)
        self.stats["r"] += 1
        if last:
            queue = self.read_queues[read.fields["id"]]
            queue.popleft()
            self.outstanding_reads -= 1
            if self.r_current is read:
                self.r_current = None

    def _drive_r(self, cycle):
        dut = self.dut
        if self.r_shown is not None:
            return
        if self.held["r"] or self.rng.random() < self.cfg.busy["r"]:
            dut.m_axi_rvalid.value = 0
            return
        read = self.r_current
        if read is None or self.cfg.interleave:
            candidates = [queue[0] for queue in self.read_queues.values() if queue and queue[0].due <= cycle]
            if not candidates:
                dut.m_axi_rvalid.value = 0
                return
            if self.cfg.interleave:
                read = self.rng.choice(candidates)
            else:
                read = min(candidates, key=lambda item: (item.due, item.serial))
                self.r_current = read
        index = read.sent
        data = self.read_line(read.beats[index])
        last = int(index == len(read.beats) - 1)
        self.r_shown = (read, data, last)
        dut.m_axi_rid.value = read.fields["id"]
        dut.m_axi_rdata.value = data
        dut.m_axi_rresp.value = read.resp
        dut.m_axi_rlast.value = last
        dut.m_axi_rvalid.value = 1


# ============================================================================
# Walk-port table memory
# ============================================================================

@dataclass
class TableConfig:
    latency: tuple = (100, 100)
    arready_busy: float = 0.0
    r_busy: float = 0.0


class TableMemoryPort:
    """AXI read slave on the walk port that serves lines of the model's table memory.

    Each line is taken from the table memory when its R beat is first shown,
    so a test that changes tables under traffic sees exactly which version a
    walk read, and the stamp goes to the checker with the beat.
    """

    def __init__(self, dut, memory, config, seed, walks, sink=None):
        self.dut = dut
        self.memory = memory
        self.cfg = config
        self.rng = random.Random(seed * 13 + 5)
        self.walks = walks
        self.sink = sink
        self.log = []
        self.served = []
        self.reads = 0
        self._clear()

    def _clear(self):
        self.live = {}
        self.due = []
        self.shown = None
        self.order = 0

    def reset(self):
        self._clear()
        self.drive_idle()

    def drive_idle(self):
        self.dut.w_axi_arready.value = 0
        self.dut.w_axi_rvalid.value = 0

    def busy(self):
        return bool(self.live)

    def step(self, cycle, fire):
        dut = self.dut
        if fire & WALK_AR:
            self._take_ar(cycle)
        if fire & WALK_R:
            slot, address = self.shown
            del self.live[slot]
            self.shown = None
            self.served.append((cycle, slot, address))
        dut.w_axi_arready.value = int(self.rng.random() >= self.cfg.arready_busy)
        self._drive_r(cycle)

    def _take_ar(self, cycle):
        dut = self.dut
        slot = int(dut.w_axi_arid.value)
        address = int(dut.w_axi_araddr.value)
        fields = (int(dut.w_axi_arlen.value), int(dut.w_axi_arsize.value), int(dut.w_axi_arburst.value),
                  int(dut.w_axi_arcache.value), int(dut.w_axi_arprot.value), int(dut.w_axi_arlock.value),
                  int(dut.w_axi_arqos.value), int(dut.w_axi_arregion.value))
        expected = (WALK_ARLEN, WALK_ARSIZE, WALK_ARBURST, WALK_ARCACHE, WALK_ARPROT, 0, 0, 0)
        if fields != expected:
            raise PortError(f"cycle {cycle}: walk read attributes {fields}, expected {expected}")
        if address % LINE_BYTES:
            raise PortError(f"cycle {cycle}: walk read address 0x{address:x} is not line aligned")
        if slot >= self.walks:
            raise PortError(f"cycle {cycle}: walk read ID {slot} with {self.walks} walk slots")
        if slot in self.live:
            raise PortError(f"cycle {cycle}: second walk read on slot {slot} before its data returned")
        low, high = self.cfg.latency
        latency = low if low == high else self.rng.randint(low, high)
        self.order += 1
        self.live[slot] = address
        heapq.heappush(self.due, (cycle + latency, self.order, slot, address))
        self.reads += 1
        self.log.append((cycle, slot, address))
        if self.sink:
            self.sink.walk_ar(cycle, slot, address)

    def _drive_r(self, cycle):
        dut = self.dut
        if self.shown is not None:
            return
        if not self.due or self.due[0][0] > cycle or self.rng.random() < self.cfg.r_busy:
            dut.w_axi_rvalid.value = 0
            return
        _, _, slot, address = heapq.heappop(self.due)
        resp, data = self.memory.walk_read(address)
        stamp = self.memory.stamp
        self.shown = (slot, address)
        dut.w_axi_rid.value = slot
        dut.w_axi_rdata.value = data
        dut.w_axi_rresp.value = resp
        dut.w_axi_rlast.value = 1
        dut.w_axi_rvalid.value = 1
        if self.sink:
            self.sink.walk_r(cycle, slot, address, stamp, resp, data)
