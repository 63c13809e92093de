# ============================================================================
# tb_reissue_order.py : credited reissue order after retry
# ============================================================================

import cocotb

from age_hold import RETRY_SETTLE, AgeHome
from env import FIRE_AR, NODE_ID, Env, Pending
from home import (REQ_CRD_RETURN, REQ_GRANT_FULL, REQ_GRANT_PART, REQ_READ, RSPA_CRD_GRANT,
                  RSPA_RETRY, HomeConfig)
from refmodel import BURST_INCR, LINE_BYTES, RESP_OKAY
from tb_control import check, line_of, offset

BASE = 0x0000_7400_0000
PAGE = 0x1000
STREAM_BASE = 0x0000_7500_0000
STREAM_LINES = 16
STREAM_ID = 0x40
MAX_CYCLES = 60_000

# Cycles between a B and the next request of the case, so that freed records and trackers can
# be taken again
RECORD_SETTLE = 40

# AWs accepted before the first retried read
READ_AGE = 32

# Write and read pairs of equal age
EQUAL_AGE_PAIRS = 4

# Random variant
RANDOM_ROUNDS = 40
RANDOM_IDS = 6
RANDOM_RETRY_RATE = 0.7
RANDOM_BURST = 8
STREAM_WAIT = 100

# Spacing of the three credit grants after the first
CREDIT_SPACING = (0, 3, 8)


# ============================================================================
# Reissue order checker
# ============================================================================

class Request:
    __slots__ = ("kind", "age", "line", "tag", "what", "retry_cycle", "reissue_cycle")

    def __init__(self, kind, age, line, tag, what):
        self.kind = kind
        self.age = age
        self.line = line
        self.tag = tag
        self.what = what
        self.retry_cycle = None
        self.reissue_cycle = None

    @property
    def key(self):
        # Of equal ages the write goes first
        return (self.age, self.kind == "read")

    def __repr__(self):
        return f"{self.kind} of age {self.age} (tag {self.tag:#x}, line 0x{self.line:x}, {self.what})"


class Departure:
    __slots__ = ("cycle", "lane", "request")

    def __init__(self, cycle, lane, request):
        self.cycle = cycle
        self.lane = lane
        self.request = request

    def __repr__(self):
        what = f"credited {self.request}" if self.request else "CRD_RETURN"
        return f"{what} in cycle {self.cycle}"


