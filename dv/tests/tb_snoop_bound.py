# ============================================================================
# tb_snoop_bound.py : snoop answer time with every SNP credit in use
# ============================================================================

import heapq
from collections import deque

import cocotb

from env import NODE_ID, Env
from home import (CRD_BITS, HELD, REQ_GRANT_FULL, REQ_GRANT_PART, RSPA_GRANT, SNP_CANCELLED, SNP_RELEASED,
                  VALID_BITS, HomeConfig, HomeNode)
from refmodel import BURST_INCR, LINE_BYTES, RESP_OKAY
from tb_control import check, line_of, offset

BASE = 0x0000_7800_0000
PAGE = 0x1000
STRICT_ID = 1
RELAXED_ID = 2
MAX_CYCLES = 60_000

# From SNP arrival to SNP_RSP while DAT.O and RSP.S have credits
SNOOP_BOUND = 16

# Credits the home advertises on DAT.O and RSP.S, returned in the cycle after each message
WIDE_CREDITS = 16

# SNP credits of the bridge, each returned with a SNP_RSP (section 3.2)
SNP_CREDITS = 8

# The case needs snoops that arrive while every other SNP credit is in use
QUEUED_AHEAD = SNP_CREDITS - 1

# Strict writes granted together behind the held head, cycles the head is held, and cycles
# from a snoop of the first of those writes to the head's grant, one round each
DIRECTED_LINES = 24
DIRECTED_HOLD = 300
DIRECTED_DELAYS = range(1, 13)

RANDOM_ROUNDS = 10
RANDOM_LINES = (20, 24)
RANDOM_HOLD = (200, 400)
RANDOM_DELAY = (1, 12)
RANDOM_RELAXED = (1, 2, 8, 16)
RANDOM_PARTIAL = (0.0, 0.0, 0.3)


# ============================================================================
# Home
# ============================================================================

class StormHome(HomeNode):
    """Home that keeps every SNP credit in use on lines granted to the bridge.

    The head line of a round is held at the home. The lines behind it are
    granted together once each has asked, and then with the configured latency
    after each CANCELLED. A snoop is sent for a granted line as soon as a SNP
    credit is free, in line order or at random.
    """

    def reset(self):
        super().reset()
        self.storm = False
        self.random_pick = False
        self.names = getattr(self, "names", {})
        self.head = None
        self.turn = -1
        self.grant_lines = {}
        self.trigger = None
        self.due = None
        self.released = None
        self.urgent = None

    def place(self, line):
        return self.names[line][0] if line in self.names else len(self.names)

    def hold(self, line):
        self.head = line
        self.cfg.slow_lines[line] = HELD

    def release(self, line):
        self.cfg.slow_lines.pop(line, None)
        return self._release_grants(lambda grant: self.grant_lines.get(grant) == line)

    def _send(self, link, lane, delay, msg, on_send=None):
        if lane == "rspa" and msg[1] == RSPA_GRANT and self.urgent == msg[2]:
            # The head's grant goes ahead of every other RSP.A message, so that it leaves exactly
            # when the test lets it go
            self.urgent = None
            heapq.heappush(link.outbox[lane], (0, -1, msg, on_send))
            return
        super()._send(link, lane, delay, msg, on_send)

    def _new_grant(self, link, msg, state):
        grant = super()._new_grant(link, msg, state)
        self.grant_lines[grant] = msg["addr"]
        return grant

    def _grant_request(self, msg, state):
        batched = msg["addr"] in self.cfg.batch_lines
        super()._grant_request(msg, state)
        if batched and not self.batch:
            # Only the first request of each line is batched
            self.cfg.batch_lines = set()

    def release_after_snoop(self, line, delay):
        """Let the head's grant leave `delay` cycles after the next snoop of `line` leaves."""
        self.trigger = (line, delay, self.now)
        self.released = None

    def _phantoms(self):
        super()._phantoms()
        if self.trigger is not None:
            line, delay, armed = self.trigger
            state = self.lines.get(line)
            snoop = state.snoop if state is not None else None
            if snoop is not None and snoop.sent_cycle is not None and snoop.sent_cycle > armed:
                # The snoop may be answered before the grant is due
                self.trigger = None
                self.due = (snoop.sent_cycle + delay, snoop.sent_cycle)
        if self.due is not None and self.now >= self.due[0]:
            self.urgent = self.lines[self.head].grant.tag
            self.released = (self.release(self.head), self.due[1])
            self.due = None
            self._issue_grants()
        if not self.storm:
            return
        link = self.link
        while link.credits["snp"] > len(link.outbox["snp"]):
            granted = [addr for addr, state in self._granted_lines() if not state.grant.released_wait]
            if not granted:
                return
            if self.random_pick:
                addr = self.rng.choice(granted)
            else:
                # Line order, from the line after the last one snooped
                order = sorted(granted, key=self.place)
                later = [addr for addr in order if self.place(addr) > self.turn]
                addr = (later or order)[0]
                self.turn = self.place(addr)
            self._snoop(addr, self.lines[addr].grant, "test")


# ============================================================================
# Bound checker
# ============================================================================

# Lanes whose credits the bound depends on
BOUND_LANES = ("dato", "rsps")


