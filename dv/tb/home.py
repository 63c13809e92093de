# ============================================================================
# home.py : fabric home node, memory and directory model
# ============================================================================

import heapq
import random
from collections import deque
from dataclasses import dataclass, field

from refmodel import FULL_MASK, LINE_BYTES, mask_bits

# ============================================================================
# Encodings
# ============================================================================

REQ_NONE = 0
REQ_GRANT_FULL = 1
REQ_GRANT_PART = 2
REQ_CANCEL = 3
REQ_CRD_RETURN = 4
REQ_READ = 5

RSPA_GRANT = 0
RSPA_RETRY = 1
RSPA_ERROR = 2
RSPA_CRD_GRANT = 3

SNP_RELEASED = 0
SNP_CANCELLED = 1

COMP_OK = 0
COMP_ERROR = 1

DATI_READ_DATA = 0
DATI_GRANT_DATA = 1

TAG_READ_BIT = 1 << 8
SNP_TAGS = 256
BRIDGE_RX_CREDITS = 8

# Sent in cycle t, seen by the bridge at t+1, returned by t+3, sampled here by t+4
CREDIT_RETURN_BOUND = 4

# A held grant waits here until the test releases it
HELD = 1 << 40

INBOUND = ("reqw", "reqr", "rsps", "dato")
# SNP drives last, so a snoop can leave in the cycle of its grant
OUTBOUND = ("rspa", "rspc", "dati", "snp")

# Bit positions in the testbench's bridge_valid and bridge_crd summaries
VALID_BITS = {"reqw": 1, "reqr": 2, "rsps": 4, "dato": 8}
CRD_BITS = {"snp": 1, "rspa": 2, "rspc": 4, "dati": 8}


@dataclass
class HomeConfig:
    grant_latency: tuple = (20, 60)
    read_latency: tuple = (20, 60)
    comp_latency: tuple = (10, 40)
    retry_latency: tuple = (2, 6)
    credit_grant_delay: tuple = (10, 80)
    rx_depth: int = 8
    link_delay: int = 2
    snoop_rate: float = 0.0
    grant_snoop_fraction: float = 0.0
    grant_snoop_delay: tuple = (0, 8)
    same_cycle_snoop_rate: float = 0.0
    retry_rate: float = 0.0
    error_rate: float = 0.0
    comp_error_rate: float = 0.0
    phantom_rate: float = 0.0
    phantom_lines: list = field(default_factory=list)
    snoop_bound: int = 24
    enforce_snoop_bound: bool = False
    starve: set = field(default_factory=set)
    starve_until: int = 0
    slow_lines: dict = field(default_factory=dict)
    batch_lines: set = field(default_factory=set)
    retry_lines: set = field(default_factory=set)
    cancel_snoop_lines: set = field(default_factory=set)
    dato_delay: int = 0
    reset_skew: int = 0
    grant_resources: int = 0


class HomeError(AssertionError):
    pass


# ============================================================================
# Memory with version history
# ============================================================================

class History:
    def __init__(self, seed):
        self.seed = seed
        self._memory = {}
        self._initial = {}
        self._versions = {}
        self._events = {}

    def _touch(self, addr):
        if addr not in self._memory:
            image = int.from_bytes(random.Random(self.seed * 1000003 + addr).randbytes(LINE_BYTES), "little")
            self._memory[addr] = image
            self._initial[addr] = image
            self._versions[addr] = [image]
            self._events[addr] = []

    def memory(self, addr):
        self._touch(addr)
        return self._memory[addr]

    def initial(self, addr):
        self._touch(addr)
        return self._initial[addr]

    def versions(self, addr):
        self._touch(addr)
        return self._versions[addr]

    def events(self, addr):
        self._touch(addr)
        return self._events[addr]

    def addresses(self):
        return list(self._memory)

    def write(self, addr, image, kind, payload):
        """Make a new image visible, return its version position."""
        self._touch(addr)
        self._memory[addr] = image
        self._versions[addr].append(image)
        self._events[addr].append((kind, payload))
        return len(self._versions[addr]) - 1


# ============================================================================
# One bridge's link
# ============================================================================

class Link:
    """Lanes, link credits and credit grants towards one bridge."""

    def __init__(self, index, name, signals, ref, node_id, depth=None):
        self.index = index
        self.name = name
        self.dut = signals
        self.ref = ref
        self.node_id = node_id
        self.depth = depth or {}
        self.label = f"{self}: " if name is not None else ""
        self.bridge_crd = signals.bridge_crd
        self.bridge_valid = signals.bridge_valid
        self.bridge_link_active = signals.bridge_link_active
        self.starve = set()
        self.starve_until = 0
        self.received = {lane: 0 for lane in INBOUND}
        self.driven = {}
        self.reset()

    def reset(self):
        self.inbox = {lane: deque() for lane in INBOUND}
        self.owed = {lane: 0 for lane in INBOUND}
        self.given = {lane: 0 for lane in INBOUND}
        self.credits = {lane: 0 for lane in OUTBOUND}
        self.returned = {lane: 0 for lane in OUTBOUND}
        self.unreturned = {lane: deque() for lane in OUTBOUND}
        self.outbox = {lane: [] for lane in OUTBOUND}
        self.link_cycle = None
        self.link_seen = False
        self.crd_tokens = 0
        self.next_stag = 0
        self.crd_returns = 0

    def __repr__(self):
        return f"bridge {self.name}"


