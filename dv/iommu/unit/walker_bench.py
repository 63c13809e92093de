# ============================================================================
# walker_bench.py : cycle bench of the table walker and walk caches
# ============================================================================

import os
from collections import deque
from dataclasses import dataclass, field

from mmu_model import (
    FORWARD,
    INV_ALL,
    REG_DCT_BASE_HI,
    REG_DCT_BASE_LO,
    REG_DCT_LIMIT,
    MmuModel,
    describe,
)
from mmu_tables import (
    PA_MASK,
    PAGE_BYTES,
    SIZE_SHIFT,
    TableBuilder,
    TableMemory,
)
from unit_common import CycleBench, expect, signal_int, test_rng
from walk_expect import WalkCaches, WalkPredictor, same_fault

CHANNELS = ("aw", "ar")
PAGE_MASK = (1 << 48) - PAGE_BYTES
VPN_SHIFT = 12

# Cycles each walk read may add to the table latency
READ_OVERHEAD = 8

# Table latency of the performance runs
TABLE_LATENCY = 100

INPUTS = {
    "dct_base_i": 0, "dct_limit_i": 0, "epoch_i": 0,
    "inv_valid_i": 0, "inv_kind_i": 0, "inv_device_i": 0, "inv_vmid_i": 0, "inv_addr_i": 0,
    "aw_req_valid_i": 0, "aw_req_device_i": 0, "aw_req_iova_i": 0, "aw_req_write_i": 0,
    "aw_req_priv_i": 0, "aw_req_no_join_i": 0,
    "ar_req_valid_i": 0, "ar_req_device_i": 0, "ar_req_iova_i": 0, "ar_req_write_i": 0,
    "ar_req_priv_i": 0, "ar_req_no_join_i": 0,
    "ar_first_i": 0, "fill_ready_i": 0,
    "arready_i": 0, "rid_i": 0, "rdata_i": 0, "rresp_i": 0, "rlast_i": 0, "rvalid_i": 0,
}

# Inputs that keep offering a transfer while reset is asserted. Walk requests
# are not among them, because the translation queues share the reset.
OFFERED_IN_RESET = ("rvalid_i", "rlast_i", "fill_ready_i", "arready_i")

# Outputs that must be low while the unit is in reset
RESET_LOW = ("aw_grant_o", "ar_grant_o", "done_valid_o", "fill_valid_o", "arvalid_o", "rready_o",
             "evt_walk_read_o")

DONE_FIELDS = ("slot", "write", "priv", "ok", "size", "ppn", "r", "w", "u", "cause", "stage", "level", "ipa",
               "ipa_final", "suppress")
FILL_FIELDS = ("epoch", "device", "vmid", "vpn", "size", "ppn", "r", "w", "u")


def is_subsequence(part, whole):
    position = iter(whole)
    return all(any(item == other for other in position) for item in part)


def result_problem(expected, done):
    """Why a broadcast differs from an expected walk result, or None."""
    if expected.ok:
        shift = SIZE_SHIFT[expected.size] - VPN_SHIFT
        if done["ok"] != 1:
            return (f"faulted (cause {done['cause']} stage {done['stage']} level {done['level']}), expected a "
                    f"translation to 0x{expected.pa:x}")
        if done["size"] != expected.size:
            return f"page size {done['size']}, expected {expected.size}"
        if done["ppn"] >> shift != (expected.pa >> VPN_SHIFT) >> shift:
            return f"page 0x{done['ppn']:x}, expected the page of 0x{expected.pa:x}"
        perm = (done["r"], done["w"], done["u"])
        if perm != tuple(expected.perm):
            return f"permissions {perm}, expected {tuple(expected.perm)}"
        return None
    if done["ok"] != 0:
        return f"translated, expected cause {expected.cause} stage {expected.stage} level {expected.level}"
    got = (done["cause"], done["stage"], done["level"])
    want = (expected.cause, expected.stage, expected.level)
    if got != want:
        return f"fault (cause, stage, level) {got}, expected {want}"
    if expected.stage == 2:
        if done["ipa"] != expected.ipa:
            return f"fault IPA 0x{done['ipa']:x}, expected 0x{expected.ipa:x}"
        if done["ipa_final"] != int(expected.ipa_final):
            return f"ipa_final {done['ipa_final']}, expected {int(expected.ipa_final)}"
    if done["suppress"] != int(expected.suppress):
        return f"suppress {done['suppress']}, expected {int(expected.suppress)}"
    return None