class CreditCounters:
    """DAT.O and RSP.S counters of section 3.2 at the start of each cycle, rebuilt from port events.

    At the start of cycle c the DAT.O counter holds the credits returned up to
    cycle c-2 less the COMMIT messages sent up to cycle c+2, and the RSP.S
    counter the credits returned up to c-2 less the SNP_RSP messages sent up
    to c. The COMMIT term looks ahead, so the counters are built after the run.
    """

    def __init__(self, returns, sent):
        events = [cycle for lane in BOUND_LANES for table in (returns, sent) for cycle in table[lane]]
        self.size = max(events, default=0) + 8
        self.returned = {lane: self._running(returns[lane]) for lane in BOUND_LANES}
        self.sent = {lane: self._running(sent[lane]) for lane in BOUND_LANES}
        self.commits = sent["dato"]
        self.answers = sent["rsps"]
        lacking = [int(self.dato(cycle) <= 0 or self.rsps(cycle) <= 0) for cycle in range(self.size)]
        self.lacking = self._running_counts(lacking)

    def _running(self, cycles):
        counts = [0] * self.size
        for cycle in cycles:
            counts[cycle] += 1
        return self._running_counts(counts)

    @staticmethod
    def _running_counts(counts):
        total = 0
        running = []
        for count in counts:
            total += count
            running.append(total)
        return running

    def _upto(self, table, cycle):
        if cycle < 0:
            return 0
        return table[min(cycle, self.size - 1)]

    def dato(self, cycle):
        return self._upto(self.returned["dato"], cycle - 2) - self._upto(self.sent["dato"], cycle + 2)

    def rsps(self, cycle):
        return self._upto(self.returned["rsps"], cycle - 2) - self._upto(self.sent["rsps"], cycle)

    def lacks(self, first, end):
        """True when a counter is zero at the start of some cycle from first to end-1."""
        if end <= first:
            return False
        return self._upto(self.lacking, end - 1) - self._upto(self.lacking, first - 1) > 0

    def spend_faults(self):
        """Messages whose credit was spent while its counter was zero.

        A COMMIT on DAT.O in cycle m spent its credit in cycle m-3, and a
        SNP_RSP on RSP.S in cycle a in cycle a-1.
        """
        faults = [f"COMMIT in cycle {cycle} with a DAT.O counter of {self.dato(cycle - 3)} at the start of "
                  f"cycle {cycle - 3}" for cycle in self.commits if self.dato(cycle - 3) <= 0]
        faults += [f"SNP_RSP in cycle {cycle} with an RSP.S counter of {self.rsps(cycle - 1)} at the start of "
                   f"cycle {cycle - 1}" for cycle in self.answers if self.rsps(cycle - 1) <= 0]
        return faults


class Snoop:
    __slots__ = ("stag", "line", "arrival", "ahead", "answer", "status", "commit")

    def __init__(self, stag, line, arrival, ahead):
        self.stag = stag
        self.line = line
        self.arrival = arrival
        self.ahead = ahead
        self.answer = None
        self.status = None
        self.commit = None


class SnoopBound:
    """Every snoop of the run against the bound of section 6.

    Cycles are port cycles. A SNP_INV the home drives at edge E arrives in
    cycle E, and a SNP_RSP it samples at edge E left the bridge in cycle E-1.
    The bound covers a snoop when the DAT.O and RSP.S counters of section 3.2
    are above zero at the start of every cycle from its arrival to the cycle
    before its SNP_RSP.
    """

    def __init__(self, env, home, names):
        self.env = env
        self.home = home
        self.log = env.log
        self.names = names
        self.open = {}
        self.snoops = []
        self.violations = []
        self.returns = {lane: [] for lane in BOUND_LANES}
        self.sent = {lane: [] for lane in BOUND_LANES}
        self.commits = {}
        self.grants = {}
        self.record_lines = {}

        env.watchers.append(self._sample)
        home.tap(self._bridge_message, self._home_message)

    def name(self, line):
        label = self.names.get(line)
        return f"line 0x{line:x} ({label[1]})" if label else f"line 0x{line:x}"

    def _sample(self):
        # Credit returns the home drove in the previous cycle
        cycle = self.env.cycle - 1
        for lane in BOUND_LANES:
            if int(getattr(self.env.dut, lane + "_crd").value):
                self.returns[lane].append(cycle)

    def _home_message(self, lane, msg):
        cycle = self.home.now
        if lane == "snp":
            _, stag, line = msg
            if stag in self.open:
                raise AssertionError(f"cycle {cycle}: snoop tag {stag} reused before its answer")
            if len(self.open) >= SNP_CREDITS:
                raise AssertionError(f"cycle {cycle}: SNP_INV tag {stag} arrived with {len(self.open)} snoops "
                                     f"unanswered, more than the {SNP_CREDITS} SNP credits allow")
            snoop = Snoop(stag, line, cycle, len(self.open))
            self.open[stag] = snoop
            self.snoops.append(snoop)
        elif lane == "rspa" and msg[1] == RSPA_GRANT:
            line = self.record_lines.get(msg[2])
            self.grants.setdefault(line, []).append(cycle)

    def _bridge_message(self, lane, msg):
        cycle = msg["cycle"] - 1
        if lane == "reqw" and msg["op"] in (REQ_GRANT_FULL, REQ_GRANT_PART):
            self.record_lines[msg["tag"]] = msg["addr"]
        elif lane == "dato":
            self.sent["dato"].append(cycle)
            self.commits.setdefault(msg["addr"], []).append(cycle)
        elif lane == "rsps":
            self.sent["rsps"].append(cycle)
            snoop = self.open.pop(msg["stag"], None)
            if snoop is None:
                raise AssertionError(f"cycle {cycle}: SNP_RSP for snoop tag {msg['stag']}, which is not open")
            snoop.answer = cycle
            snoop.status = msg["status"]
            commits = [each for each in self.commits.get(snoop.line, ()) if snoop.arrival <= each <= cycle]
            snoop.commit = commits[-1] if commits else None
            wait = cycle - snoop.arrival
            if wait > SNOOP_BOUND:
                self._violation(snoop, wait)

    def _violation(self, snoop, wait):
        status = "CANCELLED" if snoop.status == SNP_CANCELLED else "RELEASED"
        commit = f", COMMIT of the line in cycle {snoop.commit}" if snoop.commit is not None else ""
        head = self.home.head
        heads = ""
        if head is not None:
            grants = [each for each in self.grants.get(head, ()) if each <= snoop.answer]
            if grants:
                heads = f", head GRANT in cycle {grants[-1]}"
        message = (f"snoop bound: SNP_INV tag {snoop.stag} for {self.name(snoop.line)} arrived in cycle "
                   f"{snoop.arrival} with {snoop.ahead} snoops unanswered ahead of it, SNP_RSP {status} in cycle "
                   f"{snoop.answer}, {wait} cycles against the bound of {SNOOP_BOUND}{heads}{commit}")
        self.log.error(message)
        self.violations.append((wait, message))

    def final_check(self):
        check(not self.open, f"end: {len(self.open)} snoops never answered")
        check(self.snoops, "no snoop was sent, so the bound was never checked")
        counters = CreditCounters(self.returns, self.sent)
        faults = counters.spend_faults()
        check(not faults, f"{len(faults)} messages sent without a credit by the counters of section 3.2, the "
              f"first: {faults[0] if faults else ''}")
        windows = [snoop for snoop in self.snoops if counters.lacks(snoop.arrival, snoop.answer)]
        check(not windows, f"{len(windows)} snoops waited while the DAT.O or RSP.S counter was zero, where the "
              f"bound does not apply, the first arrived in cycle {windows[0].arrival if windows else 0}")
        forced = [snoop for snoop in self.snoops
                  if snoop.status == SNP_RELEASED and snoop.commit is not None and snoop.ahead >= QUEUED_AHEAD]
        worst = max(snoop.answer - snoop.arrival for snoop in self.snoops)
        self.log.info("snoop bound: %d snoops, %d CANCELLED, %d RELEASED after a COMMIT of their line with %d or "
                      "more snoops ahead, longest %d cycles", len(self.snoops),
                      sum(snoop.status == SNP_CANCELLED for snoop in self.snoops), len(forced), QUEUED_AHEAD, worst)
        if self.violations:
            first = self.violations[0][1]
            raise AssertionError(f"{len(self.violations)} of {len(self.snoops)} snoops answered later than "
                                 f"{SNOOP_BOUND} cycles after arrival, longest {worst}, the first: {first}")
        check(forced, f"no snoop that arrived with {QUEUED_AHEAD} or more snoops ahead was answered RELEASED "
              "after a COMMIT of its line, so the case was not reached")


