# ============================================================================
# home_shared.py : home node shared by several bridges
# ============================================================================

import heapq
import random
from collections import deque

from home import (BRIDGE_RX_CREDITS, COMP_ERROR, COMP_OK, CRD_BITS, CREDIT_RETURN_BOUND,
                  DATI_GRANT_DATA, DATI_READ_DATA, INBOUND, OUTBOUND, REQ_CANCEL, REQ_CRD_RETURN,
                  REQ_GRANT_FULL, REQ_GRANT_PART, REQ_READ, RSPA_CRD_GRANT, RSPA_ERROR, RSPA_GRANT,
                  RSPA_RETRY, SNP_CANCELLED, SNP_TAGS, TAG_READ_BIT, VALID_BITS, History, HomeError)
from refmodel import FULL_MASK, LINE_BYTES, mask_bits

# A held grant waits here until the test releases it
HELD = 1 << 40


class Prefixed:
    """Signal handles of one bridge in a wrapper that prefixes its ports."""

    def __init__(self, dut, prefix):
        self._dut = dut
        self._prefix = prefix
        self._handles = {}

    def __getattr__(self, name):
        if name.startswith("_"):
            raise AttributeError(name)
        handle = self._handles.get(name)
        if handle is None:
            handle = self._handles[name] = getattr(self._dut, self._prefix + name)
        return handle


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
    __slots__ = ("link", "tag", "kind", "state", "sent_cycle", "released_wait")

    def __init__(self, link, tag, kind):
        self.link = link
        self.tag = tag
        self.kind = kind
        self.state = "requested"
        self.sent_cycle = None
        self.released_wait = False


class LineState:
    __slots__ = ("grant", "snoop", "reads", "waiting", "phantom")

    def __init__(self):
        self.grant = None
        self.snoop = None
        self.reads = deque()
        self.waiting = deque()
        self.phantom = None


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
# Home node
# ============================================================================