def maximum_matching(edges):
    """Left vertices matched by a maximum bipartite matching; edges[i] lists
    the right vertices of left vertex i."""
    owner = {}

    def augment(left, seen):
        for right in edges[left]:
            if right in seen:
                continue
            seen.add(right)
            if right not in owner or augment(owner[right], seen):
                owner[right] = left
                return True
        return False

    for left in range(len(edges)):
        augment(left, set())
    return set(owner.values())


def permits(perm, write, priv):
    r, w, u = perm
    if write and not w:
        return False
    if not write and not r:
        return False
    return bool(priv or u)


# ============================================================================
# Requests and walks
# ============================================================================

@dataclass
class Request:
    seq: int
    channel: str
    device: int
    iova: int
    write: bool
    priv: bool
    no_join: bool = False
    not_before: int = 0
    granted: int = -1
    walk: object = None
    outcome: object = None
    model_reads: list = field(default_factory=list)
    alternatives: list = field(default_factory=list)
    final: object = None

    @property
    def page(self):
        return (self.iova & PAGE_MASK) >> VPN_SHIFT

    @property
    def kind(self):
        return (int(self.write), int(self.priv))

    def __repr__(self):
        return (f"{self.channel}#{self.seq}(dev={self.device} iova=0x{self.iova:x} "
                f"{'write' if self.write else 'read'}{'' if self.priv else ' unpriv'}"
                f"{' no_join' if self.no_join else ''})")


@dataclass
class Walk:
    slot: int
    request: Request
    epoch: int
    start: int
    expect: object
    exact: bool
    reads: list = field(default_factory=list)
    read_cycles: list = field(default_factory=list)
    followers: list = field(default_factory=list)
    outstanding: object = None
    flipped: bool = False
    overlapped: bool = False
    done: int = -1
    result: dict = None
    command_kinds: list = field(default_factory=list)
    changed: bool = False