# ============================================================================
# Setup and rounds
# ============================================================================

async def bound_test(dut, config):
    env = Env(dut, cocotb.RANDOM_SEED, config, writer="raw", max_cycles=MAX_CYCLES)
    home = StormHome(dut, env.ref, config, env.seed, NODE_ID, bool(env.merge_en), env.log)
    home.trace = env.trace
    home.link.depth = {"dato": WIDE_CREDITS, "rsps": WIDE_CREDITS}
    env.home = home
    checker = SnoopBound(env, home, home.names)
    await env.start()
    await env.until(lambda: int(dut.bridge_link_active.value), 50)

    # Lines wait far longer than usual while the head is held
    await env.apb.write(offset("TIMEOUT"), 0)
    return env, home, checker


def one_line(env, addr, awid, relaxed=False, partial=False):
    strobes = (lambda index, lanes: env.rng.getrandbits(64) | 1) if partial else None
    beats = env.beats_for(addr, 0, 6, BURST_INCR, strobes=strobes)
    return env.raw_write(awid, addr, 0, 6, BURST_INCR, beats, user=int(relaxed))


async def storm_round(env, home, first_page, strict_lines, relaxed_lines, hold, delay, shuffle=False,
                      partial=0.0):
    """A held strict head, strict lines granted together behind it, then relaxed ones.

    The head's grant leaves `delay` cycles after a snoop of the line behind it.
    A share `partial` of the lines behind the head have random strobes.
    """
    head = line_of(BASE + first_page * PAGE)
    lines = [line_of(BASE + (first_page + index) * PAGE) for index in range(1 + strict_lines + relaxed_lines)]
    home.names.clear()
    for index, line in enumerate(lines):
        if index == 0:
            label = "H"
        elif index <= strict_lines:
            label = f"X{index}"
        else:
            label = f"relaxed {index - strict_lines}"
        home.names[line] = (index, label)
    home.hold(head)
    home.cfg.batch_lines = set(lines[1:1 + strict_lines])
    home.batch = {}
    home.turn = -1
    home.random_pick = shuffle
    home.storm = True

    events = []
    for index, line in enumerate(lines):
        relaxed = index > strict_lines
        events.append(one_line(env, line * LINE_BYTES, RELAXED_ID if relaxed else STRICT_ID, relaxed,
                               index > 0 and env.rng.random() < partial))
    await env.until(lambda: home.cfg.batch_lines == set(), 400)

    # The head stays held while the snoops cancel the lines behind it
    await env.wait_cycles(hold)
    home.release_after_snoop(lines[1], delay)
    await env.until(lambda: home.released is not None, 400)
    count, snooped = home.released
    check(count == 1, f"head line 0x{head:x} was not held at the home")
    env.log.info("head %s released %d cycles after the SNP_INV of %s in cycle %d", home.names[head][1], delay,
                 home.names[lines[1]][1], snooped)
    for event in events:
        resp = await event.wait()
        check(resp == RESP_OKAY, f"BRESP {resp}")
    home.storm = False


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def test_snoop_bound_full_fifo(dut):
    # Rule tested: section 6, from SNP arrival to SNP_RSP takes at most 16 cycles while DAT.O and
    # RSP.S have credits, with every SNP credit in use and snoops answered by forced commits. The
    # head's grant follows a snoop of the line behind it by 1 to 12 cycles.
    config = HomeConfig(grant_latency=(2, 8), comp_latency=(4, 12))
    env, home, checker = await bound_test(dut, config)
    page = 0
    for delay in DIRECTED_DELAYS:
        await storm_round(env, home, page, DIRECTED_LINES, 1, DIRECTED_HOLD, delay)
        page += DIRECTED_LINES + 2
    await env.drain()
    checker.final_check()
    await env.finish()


