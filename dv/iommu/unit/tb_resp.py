# ============================================================================
# tb_resp.py : unit tests of the IOMMU response unit
# ============================================================================

import os
from collections import deque

import cocotb

from findings import Findings
from resp_model import RESP_DECERR, RESP_EXOKAY, RESP_OKAY, RESP_SLVERR, RespModel
from unit_common import CycleBench, expect, signal_int, test_rng, write_figure

CHANNELS = ("B", "R")

# Cycles the upstream port of a channel may stay idle while a response could go
STALL_LIMIT = 4

# Edges from a downstream handshake to the upstream valid, at most
HIT_LATENCY = 2

INPUTS = {
    "aw_fwd_i": 0, "aw_fwd_id_i": 0, "ar_fwd_i": 0, "ar_fwd_id_i": 0, "aw_pending_i": 0, "ar_pending_i": 0,
    "wlocal_valid_i": 0, "wlocal_id_i": 0, "wlocal_len_i": 0,
    "rlocal_valid_i": 0, "rlocal_id_i": 0, "rlocal_len_i": 0, "wdrop_done_i": 0,
    "dn_bvalid_i": 0, "dn_bid_i": 0, "dn_bresp_i": 0,
    "dn_rvalid_i": 0, "dn_rid_i": 0, "dn_rdata_i": 0, "dn_rresp_i": 0, "dn_rlast_i": 0,
    "up_bready_i": 0, "up_rready_i": 0, "drain_load_i": 0,
}

# Outputs that must be low while the unit is in reset
RESET_LOW = ("aw_room_o", "ar_room_o", "wlocal_ready_o", "rlocal_ready_o", "dn_bready_o", "dn_rready_o",
             "up_bvalid_o", "up_rvalid_o", "drain_busy_o")

# Inputs that keep offering a transfer while reset is asserted
OFFERED_IN_RESET = ("wlocal_valid_i", "rlocal_valid_i", "dn_bvalid_i", "dn_rvalid_i", "dn_rlast_i", "up_bready_i",
                    "up_rready_i", "aw_pending_i", "ar_pending_i")

# Port names of each channel
PORTS = {
    "B": {"fwd": "aw_fwd", "room": "aw_room_o", "local": "wlocal", "dn": "dn_b", "up": "up_b"},
    "R": {"fwd": "ar_fwd", "room": "ar_room_o", "local": "rlocal", "dn": "dn_r", "up": "up_r"},
}


def random_resp(rng):
    pick = rng.random()
    if pick < 0.8:
        return RESP_OKAY
    return rng.choice([RESP_EXOKAY, RESP_SLVERR, RESP_DECERR])


class DownBeat:
    """One beat or B offered on the downstream port."""

    def __init__(self, response, number, data, resp, last):
        self.response = response
        self.number = number
        self.data = data
        self.resp = resp
        self.last = last


