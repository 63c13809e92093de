# ============================================================================
# age_hold.py : age hold model and home for the age tests
# ============================================================================

from collections import Counter, deque

from env import FIRE_AR, FIRE_AW, FIRE_R
from home import (REQ_CANCEL, REQ_CRD_RETURN, REQ_GRANT_FULL, REQ_GRANT_PART, REQ_READ, RSPA_CRD_GRANT,
                  RSPA_ERROR, RSPA_RETRY, HomeNode)
from refmodel import LINE_BYTES

QUARTER = 1 << 14

# A request stops holding AWREADY from this cycle after the port event that ends it
RELEASE_CYCLES = 12

# A RETRY this many cycles ahead of a CRD_GRANT must be seen by the reissue choice
RETRY_SETTLE = 16

# Longest AWREADY-low run, AWVALID high, that no age hold allows
STALL_LIMIT = 16

# A hold this long has drained the write side, so only the age hold can delay the next AW
DRAINED_HOLD = 64


class AgeHoldError(AssertionError):
    pass


class Request:
    __slots__ = ("kind", "age", "line", "key", "start", "end", "retry_cycle", "reissue_cycle")

    def __init__(self, kind, age, line, key, start):
        self.kind = kind
        self.age = age
        self.line = line
        self.key = key
        self.start = start
        self.end = None
        self.retry_cycle = None
        self.reissue_cycle = None

    @property
    def quarter(self):
        return self.age // QUARTER

    def __repr__(self):
        return f"{self.kind} of age {self.age} to line 0x{self.line:x}"


class Hold:
    __slots__ = ("count", "first", "last", "ended", "accepted")

    def __init__(self, count, first):
        self.count = count
        self.first = first
        self.last = first
        self.ended = None
        self.accepted = None

    def __repr__(self):
        return (f"hold at count {self.count} from cycle {self.first} to {self.last}, "
                f"last request ended in cycle {self.ended}, next AW in cycle {self.accepted}")


# ============================================================================
# Model
# ============================================================================