# ============================================================================
# Directory entries
# ============================================================================

class Grant:
    __slots__ = ("link", "tag", "kind", "state", "sent_cycle", "released_wait", "request_cycle")

    def __init__(self, link, tag, kind, cycle):
        self.link = link
        self.tag = tag
        self.kind = kind
        self.state = "requested"
        self.sent_cycle = None
        self.released_wait = False
        self.request_cycle = cycle


class LineState:
    __slots__ = ("grant", "snoop", "reads", "waiting", "phantom", "shared")

    def __init__(self):
        self.grant = None
        self.snoop = None
        self.reads = deque()
        self.waiting = deque()
        self.phantom = None
        self.shared = {}


class PhantomRead:
    __slots__ = ("agent", "addr", "image", "cycle", "hit")

    def __init__(self, agent, addr):
        self.agent = agent
        self.addr = addr
        self.image = None
        self.cycle = None
        self.hit = False


class Snoop:
    __slots__ = ("link", "stag", "addr", "grant", "reason", "sent_cycle")

    def __init__(self, link, stag, addr, grant, reason):
        self.link = link
        self.stag = stag
        self.addr = addr
        self.grant = grant
        self.reason = reason
        self.sent_cycle = None


# ============================================================================
# Home node core
# ============================================================================

class HomeCore:
    """Memory, directory, snoops and link lanes of a home behind one or more bridges.

    The request policy (when a grant request waits, retries or fails) and the
    credit grant bookkeeping belong to the home built on this core, which
    supplies _process_lanes, _reclaim, _retry_read and _read_entry.
    """

    def __init__(self, links, config, seed, merge_en, log):
        self.links = links
        self.cfg = config
        self.rng = random.Random(seed)
        self.merge_en = merge_en
        self.log = log
        self.history = History(seed)
        self.stats = {"grants": 0, "commits": 0, "reads": 0, "snoops": 0, "retries": 0,
                      "cancels": 0, "snoop_max": 0, "reclaims": 0, "peer_snoops": 0,
                      "read_snoops": 0, "phantom_snoops": 0, "reclaim_snoops": 0, "test_snoops": 0}
        self.commit_log = []
        self.request_log = []
        self.grant_log = []
        self.read_log = []
        self.snoop_log = []
        self.response_log = []
        self.phantom_log = []
        self.trace = False
        self.reset()

    def reset(self):
        for link in self.links:
            link.reset()
        self.lines = {}
        self.grant_queue = []
        self.snoop_queue = []
        self.snoops = {}
        self.phantom_reads = []
        self.live_grants = set()
        self.reserved = 0
        self.reclaimed = {}
        self.order = 0
        self.now = 0
        self.active = False

    def line(self, addr):
        state = self.lines.get(addr)
        if state is None:
            state = self.lines[addr] = LineState()
        return state

    def fail(self, msg):
        msg = f"home cycle {self.now}: {msg}"
        self.log.error(msg)
        raise HomeError(msg)

    def latency(self, span):
        lo, hi = span
        return lo if lo >= hi else self.rng.randint(lo, hi)

    def _send(self, link, lane, delay, msg, on_send=None):
        self.order += 1
        heapq.heappush(link.outbox[lane], (self.now + delay, self.order, msg, on_send))

    def _entry(self, link, *fields):
        return (self.now, link.index) + fields

    # ========================================================================
    # Cycle
    # ========================================================================

    def step(self, cycle, in_reset):
        self.now = cycle
        links = self.links
        if in_reset:
            if self.active:
                self.reset()
            # From random initial state the synchronized reset can start low, so the
            # bridge's flops only take reset at the first edge and are checked after it
            if cycle > 1:
                for link in links:
                    self._check_quiet(link)
            for link in links:
                self._drive_idle(link)
            return
        if not self.active:
            self.active = True
            for link in links:
                link.link_cycle = cycle + self.cfg.link_delay

        order = self._turns(cycle)
        for link in order:
            self._sample_credits(link)
            valid = int(link.bridge_valid.value)
            if valid:
                for lane in ("rsps", "dato", "reqw", "reqr"):
                    if valid & VALID_BITS[lane]:
                        self._sample_lane(link, lane)
            if not link.link_seen and int(link.bridge_link_active.value):
                link.link_seen = True
                for lane in INBOUND:
                    link.owed[lane] += link.depth.get(lane, self.cfg.rx_depth)

        self._process_lanes(order)
        self._issue_grants()
        self._phantoms()
        for link in links:
            self._drive(link)

    def _turns(self, cycle):
        return self.links

    def _check_quiet(self, link):
        # A credit returned while this side is in reset is lost
        pulses = int(link.bridge_crd.value)
        for lane in OUTBOUND:
            if pulses & CRD_BITS[lane]:
                self.fail(f"{link.label}{lane} credit returned while the home is in reset")

    def _sample_credits(self, link):
        pulses = int(link.bridge_crd.value)
        for lane in OUTBOUND if pulses else ():
            if pulses & CRD_BITS[lane]:
                if link.link_cycle is None or self.now < link.link_cycle + 2:
                    self.fail(f"{link.label}{lane} credit returned before the bridge could see link-active")
                link.credits[lane] += 1
                if link.credits[lane] > BRIDGE_RX_CREDITS:
                    self.fail(f"{link.label}{lane} credits exceed the bridge's {BRIDGE_RX_CREDITS}")
                link.returned[lane] += 1
                if link.returned[lane] > BRIDGE_RX_CREDITS and link.unreturned[lane]:
                    link.unreturned[lane].popleft()
        # The bridge sinks RSP.A, RSP.C and DAT.I and returns each credit within two cycles
        for lane in ("rspa", "rspc", "dati"):
            waiting = link.unreturned[lane]
            if waiting and self.now - waiting[0] > CREDIT_RETURN_BOUND:
                self.fail(f"{link.label}{lane} credit for the message sent in cycle {waiting[0]} not returned")

    def _sample_lane(self, link, lane):
        if link.given[lane] <= 0:
            self.fail(f"{link.label}{lane} message sent without a credit")
        link.given[lane] -= 1
        link.received[lane] += 1
        link.inbox[lane].append(self._capture(link, lane))

    def _capture(self, link, lane):
        dut = link.dut
        if lane == "reqw" or lane == "reqr":
            msg = {
                "op": int(getattr(dut, lane + "_op").value),
                "credited": int(getattr(dut, lane + "_credited").value),
                "src": int(getattr(dut, lane + "_src").value),
                "tag": int(getattr(dut, lane + "_tag").value),
                "addr": int(getattr(dut, lane + "_addr").value),
            }
        elif lane == "rsps":
            msg = {
                "status": int(dut.rsps_status.value),
                "src": int(dut.rsps_src.value),
                "stag": int(dut.rsps_stag.value),
            }
        else:
            msg = {
                "src": int(dut.dato_src.value),
                "tag": int(dut.dato_tag.value),
                "addr": int(dut.dato_addr.value),
                "poison": int(dut.dato_poison.value),
                "mask": int(dut.dato_mask.value),
                "data": dut.dato_data.value.to_unsigned(),
            }
        msg["cycle"] = self.now
        if self.trace:
            shown = {key: (hex(value) if key != "data" else "...") for key, value in msg.items()}
            self.log.info("home cycle %d: %s%s %s", self.now, link.label, lane, shown)
        if msg["src"] != link.node_id:
            self.fail(f"{link.label}{lane} source {msg['src']:#x}, node strap is {link.node_id:#x}")
        return msg

    def _owe_credit(self, link, lane):
        link.owed[lane] += 1

    # ========================================================================
    # RSP.S
    # ========================================================================

    def _take_rsps(self, link):
        inbox = link.inbox["rsps"]
        while inbox:
            msg = inbox.popleft()
            self._owe_credit(link, "rsps")
            snoop = self.snoops.pop((link.index, msg["stag"]), None)
            if snoop is None or snoop.sent_cycle is None:
                self.fail(f"{link.label}SNP_RSP with snoop tag {msg['stag']} that is not outstanding")
            # Cycles from SNP on the port to SNP_RSP on the port, which the home samples a cycle late
            wait = self.now - snoop.sent_cycle - 1
            self.stats["snoop_max"] = max(self.stats["snoop_max"], wait)
            if self.cfg.enforce_snoop_bound and wait > self.cfg.snoop_bound:
                self.fail(f"{link.label}snoop on line 0x{snoop.addr:x} answered after {wait} cycles")
            addr = snoop.addr
            state = self.line(addr)
            state.snoop = None
            grant = snoop.grant
            self.response_log.append(self._entry(link, addr, msg["status"], snoop.reason))
            if msg["status"] == SNP_CANCELLED:
                if state.grant is not grant or grant.state != "granted":
                    self.fail(f"{link.label}CANCELLED for line 0x{addr:x} whose grant already ended")
                self.stats["cancels"] += 1
                self._end_grant(addr, state)
            elif state.grant is grant and grant.state == "granted":
                grant.released_wait = True
                if any(waiter is link for waiter, _ in state.waiting):
                    self.fail(f"{link.label}line 0x{addr:x} requested again before RELEASED, "
                              f"while its grant tag {grant.tag:#x} is still live")
            self._after_snoop(snoop, state)

    def _after_snoop(self, snoop, state):
        if snoop.reason == "phantom" and state.grant is None:
            self._phantom_write(snoop.addr, state, self.rng.getrandbits(8 * LINE_BYTES))

    # ========================================================================
    # DAT.O
    # ========================================================================

    def _take_dato(self, link):
        inbox = link.inbox["dato"]
        while inbox and inbox[0]["cycle"] + self.cfg.dato_delay <= self.now:
            msg = inbox.popleft()
            self._owe_credit(link, "dato")
            addr, tag, mask = msg["addr"], msg["tag"], msg["mask"]
            state = self.line(addr)
            grant = state.grant
            if grant is None or grant.state != "granted" or grant.sent_cycle is None:
                self.fail(f"{link.label}COMMIT to line 0x{addr:x} tag {tag:#x} without a live grant")
            if grant.link is not link:
                self.fail(f"{link.label}COMMIT to line 0x{addr:x}, which is granted to {grant.link}")
            if grant.tag != tag:
                self.fail(f"{link.label}COMMIT to line 0x{addr:x} tag {tag:#x}, grant is held by tag {grant.tag:#x}")
            if mask == 0:
                self.fail(f"{link.label}COMMIT to line 0x{addr:x} with an all-zero mask")
            if (grant.kind == REQ_GRANT_FULL or self.merge_en) and mask != FULL_MASK:
                self.fail(f"{link.label}COMMIT to line 0x{addr:x} mask 0x{mask:016x} on a full-line grant")

            pre_image = self.history.memory(addr)
            bits = mask_bits(mask)
            image = (pre_image & ~bits) | (msg["data"] & bits)
            line = link.ref.on_commit(addr, mask, msg["data"], pre_image,
                                      len(self.history.versions(addr)), self.now)
            self.history.write(addr, image, "commit", line)
            self.commit_log.append(self._entry(link, addr, tag))
            self._committed(msg, addr)
            self.stats["commits"] += 1

            grant.state = "committed"
            self._serve_line(addr, state)
            status = COMP_ERROR if self.rng.random() < self.cfg.comp_error_rate else COMP_OK

            def completed(addr=addr, grant=grant, line=line, ref=link.ref):
                state = self.line(addr)
                self.live_grants.discard(grant)
                if state.grant is grant:
                    state.grant = None
                ref.on_comp(line, self.now)
                self._serve_line(addr, state)

            self._send(link, "rspc", self.latency(self.cfg.comp_latency), ("comp", status, tag), completed)

    def _committed(self, msg, addr):
        pass

    # ========================================================================
    # REQ.W
    # ========================================================================

    def _check_request(self, link, msg):
        addr, tag = msg["addr"], msg["tag"]
        if tag & TAG_READ_BIT:
            self.fail(f"{link.label}grant request for line 0x{addr:x} carries read tag {tag:#x}")
        if msg["credited"]:
            self._spend_token(link, "credited request")
        requester = link.ref.requester(addr)
        if requester is None or not requester.closed:
            self.fail(f"{link.label}grant request for line 0x{addr:x} tag {tag:#x} with no closed line waiting")
        full = requester.mask == FULL_MASK
        if full != (msg["op"] == REQ_GRANT_FULL):
            self.fail(f"{link.label}grant request op {msg['op']} for {requester}")

    def _other_request(self, link, msg, state):
        op, addr, tag = msg["op"], msg["addr"], msg["tag"]
        if op == REQ_CANCEL:
            grant = state.grant
            if (grant is None or grant.link is not link or grant.state != "granted"
                    or grant.tag != tag):
                self.fail(f"{link.label}CANCEL for line 0x{addr:x} tag {tag:#x} without a live grant")
            self.stats["cancels"] += 1
            self._cancelled(link, addr, tag)
            self._end_grant(addr, state)
        elif op == REQ_CRD_RETURN:
            self._spend_token(link, "CRD_RETURN")
            link.crd_returns += 1
            self._unreserve(f"{link.label}CRD_RETURN")
        else:
            self.fail(f"{link.label}REQ.W opcode {op}")

    def _cancelled(self, link, addr, tag):
        pass

    def _new_grant(self, link, msg, state):
        grant = Grant(link, msg["tag"], msg["op"], self.now)
        state.grant = grant
        self.live_grants.add(grant)
        return grant

    def _grant_ready(self, delay):
        return self.now + (self.latency(self.cfg.grant_latency) if delay is None else delay)

    def _queue_grant(self, ready, addr, grant):
        self.order += 1
        heapq.heappush(self.grant_queue, (ready, self.order, addr, grant))

    def _grant_credit(self, link, delay):
        def token():
            link.crd_tokens += 1

        self._send(link, "rspa", delay, ("rspa", RSPA_CRD_GRANT, 0), token)

    def _spend_token(self, link, what):
        if link.crd_tokens <= 0:
            self.fail(f"{link.label}{what} with no credit grant outstanding")
        link.crd_tokens -= 1

    def _unreserve(self, what):
        if not self.cfg.grant_resources:
            return
        self.reserved -= 1
        if self.reserved < 0:
            self.fail(f"{what} took a grant resource that no credit grant had reserved")

    def _release_grants(self, due=None):
        """Make withheld grants ready now, every one or those that `due` picks, and count them."""
        count = 0
        queue = []
        for ready, order, addr, grant in self.grant_queue:
            if ready >= HELD and (due is None or due(grant)):
                ready = self.now
                count += 1
            queue.append((ready, order, addr, grant))
        heapq.heapify(queue)
        self.grant_queue = queue
        return count

    def _holding_grants(self):
        return any(ready >= HELD for ready, *_ in self.grant_queue)

    def _issue_grants(self):
        queue = self.grant_queue
        while queue and queue[0][0] <= self.now:
            _, _, addr, grant = heapq.heappop(queue)
            state = self.line(addr)
            if state.grant is not grant:
                continue
            self._invalidate_phantoms(addr, state)
            grant.state = "granted"
            self.stats["grants"] += 1

            def sent(grant=grant, addr=addr):
                grant.sent_cycle = self.now
                self.grant_log.append(self._entry(grant.link, addr, grant.tag))
                self._check_no_copies(addr, grant)
                if addr in self.cfg.cancel_snoop_lines:
                    # Snooped once, by an agent that only reads the line
                    self.cfg.cancel_snoop_lines.discard(addr)
                    self._snoop(addr, grant, "reclaim")
                elif self.rng.random() < self.cfg.same_cycle_snoop_rate:
                    self._snoop(addr, grant, "phantom")
                elif self.rng.random() < self.cfg.grant_snoop_fraction:
                    self.order += 1
                    ready = self.now + self.latency(self.cfg.grant_snoop_delay)
                    heapq.heappush(self.snoop_queue, (ready, self.order, addr, grant))
                self._serve_line(addr, self.line(addr))

            if grant.kind == REQ_GRANT_PART and self.merge_en:
                # The line image is taken now, the home holds it for the bridge
                self._send(grant.link, "dati", 0, ("dati", DATI_GRANT_DATA, grant.tag, 0,
                                                   self.history.memory(addr)), sent)
            else:
                self._send(grant.link, "rspa", 0, ("rspa", RSPA_GRANT, grant.tag), sent)

    def _end_grant(self, addr, state):
        self.live_grants.discard(state.grant)
        state.grant = None
        self._serve_line(addr, state)

    # ========================================================================
    # REQ.R
    # ========================================================================

    def _take_reqr(self, link):
        inbox = link.inbox["reqr"]
        while inbox:
            msg = inbox.popleft()
            self._owe_credit(link, "reqr")
            op, addr, tag = msg["op"], msg["addr"], msg["tag"]
            if op != REQ_READ:
                self.fail(f"{link.label}REQ.R opcode {op}")
            if not tag & TAG_READ_BIT or tag & 0x80:
                self.fail(f"{link.label}READ for line 0x{addr:x} carries tag {tag:#x}")
            if msg["credited"]:
                self._read_credit(link)
            elif self.rng.random() < self.cfg.retry_rate:
                self._retry_read(link, addr, tag)
                continue
            state = self.line(addr)
            state.reads.append((link, msg))
            self.read_log.append(self._read_entry(link, addr, tag, state))
            self._serve_line(addr, state)

    def _read_credit(self, link):
        self._spend_token(link, "credited READ")
        self._unreserve(f"{link.label}credited READ")

    def _serve_line(self, addr, state):
        if not state.reads:
            return
        grant = state.grant
        if grant is not None and grant.state == "granted":
            # Rule 7: snoop the owner, this bridge included
            if self._may_snoop(grant, state):
                self._snoop(addr, grant, "read")
            return
        self._writeback_phantom(addr, state)
        image = self.history.memory(addr)
        while state.reads:
            link, msg = state.reads.popleft()
            self.stats["reads"] += 1
            self._send(link, "dati", self.latency(self.cfg.read_latency),
                       ("dati", DATI_READ_DATA, msg["tag"], 0, image))

    # ========================================================================
    # Snoops and phantom agents
    # ========================================================================

    @staticmethod
    def _may_snoop(grant, state):
        return grant.sent_cycle is not None and state.snoop is None and not grant.released_wait

    def _snoop(self, addr, grant, reason):
        state = self.line(addr)
        if state.snoop is not None:
            return
        link = grant.link
        in_use = {stag for index, stag in self.snoops if index == link.index}
        if len(in_use) >= SNP_TAGS:
            return
        while link.next_stag in in_use:
            link.next_stag = (link.next_stag + 1) % SNP_TAGS
        stag = link.next_stag
        link.next_stag = (link.next_stag + 1) % SNP_TAGS
        snoop = Snoop(link, stag, addr, grant, reason)
        self.snoops[(link.index, stag)] = snoop
        state.snoop = snoop
        self.stats["snoops"] += 1
        self.stats[reason + "_snoops"] += 1

        def sent(snoop=snoop):
            snoop.sent_cycle = self.now
            self.snoop_log.append(self._entry(link, addr, reason))

        self._send(link, "snp", 0, ("snp", stag, addr), sent)

    def snoop_line(self, addr):
        state = self.lines.get(addr)
        if state is None or state.grant is None or state.grant.state != "granted":
            self.fail(f"test snoop of line 0x{addr:x}, which holds no grant")
        self._snoop(addr, state.grant, "test")

    def _writeback_phantom(self, addr, state):
        if state.phantom is not None:
            self.history.write(addr, state.phantom, "phantom", state.phantom)
            state.phantom = None
            self.phantom_log.append((self.now, addr, "write back", None))

    def _phantom_write(self, addr, state, image):
        for agent in sorted(state.shared):
            self.phantom_log.append((self.now, addr, "invalidate", agent))
        state.shared.clear()
        state.phantom = image

    def _invalidate_phantoms(self, addr, state):
        self._writeback_phantom(addr, state)
        for agent in sorted(state.shared):
            self.phantom_log.append((self.now, addr, "invalidate", agent))
        state.shared.clear()

    def _check_no_copies(self, addr, grant):
        state = self.line(addr)
        self.phantom_log.append((self.now, addr, "grant", grant.tag))
        if state.phantom is not None:
            self.fail(f"{grant.link.label}grant tag {grant.tag:#x} for line 0x{addr:x} sent while "
                      "a phantom agent holds it modified")
        if state.shared:
            self.fail(f"{grant.link.label}grant tag {grant.tag:#x} for line 0x{addr:x} sent while "
                      f"phantom agents {sorted(state.shared)} hold shared copies")

    def phantom_read(self, addr, agent):
        """Queue a read of a line by a phantom agent, answered once no sent grant holds the line."""
        read = PhantomRead(agent, addr)
        self.phantom_reads.append(read)
        return read

    def _serve_phantom_reads(self):
        waiting = []
        for read in self.phantom_reads:
            addr, agent = read.addr, read.agent
            state = self.line(addr)
            if agent in state.shared:
                read.hit = True
                read.image = state.shared[agent]
            elif state.snoop is None and (state.grant is None or state.grant.state != "granted"):
                # A requested grant has not taken the line yet, and a committed one has made it current
                self._writeback_phantom(addr, state)
                read.image = state.shared[agent] = self.history.memory(addr)
            else:
                waiting.append(read)
                continue
            read.cycle = self.now
            self.phantom_log.append((self.now, addr, "hit" if read.hit else "read", agent))
            self._check_phantom_read(read)
        self.phantom_reads = waiting

    def _check_phantom_read(self, read):
        addr = read.addr
        events = self.history.events(addr)
        floor = max((position + 1 for position, (kind, _) in enumerate(events) if kind == "commit"),
                    default=0)
        if read.image not in self.history.versions(addr)[floor:]:
            self.fail(f"phantom agent {read.agent} read line 0x{addr:x} older than its last COMMIT"
                      f"{' from its own shared copy' if read.hit else ''}")

    def _granted_lines(self):
        """Lines whose grant has left and that no snoop holds, in directory order."""
        return [(addr, state) for addr, state in self.lines.items()
                if state.grant is not None and state.grant.state == "granted"
                and state.grant.sent_cycle is not None and state.snoop is None]

    def _reclaim_line(self, candidates):
        if any(snoop.reason == "reclaim" for snoop in self.snoops.values()):
            return
        # The line reclaimed least often goes first, so no line passes the retry limit
        granted = sorted((-self.reclaimed.get(addr, 0), addr) for addr, _ in candidates)
        if granted:
            addr = granted[-1][1]
            self.reclaimed[addr] = self.reclaimed.get(addr, 0) + 1
            self.stats["reclaims"] += 1
            self._snoop(addr, self.lines[addr].grant, "reclaim")

    def _phantoms(self):
        cfg = self.cfg
        if self.phantom_reads:
            self._serve_phantom_reads()
        if cfg.grant_resources:
            self._reclaim()
        queue = self.snoop_queue
        while queue and queue[0][0] <= self.now:
            _, _, addr, grant = heapq.heappop(queue)
            state = self.line(addr)
            if state.grant is grant and grant.state == "granted":
                self._snoop(addr, grant, "phantom")
        if cfg.snoop_rate and self.rng.random() < cfg.snoop_rate:
            granted = self._granted_lines()
            if granted:
                addr, state = self.rng.choice(granted)
                self._snoop(addr, state.grant, "phantom")

    # ========================================================================
    # Outputs
    # ========================================================================

    def _set(self, link, name, value):
        # Writes through the simulator interface are slow, so unchanged levels are skipped
        if link.driven.get(name) != value:
            link.driven[name] = value
            getattr(link.dut, name).value = value

    def _drive_idle(self, link):
        for name in ("home_link_active", "reqw_crd", "reqr_crd", "rsps_crd", "dato_crd",
                     "snp_valid", "rspa_valid", "rspc_valid", "dati_valid"):
            self._set(link, name, 0)

    def _starved(self, link, lane):
        return lane in link.starve and self.now < link.starve_until

    def _drive(self, link):
        self._set(link, "home_link_active", int(self.now >= link.link_cycle))

        # Credit returns, one per lane per cycle
        for lane in INBOUND:
            pulse = 0
            if link.owed[lane] and not self._starved(link, lane):
                link.owed[lane] -= 1
                link.given[lane] += 1
                pulse = 1
            self._set(link, lane + "_crd", pulse)

        for lane in OUTBOUND:
            box = link.outbox[lane]
            if box and box[0][0] <= self.now and link.credits[lane] > 0:
                _, _, msg, on_send = heapq.heappop(box)
                link.credits[lane] -= 1
                link.unreturned[lane].append(self.now)
                self._emit(link, lane, msg)
                if on_send is not None:
                    on_send()
            else:
                self._set(link, lane + "_valid", 0)

    def _emit(self, link, lane, msg):
        dut = link.dut
        if self.trace:
            self.log.info("home cycle %d: %ssend %s %s", self.now, link.label, lane, msg[:3])
        if lane == "snp":
            _, stag, addr = msg
            dut.snp_stag.value = stag
            dut.snp_addr.value = addr
        elif lane == "rspa":
            _, op, tag = msg
            dut.rspa_op.value = op
            dut.rspa_tag.value = tag
        elif lane == "rspc":
            _, status, tag = msg
            dut.rspc_status.value = status
            dut.rspc_tag.value = tag
        else:
            _, op, tag, poison, data = msg
            dut.dati_op.value = op
            dut.dati_tag.value = tag
            dut.dati_poison.value = poison
            dut.dati_data.value = data
        self._set(link, lane + "_valid", 1)

    # ========================================================================
    # End of test
    # ========================================================================

    def _owed_credit_grants(self):
        return 0

    def busy(self):
        if self._owed_credit_grants():
            return True
        for link in self.links:
            if any(link.outbox[lane] for lane in OUTBOUND):
                return True
            if any(link.inbox[lane] for lane in INBOUND):
                return True
        if self.grant_queue or self.snoops or self.phantom_reads:
            return True
        return any(state.grant is not None or state.reads or state.waiting
                   for state in self.lines.values())

    def final_check(self):
        for addr, state in self.lines.items():
            grant = state.grant
            if grant is not None:
                self.fail(f"end: {grant.link.label}line 0x{addr:x} grant tag {grant.tag:#x} still {grant.state}")
            if state.reads or state.waiting:
                self.fail(f"end: line 0x{addr:x} has {len(state.reads)} reads and "
                          f"{len(state.waiting)} grant requests waiting")
        if self.snoops:
            self.fail(f"end: {len(self.snoops)} snoops never answered")
        if self._owed_credit_grants():
            self.fail(f"end: {self._owed_credit_grants()} credit grants still owed")
        if self.cfg.grant_resources and (self.reserved or self.live_grants):
            self.fail(f"end: {self.reserved} resources reserved and {len(self.live_grants)} "
                      "grants live")
        for link in self.links:
            for lane in INBOUND:
                if link.inbox[lane]:
                    self.fail(f"end: {link.label}{lane} holds {len(link.inbox[lane])} messages")