@cocotb.test()
async def test_snoop_bound_random(dut):
    # Rule tested: section 6 as above, over rounds of random length, head hold, head grant delay,
    # snoop order, relaxed lines and partial lines
    config = HomeConfig(grant_latency=(2, 8), comp_latency=(4, 12))
    env, home, checker = await bound_test(dut, config)
    rng = env.rng
    page = 0
    for _ in range(RANDOM_ROUNDS):
        strict_lines = rng.randint(*RANDOM_LINES)
        relaxed_lines = rng.choice(RANDOM_RELAXED)
        await storm_round(env, home, page, strict_lines, relaxed_lines, rng.randint(*RANDOM_HOLD),
                          rng.randint(*RANDOM_DELAY), shuffle=rng.random() < 0.5,
                          partial=rng.choice(RANDOM_PARTIAL))
        page += 1 + strict_lines + relaxed_lines
    await env.drain()
    checker.final_check()
    await env.finish()


# ============================================================================
# Snoops after a lack of RSP.S or DAT.O credits
# ============================================================================

# Credits the home advertises on REQ.W, REQ.R, RSP.S and DAT.O
LACK_CREDITS = 16

# Directed case: the head is held while strict lines behind it are snooped, and the home frees
# no RSP.S place from edge 108 to edge 175
LACK_LINES = 60
LACK_IDS = (2, 3, 4, 5)
LACK_START = 108
LACK_END = 176
LACK_HEAD_RELEASE = 600

# Random case: rounds of a held head with strict and relaxed lines behind it, and credit gaps
# on RSP.S, DAT.O or both at random spacing
GAP_ROUNDS = 6
GAP_STRICT = (12, 40)
GAP_RELAXED = (0, 12)
GAP_HOLD = (80, 300)
GAP_SPACING = (20, 160)
GAP_LENGTH = (4, 70)
GAP_LANES = (("rsps",), ("dato",), ("rsps", "dato"))

# Scarce case: two DAT.O credits, each returned in the cycle after its COMMIT, so the port
# ledger stays above zero while forced commits queue and the section 3.2 counter reaches zero
SCARCE_DATO = 2
SCARCE_ROUNDS = 4
SCARCE_STRICT = 16
SCARCE_RELAXED = 16
SCARCE_HOLD = 150


class LackHome(StormHome):
    """Storm home that frees no RSP.S or DAT.O place while a credit gap is open.

    A gap is (first edge, end edge, lanes). The directed test sets one gap, and
    the random test gives `next_gap`, which draws the next gap once the last
    has ended.
    """

    def reset(self):
        super().reset()
        self.gap = (0, 0, ())
        self.next_gap = None
        self.gap_log = getattr(self, "gap_log", [])

    def _starved(self, link, lane):
        if self.next_gap is not None and self.now >= self.gap[1]:
            self.gap = self.next_gap(self.now)
            self.gap_log.append(self.gap)
        first, end, lanes = self.gap
        return lane in lanes and first <= self.now < end