class ReissueOrder:
    """Every credited request and CRD_RETURN of the run, judged by section 3.5 rule 6.

    The k-th answer to leave the bridge answers the k-th CRD_GRANT. It must be
    no younger than every request retried at least RETRY_SETTLE cycles before
    that CRD_GRANT and not yet reissued, and it leaves after the CRD_GRANT. A
    CRD_RETURN is allowed only when no such request waits. REQ.W and REQ.R are
    not ordered against each other, so the answers of the two lanes may be
    merged in any order that keeps the order of each lane, and the run passes
    when some merge meets the rule.

    Cycles are port cycles. A message the home drives at edge E is on its lane
    in cycle E, and one it samples at edge E left the bridge in cycle E-1.
    """

    def __init__(self, env, home, settle=RETRY_SETTLE):
        self.env = env
        self.ref = env.ref
        self.home = home
        self.log = env.log
        self.settle = settle
        self.read_ages = {}
        self.read_lines = {}
        self.records = {}
        self.retried = []
        self.waiting = set()
        self.credit_grants = []
        self.departures = {"reqw": [], "reqr": []}

        env.watchers.append(self._sample)
        home.tap(self._bridge_message, self._home_message)

    # AXI side
    def _sample(self):
        if self.env.fire & FIRE_AR:
            # An AW accepted in the same cycle counts as older
            txn = self.ref.reads[-1]
            self.read_ages[txn.index] = len(self.ref.writes)
            self.read_lines[txn.index] = [addr // LINE_BYTES for addr in txn.beats]

    # Requests
    def _write_request(self, msg):
        line = self.ref.requester(msg["addr"])
        if line is None:
            self.fail(msg["cycle"] - 1, f"grant request tag {msg['tag']:#x} for line 0x{msg['addr']:x} "
                      "with no write line pending")
        return Request("write", line.txn.index + 1, msg["addr"], msg["tag"], f"write#{line.txn.index}")

    def _read_request(self, msg):
        addr = msg["addr"]
        for txn in self.ref.reads:
            lines = self.read_lines.get(txn.index)
            if lines and addr in lines:
                lines.remove(addr)
                return Request("read", self.read_ages[txn.index], addr, msg["tag"], f"read#{txn.index}")
        self.fail(msg["cycle"] - 1, f"READ tag {msg['tag']:#x} for line 0x{addr:x} that no accepted read asks for")
        return None

    def _bridge_message(self, lane, msg):
        op = msg.get("op")
        cycle = msg["cycle"] - 1
        if lane == "reqw" and op in (REQ_GRANT_FULL, REQ_GRANT_PART) or lane == "reqr" and op == REQ_READ:
            tag = msg["tag"]
            if not msg["credited"]:
                self.records[tag] = (self._write_request(msg) if lane == "reqw" else self._read_request(msg))
                return
            request = self.records.get(tag)
            if request is None or request.line != msg["addr"] or request not in self.waiting:
                self.fail(cycle, f"credited request tag {tag:#x} for line 0x{msg['addr']:x}, which waits for "
                          "no reissue")
            self.waiting.discard(request)
            request.reissue_cycle = cycle
            self.departures[lane].append(Departure(cycle, lane, request))
            self.log.info("cycle %d: credited %s, retried in cycle %d", cycle, request, request.retry_cycle)
        elif lane == "reqw" and op == REQ_CRD_RETURN:
            self.departures[lane].append(Departure(cycle, lane, None))
            self.log.info("cycle %d: CRD_RETURN", cycle)

    def _home_message(self, lane, msg):
        if lane != "rspa":
            return
        cycle = self.home.now
        op, tag = msg[1], msg[2]
        if op == RSPA_CRD_GRANT:
            self.credit_grants.append(cycle)
        elif op == RSPA_RETRY:
            request = self.records.get(tag)
            if request is None or request.retry_cycle is not None:
                self.fail(cycle, f"RETRY for tag {tag:#x}, which has no request waiting for an answer")
            request.retry_cycle = cycle
            self.retried.append(request)
            self.waiting.add(request)

    def fail(self, cycle, message):
        message = f"reissue order: cycle {cycle}: {message}"
        self.log.error(message)
        raise AssertionError(message)

    # Judgement
    def _verdict(self, grant, departure, position, queued):
        """None when the departure may answer the CRD_GRANT, else the reason it may not."""
        if departure.cycle <= grant:
            return f"{departure} left before the CRD_GRANT of cycle {grant}"
        due = None
        for request in self.seen[grant]:
            if not queued(request, position):
                due = request
                break
        if due is None:
            return None
        if departure.request is None:
            return (f"{departure} answered the CRD_GRANT of cycle {grant} while {due}, retried in cycle "
                    f"{due.retry_cycle}, waited")
        if due.key < departure.request.key:
            return (f"{departure}, retried in cycle {departure.request.retry_cycle}, answered the CRD_GRANT of "
                    f"cycle {grant}, expected {due}, retried in cycle {due.retry_cycle}")
        return None

    def final_check(self):
        writes, reads = self.departures["reqw"], self.departures["reqr"]
        grants = self.credit_grants
        answers = len(writes) + len(reads)
        check(not self.waiting, f"end: {len(self.waiting)} retried requests never reissued, the first "
              f"{min(self.waiting, key=lambda each: each.key) if self.waiting else ''}")
        check(answers == len(grants), f"end: {len(grants)} CRD_GRANT messages and {answers} credited requests "
              "and CRD_RETURN")
        check(answers, "no credited request was seen, so the order was never checked")

        # Requests each CRD_GRANT must see, oldest first
        self.seen = {grant: sorted((request for request in self.retried
                                    if request.retry_cycle <= grant - self.settle),
                                   key=lambda each: each.key) for grant in grants}
        choices = sum(len(self.seen[grant]) > 1 for grant in grants)
        check(choices, "no CRD_GRANT had two retried requests to choose from, so the order was never tested")
        place = {}
        for lane in (writes, reads):
            for index, departure in enumerate(lane):
                if departure.request is not None:
                    place[departure.request] = (lane is writes, index)

        def queued(request, position):
            on_writes, index = place[request]
            return index < position[0 if on_writes else 1]

        # Merges of the two lanes, as the count taken from each
        reached = {(0, 0)}
        frontier = [(0, 0)]
        refusals = {}
        while frontier:
            position = frontier.pop()
            grant = grants[sum(position)] if sum(position) < len(grants) else None
            for lane, departures in enumerate((writes, reads)):
                if position[lane] >= len(departures) or grant is None:
                    continue
                reason = self._verdict(grant, departures[position[lane]], position, queued)
                if reason is not None:
                    refusals.setdefault(position, []).append(reason)
                    continue
                following = (position[0] + 1, position[1]) if lane == 0 else (position[0], position[1] + 1)
                if following not in reached:
                    reached.add(following)
                    frontier.append(following)
        if (len(writes), len(reads)) in reached:
            self.log.info("reissue order: %d credited requests and CRD_RETURN checked against %d credit grants, "
                          "%d with a choice of retried requests", answers, len(grants), choices)
            return

        # The merge that got furthest, the answers that fail it, and a count in cycle order
        stuck = max(refusals, key=lambda position: (sum(position), position))
        reasons = "; ".join(refusals[stuck])
        in_order = sorted(writes + reads, key=lambda each: each.cycle)
        late = 0
        for index, departure in enumerate(in_order):
            position = (sum(each.lane == "reqw" for each in in_order[:index]),
                        sum(each.lane == "reqr" for each in in_order[:index]))
            late += self._verdict(grants[index], departure, position, queued) is not None
        message = (f"reissue order: answer {sum(stuck) + 1} of {answers}, to the CRD_GRANT of cycle "
                   f"{grants[sum(stuck)]}, breaks section 3.5 rule 6: {reasons}. Taken in the order they "
                   f"left, {late} of {answers} answers fail the rule.")
        self.log.error(message)
        raise AssertionError(message)


# ============================================================================
# Home
# ============================================================================

class ReissueHome(AgeHome):
    """Age test home that also answers held reads and sends a credit grant only after its RETRY."""

    def reset(self):
        super().reset()
        self.released = 0

    def answer_read(self, line):
        msg, _ = self.held_requests.pop(line)
        state = self.line(line)
        state.reads.append((self.link, msg))
        self.read_log.append(self._read_entry(self.link, line, msg["tag"], state))
        self._serve_line(line, state)

    def releasable(self):
        return len(self.retries) - self.released

    def release_credit(self):
        if self.releasable() <= 0:
            self.fail("credit grant released ahead of its RETRY")
        self.released += 1
        super().release_credit()


# ============================================================================
# Setup
# ============================================================================

async def reissue_test(dut, config):
    env = Env(dut, cocotb.RANDOM_SEED, config, writer="raw", max_cycles=MAX_CYCLES)
    home = ReissueHome(dut, env.ref, config, env.seed, NODE_ID, bool(env.merge_en), env.log)
    home.trace = env.trace
    env.home = home
    checker = ReissueOrder(env, home)
    await env.start()
    await env.until(lambda: int(dut.bridge_link_active.value), 50)

    # Retried requests may wait far longer than a timeout
    await env.apb.write(offset("TIMEOUT"), 0)
    return env, home, checker


def write_lines(env, addr, lines, awid, relaxed=False):
    """One INCR write of whole lines, every strobe set."""
    length = lines - 1
    return env.raw_write(awid, addr, length, 6, BURST_INCR, env.beats_for(addr, length, 6, BURST_INCR),
                         user=int(relaxed))


async def accepted(env, count, limit=200):
    await env.until(lambda: len(env.ref.writes) >= count, limit)


async def retry_youngest_first(env, home, retried):
    """RETRY the held requests youngest first, two and one cycles apart; the cycle of the last."""
    for addr, gap in zip(reversed(retried), (2, 1, 0)):
        home.retry_held(line_of(addr))
        await env.wait_cycles(gap)
    last = env.cycle
    await env.wait_cycles(1)
    return last


async def credit_burst(env, home, spacing):
    start = env.cycle
    for gap in spacing:
        await env.wait_cycles(start + gap - env.cycle)
        home.release_credit()


async def end_test(env, checker, events):
    for event in events:
        if isinstance(event, Pending):
            resp = await event.wait()
            check(resp == RESP_OKAY, f"BRESP {resp}")
        else:
            await event.wait()
            check(int(event.data.resp) == RESP_OKAY, f"RRESP {int(event.data.resp)}")
    await env.drain()
    checker.final_check()
    await env.finish()


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def test_reissue_order_writes(dut):
    # Rule tested: section 3.5 rule 6, credited reissues leave oldest first while fresh
    # GRANT_FULL requests of two 16-line bursts fill REQ.W
    config = HomeConfig(grant_latency=(4, 12), comp_latency=(4, 12), retry_latency=(0, 0))
    env, home, checker = await reissue_test(dut, config)
    events = []

    def write(index, hold):
        addr = BASE + index * PAGE
        if hold:
            home.hold_next.add(line_of(addr))
        event = write_lines(env, addr, 1, index, relaxed=True)
        events.append(event)
        return addr, event

    # Ages 1 to 4, three of them held for a while, so that ages 5 to 7 take records out of age order
    early = [write(index, index != 2) for index in range(4)]
    await accepted(env, 4)
    await early[2][1].wait()
    await env.until(lambda: all(home.holding(line_of(addr)) for addr, _ in early if addr != early[2][0]), 200)
    await env.wait_cycles(RECORD_SETTLE)
    retried = [write(4, True)[0]]
    await accepted(env, 5)
    for addr, _ in early[:2]:
        home.grant_held(line_of(addr))
    for _, event in early[:2]:
        await event.wait()
    await env.wait_cycles(RECORD_SETTLE)
    for index in (5, 6):
        retried.append(write(index, True)[0])
        await accepted(env, index + 1)
    home.grant_held(line_of(early[3][0]))
    await env.until(lambda: all(home.holding(line_of(addr)) for addr in retried), 200)

    # RETRY for ages 7, 6 and 5, two cycles and then one apart
    last_retry = await retry_youngest_first(env, home, retried)
    env.log.info("RETRY for ages 7, 6 and 5 up to cycle %d, record tags of ages 5, 6 and 7: %s", last_retry,
                 [hex(request.tag) for request in sorted(checker.retried, key=lambda each: each.key)])

    # Two 16-line bursts on another ID, and three credit grants from the cycle of their AWs
    await env.wait_cycles(last_retry + RETRY_SETTLE - 1 - env.cycle)
    writes = len(env.ref.writes)
    for index in range(2):
        events.append(write_lines(env, STREAM_BASE + index * STREAM_LINES * LINE_BYTES, STREAM_LINES, STREAM_ID))
    await env.until(lambda: len(env.ref.writes) > writes, 50)
    await credit_burst(env, home, CREDIT_SPACING)
    await end_test(env, checker, events)


@cocotb.test()
async def test_reissue_order_reads(dut):
    # Rule tested: section 3.5 rule 6, credited READs leave oldest first while fresh READs of
    # two 16-line bursts fill REQ.R
    config = HomeConfig(grant_latency=(4, 12), read_latency=(4, 12), comp_latency=(4, 12),
                        retry_latency=(0, 0))
    env, home, checker = await reissue_test(dut, config)
    events = []

    async def aw(index):
        count = len(env.ref.writes) + 1
        events.append(write_lines(env, BASE + index * PAGE, 1, index % 8, relaxed=True))
        await accepted(env, count)

    def read(index, hold):
        addr = BASE + (0x100 + index) * PAGE
        if hold:
            home.hold_next.add(line_of(addr))
        event = env.read_nowait(addr, LINE_BYTES, arid=index)
        events.append(event)
        return addr, event

    async def read_accepted(count):
        await env.until(lambda: len(env.ref.reads) >= count, 200)

    # Reads of age 31, three of them held for a while, so that the retried reads take trackers out
    # of age order
    for index in range(READ_AGE - 1):
        await aw(index)
    early = [read(index, index != 2) for index in range(4)]
    await read_accepted(4)
    await early[2][1].wait()
    await env.until(lambda: all(home.holding(line_of(addr)) for addr, _ in early if addr != early[2][0]), 200)
    await env.wait_cycles(RECORD_SETTLE)

    # Reads of ages 32, 33 and 34, each behind one more AW, held at the home
    retried = []
    for index in range(3):
        await aw(READ_AGE + index)
        retried.append(read(4 + index, True)[0])
        await read_accepted(5 + index)
        if index == 0:
            for addr, _ in early[:2]:
                home.answer_read(line_of(addr))
            for _, event in early[:2]:
                await event.wait()
            await env.wait_cycles(RECORD_SETTLE)
    home.answer_read(line_of(early[3][0]))
    await env.until(lambda: all(home.holding(line_of(addr)) for addr in retried), 200)

    # RETRY for the youngest first, as for the writes
    last_retry = await retry_youngest_first(env, home, retried)
    env.log.info("RETRY up to cycle %d, read tags of ages %d to %d: %s", last_retry, READ_AGE, READ_AGE + 2,
                 [hex(request.tag) for request in sorted(checker.retried, key=lambda each: each.key)])

    # Two 16-line reads on another ID, and three credit grants from the cycle of their ARs
    await env.wait_cycles(last_retry + RETRY_SETTLE - 1 - env.cycle)
    reads = len(env.ref.reads)
    for index in range(2):
        events.append(env.read_nowait(STREAM_BASE + index * STREAM_LINES * LINE_BYTES,
                                      STREAM_LINES * LINE_BYTES, arid=STREAM_ID))
    await env.until(lambda: len(env.ref.reads) > reads, 50)
    await credit_burst(env, home, CREDIT_SPACING)
    await end_test(env, checker, events)


@cocotb.test()
async def test_reissue_order_equal_ages(dut):
    # Rule tested: section 3.7, of retried requests with equal ages the write is reissued first.
    # The read is retried first, and one credit grant is sent at a time.
    config = HomeConfig(grant_latency=(4, 12), read_latency=(4, 12), comp_latency=(4, 12),
                        retry_latency=(0, 0))
    env, home, checker = await reissue_test(dut, config)
    events = []
    for pair in range(EQUAL_AGE_PAIRS):
        write_addr = BASE + (0x180 + 2 * pair) * PAGE
        read_addr = write_addr + PAGE
        home.hold_next.update((line_of(write_addr), line_of(read_addr)))
        count, reads = len(env.ref.writes) + 1, len(env.ref.reads) + 1
        # Relaxed, so that the read does not wait for it at the gate
        events.append(write_lines(env, write_addr, 1, pair, relaxed=True))
        await accepted(env, count)
        events.append(env.read_nowait(read_addr, LINE_BYTES, arid=pair))
        await env.until(lambda: len(env.ref.reads) >= reads, 200)
        check(len(env.ref.writes) == count, "an AW was accepted between the write and the read")
        await env.until(lambda: home.holding(line_of(write_addr)) and home.holding(line_of(read_addr)), 200)

        home.retry_held(line_of(read_addr))
        await env.wait_cycles(1 + pair % 3)
        home.retry_held(line_of(write_addr))
        await env.wait_cycles(RETRY_SETTLE + 4)
        for _ in range(2):
            done = len(checker.departures["reqw"]) + len(checker.departures["reqr"])
            home.release_credit()
            await env.until(lambda: len(checker.departures["reqw"]) + len(checker.departures["reqr"]) > done, 200)
            await env.wait_cycles(8)
    await end_test(env, checker, events)


@cocotb.test()
async def test_reissue_order_random(dut):
    # Rule tested: section 3.5 rule 6 over random one-line writes and reads, each retried at
    # random. Each round ends with 16-line bursts on both request lanes and a burst of credit
    # grants while they stream.
    config = HomeConfig(grant_latency=(4, 30), read_latency=(4, 30), comp_latency=(4, 20),
                        retry_latency=(0, 4))
    env, home, checker = await reissue_test(dut, config)
    rng = env.rng
    events = []
    page = 0x200

    def transfer(lines, read, awid, retry=False):
        nonlocal page
        addr = BASE + page * PAGE
        page += 1
        if retry:
            home.retry_next.add(line_of(addr))
        if read:
            events.append(env.read_nowait(addr, lines * LINE_BYTES, arid=awid))
        else:
            events.append(write_lines(env, addr, lines, awid, relaxed=rng.random() < 0.5))

    for _ in range(RANDOM_ROUNDS):
        # One-line transfers of several ages, most of them retried
        for _ in range(rng.randint(3, 8)):
            transfer(1, rng.random() < 0.4, rng.randrange(RANDOM_IDS), rng.random() < RANDOM_RETRY_RATE)
            await env.wait_cycles(rng.randint(0, 3))
        await env.wait_cycles(rng.randint(RETRY_SETTLE + 8, 60))

        # Bursts on both lanes, then the credit grants of every RETRY so far. Lines waiting
        # behind a retried strict line can hold every write tracker, so the wait for the
        # first burst is cut short.
        writes = len(env.ref.writes)
        for _ in range(rng.randint(1, 2)):
            transfer(STREAM_LINES, False, STREAM_ID)
        for _ in range(rng.randint(0, 2)):
            transfer(STREAM_LINES, True, STREAM_ID)
        for _ in range(STREAM_WAIT):
            if len(env.ref.writes) > writes:
                break
            await env.wait_cycles(1)
        await env.wait_cycles(rng.randint(0, 8))
        count = min(home.releasable(), RANDOM_BURST)
        await credit_burst(env, home, sorted(rng.randint(0, 12) for _ in range(count)))

    async def release_rest():
        while True:
            await env.wait_cycles(20)
            for _ in range(home.releasable()):
                home.release_credit()
                await env.wait_cycles(1)

    cocotb.start_soon(release_rest())
    await end_test(env, checker, events)
