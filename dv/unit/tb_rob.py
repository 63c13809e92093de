# ============================================================================
# tb_rob.py : unit tests of the read reorder buffer
# ============================================================================

import os

import cocotb

from rob_model import ReadLine, RobModel
from unit_common import CycleBench, expect, signal_int, test_rng, write_figure

# append_beats_i carries the beat count minus one, as AXI LEN does
BEATS_BIAS = 1

INPUTS = {
    "append_valid_i": 0, "append_trk_i": 0, "append_id_i": 0, "append_beats_i": 0,
    "append_last_i": 0, "append_first_i": 0, "arrive_i": 0, "arrive_err_i": 0, "arrive_zero_i": 0,
    "rbuf_rdata_i": 0, "s_axi_rready_i": 0,
}


class RobBench(CycleBench):

    def __init__(self, dut, name, limit=4000):
        super().__init__(dut, limit)
        self.rng = test_rng(name)
        self.trackers = int(os.environ.get("AGL_RD_TRACKERS", "8"))
        self.model = RobModel()
        self.free = list(range(self.trackers))
        self.appends = []
        self.arrivals = []
        self.rbuf = [0] * self.trackers
        self.rbuf_out = 0
        self.arrived = 0
        self.errors = 0
        self.zeros = 0
        self.ready = lambda cycle: True
        self.latency = (2, 10)
        self.auto_arrive = True
        self.held = None
        self.idle = 0

    async def start(self):
        await super().start(INPUTS)

    def read(self, rid, lines=1, beats=1, error=False, zero=False):
        """Queue one AXI read as its lines, each with its R beat count."""
        for number in range(lines):
            self.appends.append(ReadLine(trk=-1, rid=rid, beats=beats, first=number == 0,
                                         last=number == lines - 1, error=error, zero=zero))

    def arrive(self, line, delay=0):
        self.arrivals.append((self.now + delay, line))

    async def cycle(self):
        dut = self.dut
        now = self.now
        await self.settle()

        # append one line per cycle while trackers are free
        appended = None
        if self.appends and self.free:
            appended = self.appends.pop(0)
            appended.trk = self.free.pop(0)
            appended.data = self.rng.getrandbits(512)
            dut.append_valid_i.value = 1
            dut.append_trk_i.value = appended.trk
            dut.append_id_i.value = appended.rid
            dut.append_beats_i.value = appended.beats - BEATS_BIAS
            dut.append_last_i.value = int(appended.last)
            dut.append_first_i.value = int(appended.first)
        else:
            dut.append_valid_i.value = 0

        # arrivals are levels held by the tracker until it is released
        arriving = [line for due, line in self.arrivals if due <= now]
        self.arrivals = [(due, line) for due, line in self.arrivals if due > now]
        for line in arriving:
            self.rbuf[line.trk] = line.data if not line.zero else self.rng.getrandbits(512)
            line.arrive_cycle = now
            self.arrived |= 1 << line.trk
            if line.error:
                self.errors |= 1 << line.trk
            if line.zero:
                self.zeros |= 1 << line.trk
        dut.arrive_i.value = self.arrived
        dut.arrive_err_i.value = self.errors
        dut.arrive_zero_i.value = self.zeros
        dut.rbuf_rdata_i.value = self.rbuf_out
        ready = int(self.ready(now))
        dut.s_axi_rready_i.value = ready

        await self.sample()
        valid = signal_int(dut.s_axi_rvalid_o)
        expect(dut.s_axi_rvalid_o.value.is_resolvable and dut.done_valid_o.value.is_resolvable,
               f"cycle {now}: RVALID or done unknown")
        beat = None
        if valid:
            beat = (signal_int(dut.s_axi_rid_o), signal_int(dut.s_axi_rdata_o), signal_int(dut.s_axi_rresp_o),
                    signal_int(dut.s_axi_rlast_o))
        done = signal_int(dut.done_trk_o) if signal_int(dut.done_valid_o) else None
        read = signal_int(dut.rbuf_raddr_o) if signal_int(dut.rbuf_re_o) else None
        self.idle = signal_int(dut.idle_o)
        await self.step()

        # handshake rules: a beat once offered stays, unchanged, until taken
        if self.held is not None:
            expect(beat == self.held, f"cycle {now}: R beat changed or dropped under backpressure")
        self.held = beat if beat is not None and not ready else None
        if appended is not None:
            self.model.append(now, appended)
            if self.auto_arrive:
                self.arrive(appended, self.rng.randint(*self.latency))
        if beat is not None and ready:
            self.model.beat(now, *beat)
        if read is not None:
            self.rbuf_out = self.rbuf[read % self.trackers]
            self.model.read(now, read)
        if done is not None:
            self.model.done(now, done)
            mask = ~(1 << done)
            self.arrived &= mask
            self.errors &= mask
            self.zeros &= mask
            self.free.append(done)
        return beat is not None and ready

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def drain(self, limit=2000):
        for _ in range(limit):
            if not self.appends and not self.arrivals and not self.model.live:
                break
            await self.cycle()
        await self.run(4)
        self.model.check_end()
        expect(self.idle, f"cycle {self.now}: idle_o low with every line returned")


async def started(dut, name, **kwargs):
    bench = RobBench(dut, name, **kwargs)
    await bench.start()
    await bench.run(2)
    expect(bench.idle, "idle_o low after reset")
    return bench