class SharedHome:
    """Home node, memory and directory behind several bridges.

    A grant request for a line that another bridge holds waits in the line's
    queue, and the holder is snooped first. Test actions per bridge and line
    are error, retry and hold (grant withheld until release).
    """

    def __init__(self, links, config, seed, merge_en, log):
        self.links = links
        self.cfg = config
        self.rng = random.Random(seed)
        self.merge_en = merge_en
        self.log = log
        self.history = History(seed)
        self.stats = {"grants": 0, "commits": 0, "reads": 0, "snoops": 0, "retries": 0,
                      "cancels": 0, "snoop_max": 0, "reclaims": 0, "peer_waits": 0,
                      "resource_retries": 0, "random_retries": 0, "injected_retries": 0,
                      "peer_snoops": 0, "read_snoops": 0, "phantom_snoops": 0,
                      "reclaim_snoops": 0, "test_snoops": 0}
        self.commit_log = []
        self.request_log = []
        self.grant_log = []
        self.read_log = []
        self.retry_log = []
        self.snoop_log = []
        self.response_log = []
        self.cancel_log = []
        self.faults = {}
        self.error_delay = (2, 6)
        self.trace = False
        self.reset()

    def reset(self):
        for link in self.links:
            link.reset()
        self.lines = {}
        self.grant_queue = []
        self.snoop_queue = []
        self.snoops = {}
        self.live_grants = set()
        self.owed_queue = deque()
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

    def post(self, link, lane, delay, msg, on_send=None):
        self.order += 1
        heapq.heappush(link.outbox[lane], (self.now + delay, self.order, msg, on_send))

    # Test controls
    def inject(self, link, addr, action):
        self.faults.setdefault((link.index, addr), deque()).append(action)

    def release(self):
        """Send every withheld grant now."""
        queue = [(self.now if ready >= HELD else ready, order, addr, grant)
                 for ready, order, addr, grant in self.grant_queue]
        heapq.heapify(queue)
        self.grant_queue = queue

    def holding(self):
        return any(ready >= HELD for ready, *_ in self.grant_queue)

    def granted_to(self, addr):
        state = self.lines.get(addr)
        if state is None or state.grant is None or state.grant.state != "granted":
            return None
        return state.grant.link if state.grant.sent_cycle is not None else None

    # ========================================================================
    # Cycle
    # ========================================================================

    def step(self, cycle, in_reset):
        self.now = cycle
        links = self.links
        if in_reset:
            if self.active:
                self.reset()
            # The synchronized reset can start low from random initial state, so the
            # bridges are checked from the second edge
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

        # Bridges take turns at going first, so neither wins every tie on a line
        order = links if cycle % 2 else links[::-1]
        for link in order:
            self._sample_credits(link)
            valid = int(link.dut.bridge_valid.value)
            if valid:
                for lane in ("rsps", "dato", "reqw", "reqr"):
                    if valid & VALID_BITS[lane]:
                        self._sample_lane(link, lane)
            if not link.link_seen and int(link.dut.bridge_link_active.value):
                link.link_seen = True
                for lane in INBOUND:
                    link.owed[lane] += link.depth.get(lane, self.cfg.rx_depth)

        for link in order:
            self._process_rsps(link)
        for link in order:
            self._process_dato(link)
        for link in order:
            self._process_reqw(link)
        for link in order:
            self._process_reqr(link)
        self._issue_grants()
        self._agents()
        for link in links:
            self._drive(link)

    def _check_quiet(self, link):
        pulses = int(link.dut.bridge_crd.value)
        for lane in OUTBOUND:
            if pulses & CRD_BITS[lane]:
                self.fail(f"{link}: {lane} credit returned while the home is in reset")

    def _sample_credits(self, link):
        pulses = int(link.dut.bridge_crd.value)
        for lane in OUTBOUND if pulses else ():
            if pulses & CRD_BITS[lane]:
                if link.link_cycle is None or self.now < link.link_cycle + 2:
                    self.fail(f"{link}: {lane} credit returned before the bridge could see link-active")
                link.credits[lane] += 1
                if link.credits[lane] > BRIDGE_RX_CREDITS:
                    self.fail(f"{link}: {lane} credits exceed the bridge's {BRIDGE_RX_CREDITS}")
                link.returned[lane] += 1
                if link.returned[lane] > BRIDGE_RX_CREDITS and link.unreturned[lane]:
                    link.unreturned[lane].popleft()
        for lane in ("rspa", "rspc", "dati"):
            waiting = link.unreturned[lane]
            if waiting and self.now - waiting[0] > CREDIT_RETURN_BOUND:
                self.fail(f"{link}: {lane} credit for the message sent in cycle {waiting[0]} not returned")

    def _sample_lane(self, link, lane):
        if link.given[lane] <= 0:
            self.fail(f"{link}: {lane} message sent without a credit")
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
            self.log.info("home cycle %d: %s %s %s", self.now, link, lane, shown)
        if msg["src"] != link.node_id:
            self.fail(f"{link}: {lane} source {msg['src']:#x}, node strap is {link.node_id:#x}")
        return msg

    def _consumed(self, link, lane):
        link.owed[lane] += 1

    # ========================================================================
    # RSP.S
    # ========================================================================

    def _process_rsps(self, link):
        inbox = link.inbox["rsps"]
        while inbox:
            msg = inbox.popleft()
            self._consumed(link, "rsps")
            snoop = self.snoops.pop((link.index, msg["stag"]), None)
            if snoop is None or snoop.sent_cycle is None:
                self.fail(f"{link}: SNP_RSP with snoop tag {msg['stag']} that is not outstanding")
            wait = self.now - snoop.sent_cycle - 1
            self.stats["snoop_max"] = max(self.stats["snoop_max"], wait)
            if self.cfg.enforce_snoop_bound and wait > self.cfg.snoop_bound:
                self.fail(f"{link}: snoop on line 0x{snoop.addr:x} answered after {wait} cycles")
            addr = snoop.addr
            state = self.line(addr)
            state.snoop = None
            grant = snoop.grant
            self.response_log.append((self.now, link.index, addr, msg["status"], snoop.reason))
            if msg["status"] == SNP_CANCELLED:
                if state.grant is not grant or grant.state != "granted":
                    self.fail(f"{link}: CANCELLED for line 0x{addr:x} whose grant already ended")
                self.stats["cancels"] += 1
                self._end_grant(addr, state)
            elif state.grant is grant and grant.state == "granted":
                grant.released_wait = True
                if any(waiter is link for waiter, _ in state.waiting):
                    self.fail(f"{link}: line 0x{addr:x} requested again before RELEASED, "
                              f"while its grant tag {grant.tag:#x} is still live")
            if snoop.reason == "phantom" and state.grant is None:
                state.phantom = self.rng.getrandbits(8 * LINE_BYTES)
            self._serve_line(addr, state)

    # ========================================================================
    # DAT.O
    # ========================================================================

    def _process_dato(self, link):
        inbox = link.inbox["dato"]
        while inbox and inbox[0]["cycle"] + self.cfg.dato_delay <= self.now:
            msg = inbox.popleft()
            self._consumed(link, "dato")
            addr, tag, mask = msg["addr"], msg["tag"], msg["mask"]
            state = self.line(addr)
            grant = state.grant
            if grant is None or grant.state != "granted" or grant.sent_cycle is None:
                self.fail(f"{link}: COMMIT to line 0x{addr:x} tag {tag:#x} without a live grant")
            if grant.link is not link:
                self.fail(f"{link}: COMMIT to line 0x{addr:x}, which is granted to {grant.link}")
            if grant.tag != tag:
                self.fail(f"{link}: COMMIT to line 0x{addr:x} tag {tag:#x}, grant is held by tag {grant.tag:#x}")
            if mask == 0:
                self.fail(f"{link}: COMMIT to line 0x{addr:x} with an all-zero mask")
            if (grant.kind == REQ_GRANT_FULL or self.merge_en) and mask != FULL_MASK:
                self.fail(f"{link}: COMMIT to line 0x{addr:x} mask 0x{mask:016x} on a full-line grant")

            pre_image = self.history.memory(addr)
            bits = mask_bits(mask)
            image = (pre_image & ~bits) | (msg["data"] & bits)
            line = link.ref.on_commit(addr, mask, msg["data"], pre_image,
                                      len(self.history.versions(addr)), self.now)
            self.history.write(addr, image, "commit", line)
            self.commit_log.append((self.now, link.index, addr, tag))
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

            self.post(link, "rspc", self.latency(self.cfg.comp_latency), ("comp", status, tag), completed)

    # ========================================================================
    # REQ.W
    # ========================================================================

    def _process_reqw(self, link):
        inbox = link.inbox["reqw"]
        while inbox:
            msg = inbox.popleft()
            self._consumed(link, "reqw")
            op, addr, tag = msg["op"], msg["addr"], msg["tag"]
            state = self.line(addr)
            if op in (REQ_GRANT_FULL, REQ_GRANT_PART):
                self._accept_request(link, msg, state)
            elif op == REQ_CANCEL:
                grant = state.grant
                if (grant is None or grant.link is not link or grant.state != "granted"
                        or grant.tag != tag):
                    self.fail(f"{link}: CANCEL for line 0x{addr:x} tag {tag:#x} without a live grant")
                self.cancel_log.append((self.now, link.index, addr, tag))
                self.stats["cancels"] += 1
                drop = getattr(link.ref, "drop", None)
                if drop is not None:
                    drop(addr, "CANCEL", self.now)
                self._end_grant(addr, state)
            elif op == REQ_CRD_RETURN:
                self._spend_token(link, "CRD_RETURN")
                link.crd_returns += 1
                if self.cfg.grant_resources:
                    self.reserved -= 1
            else:
                self.fail(f"{link}: REQ.W opcode {op}")

    def _accept_request(self, link, msg, state):
        addr, tag = msg["addr"], msg["tag"]
        if tag & TAG_READ_BIT:
            self.fail(f"{link}: grant request for line 0x{addr:x} carries read tag {tag:#x}")
        self.request_log.append((self.now, link.index, addr, tag, msg["credited"]))
        if msg["credited"]:
            self._spend_token(link, "credited request")
        requester = link.ref.requester(addr)
        if requester is None or not requester.closed:
            self.fail(f"{link}: grant request for line 0x{addr:x} tag {tag:#x} with no closed line waiting")
        full = requester.mask == FULL_MASK
        if full != (msg["op"] == REQ_GRANT_FULL):
            self.fail(f"{link}: grant request op {msg['op']} for {requester}")

        # Rule 1 from the home's side, a re-request is legal only behind its own open snoop
        grant = state.grant
        if grant is not None and grant.link is link and (state.snoop is None or state.snoop.link is not link):
            self.fail(f"{link}: second request for line 0x{addr:x} (tag {tag:#x}) while tag "
                      f"{grant.tag:#x} is {grant.state}")
        if any(waiter is link for waiter, _ in state.waiting):
            self.fail(f"{link}: two requests for line 0x{addr:x} waiting at once")
        if state.grant is not None and state.grant.link is not link:
            self.stats["peer_waits"] += 1
        state.waiting.append((link, msg))
        self._serve_line(addr, state)

    def _grant_request(self, link, msg, state):
        """Answer a request for a free line: grant, retry or error."""
        addr, tag = msg["addr"], msg["tag"]
        limit = self.cfg.grant_resources
        action = None
        if msg["credited"]:
            if limit:
                self.reserved -= 1
        else:
            queue = self.faults.get((link.index, addr))
            action = queue.popleft() if queue else None
            if action == "error":
                drop = getattr(link.ref, "drop", None)
                if drop is not None:
                    drop(addr, "ERROR", self.now)
                self.post(link, "rspa", self.latency(self.error_delay), ("rspa", RSPA_ERROR, tag))
                return
            if action == "retry":
                self._retry(link, addr, tag, "injected")
                return
            if limit and (self.owed_queue or len(self.live_grants) + self.reserved >= limit):
                self._retry(link, addr, tag, "resource")
                return
            if self.rng.random() < self.cfg.retry_rate:
                self._retry(link, addr, tag, "random")
                return
        grant = Grant(link, tag, msg["op"])
        state.grant = grant
        self.live_grants.add(grant)
        delay = HELD if not msg["credited"] and action == "hold" else self.cfg.slow_lines.get(addr)
        ready = self.now + (self.latency(self.cfg.grant_latency) if delay is None else delay)
        self.order += 1
        heapq.heappush(self.grant_queue, (ready, self.order, addr, grant))

    def _retry(self, link, addr, tag, why):
        self.stats["retries"] += 1
        self.stats[why + "_retries"] += 1
        self.retry_log.append((self.now, link.index, addr, tag, why))
        if self.cfg.grant_resources:
            # The credit grant is owed once the RETRY has left, so it can never pass it
            def owe():
                self.owed_queue.append(link)
        else:
            def owe():
                def token():
                    link.crd_tokens += 1

                self.post(link, "rspa", self.latency(self.cfg.credit_grant_delay),
                          ("rspa", RSPA_CRD_GRANT, 0), token)

        self.post(link, "rspa", self.latency(self.cfg.retry_latency), ("rspa", RSPA_RETRY, tag), owe)

    def _spend_token(self, link, what):
        if link.crd_tokens <= 0:
            self.fail(f"{link}: {what} with no credit grant outstanding")
        link.crd_tokens -= 1

    def _issue_grants(self):
        queue = self.grant_queue
        while queue and queue[0][0] <= self.now:
            _, _, addr, grant = heapq.heappop(queue)
            state = self.line(addr)
            if state.grant is not grant:
                continue
            self._writeback_phantom(addr, state)
            grant.state = "granted"
            self.stats["grants"] += 1

            def sent(grant=grant, addr=addr):
                grant.sent_cycle = self.now
                self.grant_log.append((self.now, grant.link.index, addr, grant.tag))
                if self.rng.random() < self.cfg.same_cycle_snoop_rate:
                    self._snoop(addr, grant, "phantom")
                elif self.rng.random() < self.cfg.grant_snoop_fraction:
                    self.order += 1
                    ready = self.now + self.latency(self.cfg.grant_snoop_delay)
                    heapq.heappush(self.snoop_queue, (ready, self.order, addr, grant))
                self._serve_line(addr, self.line(addr))

            link = grant.link
            if grant.kind == REQ_GRANT_PART and self.merge_en:
                self.post(link, "dati", 0, ("dati", DATI_GRANT_DATA, grant.tag, 0,
                                            self.history.memory(addr)), sent)
            else:
                self.post(link, "rspa", 0, ("rspa", RSPA_GRANT, grant.tag), sent)

    def _end_grant(self, addr, state):
        self.live_grants.discard(state.grant)
        state.grant = None
        self._serve_line(addr, state)

    # ========================================================================
    # Line service
    # ========================================================================

    def _serve_line(self, addr, state):
        grant = state.grant
        if grant is not None and grant.state == "granted":
            # Rule 7 for reads, and a grant to another bridge, both snoop the owner first
            if grant.sent_cycle is not None and state.snoop is None and not grant.released_wait:
                if state.reads:
                    self._snoop(addr, grant, "read")
                elif any(waiter is not grant.link for waiter, _ in state.waiting):
                    self._snoop(addr, grant, "peer")
            return
        if state.reads:
            self._writeback_phantom(addr, state)
            image = self.history.memory(addr)
            while state.reads:
                link, msg = state.reads.popleft()
                self.stats["reads"] += 1
                self.post(link, "dati", self.latency(self.cfg.read_latency),
                          ("dati", DATI_READ_DATA, msg["tag"], 0, image))
        while state.waiting and state.grant is None and state.snoop is None:
            link, msg = state.waiting.popleft()
            self._grant_request(link, msg, state)

    # ========================================================================
    # REQ.R
    # ========================================================================

    def _process_reqr(self, link):
        inbox = link.inbox["reqr"]
        while inbox:
            msg = inbox.popleft()
            self._consumed(link, "reqr")
            op, addr, tag = msg["op"], msg["addr"], msg["tag"]
            if op != REQ_READ:
                self.fail(f"{link}: REQ.R opcode {op}")
            if not tag & TAG_READ_BIT or tag & 0x80:
                self.fail(f"{link}: READ for line 0x{addr:x} carries tag {tag:#x}")
            if msg["credited"]:
                self._spend_token(link, "credited READ")
                if self.cfg.grant_resources:
                    self.reserved -= 1
            elif self.rng.random() < self.cfg.retry_rate:
                self._retry(link, addr, tag, "random")
                continue
            state = self.line(addr)
            state.reads.append((link, msg))
            owner = state.grant.link.index if state.grant is not None else None
            self.read_log.append((self.now, link.index, addr, tag, owner))
            self._serve_line(addr, state)

    # ========================================================================
    # Snoops, reclaim and phantom agents
    # ========================================================================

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
            self.snoop_log.append((self.now, link.index, addr, reason))

        self.post(link, "snp", 0, ("snp", stag, addr), sent)

    def snoop_line(self, addr):
        state = self.lines.get(addr)
        if state is None or state.grant is None or state.grant.state != "granted":
            self.fail(f"test snoop of line 0x{addr:x}, which holds no grant")
        self._snoop(addr, state.grant, "test")

    def _writeback_phantom(self, addr, state):
        if state.phantom is not None:
            self.history.write(addr, state.phantom, "phantom", state.phantom)
            state.phantom = None

    def _reclaim(self):
        limit = self.cfg.grant_resources
        while self.owed_queue and len(self.live_grants) + self.reserved < limit:
            link = self.owed_queue.popleft()
            self.reserved += 1

            def token(link=link):
                link.crd_tokens += 1

            self.post(link, "rspa", 0, ("rspa", RSPA_CRD_GRANT, 0), token)
        if not self.owed_queue or any(snoop.reason == "reclaim" for snoop in self.snoops.values()):
            return
        # The line reclaimed least often goes first, so no line passes the retry limit
        granted = sorted((-self.reclaimed.get(addr, 0), addr) for addr, state in self.lines.items()
                         if state.grant is not None and state.grant.state == "granted"
                         and state.grant.sent_cycle is not None and state.snoop is None
                         and not state.grant.released_wait)
        if granted:
            addr = granted[-1][1]
            self.reclaimed[addr] = self.reclaimed.get(addr, 0) + 1
            self.stats["reclaims"] += 1
            self._snoop(addr, self.lines[addr].grant, "reclaim")

    def _agents(self):
        cfg = self.cfg
        if cfg.grant_resources:
            self._reclaim()
        queue = self.snoop_queue
        while queue and queue[0][0] <= self.now:
            _, _, addr, grant = heapq.heappop(queue)
            state = self.line(addr)
            if state.grant is grant and grant.state == "granted":
                self._snoop(addr, grant, "phantom")
        if cfg.snoop_rate and self.rng.random() < cfg.snoop_rate:
            granted = [(addr, state.grant) for addr, state in self.lines.items()
                       if state.grant is not None and state.grant.state == "granted"
                       and state.grant.sent_cycle is not None and state.snoop is None]
            if granted:
                addr, grant = self.rng.choice(granted)
                self._snoop(addr, grant, "phantom")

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

    def _drive(self, link):
        self._set(link, "home_link_active", int(self.now >= link.link_cycle))

        # Credit returns, one per lane per cycle
        for lane in INBOUND:
            pulse = 0
            starved = lane in link.starve and self.now < link.starve_until
            if link.owed[lane] and not starved:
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
                self._put(link, lane, msg)
                if on_send is not None:
                    on_send()
            else:
                self._set(link, lane + "_valid", 0)

    def _put(self, link, lane, msg):
        dut = link.dut
        if self.trace:
            self.log.info("home cycle %d: send %s %s %s", self.now, link, lane, msg[:3])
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

    def busy(self):
        for link in self.links:
            if any(link.outbox[lane] for lane in OUTBOUND):
                return True
            if any(link.inbox[lane] for lane in INBOUND):
                return True
        if self.grant_queue or self.snoops or self.owed_queue:
            return True
        return any(state.grant is not None or state.reads or state.waiting
                   for state in self.lines.values())

    def final_check(self):
        for addr, state in self.lines.items():
            if state.grant is not None:
                self.fail(f"end: line 0x{addr:x} grant of {state.grant.link} tag "
                          f"{state.grant.tag:#x} still {state.grant.state}")
            if state.reads or state.waiting:
                self.fail(f"end: line 0x{addr:x} has {len(state.reads)} reads and "
                          f"{len(state.waiting)} grant requests waiting")
        if self.snoops:
            self.fail(f"end: {len(self.snoops)} snoops never answered")
        if self.owed_queue:
            self.fail(f"end: {len(self.owed_queue)} credit grants still owed")
        if self.cfg.grant_resources and (self.reserved or self.live_grants):
            self.fail(f"end: {self.reserved} resources reserved and {len(self.live_grants)} "
                      "grants live")
        for link in self.links:
            for lane in INBOUND:
                if link.inbox[lane]:
                    self.fail(f"end: {link} {lane} holds {len(link.inbox[lane])} messages")
            if link.crd_tokens:
                self.fail(f"end: {link} holds {link.crd_tokens} credit grants neither used nor returned")