class LackBound(SnoopBound):
    """Section 6 bound for every snoop that the credit condition covers, and the SNP credit rule of
    section 3.2.

    A snoop is exempt from the bound when the DAT.O or RSP.S counter of
    section 3.2 is zero at the start of a cycle from its arrival to the cycle
    before its answer. The port ledger (credits returned less messages sent at
    the end of a cycle) is kept only to show which snoops it would not exempt.
    The SNP credit pulses never pass RX_CREDITS plus the SNP_RSP messages
    sent, so no more than RX_CREDITS snoops are ever unanswered. Once the
    initial credits are out and every SNP_RSP so far has its credit back, each
    pulse comes in the cycle of its SNP_RSP.
    """

    def __init__(self, env, home, names):
        super().__init__(env, home, names)
        self.dut = env.dut
        self.ledger_lacks = []
        self.credit_pulses = 0
        self.answers = 0
        self.most_open = 0
        self.late = []
        self.credit_faults = []
        self.pairing_faults = []
        self.paired = None
        self.open_faults = []

    def _sample(self):
        super()._sample()

        # Port ledger at the end of the previous cycle, less the messages sent in it that the
        # home samples in this step
        cycle = self.env.cycle - 1
        given = self.home.link.given
        valid = int(self.dut.bridge_valid.value)
        if any(given[lane] - bool(valid & VALID_BITS[lane]) <= 0 for lane in BOUND_LANES):
            self.ledger_lacks.append(cycle)
        answer = bool(valid & VALID_BITS["rsps"])
        pulse = bool(int(self.dut.bridge_crd.value) & CRD_BITS["snp"])
        self.answers += answer
        self.credit_pulses += pulse
        if self.credit_pulses > SNP_CREDITS + self.answers:
            self.credit_faults.append(
                f"SNP credit pulse in cycle {cycle} is credit {self.credit_pulses}, but only "
                f"{self.answers} SNP_RSP messages had been sent after the {SNP_CREDITS} initial credits")
        elif self.paired is not None and pulse != answer:
            seen = "SNP_RSP without a SNP credit pulse" if answer else "SNP credit pulse without a SNP_RSP"
            self.pairing_faults.append(f"cycle {cycle}: {seen} after the initial credits were out")
        if self.paired is None and self.credit_pulses == SNP_CREDITS + self.answers:
            self.paired = cycle

    def _home_message(self, lane, msg):
        super()._home_message(lane, msg)
        if lane == "snp":
            self.most_open = max(self.most_open, len(self.open))
            if len(self.open) > SNP_CREDITS:
                self.open_faults.append(f"cycle {self.home.now}: {len(self.open)} snoops unanswered, more than the "
                                        f"{SNP_CREDITS} SNP credits")

    def _violation(self, snoop, wait):
        # Judged at the end, once every lack of credits is known
        self.late.append(snoop)

    def _report(self, snoop):
        status = "CANCELLED" if snoop.status == SNP_CANCELLED else "RELEASED"
        commit = f", COMMIT of the line in cycle {snoop.commit}" if snoop.commit is not None else ""
        return (f"SNP_INV tag {snoop.stag} for {self.name(snoop.line)} arrived in cycle {snoop.arrival} with "
                f"{snoop.ahead} snoops unanswered ahead of it, SNP_RSP {status} in cycle {snoop.answer}, "
                f"{snoop.answer - snoop.arrival} cycles against the bound of {SNOOP_BOUND}{commit}")

    def final_check(self, forced_needed, ledger_reach=False, cancelled_needed=True):
        check(not self.open, f"end: {len(self.open)} snoops never answered")
        check(self.snoops, "no snoop was sent, so the bound was never checked")
        counters = CreditCounters(self.returns, self.sent)
        exempt = []
        covered = []
        for snoop in self.snoops:
            window_end = min(snoop.answer, snoop.arrival + SNOOP_BOUND)
            (exempt if counters.lacks(snoop.arrival, window_end) else covered).append(snoop)

        # Exempt snoops that the port ledger would have held to the bound
        ledger = set(self.ledger_lacks)
        ledger_held = [snoop for snoop in exempt
                       if not any(cycle in ledger for cycle in range(snoop.arrival, snoop.answer + 1))]

        # Snoops with credits that arrived while a snoop that met a lack was unanswered
        last = max(snoop.answer for snoop in self.snoops) + 2
        waiting = [0] * last
        for snoop in exempt:
            waiting[snoop.arrival + 1] += 1
            waiting[snoop.answer + 1] -= 1
        for cycle in range(1, last):
            waiting[cycle] += waiting[cycle - 1]
        behind = [snoop for snoop in covered if waiting[snoop.arrival]]

        excused = {id(snoop) for snoop in exempt}
        late = [snoop for snoop in self.late if id(snoop) not in excused]
        worst = max((snoop.answer - snoop.arrival for snoop in covered), default=0)
        forced = [snoop for snoop in covered if snoop.status == SNP_RELEASED and snoop.commit is not None]
        cancelled = [snoop for snoop in covered if snoop.status == SNP_CANCELLED]
        self.log.info("snoop bound: %d snoops, %d met a lack of DAT.O or RSP.S credits (%d of them not by the "
                      "port ledger), %d with credits (%d CANCELLED, %d RELEASED after a COMMIT), %d of them "
                      "arrived while a snoop that met a lack was unanswered, longest with credits %d cycles, "
                      "longest of all %d cycles, at most %d unanswered, %d SNP credit pulses for %d SNP_RSP, pulses "
                      "paired with SNP_RSP from cycle %s",
                      len(self.snoops), len(exempt), len(ledger_held), len(covered), len(cancelled), len(forced),
                      len(behind), worst, max(snoop.answer - snoop.arrival for snoop in self.snoops),
                      self.most_open, self.credit_pulses, self.answers, self.paired)

        problems = []
        faults = counters.spend_faults()
        if faults:
            problems.append(f"{len(faults)} messages sent without a credit by the counters of section 3.2, the "
                            f"first: {faults[0]}")
        if late:
            for snoop in late[:4]:
                self.log.error("snoop bound: %s", self._report(snoop))
            problems.append(f"{len(late)} of {len(covered)} snoops with credits answered later than {SNOOP_BOUND} "
                            f"cycles after arrival, longest {worst}, the first: {self._report(late[0])}")
        if self.credit_faults:
            problems.append(f"{len(self.credit_faults)} SNP credits came back before their SNP_RSP, the first: "
                            f"{self.credit_faults[0]}")
        if self.pairing_faults:
            problems.append(f"the SNP credit pulse and the SNP_RSP came apart in {len(self.pairing_faults)} cycles, "
                            f"the first: {self.pairing_faults[0]}")
        if self.open_faults:
            problems.append(f"{len(self.open_faults)} snoops sent beyond the SNP credits, the first: "
                            f"{self.open_faults[0]}")
        if self.credit_pulses != SNP_CREDITS + self.answers:
            problems.append(f"end: {self.credit_pulses} SNP credit pulses for {self.answers} SNP_RSP messages, "
                            f"expected {SNP_CREDITS} more pulses than messages")
        if problems:
            raise AssertionError("; ".join(problems))

        check(self.paired is not None, "the SNP credit pulses never caught up with the SNP_RSP messages")

        check(exempt, "no snoop met a lack of DAT.O or RSP.S credits, so the case was not reached")
        check(covered, "no snoop had credits throughout, so the bound was never checked")
        if ledger_reach:
            check(ledger_held, "every snoop that met a zero counter also met a zero port ledger, so the case was "
                  "not reached")
        check(behind, "no snoop with credits arrived while a snoop that met a lack was unanswered, so the case "
              "was not reached")
        if cancelled_needed:
            check(cancelled, "no snoop with credits was answered CANCELLED")
        if forced_needed:
            check(forced, "no snoop with credits was answered RELEASED after a COMMIT of its line")