def gaps(cycles):
    return [later - earlier - 1 for earlier, later in zip(cycles, cycles[1:])]


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def single_id_order(dut):
    bench = await started(dut, "single_id_order")
    bench.latency = (1, 30)
    for _ in range(12):
        bench.read(0x21, lines=bench.rng.randint(1, 3))
    await bench.drain()
    order = [trk for _, _, trk in bench.model.beats]
    expect(len(order) == len(bench.model.lines), "beat count differs from the lines appended")


@cocotb.test()
async def same_id_rate(dut):
    bench = await started(dut, "same_id_rate")
    bench.auto_arrive = False
    bench.read(0x05, lines=bench.trackers)
    await bench.run(bench.trackers + 2)
    for line in bench.model.lines:
        bench.arrive(line)
    cycles = []
    for _ in range(60):
        if await bench.cycle():
            cycles.append(bench.now - 1)
    figures = [f"arrived ahead  {len(cycles)} beats in {cycles[-1] - cycles[0] + 1} cycles"]
    expect(len(cycles) == bench.trackers and max(gaps(cycles)) == 0,
           f"same-ID beats at cycles {cycles}, not one per cycle")

    # arrivals one per cycle behind the appends
    bench.read(0x05, lines=bench.trackers)
    await bench.run(bench.trackers + 2)
    for number, line in enumerate(bench.model.lines[-bench.trackers:]):
        bench.arrive(line, number)
    cycles = []
    for _ in range(60):
        if await bench.cycle():
            cycles.append(bench.now - 1)
    figures.append(f"arriving       {len(cycles)} beats in {cycles[-1] - cycles[0] + 1} cycles")
    expect(len(cycles) == bench.trackers and max(gaps(cycles)) == 0,
           f"same-ID beats arriving one per cycle left at cycles {cycles}")
    write_figure("same_id_rate", "\n".join(figures))
    await bench.drain()


@cocotb.test()
async def id_switch_gap(dut):
    bench = await started(dut, "id_switch_gap")
    bench.auto_arrive = False
    for rid in (1, 2, 3, 4):
        bench.read(rid, lines=2)
    await bench.run(bench.trackers + 2)
    for line in bench.model.lines:
        bench.arrive(line)
    cycles = []
    for _ in range(60):
        if await bench.cycle():
            cycles.append(bench.now - 1)
    ids = [rid for _, rid, _ in bench.model.beats]
    write_figure("id_switch_gap", f"4 IDs x 2 lines  {len(cycles)} beats in {cycles[-1] - cycles[0] + 1} cycles, "
                 f"gaps {gaps(cycles)}")
    expect(len(cycles) == 8, f"{len(cycles)} beats returned of 8")
    expect(max(gaps(cycles)) <= 1, f"more than one idle cycle between beats: cycles {cycles}, IDs {ids}")
    await bench.drain()


@cocotb.test()
async def interleave_ids(dut):
    bench = await started(dut, "interleave_ids")
    bench.auto_arrive = False
    bench.read(7, lines=4)
    bench.read(9, lines=4)
    await bench.run(bench.trackers + 2)
    lines = bench.model.lines
    # ID 7 waits on its first line, so ID 9 must go ahead
    for line in lines[1:]:
        bench.arrive(line)
    await bench.run(12)
    sent = [rid for _, rid, _ in bench.model.beats]
    expect(sent == [9, 9, 9, 9], f"ID 9 blocked behind ID 7's missing line: {sent}")
    bench.arrive(lines[0])
    await bench.drain()
    sent = [trk for _, rid, trk in bench.model.beats if rid == 7]
    expect(sent == [line.trk for line in lines[:4]], f"ID 7 lines out of order: {sent}")


@cocotb.test()
async def narrow_beats(dut):
    bench = await started(dut, "narrow_beats")
    for beats in (2, 4, 64, 3, 1):
        bench.read(0x40, lines=2, beats=beats)
        bench.read(0x41, lines=1, beats=beats)
    await bench.drain()
    bench.auto_arrive = False
    bench.read(0x42, lines=2, beats=8)
    await bench.run(4)
    for line in bench.model.lines[-2:]:
        bench.arrive(line)
    cycles = []
    for _ in range(40):
        if await bench.cycle():
            cycles.append(bench.now - 1)
    expect(len(cycles) == 16 and max(gaps(cycles)) == 0, f"narrow beats of one burst at cycles {cycles}")
    await bench.drain()


@cocotb.test()
async def error_responses(dut):
    bench = await started(dut, "error_responses")
    bench.read(3, lines=3, error=True, zero=True)
    bench.read(3, lines=2, error=True)
    bench.read(4, lines=2)
    bench.read(3, lines=1, beats=4, error=True, zero=True)
    bench.read(4, lines=1, error=True, zero=True)
    await bench.drain()


@cocotb.test()
async def random_backpressure(dut):
    bench = await started(dut, "random_backpressure", limit=8000)
    rng = bench.rng
    bench.latency = (1, 40)
    bench.ready = lambda cycle: rng.random() < 0.6
    for _ in range(80):
        kind = rng.random()
        bench.read(rng.choice([0, 1, 2, 0x80, 0xFF]), lines=rng.randint(1, 4), beats=rng.choice([1, 1, 1, 2, 4]),
                   error=kind < 0.1, zero=kind < 0.05)
    await bench.drain(limit=6000)
    expect(len(bench.model.beats) > 150, "too few beats to mean anything")