class WalkerBench(CycleBench):

    def __init__(self, dut, name, limit=60000):
        super().__init__(dut, limit)
        self.name = name
        self.rng = test_rng(name)
        self.walks_max = int(os.environ.get("AGL_WALKS", "8"))
        sizes = [int(os.environ.get(f"AGL_{key}", default))
                 for key, default in (("CTX_ENTRIES", "16"), ("S1W_ENTRIES", "16"), ("S2_ENTRIES", "32"))]
        self.sizes = dict(zip(("ctx", "s1", "s2"), sizes))

        # Tables, reference model and the walk cache expectation
        self.memory = TableMemory()
        self.builder = TableBuilder(self.memory)
        self.model = MmuModel(self.memory)
        self.predictor = WalkPredictor(self.memory)
        self.caches = WalkCaches(*sizes)
        self.dct_base = 0
        self.dct_limit = 0
        self.set_dct(self.builder.dct_base, 1 << 16)

        # Translation queue side
        self.queues = {channel: deque() for channel in CHANNELS}
        self.presented = {channel: None for channel in CHANNELS}
        self.request_gap = 0.0
        self.seq = 0
        self.finished = []

        # Walker state as the bench sees it
        self.live = {}
        self.free_from = {slot: 0 for slot in range(self.walks_max)}
        self.walks = []
        self.epoch = 0
        self.commands = {}
        self.flip_cycles = []
        self.grants = 0
        self.joins = 0
        self.full_joins = 0
        self.contended = 0

        # Table memory on the walk port
        self.ar_ready = lambda cycle: True
        self.latency = (1, 8)
        self.reads = []
        self.offered = None
        self.hold_read = None
        self.handshakes = 0
        self.events = 0

        # IOTLB fill port
        self.fill_ready = lambda cycle: True
        self.fills = []
        self.fill_held = None
        self.fill_offered = False

        # A table entry changed and not yet covered by its command
        self.window = None
        self.changes = 0

        # Hooks of directed tests
        self.on_settle = None
        self.exact_mode = True

    async def start(self):
        await super().start(INPUTS)

    # ------------------------------------------------------------------ configuration
    def set_dct(self, base, limit):
        self.dct_base = base
        self.dct_limit = limit
        self.model.apb_write(self.now, REG_DCT_BASE_LO, base & 0xFFFF_F000)
        self.model.apb_write(self.now, REG_DCT_BASE_HI, base >> 32)
        self.model.apb_write(self.now, REG_DCT_LIMIT, limit)

    def command(self, kind, device=0, vmid=0, addr=0, at=None):
        cycle = self.now if at is None else at
        expect(cycle not in self.commands, f"bench: two commands at cycle {cycle}")
        self.commands[cycle] = (kind, device, vmid, addr)

    # ------------------------------------------------------------------ requests
    def request(self, channel, device, iova, write=None, priv=True, no_join=False, delay=0):
        if write is None:
            write = channel == "aw"
        request = Request(self.seq, channel, device, iova, bool(write), bool(priv), no_join,
                          not_before=self.now + delay)
        self.seq += 1
        self.queues[channel].append(request)
        return request

    def requeue(self, request):
        again = Request(request.seq, request.channel, request.device, request.iova, request.write, request.priv,
                        no_join=True, not_before=self.now)
        queue = self.queues[request.channel]
        queue.insert(1 if self.presented[request.channel] is not None else 0, again)
        request.final = again
        return again

    def busy(self):
        return bool(any(self.queues.values()) or self.live or self.reads or self.offered or self.commands
                    or self.fill_offered)

    # ------------------------------------------------------------------ one cycle
    async def cycle(self):
        dut = self.dut
        now = self.now
        await self.settle()
        if self.on_settle:
            self.on_settle(now)

        # requests stay presented until granted
        for channel in CHANNELS:
            queue = self.queues[channel]
            if self.presented[channel] is None and queue and queue[0].not_before <= now \
                    and self.rng.random() >= self.request_gap:
                self.presented[channel] = queue[0]
            request = self.presented[channel]
            getattr(dut, f"{channel}_req_valid_i").value = int(request is not None)
            getattr(dut, f"{channel}_req_device_i").value = request.device if request else 0
            getattr(dut, f"{channel}_req_iova_i").value = request.iova if request else 0
            getattr(dut, f"{channel}_req_write_i").value = int(request.write) if request else 0
            getattr(dut, f"{channel}_req_priv_i").value = int(request.priv) if request else 0
            getattr(dut, f"{channel}_req_no_join_i").value = int(request.no_join) if request else 0
        aw, ar = self.presented["aw"], self.presented["ar"]
        ar_first = ar is not None and (aw is None or ar.seq < aw.seq)
        dut.ar_first_i.value = int(ar_first)

        # configuration and invalidation command
        dut.dct_base_i.value = self.dct_base >> 12
        dut.dct_limit_i.value = self.dct_limit
        dut.epoch_i.value = self.epoch
        command = self.commands.get(now)
        dut.inv_valid_i.value = int(command is not None)
        if command is not None:
            kind, device, vmid, addr = command
            dut.inv_kind_i.value = kind
            dut.inv_device_i.value = device
            dut.inv_vmid_i.value = vmid
            dut.inv_addr_i.value = addr

        # table memory: any due read may be answered, an offered one stays
        ar_ready = int(bool(self.ar_ready(now)))
        dut.arready_i.value = ar_ready
        if self.offered is None:
            due = [read for read in self.reads if read["due"] <= now and read["r"] < 0
                   and not (self.hold_read and self.hold_read(read, now))]
            if due:
                self.offered = self.rng.choice(due)
        offered = self.offered
        dut.rvalid_i.value = int(offered is not None)
        dut.rid_i.value = offered["slot"] if offered else 0
        dut.rdata_i.value = offered["data"] if offered else 0
        dut.rresp_i.value = offered["resp"] if offered else 0
        dut.rlast_i.value = 1
        fill_ready = int(bool(self.fill_ready(now)))
        dut.fill_ready_i.value = fill_ready

        await self.sample()
        grant = {channel: signal_int(getattr(dut, f"{channel}_grant_o"), -1) for channel in CHANNELS}
        expect(all(value in (0, 1) for value in grant.values()), f"cycle {now}: grant unknown")
        slot = signal_int(dut.grant_slot_o, -1)
        done_valid = signal_int(dut.done_valid_o, -1)
        expect(done_valid in (0, 1), f"cycle {now}: done_valid_o unknown")
        done = {name: signal_int(getattr(dut, f"done_{name}_o"), -1) for name in DONE_FIELDS} if done_valid else None
        ar_valid = signal_int(dut.arvalid_o, -1)
        expect(ar_valid in (0, 1), f"cycle {now}: arvalid_o unknown")
        ar = (signal_int(dut.arid_o, -1), signal_int(dut.araddr_o, -1)) if ar_valid else None
        r_ready = signal_int(dut.rready_o, -1)
        expect(r_ready in (0, 1), f"cycle {now}: rready_o unknown")
        fill_valid = signal_int(dut.fill_valid_o, -1)
        expect(fill_valid in (0, 1), f"cycle {now}: fill_valid_o unknown")
        fill = {name: signal_int(getattr(dut, f"fill_{name}_o"), -1) for name in FILL_FIELDS} if fill_valid else None
        event = signal_int(dut.evt_walk_read_o, -1)
        expect(event in (0, 1), f"cycle {now}: evt_walk_read_o unknown")
        self.check_grant(now, grant, slot, done)
        self.check_fill_hold(now, fill, fill_ready)
        self.fill_offered = fill is not None

        await self.step()

        # broadcast first: a walk ends only after its last read has returned
        if done is not None:
            self.walk_done(now, done)
        if offered is not None and r_ready:
            self.read_returned(now, offered)
            self.offered = None
        if ar is not None and ar_ready:
            self.read_issued(now, *ar)
        self.events += event
        expect(self.events <= self.handshakes, f"cycle {now}: more walk-read events than walk-port reads")
        for channel in CHANNELS:
            if grant[channel]:
                self.granted(now, self.presented[channel], slot)
                self.presented[channel] = None
                self.queues[channel].popleft()
        if command is not None:
            self.command_ran(now, command)
        if fill is not None and fill_ready:
            self.fills.append(dict(fill, cycle=now))

    # ------------------------------------------------------------------ grants
    def joinable(self, request, broadcasting):
        if request.no_join:
            return []
        return [walk for walk in self.live.values()
                if walk.request.device == request.device and walk.request.page == request.page
                and not walk.flipped and walk.slot != broadcasting]

    def check_grant(self, now, grant, slot, done):
        granted = [channel for channel in CHANNELS if grant[channel]]
        expect(len(granted) <= 1, f"cycle {now}: both requests granted in one cycle")
        broadcasting = done["slot"] if done else None
        free = [number for number in range(self.walks_max)
                if number not in self.live and self.free_from[number] <= now]
        waiting = {channel: self.presented[channel] for channel in CHANNELS if self.presented[channel]}
        for channel in granted:
            expect(channel in waiting, f"cycle {now}: {channel} granted with no request")
        if len(waiting) == 2 and free:
            self.contended += 1
        if not granted:
            for channel, request in waiting.items():
                expect(not self.joinable(request, broadcasting) and not free,
                       f"cycle {now}: {request} not granted although "
                       f"{'a live walk matches' if self.joinable(request, broadcasting) else f'slots {free} are free'}")
            return
        channel = granted[0]
        request = waiting[channel]
        matches = self.joinable(request, broadcasting)
        if matches:
            self.full_joins += not free
            expect(slot in [walk.slot for walk in matches],
                   f"cycle {now}: {request} granted slot {slot}, expected to join slot "
                   f"{[walk.slot for walk in matches]}")
            return
        expect(slot in free, f"cycle {now}: {request} granted slot {slot}, which is not free (free {free}, "
               f"live {sorted(self.live)})")
        other = waiting.get("ar" if channel == "aw" else "aw")
        if other is not None and other.seq < request.seq and not self.joinable(other, broadcasting):
            expect(False, f"cycle {now}: the younger {request} took a free slot ahead of the older {other}")

    def granted(self, now, request, slot):
        self.grants += 1
        request.granted = now
        outcome, model_reads = self.model.translate_uncached(request.device, request.iova, request.write,
                                                             request.priv)
        request.outcome = outcome
        request.model_reads = model_reads
        request.alternatives = self.expectations(request)
        if slot in self.live:
            self.joins += 1
            request.walk = self.live[slot]
            self.live[slot].followers.append(request)
            return

        # A new walk: the reference model gives the outcome and the cold reads, and
        # the walk cache expectation must agree with it before it is used
        trial = self.caches.copy()
        expected = self.predictor.walk(trial, self.dct_base, self.dct_limit, request.device, request.iova,
                                       request.write, request.priv)
        if self.window is None:
            self.agree(request, expected, outcome)
        walk = Walk(slot, request, self.epoch, now, expected,
                    exact=self.exact_mode and self.caches.exact and not self.live)
        walk.changed = len(request.alternatives) > 1
        for other in self.live.values():
            other.overlapped = True
            walk.overlapped = True
        request.walk = walk
        self.live[slot] = walk
        self.walks.append(walk)

    def expectations(self, request):
        """Cold walk results the request may get: on today's tables, and while a
        change waits for its command also on the tables before it."""
        versions = [False] if self.window is None else [False, True]
        results = []
        for old in versions:
            if old:
                self.memory.write64(self.window["address"], self.window["old"])
            outcome, model_reads = self.model.translate_uncached(request.device, request.iova, request.write,
                                                                 request.priv)
            cold = self.predictor.walk(WalkCaches(0, 0, 0), self.dct_base, self.dct_limit, request.device,
                                       request.iova, request.write, request.priv)
            if old:
                self.memory.write64(self.window["address"], self.window["new"])
            expect(cold.reads == model_reads,
                   f"bench: cold reads of {request} differ from the reference model ({len(cold.reads)} against "
                   f"{len(model_reads)})")
            self.agree(request, cold, outcome)
            results.append((outcome, cold))
        return results

    def change(self, address, value, command):
        """Write one table entry now and run its command a few cycles later. Until
        the command has run, walks may see the entry old or new."""
        expect(self.window is None, "bench: a table change while another waits for its command")
        old = self.memory.read64(address)
        self.memory.write64(address, value)
        cycle = self.now + self.rng.randint(1, 12)
        self.command(*command, at=cycle)
        self.window = {"address": address, "old": old, "new": value, "until": cycle}
        self.changes += 1
        for walk in self.live.values():
            walk.changed = True
            for request in [walk.request] + walk.followers:
                request.alternatives += self.expectations(request)[:1]

    def agree(self, request, result, outcome):
        if outcome.action == FORWARD:
            expect(result.ok and result.pa == outcome.pa,
                   f"bench: walk expectation of {request} differs from the reference model: {describe(outcome)}")
        else:
            expect(not result.ok and same_fault(result, outcome),
                   f"bench: walk expectation of {request} differs from the reference model: {describe(outcome)}")

    # ------------------------------------------------------------------ walk port
    def read_issued(self, now, slot, address):
        self.handshakes += 1
        walk = self.live.get(slot)
        expect(walk is not None, f"cycle {now}: walk read with ARID {slot}, which has no live walk")
        expect(walk.outstanding is None, f"cycle {now}: second walk read outstanding for slot {slot}")
        expect(address & 63 == 0 and address <= PA_MASK, f"cycle {now}: walk read address 0x{address:x} "
               f"not a 64-byte line")
        resp, data = self.memory.walk_read(address)
        low, high = self.latency(now) if callable(self.latency) else self.latency
        read = {"slot": slot, "address": address, "ar": now, "due": now + self.rng.randint(low, high),
                "resp": resp, "data": data, "r": -1}
        walk.outstanding = read
        walk.reads.append(address)
        walk.read_cycles.append(read)
        self.reads.append(read)

    def read_returned(self, now, read):
        read["r"] = now
        self.reads.remove(read)
        walk = self.live[read["slot"]]
        walk.outstanding = None

    # ------------------------------------------------------------------ broadcast
    def walk_done(self, now, done):
        slot = done["slot"]
        walk = self.live.get(slot)
        expect(walk is not None, f"cycle {now}: broadcast of slot {slot}, which has no live walk")
        request = walk.request
        expect(walk.outstanding is None, f"cycle {now}: slot {slot} broadcast with a walk read outstanding")
        walk.done = now
        walk.result = done
        where = f"cycle {now}: walk of {request} in slot {slot}"
        expect((done["write"], done["priv"]) == request.kind,
               f"{where}: broadcast kind {(done['write'], done['priv'])}, expected {request.kind}")
        if walk.changed:
            problems = [result_problem(result, done) for _, result in request.alternatives]
            expect(None in problems,
                   f"{where}: across a table change, {'; '.join(str(problem) for problem in problems)}")
            request.final = done
            for follower in walk.followers:
                self.follower_result(now, walk, follower, done)
            del self.live[slot]
            self.free_from[slot] = now + 1
            self.finished.append(walk)
            return
        self.check_result(where, walk.expect, done)

        # reads, exactly where the caches are known, else within the cold walk
        if walk.exact and not walk.overlapped and not walk.flipped:
            expect(walk.reads == walk.expect.reads,
                   f"{where}: walk reads {[hex(address) for address in walk.reads]}, expected "
                   f"{[hex(address) for address in walk.expect.reads]}")
        expect(is_subsequence(walk.reads, request.model_reads),
               f"{where}: walk reads {[hex(address) for address in walk.reads]} are not a part of the cold walk "
               f"{[hex(address) for address in request.model_reads]}")
        request.final = done

        # followers take the result or walk again
        for follower in walk.followers:
            self.follower_result(now, walk, follower, done)

        # fills of a walk of the current epoch reach the walk caches
        if walk.flipped:
            if any(kind != INV_ALL for kind in walk.command_kinds):
                self.caches.exact = False
        else:
            self.caches.apply(walk.expect.fills)
        del self.live[slot]
        self.free_from[slot] = now + 1
        self.finished.append(walk)

    def check_result(self, where, expected, done):
        problem = result_problem(expected, done)
        expect(problem is None, f"{where}: {problem}")

    def follower_result(self, now, walk, follower, done):
        """The translation queue's rules for a follower, checked against its own walk."""
        where = f"cycle {now}: follower {follower} of slot {walk.slot}"
        outcomes = [outcome for outcome, _ in follower.alternatives]
        own = outcomes[0]
        if len(outcomes) > 1:
            own = self.closest(outcomes, done)
        if done["ok"]:
            if permits((done["r"], done["w"], done["u"]), follower.write, follower.priv):
                shift = SIZE_SHIFT[done["size"]]
                pa = ((done["ppn"] << VPN_SHIFT) & ~((1 << shift) - 1)) | (follower.iova & ((1 << shift) - 1))
                expect(own.action == FORWARD and own.pa == pa,
                       f"{where}: takes 0x{pa:x} from the broadcast, its own walk gives {describe(own)}")
                follower.final = done
                return
        elif (done["write"], done["priv"]) == follower.kind:
            fault = own.fault
            ipa = done["ipa"]
            if done["ipa_final"]:
                ipa = (ipa & ~0xFFF) | (follower.iova & 0xFFF)
            expect(own.action != FORWARD and fault is not None
                   and (done["cause"], done["stage"], done["level"]) == (fault.cause, fault.stage, fault.level)
                   and (done["stage"] != 2 or ipa == fault.ipa & PA_MASK),
                   f"{where}: takes fault {(done['cause'], done['stage'], done['level'])} IPA 0x{ipa:x}, its own "
                   f"walk gives {describe(own)}")
            follower.final = done
            return
        self.requeue(follower)

    @staticmethod
    def closest(outcomes, done):
        """The outcome of a follower across a table change that the broadcast can stand for."""
        for outcome in outcomes:
            if bool(done["ok"]) == (outcome.action == FORWARD):
                if outcome.action == FORWARD or (outcome.fault.cause, outcome.fault.stage) == (done["cause"],
                                                                                               done["stage"]):
                    return outcome
        return outcomes[0]

    # ------------------------------------------------------------------ commands and fills
    def command_ran(self, now, command):
        kind, device, vmid, addr = command
        del self.commands[now]
        self.caches.invalidate(kind, device, vmid, addr)
        for walk in self.live.values():
            walk.flipped = True
            walk.command_kinds.append(kind)
        self.epoch ^= 1
        self.flip_cycles.append(now)
        if self.window is not None and self.window["until"] == now:
            self.window = None

    def check_fill_hold(self, now, fill, ready):
        if self.fill_held is not None:
            expect(fill == self.fill_held, f"cycle {now}: IOTLB fill changed or dropped while waiting for ready")
        self.fill_held = fill if fill is not None and not ready else None

    def check_fills(self):
        """Every fill belongs to a successful walk that started before it, and
        every successful walk of an epoch that never changed afterwards has its
        fill. Walks of one page can share fill contents, so both are checked as
        matchings of a bipartite graph."""
        edges = []
        for fill in self.fills:
            candidates = []
            for number, walk in enumerate(self.finished):
                results = [result for _, result in walk.request.alternatives] if walk.changed else [walk.expect]
                for expected in results:
                    if not expected.ok or walk.start >= fill["cycle"]:
                        continue
                    shift = SIZE_SHIFT[expected.size] - VPN_SHIFT
                    if (fill["device"] == walk.request.device and fill["size"] == expected.size
                            and fill["vpn"] >> shift == walk.request.page >> shift
                            and fill["ppn"] >> shift == (expected.pa >> VPN_SHIFT) >> shift
                            and (fill["r"], fill["w"], fill["u"]) == tuple(expected.perm)
                            and fill["vmid"] == expected.vmid and fill["epoch"] == walk.epoch):
                        candidates.append(number)
                        break
            expect(candidates, f"cycle {fill['cycle']}: IOTLB fill {fill} matches no successful walk")
            edges.append(candidates)
        matched = maximum_matching(edges)
        expect(len(matched) == len(self.fills), f"{len(self.fills) - len(matched)} IOTLB fills share one walk")
        mandatory = [number for number, walk in enumerate(self.finished)
                     if walk.expect.ok and not walk.changed
                     and not any(cycle >= walk.start for cycle in self.flip_cycles)]
        reverse = [[fill for fill, candidates in enumerate(edges) if number in candidates] for number in mandatory]
        covered = maximum_matching(reverse)
        for position, number in enumerate(mandatory):
            walk = self.finished[number]
            expect(position in covered, f"walk of {walk.request} ended at cycle {walk.done} with no IOTLB fill")
        return len(matched)

    # ------------------------------------------------------------------ running
    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def run_until(self, condition, limit=5000, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await self.cycle()
        expect(condition(), f"cycle {self.now}: {what} not reached in {limit} cycles")

    async def settle_all(self, limit=20000):
        await self.run_until(lambda: not self.busy(), limit, "every walk finished")
        await self.run(4)

    async def walk(self, channel, device, iova, write=None, priv=True, limit=5000):
        """One walk alone, run to its end; returns the walk."""
        await self.settle_all(limit)
        request = self.request(channel, device, iova, write, priv)
        await self.settle_all(limit)
        expect(request.walk is not None and request.walk.done >= 0, f"{request} never granted or finished")
        return request.walk

    async def reset_pulse(self, cycles):
        """Reset asserted in mid-walk while a read response and fill ready are
        offered: nothing may be granted, issued, taken or broadcast."""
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
        for _ in range(2):
            await self.settle()
            for name, value in INPUTS.items():
                getattr(dut, name).value = value
            await self.sample()
            for name in ("done_valid_o", "arvalid_o", "fill_valid_o"):
                expect(signal_int(getattr(dut, name), 1) == 0, f"cycle {self.now}: {name} high after reset")
            await self.step()

    async def finish(self):
        await self.settle_all()
        self.check_fills()
        expect(self.events == self.handshakes,
               f"{self.events} walk-read events for {self.handshakes} walk-port reads")
        for walk in self.finished:
            for request in [walk.request] + walk.followers:
                expect(request.final is not None or request.walk is not walk,
                       f"{request} left without a result")


async def started(dut, name, **kwargs):
    bench = WalkerBench(dut, name, **kwargs)
    await bench.start()
    await bench.run(3)
    return bench