async def lack_test(dut, config, dato_credits=LACK_CREDITS, home_class=None):
    env = Env(dut, cocotb.RANDOM_SEED, config, writer="raw", max_cycles=MAX_CYCLES)
    home = (home_class or LackHome)(dut, env.ref, config, env.seed, NODE_ID, bool(env.merge_en), env.log)
    home.trace = env.trace
    home.link.depth = {lane: LACK_CREDITS for lane in ("reqw", "reqr", "rsps")}
    home.link.depth["dato"] = dato_credits
    env.home = home
    checker = LackBound(env, home, home.names)
    await env.start()
    await env.until(lambda: int(dut.bridge_link_active.value), 50)
    await env.apb.write(offset("TIMEOUT"), 0)
    return env, home, checker


async def lack_round(env, home, first_page, strict_lines, relaxed_lines, hold, partial):
    """A held strict head, then strict and relaxed lines in random order on IDs 2 to 5."""
    rng = env.rng
    kinds = [False] * strict_lines + [True] * relaxed_lines
    rng.shuffle(kinds)
    head = line_of(BASE + first_page * PAGE)
    home.names.clear()
    home.names[head] = (0, "H")
    home.hold(head)
    events = [one_line(env, head * LINE_BYTES, STRICT_ID)]
    for index, relaxed in enumerate(kinds, start=1):
        line = line_of(BASE + (first_page + index) * PAGE)
        home.names[line] = (index, f"{'relaxed' if relaxed else 'strict'} {index}")
        events.append(one_line(env, line * LINE_BYTES, rng.choice(LACK_IDS), relaxed, rng.random() < partial))

    await env.wait_cycles(hold)
    check(home.release(head) == 1, f"head line 0x{head:x} was not held at the home")
    for event in events:
        resp = await event.wait()
        check(resp == RESP_OKAY, f"BRESP {resp}")


@cocotb.test()
async def test_snoop_bound_after_rsps_lack(dut):
    # Rule tested: section 6, a snoop that arrives once a lack of RSP.S credits has passed is
    # answered within 16 cycles while the home spends every SNP credit at once, and section 3.2,
    # a SNP credit comes back only with the SNP_RSP of its snoop
    config = HomeConfig(grant_latency=(1, 1), comp_latency=(4, 12))
    env, home, checker = await lack_test(dut, config)
    home.gap = (LACK_START, LACK_END, ("rsps",))
    head = line_of(BASE)
    home.names[head] = (0, "H")
    home.hold(head)
    home.storm = True
    events = [one_line(env, head * LINE_BYTES, STRICT_ID)]
    for index in range(1, LACK_LINES + 1):
        line = line_of(BASE + index * PAGE)
        home.names[line] = (index, f"X{index}")
        events.append(one_line(env, line * LINE_BYTES, LACK_IDS[index % len(LACK_IDS)]))

    await env.until(lambda: home.now >= LACK_HEAD_RELEASE, LACK_HEAD_RELEASE)
    check(home.release(head) == 1, f"head line 0x{head:x} was not held at the home")
    released = home.now
    for event in events:
        resp = await event.wait()
        check(resp == RESP_OKAY, f"BRESP {resp}")
    home.storm = False
    await env.drain()
    checker.final_check(forced_needed=False)

    # Lines behind a held head are not eligible, so every snoop before the release cancels
    early = [snoop for snoop in checker.snoops if snoop.answer < released]
    check(early, "no snoop was answered while the head was held")
    released_early = [snoop for snoop in early if snoop.status != SNP_CANCELLED]
    check(not released_early, f"{len(released_early)} snoops answered RELEASED while the head was held, the "
          f"first: {checker._report(released_early[0]) if released_early else ''}")
    await env.finish()


@cocotb.test()
async def test_snoop_bound_lack_random(dut):
    # Rule tested: section 6 and section 3.2 as above, over random credit gaps on RSP.S and DAT.O,
    # random snoop targets, and both forced and cancelled answers
    config = HomeConfig(grant_latency=(1, 3), comp_latency=(4, 12))
    env, home, checker = await lack_test(dut, config)
    rng = env.rng

    def next_gap(now):
        first = now + rng.randint(*GAP_SPACING)
        return (first, first + rng.randint(*GAP_LENGTH), rng.choice(GAP_LANES))

    home.next_gap = next_gap
    home.random_pick = True
    home.storm = True
    page = 0
    for _ in range(GAP_ROUNDS):
        strict_lines = rng.randint(*GAP_STRICT)
        relaxed_lines = rng.randint(*GAP_RELAXED)
        await lack_round(env, home, page, strict_lines, relaxed_lines, rng.randint(*GAP_HOLD),
                         rng.choice(RANDOM_PARTIAL))
        page += 1 + strict_lines + relaxed_lines
    home.storm = False
    home.next_gap = None
    home.gap = (0, 0, ())
    await env.drain()
    env.log.info("credit gaps: %d, the first %s", len(home.gap_log), home.gap_log[:3])
    checker.final_check(forced_needed=True)
    await env.finish()