class AgeHoldModel:
    """AW count, quarters and pending requests, checked against AW acceptance in every cycle.

    Ages are kept without the modulo, so a quarter is the age divided by 2^14.
    Cycles are port cycles. A handshake seen at edge E happened in cycle E-1,
    a message the home drives at edge E is on its lane in cycle E, and a
    message the home samples at edge E left the bridge in cycle E-1.

    Only single-line writes and reads are modelled, and the tests disable
    timeouts. A write ends at its ``COMP`` or ``CANCEL`` and a read at its
    last R beat. A snoop or an ``ERROR`` fails as unmodelled.
    """

    def __init__(self, env, home, stall_limit=STALL_LIMIT):
        self.env = env
        self.dut = env.dut
        self.ref = env.ref
        self.home = home
        self.log = env.log
        self.stall_limit = stall_limit

        self.count = 0
        self.open = Counter()
        self.ended = {}
        self.writes = {}
        self.reads = {}
        self.record_lines = {}
        self.read_tags = {}
        self.requests = []
        self.retried = []
        self.credit_grants = deque()
        self.reissues = []
        self.holds = []
        self.hold = None
        self.stall = 0
        self.longest_stall = 0
        self.previous = None

        # Lanes are seen where the home samples and drives them
        env.watchers.append(self.sample)
        home.tap(self._bridge_message, self._home_message)

    def fail(self, message):
        message = f"age hold: {message}"
        self.log.error(message)
        raise AgeHoldError(message)

    # ========================================================================
    # AXI side
    # ========================================================================

    def sample(self):
        cycle = self.env.cycle - 1
        fire = self.env.fire
        valid = int(self.dut.s_axi_awvalid.value)
        before = self.count

        if fire & FIRE_R and int(self.dut.s_axi_rlast.value):
            queue = self.reads.get(int(self.dut.s_axi_rid.value))
            if not queue:
                self.fail(f"cycle {cycle}: last R beat with no read pending on its ID")
            self._end(queue.popleft(), cycle)

        if fire & FIRE_AW:
            txn = self.ref.writes[-1]
            lines = {addr // LINE_BYTES for addr in txn.beats}
            if txn.rejected or len(lines) != 1:
                self.fail(f"cycle {cycle}: {txn} is not a single-line write, which the model does not cover")
            self.count += 1
            request = self._new("write", self.count, lines.pop(), txn.awid, cycle)
            self.writes.setdefault(request.line, deque()).append(request)

        if fire & FIRE_AR:
            txn = self.ref.reads[-1]
            lines = {addr // LINE_BYTES for addr in txn.beats}
            if txn.rejected or len(lines) != 1:
                self.fail(f"cycle {cycle}: {txn} is not a single-line read, which the model does not cover")
            request = self._new("read", self.count, lines.pop(), txn.arid, cycle)
            self.reads.setdefault(txn.arid, deque()).append(request)

        # The cycle before is judged now, once a CANCEL that left in it has been sampled
        if self.previous is not None:
            self._judge(*self.previous)
        self.previous = (cycle, before, valid, bool(fire & FIRE_AW))

    def _new(self, kind, age, line, key, cycle):
        request = Request(kind, age, line, key, cycle)
        self.requests.append(request)
        self.open[request.quarter] += 1
        return request

    def _end(self, request, cycle):
        if request.end is not None:
            self.fail(f"cycle {cycle}: {request} ended twice")
        request.end = cycle
        quarter = request.quarter
        self.open[quarter] -= 1
        self.ended[quarter] = max(self.ended.get(quarter, cycle), cycle)

    def _judge(self, cycle, before, valid, accepted):
        must = may = False
        older = before // QUARTER - 1
        if before % QUARTER == QUARTER - 1 and older >= 0:
            last = self.ended.get(older)
            must = self.open[older] > 0 or (last is not None and last > cycle)
            may = self.open[older] > 0 or (last is not None and cycle < last + RELEASE_CYCLES)

        if must:
            if accepted:
                pending = [request for request in self.requests
                           if request.quarter == older and (request.end is None or request.end > cycle)]
                self.fail(f"cycle {cycle}: AW that opens quarter {older + 2} accepted at count {before} while "
                          f"{pending[0]} is pending ({len(pending)} of quarter {older} pending)")
            if self.hold is None or self.hold.count != before:
                self.hold = Hold(before, cycle)
                self.holds.append(self.hold)
            self.hold.last = cycle

        # The AW after a hold, no later than the 12th cycle after the last ending event
        if accepted and self.hold is not None and self.hold.count == before:
            hold = self.hold
            hold.ended = self.ended.get(older)
            hold.accepted = cycle
            if hold.last - hold.first + 1 >= DRAINED_HOLD and cycle > hold.ended + RELEASE_CYCLES:
                self.fail(f"cycle {cycle}: the AW held at count {before} was accepted {cycle - hold.ended} "
                          f"cycles after the last request of quarter {older} ended in cycle {hold.ended}, "
                          f"later than cycle {hold.ended + RELEASE_CYCLES}")
            self.log.info("age hold at count %d: AWREADY held from cycle %d to %d, last request of quarter %d "
                          "ended in cycle %d, AW accepted in cycle %d", before, hold.first, hold.last, older,
                          hold.ended, cycle)

        # AWREADY low with an AW offered and no age hold allowed
        if valid and not accepted and not may:
            self.stall += 1
            self.longest_stall = max(self.longest_stall, self.stall)
            if self.stall > self.stall_limit:
                self.fail(f"cycle {cycle}: AWREADY low for {self.stall} cycles at count {before} with an AW "
                          f"offered and no request of the quarter before the current one pending")
        else:
            self.stall = 0

    # ========================================================================
    # Fabric side
    # ========================================================================

    def _pending_write(self, line, cycle, what):
        queue = self.writes.get(line)
        while queue and queue[0].end is not None:
            queue.popleft()
        if not queue:
            self.fail(f"cycle {cycle}: {what} for line 0x{line:x} with no write pending there")
        return queue[0]

    def _bridge_message(self, lane, msg):
        cycle = msg["cycle"] - 1
        if lane == "reqw":
            op, tag, line = msg["op"], msg["tag"], msg["addr"]
            if op in (REQ_GRANT_FULL, REQ_GRANT_PART):
                self.record_lines[tag] = line
                if msg["credited"]:
                    self._reissue(cycle, self._pending_write(line, cycle, "credited request"))
            elif op == REQ_CANCEL:
                self._end(self._pending_write(line, cycle, "CANCEL"), cycle)
            elif op == REQ_CRD_RETURN:
                self._reissue(cycle, None)
        elif lane == "reqr" and msg["op"] == REQ_READ:
            line = msg["addr"]
            pending = [request for queue in self.reads.values() for request in queue if request.line == line]
            if len(pending) != 1:
                self.fail(f"cycle {cycle}: READ of line 0x{line:x} matches {len(pending)} pending reads")
            self.read_tags[msg["tag"]] = pending[0]
            if msg["credited"]:
                self._reissue(cycle, pending[0])
        elif lane == "rsps":
            self.fail(f"cycle {cycle}: SNP_RSP, which the model does not cover")

    def _home_message(self, lane, msg):
        cycle = self.home.now
        if lane == "rspc":
            tag = msg[2]
            line = self.record_lines.get(tag)
            if line is None:
                self.fail(f"cycle {cycle}: COMP for record tag {tag:#x}, which sent no request")
            self._end(self._pending_write(line, cycle, "COMP"), cycle)
        elif lane == "rspa":
            op, tag = msg[1], msg[2]
            if op == RSPA_CRD_GRANT:
                self.credit_grants.append(cycle)
            elif op == RSPA_RETRY:
                if tag in self.read_tags:
                    request = self.read_tags[tag]
                elif tag in self.record_lines:
                    request = self._pending_write(self.record_lines[tag], cycle, "RETRY")
                else:
                    self.fail(f"cycle {cycle}: RETRY for tag {tag:#x}, which sent no request")
                if request.retry_cycle is not None and request.reissue_cycle is None:
                    self.fail(f"cycle {cycle}: second RETRY for {request} before its reissue")
                request.retry_cycle = cycle
                request.reissue_cycle = None
                self.retried.append(request)
            elif op == RSPA_ERROR:
                self.fail(f"cycle {cycle}: ERROR, which the model does not cover")
        elif lane == "snp":
            self.fail(f"cycle {cycle}: SNP_INV, which the model does not cover")

    def _reissue(self, cycle, request):
        """A credited request or CRD_RETURN against the oldest request retried before its credit grant."""
        if not self.credit_grants:
            self.fail(f"cycle {cycle}: credited request or CRD_RETURN with no CRD_GRANT sent")
        granted = self.credit_grants.popleft()
        seen = [each for each in self.retried if each.retry_cycle <= granted - RETRY_SETTLE]
        oldest = min(seen, key=lambda each: each.age) if seen else None
        if request is None:
            if oldest is not None:
                self.fail(f"cycle {cycle}: CRD_RETURN for the CRD_GRANT of cycle {granted} while {oldest} "
                          f"waited for its reissue")
            return
        if request not in self.retried:
            self.fail(f"cycle {cycle}: credited request for {request}, which waits for no reissue")
        if oldest is not None and oldest.age < request.age:
            self.fail(f"cycle {cycle}: {request} reissued for the CRD_GRANT of cycle {granted} ahead of "
                      f"older {oldest}, retried in cycle {oldest.retry_cycle}")
        self.retried.remove(request)
        request.reissue_cycle = cycle
        self.reissues.append(request)
        self.log.info("cycle %d: %s reissued for the CRD_GRANT of cycle %d", cycle, request, granted)

    # ========================================================================
    # Queries for tests
    # ========================================================================

    def request(self, kind, line):
        """The latest request of a kind to a line."""
        found = [request for request in self.requests if request.kind == kind and request.line == line]
        if not found:
            self.fail(f"no {kind} to line 0x{line:x} was accepted")
        return found[-1]

    # ========================================================================
    # End of test
    # ========================================================================

    def final_check(self):
        left = [request for request in self.requests if request.end is None]
        if left:
            self.fail(f"end: {len(left)} requests never ended, the first {left[0]}")
        if self.retried:
            self.fail(f"end: {self.retried[0]} never reissued")
        if self.credit_grants:
            self.fail(f"end: {len(self.credit_grants)} CRD_GRANT messages answered by no request")
        self.log.info("age hold: %d AWs, %d holds, longest AWREADY-low run outside a hold %d cycles",
                      self.count, len(self.holds), self.longest_stall)


# ============================================================================
# Home
# ============================================================================

class AgeHome(HomeNode):
    """Home that withholds chosen requests, COMPs and credit grants until the test lets them go.

    Lines are line addresses. Each choice applies to the next request of the
    line that is not credited.
    """

    def reset(self):
        super().reset()
        self.hold_next = getattr(self, "hold_next", set())
        self.retry_next = getattr(self, "retry_next", set())
        self.hold_comp_next = getattr(self, "hold_comp_next", set())
        self.held_requests = {}
        self.held_comps = {}
        self.owed_grants = 0
        self.record_lines = {}
        self.retries = []
        self.credit_grants = []
        self.credited = []

    def _capture(self, link, lane):
        msg = super()._capture(link, lane)
        if lane in ("reqw", "reqr") and msg["credited"]:
            self.credited.append((msg["cycle"], lane, msg["addr"]))
        return msg

    # Requests
    def _grant_request(self, msg, state):
        line, tag = msg["addr"], msg["tag"]
        self.record_lines[tag] = line
        if not msg["credited"] and line in self.retry_next:
            self.retry_next.discard(line)
            self._retry(tag)
        elif not msg["credited"] and line in self.hold_next:
            self.hold_next.discard(line)
            self.held_requests[line] = (msg, state)
        else:
            super()._grant_request(msg, state)

    def _process_reqr(self):
        inbox = self.inbox["reqr"]
        kept = deque()
        while inbox:
            msg = inbox.popleft()
            line = msg["addr"]
            if msg["op"] == REQ_READ and not msg["credited"] and line in self.retry_next | self.hold_next:
                self._consumed("reqr")
                if line in self.retry_next:
                    self.retry_next.discard(line)
                    self._retry(msg["tag"])
                else:
                    self.hold_next.discard(line)
                    self.held_requests[line] = (msg, None)
                continue
            kept.append(msg)
        inbox.extend(kept)
        super()._process_reqr()

    def holding(self, line):
        return line in self.held_requests

    def grant_held(self, line):
        msg, state = self.held_requests.pop(line)
        super()._grant_request(msg, state)

    def retry_held(self, line):
        msg, _ = self.held_requests.pop(line)
        self._retry(msg["tag"])

    # Credit grants
    def _retry(self, tag):
        self.stats["retries"] += 1
        self.owed_grants += 1
        self.post("rspa", self.latency(self.cfg.retry_latency), ("rspa", RSPA_RETRY, tag),
                  lambda: self.retries.append((self.now, tag)))

    def release_credit(self):
        if self.owed_grants <= 0:
            self.fail("credit grant released with no RETRY owed")
        self.owed_grants -= 1

        def sent():
            self.crd_tokens += 1
            self.credit_grants.append(self.now)

        self.post("rspa", 0, ("rspa", RSPA_CRD_GRANT, 0), sent)

    # Completions
    def post(self, lane, delay, msg, on_send=None):
        if lane == "rspc":
            line = self.record_lines.get(msg[2])
            if line in self.hold_comp_next:
                self.hold_comp_next.discard(line)
                self.held_comps[line] = (msg, on_send)
                return
        super().post(lane, delay, msg, on_send)

    def comp_held(self, line):
        return line in self.held_comps

    def release_comp(self, line):
        msg, on_send = self.held_comps.pop(line)
        super().post("rspc", 0, msg, on_send)

    def busy(self):
        return super().busy() or bool(self.held_requests or self.held_comps or self.owed_grants)