class RespBench(CycleBench):

    def __init__(self, dut, name, limit=20000):
        super().__init__(dut, limit)
        self.rng = test_rng(name)
        self.local_rsp = int(os.environ.get("AGL_LOCAL_RSP", "8"))
        self.outstanding = int(os.environ.get("AGL_OUTSTANDING", "256"))
        self.findings = Findings()
        self.model = RespModel(self.findings)

        # Transactions leaving the translation queue, in order per channel
        self.heads = {channel: deque() for channel in CHANNELS}
        self.head_gap = 0.0
        self.pushing = {channel: False for channel in CHANNELS}
        self.address = {channel: None for channel in CHANNELS}
        self.down_address_ready = lambda cycle: True

        # Downstream slave: forwarded responses per channel and ID, in order
        self.down_queues = {channel: {} for channel in CHANNELS}
        self.down_offered = {channel: None for channel in CHANNELS}
        self.down_delay = (1, 6)
        self.down_gap = 0.0
        self.down_policy = None
        self.down_resp = None
        self.down_data = {}

        # Upstream master and write data router
        self.up_ready = {channel: (lambda cycle: True) for channel in CHANNELS}
        self.up_held = {channel: None for channel in CHANNELS}
        self.stall = {channel: 0 for channel in CHANNELS}
        self.drop_delay = (1, 4)
        self.drops = deque()
        self.drain_loads = set()

        # Signal histories the directed tests look at
        self.up_log = {channel: [] for channel in CHANNELS}
        self.down_log = {channel: [] for channel in CHANNELS}
        self.first_valid = {channel: [] for channel in CHANNELS}
        self.local_before = {channel: 0 for channel in CHANNELS}
        self.busy = 0
        self.room = {channel: 1 for channel in CHANNELS}
        self.local_ready = {channel: 1 for channel in CHANNELS}
        self.accepted = {channel: 0 for channel in CHANNELS}

    async def start(self):
        await super().start(INPUTS)

    # ------------------------------------------------------------------ stimulus
    def forward(self, channel, rid, length=0):
        self.heads[channel].append(("forward", rid, length))

    def terminate(self, channel, rid, length=0):
        self.heads[channel].append(("local", rid, length))

    def idle(self):
        return (not any(self.heads.values()) and not self.drops and not any(self.address.values())
                and not any(queue for model in self.model.channels.values() for queue in model.order.values()))

    # ------------------------------------------------------------------ one cycle
    async def cycle(self):
        dut = self.dut
        now = self.now

        # the queue's downstream address register is a flop, so pending is known before the cycle
        pending = {channel: self.address[channel] is not None for channel in CHANNELS}
        for channel in CHANNELS:
            getattr(dut, PORTS[channel]["fwd"][:2] + "_pending_i").value = int(pending[channel])
        await self.settle()
        model = self.model
        pushes = {}

        # translation queue heads: a forward waits in the address register until the
        # downstream handshake, and a termination needs a free place
        for channel in CHANNELS:
            ports = PORTS[channel]
            self.room[channel] = signal_int(getattr(dut, ports["room"]), -1)
            handshake = pending[channel] and bool(self.down_address_ready(now))
            getattr(dut, ports["fwd"] + "_i").value = int(handshake)
            getattr(dut, ports["fwd"] + "_id_i").value = self.address[channel][0] if handshake else 0
            head = self.heads[channel][0] if self.heads[channel] else None
            go = head is not None and (self.pushing[channel] or self.rng.random() >= self.head_gap)
            load = (go and head[0] == "forward" and self.room[channel] == 1
                    and (not pending[channel] or handshake))
            local = go and head[0] == "local" and not pending[channel]
            self.pushing[channel] = bool(local)
            getattr(dut, ports["local"] + "_valid_i").value = int(bool(local))
            getattr(dut, ports["local"] + "_id_i").value = head[1] if local else 0
            getattr(dut, ports["local"] + "_len_i").value = head[2] if local else 0
            pushes[channel] = (handshake, "forward" if load else "local" if local else None, head)

        # write data router: drops finish in order, one per cycle
        drop = bool(self.drops) and self.drops[0] <= now
        dut.wdrop_done_i.value = int(drop)
        load = now in self.drain_loads
        dut.drain_load_i.value = int(load)

        # downstream slave: an offered beat stays until it is taken
        for channel in CHANNELS:
            if self.down_offered[channel] is None and self.rng.random() >= self.down_gap:
                self.down_offered[channel] = self.pick_down(channel, now)
            self.drive_down(channel, self.down_offered[channel])

        ready = {channel: int(bool(self.up_ready[channel](now))) for channel in CHANNELS}
        dut.up_bready_i.value = ready["B"]
        dut.up_rready_i.value = ready["R"]

        await self.sample()
        self.busy = signal_int(dut.drain_busy_o, 1)
        up = {}
        down_ready = {}
        for channel in CHANNELS:
            ports = PORTS[channel]
            room = getattr(dut, ports["room"])
            expect(signal_int(room, -1) == self.room[channel], f"cycle {now}: {ports['room']} changed within the cycle")
            local_ready = getattr(dut, ports["local"] + "_ready_o")
            expect(local_ready.value.is_resolvable, f"cycle {now}: {ports['local']}_ready_o unknown")
            self.local_ready[channel] = signal_int(local_ready)
            valid = getattr(dut, ports["up"] + "valid_o")
            expect(valid.value.is_resolvable, f"cycle {now}: {ports['up']}valid_o unknown")
            down = getattr(dut, ports["dn"] + "ready_o")
            expect(down.value.is_resolvable, f"cycle {now}: {ports['dn']}ready_o unknown")
            down_ready[channel] = signal_int(down)
            up[channel] = self.sample_up(channel) if signal_int(valid) else None
        expect(dut.drain_busy_o.value.is_resolvable, f"cycle {now}: drain_busy_o unknown")
        for channel in CHANNELS:
            self.check_upstream(channel, now, up[channel], ready[channel])
            self.check_rooms(channel, now, pending[channel])
        model.drain_check(now, self.busy)

        await self.step()

        # upstream deliveries first, so a delivery at a load edge is not counted
        for channel in CHANNELS:
            beat = up[channel]
            if beat is not None and ready[channel]:
                model.deliver(channel, now, *beat)
                self.up_log[channel].append((now,) + beat)
        for channel in CHANNELS:
            handshake, kind, head = pushes[channel]
            if handshake:
                rid, length = self.address[channel]
                response = model.forward(channel, now, rid, length)
                due = now + self.rng.randint(*self.down_delay)
                self.down_queues[channel].setdefault(rid, deque()).append([due, response, 0])
                self.address[channel] = None
            if kind == "forward":
                self.address[channel] = (head[1], head[2])
                self.heads[channel].popleft()
            elif kind == "local" and self.local_ready[channel]:
                self.pushing[channel] = False
                response = model.local(channel, now, head[1], head[2])
                self.accepted[channel] += 1
                if channel == "B":
                    self.drops.append(now + self.rng.randint(*self.drop_delay))
                self.heads[channel].popleft()
        if drop:
            model.drop_done(now)
            self.drops.popleft()
        if load:
            model.drain_load(now)
        for channel in CHANNELS:
            offered = self.down_offered[channel]
            if offered is not None and down_ready[channel]:
                model.down(channel, now, offered.response.rid, offered.data, offered.resp, offered.last)
                self.down_log[channel].append((now, offered.response.rid, offered.resp, offered.last))
                entry = self.down_queues[channel][offered.response.rid][0]
                entry[2] += 1
                if entry[2] == offered.response.beats:
                    self.down_queues[channel][offered.response.rid].popleft()
                self.down_offered[channel] = None

    # ------------------------------------------------------------------ downstream slave
    def down_candidates(self, channel, now):
        candidates = []
        for rid, queue in self.down_queues[channel].items():
            if queue and queue[0][0] <= now:
                candidates.append(rid)
        return candidates

    def pick_down(self, channel, now):
        candidates = self.down_candidates(channel, now)
        if not candidates:
            return None
        rid = self.down_policy(channel, now, candidates) if self.down_policy else self.rng.choice(candidates)
        if rid is None:
            return None
        _, response, number = self.down_queues[channel][rid][0]
        key = (response.serial, number)
        if key not in self.down_data:
            data = self.rng.getrandbits(512) if channel == "R" else 0
            resp = self.down_resp(response, number) if self.down_resp else random_resp(self.rng)
            self.down_data[key] = (data, resp)
        data, resp = self.down_data[key]
        return DownBeat(response, number, data, resp, int(number == response.beats - 1))

    def drive_down(self, channel, offered):
        dut = self.dut
        if channel == "B":
            dut.dn_bvalid_i.value = int(offered is not None)
            dut.dn_bid_i.value = offered.response.rid if offered else 0
            dut.dn_bresp_i.value = offered.resp if offered else 0
        else:
            dut.dn_rvalid_i.value = int(offered is not None)
            dut.dn_rid_i.value = offered.response.rid if offered else 0
            dut.dn_rdata_i.value = offered.data if offered else 0
            dut.dn_rresp_i.value = offered.resp if offered else 0
            dut.dn_rlast_i.value = offered.last if offered else 0

    # ------------------------------------------------------------------ upstream master
    def sample_up(self, channel):
        dut = self.dut
        if channel == "B":
            return (signal_int(dut.up_bid_o, -1), 0, signal_int(dut.up_bresp_o, -1), 1)
        return (signal_int(dut.up_rid_o, -1), signal_int(dut.up_rdata_o, -1), signal_int(dut.up_rresp_o, -1),
                signal_int(dut.up_rlast_o, -1))

    def check_upstream(self, channel, now, beat, ready):
        held = self.up_held[channel]
        if held is not None:
            expect(beat == held, f"cycle {now}: upstream {channel} changed or dropped while waiting for ready")
        else:
            if beat is not None:
                self.model.present(channel, now, *beat)
                self.first_valid[channel].append(now)
        self.up_held[channel] = beat if beat is not None and not ready else None

        # the port must not idle while a response of some ID could be sent
        waiting = False
        models = self.model.channels[channel]
        for rid in models.order:
            if self.model.available(channel, now, rid):
                waiting = True
                break
        offered = self.down_offered[channel]
        if offered is not None:
            head, number = self.model.expected(channel, offered.response.rid)
            waiting |= head is offered.response and number == offered.number
        if beat is None and waiting:
            self.stall[channel] += 1
        else:
            self.stall[channel] = 0
        if self.stall[channel] == STALL_LIMIT + 1:
            # a stall behind a response that should not have been taken is told apart
            kind = "stall-behind-held" if self.model.held_inside(channel) else "stall"
            self.findings.note(kind, f"cycle {now}: upstream {channel} idle for {self.stall[channel]} cycles "
                               f"with a response ready")

    def check_rooms(self, channel, now, pending):
        models = self.model.channels[channel]
        forwarded = models.forwarded_open
        previous_local = self.local_before[channel]
        limit = self.outstanding - 1 if pending else self.outstanding
        expect(self.room[channel] in (0, 1), f"cycle {now}: {channel} room unknown")
        expect(not self.room[channel] or forwarded < limit,
               f"cycle {now}: {channel} room with {forwarded} forwarded responses open"
               f"{' and one pending' if pending else ''}, OUTSTANDING {self.outstanding}")
        self.findings.check(self.room[channel] or forwarded >= limit, "room-capacity",
                            f"cycle {now}: {channel} room low with {forwarded} forwarded responses open"
                            f"{' and one pending' if pending else ''}, OUTSTANDING {self.outstanding}")

        # A local response in the upstream output register no longer takes a place
        local = models.local_open
        leaving = sum(1 for response in models.open_responses()
                      if response.local and 0 <= response.last_presented <= now)
        expect(not self.local_ready[channel] or local - leaving < self.local_rsp,
               f"cycle {now}: {channel} local ready with {local} terminated transactions open, "
               f"{leaving} leaving, LOCAL_RSP {self.local_rsp}")
        expect(self.local_ready[channel] or local >= self.local_rsp or previous_local >= self.local_rsp,
               f"cycle {now}: {channel} local ready low with {local} terminated transactions open")
        self.local_before[channel] = local

    # ------------------------------------------------------------------ running
    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def run_until(self, condition, limit=2000, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await self.cycle()
        expect(condition(), f"cycle {self.now}: {what} not reached in {limit} cycles")

    async def drain(self, limit=20000):
        saved = (dict(self.up_ready), self.down_gap, self.head_gap)
        for channel in CHANNELS:
            self.up_ready[channel] = lambda cycle: True
        self.down_gap = 0.0
        self.head_gap = 0.0
        await self.run_until(self.idle, limit, "every response delivered")
        await self.run(4)
        self.up_ready, self.down_gap, self.head_gap = saved
        self.model.check_end()
        for channel in CHANNELS:
            expect(self.room[channel] and self.local_ready[channel],
                   f"cycle {self.now}: {channel} room or local ready low when idle")
        expect(not self.busy, f"cycle {self.now}: drain busy when idle")

    async def finish(self):
        await self.drain()
        self.findings.finish()

    async def reset_pulse(self, cycles):
        """Reset asserted in mid-traffic: every valid and ready output must be low,
        while the inputs keep offering transfers."""
        dut = self.dut
        dut.rst_ni.value = 0
        for _ in range(cycles):
            await self.settle()
            for name, value in INPUTS.items():
                getattr(dut, name).value = value
            for name in OFFERED_IN_RESET:
                getattr(dut, name).value = 1
            await self.sample()
            for name in RESET_LOW:
                expect(signal_int(getattr(dut, name), 1) == 0, f"cycle {self.now}: {name} high in reset")
            await self.step()
        dut.rst_ni.value = 1

        # two idle cycles after the release, with nothing offered upstream
        for _ in range(2):
            await self.settle()
            for name, value in INPUTS.items():
                getattr(dut, name).value = value
            await self.sample()
            for name in ("up_bvalid_o", "up_rvalid_o", "drain_busy_o"):
                expect(signal_int(getattr(dut, name), 1) == 0, f"cycle {self.now}: {name} high after reset")
            await self.step()


async def started(dut, name, **kwargs):
    bench = RespBench(dut, name, **kwargs)
    await bench.start()
    await bench.run(2)
    return bench


def upstream_resps(bench, channel, rid):
    return [entry[3] for entry in bench.up_log[channel] if entry[1] == rid]


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def hit_latency(dut):
    bench = await started(dut, "hit_latency")
    figures = []
    for channel, length in (("B", 0), ("R", 0), ("R", 3)):
        bench.forward(channel, 0x11, length)
        await bench.run_until(lambda: bench.down_log[channel], 50, "downstream handshake")
        handshake = bench.down_log[channel][-1][0]
        first = len(bench.first_valid[channel])
        await bench.run_until(lambda: len(bench.first_valid[channel]) > first, 20, "upstream valid")
        valid = bench.first_valid[channel][first]
        edges = valid - 1 - handshake
        figures.append(f"{channel} len {length}: downstream handshake to upstream valid {edges} edges")
        expect(edges <= HIT_LATENCY, f"{channel}: upstream valid {edges} edges after the downstream handshake, "
               f"limit {HIT_LATENCY}")
        await bench.drain()
        bench.down_log[channel].clear()

    # a terminated response with nothing ahead, for the record only
    bench.terminate("R", 0x12, 0)
    pushed = bench.now
    first = len(bench.first_valid["R"])
    await bench.run_until(lambda: len(bench.first_valid["R"]) > first, 20, "local R valid")
    figures.append(f"R local: push cycle to upstream valid {bench.first_valid['R'][first] - pushed} cycles")
    await bench.drain()
    write_figure("hit_latency", "\n".join(figures))
    bench.findings.finish()


@cocotb.test()
async def errors_pass_through(dut):
    bench = await started(dut, "errors_pass_through")

    # each response code on the ID of the same number
    bench.down_resp = lambda response, number: response.rid
    for resp in (RESP_OKAY, RESP_EXOKAY, RESP_SLVERR, RESP_DECERR):
        bench.forward("B", resp, 0)
        bench.forward("R", resp, 2)
    await bench.drain()
    for channel in CHANNELS:
        for resp in (RESP_OKAY, RESP_EXOKAY, RESP_SLVERR, RESP_DECERR):
            seen = upstream_resps(bench, channel, resp)
            expected = [resp] * (1 if channel == "B" else 3)
            expect(seen == expected, f"{channel} ID {resp}: upstream responses {seen}, expected {expected}")
    bench.findings.finish()


async def review_i4(bench, channel):
    """A response of ID 7 waits upstream, then a younger ID 7 transaction is terminated."""
    held = {"low": True}
    bench.up_ready[channel] = lambda cycle: not held["low"]
    bench.down_resp = lambda response, number: RESP_OKAY
    figures = []
    for ahead in (None, 5):
        bench.down_log[channel].clear()
        if ahead is not None:
            bench.forward(channel, ahead, 0)
            await bench.run_until(lambda: bench.down_log[channel], 60, f"downstream response of ID {ahead}")
        bench.forward(channel, 7, 0)
        await bench.run_until(lambda: not bench.heads[channel] and bench.address[channel] is None, 20,
                              "ID 7 forwarded")
        forwarded = [response for response in bench.model.channels[channel].order[7]][-1]
        for _ in range(40):
            if forwarded.down:
                break
            await bench.cycle()
        taken = bool(forwarded.down)
        start = len(bench.up_log[channel])
        bench.terminate(channel, 7, 0)
        await bench.run(30)
        expect(len(bench.up_log[channel]) == start, f"{channel}: a response left while ready was low")
        held["low"] = False
        await bench.drain()
        held["low"] = True
        bench.up_ready[channel] = lambda cycle: not held["low"]
        order = [entry[3] for entry in bench.up_log[channel][start:] if entry[1] == 7]
        expect(order == [RESP_OKAY, RESP_SLVERR],
               f"{channel} ID 7 upstream order {order}, expected OKAY then SLVERR")
        figures.append(f"{channel} with {'no ID' if ahead is None else f'ID {ahead}'} ahead: downstream ID 7 "
                       f"taken while ready low: {'yes' if taken else 'no'}")
    expect(" yes" in figures[0], f"{channel}: the ID 7 response never reached the upstream register")
    write_figure(f"review_i4_{channel.lower()}", "\n".join(figures))


@cocotb.test()
async def review_i4_b(dut):
    bench = await started(dut, "review_i4_b")
    await review_i4(bench, "B")
    bench.findings.finish()


@cocotb.test()
async def review_i4_r(dut):
    bench = await started(dut, "review_i4_r")
    await review_i4(bench, "R")
    bench.findings.finish()


@cocotb.test()
async def review_i1_interleave(dut):
    bench = await started(dut, "review_i1_interleave", limit=40000)

    # directed: a long ID 1 burst is interleaved with a younger ID 2 beat that
    # must wait behind a terminated ID 2 burst
    bench.forward("R", 1, 63)
    bench.terminate("R", 2, 3)
    bench.forward("R", 2, 0)
    switch = {"beats": 0}

    def policy(channel, now, candidates):
        if 1 in candidates and (switch["beats"] < 10 or 2 not in candidates):
            switch["beats"] += 1
            return 1
        return 2 if 2 in candidates else candidates[0]

    bench.down_policy = policy
    bench.down_delay = (1, 1)
    await bench.drain(limit=2000)
    ids = [entry[1] for entry in bench.up_log["R"]]
    first_two = ids.index(2)
    expect(1 in ids[first_two:], "the terminated ID 2 burst did not go ahead inside the ID 1 burst")

    # random: bursts of four IDs interleaved beat by beat with terminations
    bench.down_policy = None
    bench.down_delay = (1, 30)
    bench.down_gap = 0.2
    rng = bench.rng
    bench.up_ready["R"] = lambda cycle: rng.random() < 0.5
    bench.down_address_ready = lambda cycle: rng.random() < 0.7
    for _ in range(160):
        rid = rng.choice([1, 2, 3, 4])
        if rng.random() < 0.3:
            bench.terminate("R", rid, rng.choice([0, 1, 3, 7, 15]))
        else:
            bench.forward("R", rid, rng.choice([0, 3, 7, 15, 31]))
    await bench.run_until(lambda: not bench.heads["R"], 30000, "every read issued")
    await bench.drain(limit=20000)
    switches = sum(1 for earlier, later in zip(bench.up_log["R"], bench.up_log["R"][1:])
                   if earlier[1] != later[1] and not earlier[4])
    write_figure("review_i1_interleave", f"upstream R beats {len(bench.up_log['R'])}, switches inside a burst "
                 f"{switches}")
    expect(switches > 0, "the upstream R channel never switched inside a burst")
    bench.findings.finish()


@cocotb.test()
async def local_b_waits_drain(dut):
    bench = await started(dut, "local_b_waits_drain")
    bench.drop_delay = (40, 40)
    bench.down_resp = lambda response, number: RESP_OKAY
    figures = []

    # ID 3 offered downstream first, then ID 2 first
    for first in (3, 2):
        bench.up_log["B"].clear()
        bench.down_log["B"].clear()
        bench.down_policy = lambda channel, now, candidates: (
            first if first in candidates else candidates[0] if bench.down_log["B"] else None)
        accepted = bench.accepted["B"]
        bench.terminate("B", 2, 0)
        bench.forward("B", 2, 0)
        bench.forward("B", 3, 0)
        await bench.run_until(lambda: bench.accepted["B"] == accepted + 1, 20, "termination pushed")
        await bench.run_until(lambda: not bench.drops, 200, "drop done")
        drained = bench.now - 1
        order = [entry[1] for entry in bench.up_log["B"]]
        if first == 3:
            expect(order == [3], f"B IDs delivered before the drain {order}, expected only ID 3")
        await bench.drain()
        order = [(entry[1], entry[3]) for entry in bench.up_log["B"]]
        expect([entry for entry in order if entry[0] == 2] == [(2, RESP_SLVERR), (2, RESP_OKAY)],
               f"ID 2 B order {order}")
        local = [entry[0] for entry in bench.up_log["B"] if entry[1] == 2][0]
        figures.append(f"ID {first} offered first: drop done cycle {drained}, local B delivered cycle {local}")
    write_figure("local_b_waits_drain", "\n".join(figures))
    bench.findings.finish()


async def fill_locals(bench, channel):
    held = {"low": True}
    bench.up_ready[channel] = lambda cycle: not held["low"]
    bench.drop_delay = (1, 1)
    for number in range(bench.local_rsp + 3):
        bench.terminate(channel, number % 3, 1 if channel == "R" else 0)
    await bench.run(40)
    accepted = bench.accepted[channel]
    expect(accepted in (bench.local_rsp, bench.local_rsp + 1),
           f"{channel}: {accepted} terminations taken with the upstream port stalled, LOCAL_RSP {bench.local_rsp}")
    held["low"] = False
    await bench.drain()
    return accepted


@cocotb.test()
async def local_room(dut):
    bench = await started(dut, "local_room")
    taken = [await fill_locals(bench, channel) for channel in CHANNELS]
    write_figure("local_room", f"terminations taken with upstream stalled: B {taken[0]}, R {taken[1]}, "
                 f"LOCAL_RSP {bench.local_rsp}")
    bench.findings.finish()


@cocotb.test()
async def outstanding_room(dut):
    bench = await started(dut, "outstanding_room", limit=40000)
    figures = []
    allowed = {"count": 0}
    bench.down_policy = lambda channel, now, candidates: (
        candidates[0] if len(bench.down_log[channel]) < allowed["count"] else None)
    for channel in CHANNELS:
        bench.down_log[channel].clear()
        bench.up_log[channel].clear()
        allowed["count"] = 0
        for number in range(bench.outstanding + 2):
            bench.forward(channel, number % 5, 0)
        await bench.run(bench.outstanding + 30)
        forwarded = bench.model.channels[channel].forwarded_open
        expect(forwarded == bench.outstanding and len(bench.heads[channel]) == 2,
               f"{channel}: {forwarded} forwarded with no response, OUTSTANDING {bench.outstanding}")
        expect(not bench.room[channel], f"{channel}: room high at OUTSTANDING")

        # one response frees one place
        allowed["count"] = 1
        await bench.run_until(lambda: bench.up_log[channel], 40, "one upstream response")
        await bench.run(10)
        expect(bench.model.channels[channel].forwarded_open == bench.outstanding
               and len(bench.heads[channel]) == 1, f"{channel}: the freed place was not taken exactly once")
        figures.append(f"{channel}: {forwarded} forwarded before room fell, OUTSTANDING {bench.outstanding}")
        allowed["count"] = 1 << 30
        await bench.drain(limit=40000)
    write_figure("outstanding_room", "\n".join(figures))
    bench.findings.finish()


@cocotb.test()
async def counted_until_upstream(dut):
    bench = await started(dut, "counted_until_upstream")
    for channel in CHANNELS:
        held = {"low": True}
        bench.up_ready[channel] = lambda cycle: not held["low"]
        for number in range(bench.outstanding):
            bench.forward(channel, number % 2, 0)
        await bench.run(bench.outstanding + 40)
        forwarded = bench.model.channels[channel].forwarded_open
        expect(not bench.heads[channel],
               f"{channel}: {forwarded} forwarded with no response, OUTSTANDING {bench.outstanding}")
        taken = len(bench.down_log[channel])
        expect(taken > 0, f"{channel}: no downstream response taken while the upstream port was stalled")
        expect(not bench.room[channel],
               f"{channel}: room high with {taken} downstream responses taken and none delivered upstream")
        bench.forward(channel, 0, 0)
        await bench.run(10)
        expect(len(bench.heads[channel]) == 1, f"{channel}: forwarded past OUTSTANDING")
        held["low"] = False
        await bench.drain()
        bench.down_log[channel].clear()
    bench.findings.finish()


@cocotb.test()
async def drain_directed(dut):
    bench = await started(dut, "drain_directed")
    model = bench.model

    # nothing outstanding
    bench.drain_loads.add(bench.now + 1)
    await bench.run(8)

    # forwarded on both channels, delivered one at a time
    blocked = {"on": True}
    bench.down_policy = lambda channel, now, candidates: None if blocked["on"] else candidates[0]
    bench.forward("B", 1, 0)
    bench.forward("R", 2, 1)
    await bench.run(4)
    bench.drain_loads.add(bench.now + 1)
    await bench.run(6)
    expect(bench.busy, "drain busy low with two counted responses open")
    blocked["on"] = False
    await bench.run_until(lambda: not model.drain_open(), 100, "counted responses delivered")
    await bench.run(4)
    expect(not bench.busy, "drain busy high after the counted responses")

    # an older terminated write of the ID must not count as its forwarded one
    bench.drop_delay = (12, 12)
    blocked["on"] = True
    bench.terminate("B", 4, 0)
    bench.forward("B", 4, 0)
    await bench.run(4)
    bench.drain_loads.add(bench.now + 1)
    await bench.run(20)
    local = model.channels["B"].delivered[-1]
    expect(local.local and local.rid == 4, "the terminated ID 4 write was not delivered first")
    expect(bench.busy, "drain busy fell when a terminated response was delivered")
    blocked["on"] = False
    await bench.run_until(lambda: not model.drain_open(), 100, "forwarded ID 4 delivered")
    await bench.run(4)
    expect(not bench.busy, "drain busy high after the forwarded ID 4 response")

    # a forward in the load cycle and a delivery at the load edge
    for offset in range(4):
        bench.forward("B", 6, 0)
        bench.forward("R", 6, 0)
        await bench.run_until(lambda: bench.up_log["B"] and model.channels["B"].forwarded_open == 0, 100,
                              "responses delivered")
        bench.forward("B", 8, 0)
        bench.drain_loads.add(bench.now + offset)
        await bench.run(offset + 8)
        await bench.drain()
    bench.down_policy = None
    bench.findings.finish()


@cocotb.test()
async def drain_random(dut):
    bench = await started(dut, "drain_random", limit=40000)
    rng = bench.rng
    bench.down_address_ready = lambda cycle: rng.random() < 0.7
    bench.down_delay = (1, 40)
    bench.down_gap = 0.3
    bench.head_gap = 0.3
    bench.drop_delay = (1, 10)
    for channel in CHANNELS:
        bench.up_ready[channel] = lambda cycle: rng.random() < 0.6
    for _ in range(300):
        channel = rng.choice(CHANNELS)
        rid = rng.choice([0, 1, 2, 3, 0x80])
        if rng.random() < 0.25:
            bench.terminate(channel, rid, rng.randint(0, 3))
        else:
            bench.forward(channel, rid, rng.randint(0, 3))
    loads = 0
    while any(bench.heads.values()):
        if not bench.model.drain_open() and not bench.busy and rng.random() < 0.1:
            bench.drain_loads.add(bench.now + 1)
            loads += 1
            await bench.run(3)
        await bench.cycle()
    await bench.drain()
    write_figure("drain_random", f"drain loads {loads}")
    expect(loads >= 5, f"only {loads} drain loads")
    bench.findings.finish()


@cocotb.test()
async def random_mix(dut):
    bench = await started(dut, "random_mix", limit=60000)
    rng = bench.rng
    bench.down_address_ready = lambda cycle: rng.random() < 0.7
    bench.down_delay = (1, 50)
    bench.down_gap = 0.25
    bench.head_gap = 0.2
    bench.drop_delay = (1, 20)
    for channel in CHANNELS:
        bench.up_ready[channel] = lambda cycle: rng.random() < 0.55
    ids = [0, 1, 2, 3, 7, 0x80, 0xFF]
    for _ in range(600):
        channel = rng.choice(CHANNELS)
        rid = rng.choice(ids)
        length = rng.choice([0, 0, 0, 1, 3, 7, 15]) if channel == "R" else 0
        if rng.random() < 0.3:
            bench.terminate(channel, rid, length)
        else:
            bench.forward(channel, rid, length)
    loads = 0
    while any(bench.heads.values()):
        scheduled = any(cycle >= bench.now for cycle in bench.drain_loads)
        if not scheduled and not bench.model.drain_open() and not bench.busy and rng.random() < 0.02:
            bench.drain_loads.add(bench.now + 1)
            loads += 1
        await bench.cycle()
    await bench.drain(limit=40000)
    delivered = sum(len(model.delivered) for model in bench.model.channels.values())
    write_figure("random_mix", f"responses delivered {delivered}, drain loads {loads}")
    expect(delivered == 600, f"{delivered} responses delivered of 600")
    bench.findings.finish()


@cocotb.test()
async def reset_under_traffic(dut):
    bench = await started(dut, "reset_under_traffic")
    rng = bench.rng
    bench.down_address_ready = lambda cycle: rng.random() < 0.7
    for channel in CHANNELS:
        bench.up_ready[channel] = lambda cycle: rng.random() < 0.5
    for _ in range(200):
        channel = rng.choice(CHANNELS)
        if rng.random() < 0.3:
            bench.terminate(channel, rng.randint(0, 3), rng.randint(0, 3))
        else:
            bench.forward(channel, rng.randint(0, 3), rng.randint(0, 3))
    await bench.run(150)
    expect(any(model.open_responses() for model in bench.model.channels.values()),
           "bench: nothing in flight when reset is asserted")
    await bench.reset_pulse(3)

    # a new bench: every transaction in flight is dropped, and the downstream slave is reset too
    fresh = RespBench(dut, "reset_under_traffic after reset")
    fresh.now = bench.now
    rng = fresh.rng
    for _ in range(100):
        channel = rng.choice(CHANNELS)
        if rng.random() < 0.3:
            fresh.terminate(channel, rng.randint(0, 3), rng.randint(0, 3))
        else:
            fresh.forward(channel, rng.randint(0, 3), rng.randint(0, 3))
    fresh.drain_loads.add(fresh.now + 40)
    await fresh.finish()
    delivered = sum(len(model.delivered) for model in fresh.model.channels.values())
    expect(delivered == 100, f"{delivered} responses after the reset, expected 100")
    bench.findings.finish()


async def meeting(bench, round_index):
    """Terminated ID 9 and forwarded ID 5 wait together at a stalled upstream
    port, with a younger forwarded ID 9 behind the termination and, in odd
    rounds, an older one ahead of it."""
    held = {"low": True}
    for channel in CHANNELS:
        bench.up_ready[channel] = lambda cycle: not held["low"]
    bench.down_resp = lambda response, number: RESP_OKAY
    bench.down_delay = (1, 3)
    older = round_index % 2 == 1
    local_first = round_index % 4 < 2
    for channel in CHANNELS:
        length = 3 if channel == "R" else 0
        if older:
            bench.forward(channel, 9, 0)
        if local_first:
            bench.terminate(channel, 9, length)
            bench.forward(channel, 5, length)
        else:
            bench.forward(channel, 5, length)
            bench.terminate(channel, 9, length)
        bench.forward(channel, 9, 1 if channel == "R" else 0)
    starts = {channel: len(bench.up_log[channel]) for channel in CHANNELS}
    await bench.run_until(lambda: not any(bench.heads.values()), 60, "every transaction issued")
    await bench.run(30)

    # the free order between IDs is recorded only
    held["low"] = False
    await bench.drain()
    first = {}
    for channel in CHANNELS:
        beats = 4 if channel == "R" else 1
        log = bench.up_log[channel][starts[channel]:]
        seen = [entry[3] for entry in log if entry[1] == 9]
        expected = ([RESP_OKAY] if older else []) + [RESP_SLVERR] * beats + [RESP_OKAY] * (2 if channel == "R" else 1)
        expect(seen == expected, f"round {round_index} {channel} ID 9 upstream responses {seen}, expected {expected}")
        five = [entry[3] for entry in log if entry[1] == 5]
        expect(five == [RESP_OKAY] * beats, f"round {round_index} {channel} ID 5 upstream responses {five}")
        local = next(entry[0] for entry in log if entry[1] == 9 and entry[3] == RESP_SLVERR)
        other = next(entry[0] for entry in log if entry[1] == 5)
        first[channel] = "local ID 9" if local < other else "forwarded ID 5"
    return f"round {round_index}: first upstream B {first['B']}, R {first['R']}"


@cocotb.test()
async def meetings_after_resets(dut):
    bench = await started(dut, "meetings_after_resets", limit=60000)
    figures = []
    for round_index in range(8):
        if round_index:
            rng = bench.rng
            bench.down_address_ready = lambda cycle: rng.random() < 0.7
            for channel in CHANNELS:
                bench.up_ready[channel] = lambda cycle: rng.random() < 0.5
            bench.down_resp = None
            bench.down_delay = (1, 6)
            for _ in range(80):
                channel = rng.choice(CHANNELS)
                rid = rng.choice([5, 9, 0x80])
                length = rng.randint(0, 3) if channel == "R" else 0
                if rng.random() < 0.3:
                    bench.terminate(channel, rid, length)
                else:
                    bench.forward(channel, rid, length)
            await bench.run(rng.randint(20, 120))
            await bench.reset_pulse(rng.randint(1, 4))
            bench.findings.finish()

            # every transaction in flight is dropped, and the downstream slave is reset too
            fresh = RespBench(dut, f"meetings_after_resets {round_index}", limit=60000)
            fresh.now = bench.now
            bench = fresh
        figures.append(await meeting(bench, round_index))
        bench.findings.finish()
    write_figure("meetings_after_resets", "\n".join(figures))