@cocotb.test()
async def test_snoop_bound_scarce_dato(dut):
    # Rule tested: section 6 with the counters of section 3.2, while forced commits queue for two
    # DAT.O credits that the home returns in the cycle after each COMMIT
    config = HomeConfig(grant_latency=(1, 1), comp_latency=(4, 12))
    env, home, checker = await lack_test(dut, config, dato_credits=SCARCE_DATO)
    home.storm = True
    page = 0
    for _ in range(SCARCE_ROUNDS):
        await lack_round(env, home, page, SCARCE_STRICT, SCARCE_RELAXED, SCARCE_HOLD, 0.0)
        page += 1 + SCARCE_STRICT + SCARCE_RELAXED
    home.storm = False
    await env.drain()

    # Stimulus: every DAT.O credit after the initial ones is the one of the COMMIT a cycle earlier
    returns = checker.returns["dato"]
    expected = [cycle + 1 for cycle in checker.sent["dato"]]
    check(returns[SCARCE_DATO:] == expected,
          f"DAT.O credits came back in cycles {returns[SCARCE_DATO:SCARCE_DATO + 8]}, not in the cycle after "
          f"each COMMIT ({expected[:8]})")
    checker.final_check(forced_needed=True, ledger_reach=True)
    await env.finish()


# ============================================================================
# Snoops behind forced commits that wait for DAT.O credits
# ============================================================================

# DAT.O credits the home advertises, all spent by filler lines before each round
QUEUE_CREDITS = 16
QUEUE_FILLERS = QUEUE_CREDITS

# Directed case: seven forced commits queued, and the lack ends 12 cycles after the last of
# their snoops. Each round is (snoop order, place of W in acceptance order).
QUEUE_FORCED = SNP_CREDITS - 1
QUEUE_SETTLE = 12
QUEUE_DIRECTED = (("youngest", 0), ("youngest", QUEUE_FORCED), ("oldest", 0), ("oldest", QUEUE_FORCED))

QUEUE_ROUNDS = 10
QUEUE_SETTLE_RANGE = (4, 40)
QUEUE_LATE = (0, 3)

# A credit pulse in cycle c is counted from cycle c+2 (section 3.2)
CREDIT_LAG = 2


class QueueHome(LackHome):
    """Lack home that also snoops lines at planned edges."""

    def reset(self):
        super().reset()
        self.plan = deque()

    def _phantoms(self):
        super()._phantoms()
        while self.plan and self.plan[0][0] <= self.now:
            _, line = self.plan.popleft()
            self.snoop_line(line)


class QueueRound:
    __slots__ = ("number", "lines", "queued", "witness", "planned", "first", "end", "late")

    def __init__(self, number):
        self.number = number
        self.lines = []
        self.queued = []
        self.witness = None
        self.planned = {}
        self.first = None
        self.end = None
        self.late = None


async def queue_round(env, home, number, first_page, forced, order, witness_place, settle, late, partial):
    """Fillers spend every DAT.O credit while the home returns none, then `forced` + 1 relaxed
    lines are granted. The lines other than W are snooped one per cycle in `order` (indices in
    acceptance order), the home returns DAT.O credits from `settle` cycles after the last of
    those snoops, and W is snooped `late` cycles after the first cycle that counts a returned
    credit.
    """
    rng = env.rng
    link = home.link
    record = QueueRound(number)

    # Every DAT.O credit back at the bridge, then none returned
    await env.until(lambda: link.given["dato"] == QUEUE_CREDITS and not link.owed["dato"], 2_000)
    record.first = env.cycle + 1
    home.gap = (record.first, HELD, ("dato",))

    events = []
    page = first_page
    for index in range(QUEUE_FILLERS):
        line = line_of(BASE + page * PAGE)
        home.names[line] = (page, f"filler {index + 1}")
        events.append(one_line(env, line * LINE_BYTES, rng.choice(LACK_IDS), True))
        page += 1
    await env.until(lambda: link.given["dato"] == 0, 1_000)

    # Lines under test, granted and waiting for DAT.O
    for index in range(forced + 1):
        line = line_of(BASE + page * PAGE)
        label = "W" if index == witness_place else f"Q{index + 1}"
        home.names[line] = (page, f"{label}, round {number}")
        record.lines.append(line)
        events.append(one_line(env, line * LINE_BYTES, rng.choice(LACK_IDS), True, rng.random() < partial))
        page += 1
    record.witness = record.lines[witness_place]

    def granted():
        states = [home.lines.get(line) for line in record.lines]
        return all(state is not None and state.grant is not None and state.grant.sent_cycle is not None
                   for state in states)

    await env.until(granted, 1_000)
    check(link.given["dato"] == 0, f"round {number}: DAT.O credit at the bridge before the snoops")

    # Snoops, the end of the lack and W
    start = env.cycle + 2
    record.queued = [record.lines[index] for index in order]
    for step, line in enumerate(record.queued):
        record.planned[line] = start + step
        home.plan.append((start + step, line))
    record.end = start + len(record.queued) + settle
    home.gap = (record.first, record.end, ("dato",))
    record.late = late
    record.planned[record.witness] = record.end + CREDIT_LAG + late
    home.plan.append((record.planned[record.witness], record.witness))
    env.log.info("round %d: snoops of places %s from cycle %d, DAT.O credits from cycle %d, W in place %d due in "
                 "cycle %d", number, [index + 1 for index in order], start, record.end, witness_place + 1,
                 record.planned[record.witness])

    for event in events:
        resp = await event.wait()
        check(resp == RESP_OKAY, f"round {number}: BRESP {resp}")
    return record, page