# ============================================================================
# Home node of one bridge
# ============================================================================

class HomeNode(HomeCore):
    """Home of a single bridge, with random retries, errors and phantom agents.

    The fault homes and tests override the single-bridge methods here (post,
    _put and the _process_ group), so the core reaches them through _send,
    _emit and _process_lanes.
    """

    def __init__(self, dut, refmodel, config, seed, node_id, merge_en, log):
        self.dut = dut
        self.node_id = node_id
        self.link = Link(0, None, dut, refmodel, node_id)
        super().__init__([self.link], config, seed, merge_en, log)
        self.stats.update(held=0, first_commit=None, last_commit=None)
        self.commit_watch = {}
        self.dato_log = []

    def reset(self):
        super().reset()
        self.batch = {}
        self.credits_owed = 0

    # Link state under the single-bridge names
    @property
    def ref(self):
        return self.link.ref

    @ref.setter
    def ref(self, value):
        self.link.ref = value

    @property
    def inbox(self):
        return self.link.inbox

    @property
    def credits(self):
        return self.link.credits

    @property
    def returned(self):
        return self.link.returned

    @property
    def received(self):
        return self.link.received

    @property
    def crd_tokens(self):
        return self.link.crd_tokens

    @crd_tokens.setter
    def crd_tokens(self, value):
        self.link.crd_tokens = value

    @property
    def link_cycle(self):
        return self.link.link_cycle

    @link_cycle.setter
    def link_cycle(self, value):
        self.link.link_cycle = value

    def _entry(self, link, *fields):
        return (self.now,) + fields

    # ========================================================================
    # Single-bridge methods
    # ========================================================================

    def post(self, lane, delay, msg, on_send=None):
        HomeCore._send(self, self.link, lane, delay, msg, on_send)

    def _send(self, link, lane, delay, msg, on_send=None):
        self.post(lane, delay, msg, on_send)

    def _put(self, lane, msg):
        HomeCore._emit(self, self.link, lane, msg)

    def tap(self, on_bridge, on_home):
        """Show every message where the home samples or drives its lane."""
        capture = self._capture
        put = self._put

        def captured(link, lane):
            msg = capture(link, lane)
            on_bridge(lane, msg)
            return msg

        def driven(lane, msg):
            put(lane, msg)
            on_home(lane, msg)

        self._capture = captured
        self._put = driven

    def _emit(self, link, lane, msg):
        self._put(lane, msg)

    def _consumed(self, lane):
        self._owe_credit(self.link, lane)

    def _process_lanes(self, order):
        self._process_rsps()
        self._process_dato()
        self._process_reqw()
        self._process_reqr()

    def _process_rsps(self):
        self._take_rsps(self.link)

    def _process_dato(self):
        self._take_dato(self.link)

    def _process_reqr(self):
        self._take_reqr(self.link)

    def _starved(self, link, lane):
        return lane in self.cfg.starve and self.now < self.cfg.starve_until

    def _committed(self, msg, addr):
        self.dato_log.append((msg["cycle"], self.now, addr))
        watcher = self.commit_watch.pop(addr, None)
        if watcher is not None:
            watcher.set()
        if self.stats["first_commit"] is None:
            self.stats["first_commit"] = self.now
        self.stats["last_commit"] = self.now

    # ========================================================================
    # REQ.W
    # ========================================================================

    def _process_reqw(self):
        inbox = self.inbox["reqw"]
        held = set()
        kept = deque()
        while inbox:
            msg = inbox.popleft()
            op, addr, tag = msg["op"], msg["addr"], msg["tag"]
            state = self.line(addr)
            if op in (REQ_GRANT_FULL, REQ_GRANT_PART) and (
                    addr in held or state.snoop is not None or state.reads):
                # Rule 4: a request waits for this bridge's answer to an open snoop
                if addr not in held:
                    self.stats["held"] += 1
                held.add(addr)
                kept.append(msg)
                continue
            self._consumed("reqw")
            if op in (REQ_GRANT_FULL, REQ_GRANT_PART):
                self.request_log.append(self._entry(self.link, addr, tag, msg["credited"]))
                self._grant_request(msg, state)
            else:
                self._other_request(self.link, msg, state)
        inbox.extend(kept)

    def _grant_request(self, msg, state):
        addr, tag = msg["addr"], msg["tag"]
        self._check_request(self.link, msg)
        if msg["credited"]:
            self._unreserve("credited request")
        if state.grant is not None:
            self.fail(f"second request for line 0x{addr:x} (tag {tag:#x}) while tag "
                      f"{state.grant.tag:#x} is {state.grant.state}")
        limit = self.cfg.grant_resources
        if limit and not msg["credited"] and (
                addr in self.cfg.retry_lines or self.credits_owed
                or len(self.live_grants) + self.reserved >= limit):
            # Limited resources: the credit grant waits for a free one
            self.cfg.retry_lines.discard(addr)
            self._retry(tag)
            return
        if not msg["credited"] and addr in self.cfg.retry_lines:
            self.cfg.retry_lines.discard(addr)
            self._retry(tag)
            return
        if not msg["credited"] and self.rng.random() < self.cfg.retry_rate:
            self._retry(tag)
            return
        if self.rng.random() < self.cfg.error_rate:
            self.post("rspa", self.latency(self.cfg.retry_latency), ("rspa", RSPA_ERROR, tag))
            return
        grant = self._new_grant(self.link, msg, state)
        ready = self._grant_ready(self.cfg.slow_lines.get(addr))
        if addr in self.cfg.batch_lines:
            # Batched lines are granted together, once every one has asked
            self.batch[addr] = grant
            if len(self.batch) < len(self.cfg.batch_lines):
                return
            for batch_addr, batch_grant in sorted(self.batch.items()):
                self._queue_grant(ready, batch_addr, batch_grant)
            self.batch = {}
            return
        self._queue_grant(ready, addr, grant)

    def _retry(self, tag):
        self.stats["retries"] += 1
        if self.cfg.grant_resources:
            # Each credit grant reserves a resource, so _reclaim sends it once one is free.
            # It is owed only after the RETRY has left, because it must never pass it.
            def owe():
                self.credits_owed += 1

            self.post("rspa", self.latency(self.cfg.retry_latency), ("rspa", RSPA_RETRY, tag), owe)
            return
        self.post("rspa", self.latency(self.cfg.retry_latency), ("rspa", RSPA_RETRY, tag))
        self._grant_credit(self.link, self.latency(self.cfg.credit_grant_delay))

    def _reclaim(self):
        limit = self.cfg.grant_resources
        while self.credits_owed and len(self.live_grants) + self.reserved < limit:
            self.credits_owed -= 1
            self.reserved += 1
            self._grant_credit(self.link, 0)
        if self.credits_owed:
            self._reclaim_line(self._granted_lines())

    def _owed_credit_grants(self):
        return self.credits_owed

    # ========================================================================
    # REQ.R
    # ========================================================================

    def _retry_read(self, link, addr, tag):
        self._retry(tag)

    def _read_entry(self, link, addr, tag, state):
        return (self.now, addr, tag, state.grant is not None and state.grant.state)

    # ========================================================================
    # Phantom agents
    # ========================================================================

    def _phantoms(self):
        super()._phantoms()
        cfg = self.cfg
        if cfg.phantom_rate and cfg.phantom_lines and self.rng.random() < cfg.phantom_rate:
            addr = self.rng.choice(cfg.phantom_lines)
            state = self.line(addr)
            if state.grant is None and state.snoop is None and not state.reads:
                self._writeback_phantom(addr, state)
                self._phantom_write(addr, state, self.rng.getrandbits(8 * LINE_BYTES))
