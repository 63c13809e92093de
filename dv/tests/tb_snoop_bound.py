# ============================================================================
# tb_snoop_bound.py : snoop answer time with every SNP credit in use
# ============================================================================

import heapq

import cocotb

from env import NODE_ID, Env
from home import (HELD, REQ_GRANT_FULL, REQ_GRANT_PART, RSPA_GRANT, SNP_CANCELLED, SNP_RELEASED,
                  HomeConfig, HomeNode)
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
    """

    def __init__(self, env, home, names):
        self.env = env
        self.home = home
        self.log = env.log
        self.names = names
        self.open = {}
        self.snoops = []
        self.violations = []
        self.starved = []
        self.commits = {}
        self.grants = {}
        self.record_lines = {}

        env.watchers.append(self._sample)
        home.tap(self._bridge_message, self._home_message)

    def name(self, line):
        label = self.names.get(line)
        return f"line 0x{line:x} ({label[1]})" if label else f"line 0x{line:x}"

    def _sample(self):
        # Credits the bridge holds on DAT.O and RSP.S after the previous cycle
        given = self.home.link.given
        if given["dato"] <= 0 or given["rsps"] <= 0:
            self.starved.append(self.env.cycle - 1)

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
            self.commits.setdefault(msg["addr"], []).append(cycle)
        elif lane == "rsps":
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
        windows = [snoop for snoop in self.snoops
                   if any(snoop.arrival <= cycle <= snoop.answer for cycle in self.starved)]
        check(not windows, f"{len(windows)} snoops waited while DAT.O or RSP.S had no credit, where the bound does "
              f"not apply, the first arrived in cycle {windows[0].arrival if windows else 0}")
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