def check_queue_rounds(env, checker, rounds, full_queue):
    """Each round reached its case: the queued snoops met a zero DAT.O counter and were answered by
    forced commits after the lack, and W had credits with a queued snoop still unanswered."""
    counters = CreditCounters(checker.returns, checker.sent)
    by_line = {}
    for snoop in checker.snoops:
        by_line.setdefault(snoop.line, []).append(snoop)
    returns = checker.returns["dato"]
    waits = []
    for record in rounds:
        tag = f"round {record.number}"
        held = [cycle for cycle in returns if record.first <= cycle < record.end]
        check(not held, f"{tag}: DAT.O credit returned in cycle {held[0] if held else 0} during the lack")
        check(record.end in returns, f"{tag}: no DAT.O credit returned in cycle {record.end}, the end of the lack")

        found = {}
        for line in record.queued + [record.witness]:
            snoops = by_line.get(line, [])
            check(len(snoops) == 1, f"{tag}: {checker.name(line)} snooped {len(snoops)} times, expected once")
            snoop = snoops[0]
            check(snoop.arrival == record.planned[line], f"{tag}: SNP_INV for {checker.name(line)} arrived in "
                  f"cycle {snoop.arrival}, planned for {record.planned[line]}")
            check(snoop.status == SNP_RELEASED and snoop.commit is not None and snoop.commit > record.end,
                  f"{tag}: {checker._report(snoop)}, not a forced commit after the lack ended in cycle "
                  f"{record.end}")
            found[line] = snoop

        for line in record.queued:
            check(counters.dato(found[line].arrival) <= 0, f"{tag}: DAT.O counter "
                  f"{counters.dato(found[line].arrival)} when the snoop of {checker.name(line)} arrived, "
                  "so no forced commit was queued")

        witness = found[record.witness]
        window_end = min(witness.answer, witness.arrival + SNOOP_BOUND)
        check(not counters.lacks(witness.arrival, window_end), f"{tag}: {checker._report(witness)}, but a "
              "DAT.O or RSP.S counter was zero in its window, so the case was not reached")
        needed = len(record.queued) if full_queue else 1
        check(witness.ahead >= needed, f"{tag}: W arrived with {witness.ahead} snoops unanswered, expected at "
              f"least {needed}")

        order = sorted(record.queued + [record.witness], key=lambda line: found[line].commit)
        env.log.info("%s: %d forced commits queued, snooped in acceptance places %s, lack %d to %d, W in place %d "
                     "arrived in cycle %d with %d ahead and was answered after %d cycles, COMMIT order by place %s",
                     tag, len(record.queued), [record.lines.index(line) + 1 for line in record.queued],
                     record.first, record.end, record.lines.index(record.witness) + 1, witness.arrival,
                     witness.ahead, witness.answer - witness.arrival,
                     [record.lines.index(line) + 1 for line in order])
        waits.append(witness.answer - witness.arrival)
    return waits


@cocotb.test()
async def test_snoop_bound_queued_forced(dut):
    # Rule tested: section 6 with the counters of section 3.2, for a snoop W that arrives as DAT.O
    # credits come back while seven forced commits wait for them, snooped youngest or oldest line
    # first, with W the oldest or the youngest of the eight lines
    config = HomeConfig(grant_latency=(1, 1), comp_latency=(4, 12))
    env, home, checker = await lack_test(dut, config, QUEUE_CREDITS, QueueHome)
    rounds = []
    page = 0
    for number, (first_snooped, witness_place) in enumerate(QUEUE_DIRECTED, start=1):
        places = [index for index in range(QUEUE_FORCED + 1) if index != witness_place]
        order = places[::-1] if first_snooped == "youngest" else places
        record, page = await queue_round(env, home, number, page, QUEUE_FORCED, order, witness_place,
                                         QUEUE_SETTLE, 0, 0.0)
        rounds.append(record)
    home.gap = (0, 0, ())
    await env.drain()
    checker.final_check(forced_needed=True, cancelled_needed=False)
    check_queue_rounds(env, checker, rounds, full_queue=True)
    await env.finish()


@cocotb.test()
async def test_snoop_bound_queued_random(dut):
    # Rule tested: as test_snoop_bound_queued_forced, with 1 to 7 forced commits queued, random
    # snoop order and place of W, lack length, strobes, and W up to 3 cycles late
    config = HomeConfig(grant_latency=(1, 3), comp_latency=(4, 12))
    env, home, checker = await lack_test(dut, config, QUEUE_CREDITS, QueueHome)
    rng = env.rng
    rounds = []
    page = 0
    for number in range(1, QUEUE_ROUNDS + 1):
        forced = rng.randint(1, QUEUE_FORCED)
        witness_place = rng.randint(0, forced)
        order = [index for index in range(forced + 1) if index != witness_place]
        rng.shuffle(order)
        record, page = await queue_round(env, home, number, page, forced, order, witness_place,
                                         rng.randint(*QUEUE_SETTLE_RANGE), rng.randint(*QUEUE_LATE),
                                         rng.choice(RANDOM_PARTIAL))
        rounds.append(record)
    home.gap = (0, 0, ())
    await env.drain()
    checker.final_check(forced_needed=True, cancelled_needed=False)
    check_queue_rounds(env, checker, rounds, full_queue=False)
    await env.finish()
