# ============================================================================
# tb_head_credit.py : head retirement while forced commits hold DAT.O credits
# ============================================================================

import heapq
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from env import NODE_ID, Env
from home import RSPA_ERROR, RSPA_GRANT, SNP_RELEASED, HomeConfig
from home_faults import FaultHome, FaultRefModel
from refmodel import BURST_INCR, FULL_MASK, LINE_BYTES, RESP_OKAY, RESP_SLVERR, RefModel
from tb_control import build_cfg_expected, check

BASE = 0x0000_7C00_0000
PAGE = 0x1000
MAX_CYCLES = 60_000

# Relaxed 4 KiB bursts of full lines, and the single writes between them
BURST_IDS = (2, 3, 4, 5)
BURST_BEATS = PAGE // LINE_BYTES
HEAD_ID = 1
HEAD_EDGE = 1378
BURSTS_AFTER_HEAD = 8

# Whether the head waits depends on the phase of the forced commits when it takes
# over, so the directed cases repeat H after every few bursts of one stream
HEAD_COUNT = 6
BURSTS_BETWEEN_HEADS = 2

# Link credits the home advertises, and its grant and completion latencies
DATO_CREDITS = 2
WIDE_CREDITS = 16
GRANT_LATENCY = (1, 2)
COMP_LATENCY = (4, 12)

# Data head case: one DAT.O credit and grants one cycle after the request. A
# ready head loses at most RX_CREDITS selections in a row to forced commits, or
# half of WR_TRACKERS if that is smaller (section 4.3).
SCARCE_CREDITS = 1
SCARCE_GRANT_LATENCY = (1, 1)
RX_CREDITS = 8

# Lines up to H still uncommitted when the snoops start, so that each of them in
# turn is a ready head with forced commits waiting
SCARCE_LEFT = 4

# A line granted, or a snoop sent, this many cycles before a takeover was ready
# or decided by then
READY_LEAD = 4

# No section bounds the path from a retired head to BVALID, so the check allows
# this many cycles for it on top of the head bound of section 4.3
B_ALLOWANCE = 16

# Random variant: burst lengths, share of partial lines, rounds and the gap before
# each all-zero-mask write
RANDOM_BEATS = (16, 32, 64)
RANDOM_PARTIAL = 0.3
RANDOM_ROUNDS = 8
RANDOM_GAP = (150, 400)
RANDOM_RELAXED = 0.7
EMPTY_RELAXED_ID = 6


# ============================================================================
# Reference model with port cycles
# ============================================================================

class TimedRefModel(FaultRefModel):
    """Fault reference model that keeps the cycle of each write's last beat and B."""

    def accept_w(self, data, strb, last, cycle):
        txn = self.w_queue[0] if self.w_queue else None
        super().accept_w(data, strb, last, cycle)
        if txn is not None and txn.complete:
            txn.w_done = cycle

    def on_b(self, bid, bresp, cycle):
        txn = super().on_b(bid, bresp, cycle)
        if txn is not None:
            txn.b_cycle = cycle
        return txn

    def final_check(self, history):
        super().final_check(history)
        return RefModel.final_check(self, history)


# ============================================================================
# Home
# ============================================================================

class ForcingHome(FaultHome):
    """Home that snoops every granted line in the cycle its GRANT leaves.

    A GRANT waits for a free SNP credit, so that its snoop can leave with it.
    In the younger mode the home instead grants without waiting. Once at most
    `left` lines of writes up to `after` are uncommitted, it spends every SNP
    credit at once on a granted line of a later write, picked at random.
    """

    def reset(self):
        super().reset()
        self.younger = False
        self.after = None
        self.left = 0
        self.started = False
        self.to_snoop = deque()
        self.open_snoops = {}
        self.snoop_records = []
        self.error_cycles = {}

    def post(self, lane, delay, msg, on_send=None):
        if lane == "rspa" and msg[1] == RSPA_GRANT and not self.younger:
            line = self.tags.get(msg[2])

            def sent(on_send=on_send, line=line):
                if on_send is not None:
                    on_send()
                self.to_snoop.append(line)
                self._send_snoops()

            on_send = sent
        super().post(lane, delay, msg, on_send)

    def _send_snoops(self):
        link = self.link
        while self.to_snoop and link.credits["snp"] > len(link.outbox["snp"]):
            line = self.to_snoop.popleft()
            state = self.line(line)
            grant = state.grant
            if grant is None or grant.state != "granted" or state.snoop is not None:
                continue
            self._snoop(line, grant, "test")

    def _issue_grants(self):
        if not self.younger:
            # Grants due beyond the free SNP credits move to the next cycle, in order
            link = self.link
            free = link.credits["snp"] - len(link.outbox["snp"]) - len(self.to_snoop)
            due = []
            while self.grant_queue and self.grant_queue[0][0] <= self.now:
                due.append(heapq.heappop(self.grant_queue))
            for index, entry in enumerate(due):
                if index >= free:
                    entry = (self.now + 1,) + entry[1:]
                heapq.heappush(self.grant_queue, entry)
        super()._issue_grants()

    def _spend_snoop_credits(self):
        link = self.link
        if self.after is None:
            return
        if not self.started:
            waiting = sum(1 for line in self.ref.lines if line.txn.index <= self.after and not line.committed)
            self.started = waiting <= self.left
            if not self.started:
                return
        candidates = None
        while link.credits["snp"] > len(link.outbox["snp"]):
            if candidates is None:
                writes = {line.addr: line.txn.index for line in self.ref.lines}
                candidates = [addr for addr, state in self._granted_lines()
                              if not state.grant.released_wait and writes.get(addr, -1) > self.after]
            if not candidates:
                return
            addr = candidates.pop(self.rng.randrange(len(candidates)))
            self._snoop(addr, self.lines[addr].grant, "test")

    def _phantoms(self):
        super()._phantoms()
        if self.younger:
            self._spend_snoop_credits()
        else:
            self._send_snoops()

    def _put(self, lane, msg):
        if lane == "snp":
            _, stag, line = msg
            self.open_snoops[stag] = (self.now, line)
        elif lane == "rspa" and msg[1] == RSPA_ERROR:
            self.error_cycles[self.tags.get(msg[2])] = self.now
        super()._put(lane, msg)

    def _process_rsps(self):
        for msg in self.inbox["rsps"]:
            if msg["stag"] not in self.open_snoops:
                self.fail(f"SNP_RSP for snoop tag {msg['stag']}, which is not open")
            sent, line = self.open_snoops.pop(msg["stag"])
            self.snoop_records.append((line, sent, self.now, msg["status"]))
        super()._process_rsps()


# ============================================================================
# Stimulus
# ============================================================================

class Slot:
    """A single write that the feeder issues between two bursts."""

    def __init__(self, awid, addr, beats, user):
        self.awid = awid
        self.addr = addr
        self.beats = beats
        self.user = user
        self.pending = None


class Feeder:
    """Relaxed bursts of full lines on IDs 2 to 5, one AW queued at a time.

    Single writes slipped in with insert() go out ahead of the next burst.
    """

    def __init__(self, env, lengths=(BURST_BEATS,), partial=0.0):
        self.env = env
        self.lengths = lengths
        self.partial = partial
        self.page = 0
        self.limit = None
        self.issued = 0
        self.writes = []
        self.slots = deque()
        self.task = cocotb.start_soon(self._run())

    def insert(self, awid, addr, beats, user=0):
        slot = Slot(awid, addr, beats, user)
        self.slots.append(slot)
        return slot

    async def issued_write(self, slot):
        await self.env.until(lambda: slot.pending is not None)
        return await slot.pending.wait()

    def fresh_page(self):
        addr = BASE + self.page * PAGE
        self.page += 1
        return addr

    def stop_after(self, count):
        self.limit = self.issued + count

    async def _run(self):
        env = self.env
        rng = env.rng
        while self.limit is None or self.issued < self.limit:
            await env.until(lambda: env.raw.aw.count() == 0)
            while self.slots:
                slot = self.slots.popleft()
                slot.pending = env.raw_write(slot.awid, slot.addr, 0, 6, BURST_INCR, slot.beats, user=slot.user)
            beats_count = rng.choice(self.lengths)
            partial = rng.random() < self.partial

            def strobes(index, lanes, partial=partial):
                return (rng.getrandbits(LINE_BYTES) | 1) if partial else lanes

            addr = self.fresh_page()
            beats = env.beats_for(addr, beats_count - 1, 6, BURST_INCR, strobes=strobes)
            awid = BURST_IDS[self.issued % len(BURST_IDS)]
            self.writes.append(env.raw_write(awid, addr, beats_count - 1, 6, BURST_INCR, beats, user=1))
            self.issued += 1
            await RisingEdge(env.dut.clk)

    async def finish(self):
        await self.task
        for index, pending in enumerate(self.writes):
            resp = await pending.wait()
            check(resp == RESP_OKAY, f"relaxed burst {index} answered {resp}")


# ============================================================================
# Checks
# ============================================================================

def forced_pending(home, ref, line, cycle):
    """Snoops of lines younger than `line` sent by `cycle` less READY_LEAD and unanswered at `cycle`."""
    younger = {each.addr for each in ref.lines[line.order + 1:]}
    pending = [record for record in home.snoop_records
               if record[0] in younger and record[1] + READY_LEAD <= cycle < record[2]]
    pending += [addr for sent, addr in home.open_snoops.values()
                if addr in younger and sent + READY_LEAD <= cycle]
    return len(pending)


def head_wait(env, home, txn, trackers, what):
    """Check that a write whose line needs no DAT.O credit gets its B within the head bound.

    The line is ready from its last W beat, or from its ERROR if it fails, and
    is the head once every older line has committed. It then waits fewer than
    WR_TRACKERS cycles (section 4.3), because it never needs a DAT.O credit.
    Returns whether the case was reached, forced commits of younger lines
    pending when the line took over.
    """
    ref = env.ref
    line = txn.lines[0]
    older = [each for each in ref.lines[:line.order] if each.committed]
    last_commit = max((each.commit_cycle for each in older), default=0)
    ready = max(last_commit, txn.w_done, home.error_cycles.get(line.addr, 0))
    check(getattr(txn, "b_cycle", None) is not None, f"{what}: no B")
    wait = txn.b_cycle - ready
    pending = forced_pending(home, ref, line, ready)
    env.log.info("%s: last older COMMIT at edge %d, ready at edge %d with %d snoops of younger lines "
                 "unanswered, B at edge %d, %d cycles", what, last_commit, ready, pending, txn.b_cycle, wait)
    check(wait <= trackers + B_ALLOWANCE,
          f"{what}: B at edge {txn.b_cycle}, {wait} cycles after the line could retire as the head at edge "
          f"{ready} (last older COMMIT at edge {last_commit}), against the head bound of {trackers} cycles "
          f"(section 4.3) plus {B_ALLOWANCE} cycles to BVALID")
    return pending > 0


def head_passes(env, home, trackers):
    """Check every line that commits as the head against the forced commits that pass it.

    A line takes over as the head when the last older line has committed. A
    ready head loses a bounded number of selections in a row to forced commits
    (section 4.3), and with one DAT.O credit every COMMIT takes the only
    credit, so no more COMMITs of other lines may leave between the takeover
    and the head's own. A snooped line is locked out of the selection in the
    cycle of its decision, which the count leaves out, so it may lose one more.
    Returns the takeover edge of each line checked.
    """
    ref = env.ref
    losses = min(RX_CREDITS, trackers // 2)
    granted = {}
    for cycle, addr, _ in home.grant_log:
        granted.setdefault(addr, []).append(cycle)
    snooped = {record[0] for record in home.snoop_records}
    commits = sorted(line.commit_cycle for line in ref.lines if line.committed)
    takeovers = {}
    worst = (0, None)
    last = 0
    for line in ref.lines:
        if not line.committed:
            continue
        takeover = last
        last = max(last, line.commit_cycle)
        grants = [cycle for cycle in granted.get(line.addr, ()) if cycle <= line.commit_cycle]
        if line.commit_cycle <= takeover or not grants or grants[-1] + READY_LEAD > takeover:
            continue
        takeovers[line.order] = takeover
        passed = sum(1 for cycle in commits if takeover < cycle < line.commit_cycle)
        if worst[1] is None or passed > worst[0]:
            worst = (passed, line)
        allowed = losses + (line.addr in snooped)
        check(passed <= allowed,
              f"{line}: took over as the head at edge {takeover} and committed at edge {line.commit_cycle}, "
              f"passed by {passed} COMMITs of other lines against {allowed} (section 4.3)")
    env.log.info("%d lines committed as the head, at most %d COMMITs passed one (%s)", len(takeovers),
                 worst[0], worst[1])
    return takeovers


def check_snoops(env, home):
    """Every snoop hit a granted relaxed line, so each is a forced commit (section 6)."""
    commits = {}
    for msg in home.commits:
        commits.setdefault(msg["addr"], []).append(msg["cycle"])
    check(home.snoop_records, "no snoop was sent")
    for line, sent, answered, status in home.snoop_records:
        check(status == SNP_RELEASED,
              f"snoop of relaxed line 0x{line:x} sent at edge {sent} answered CANCELLED at edge {answered}")
        cycles = commits.get(line, [])
        check(len(cycles) == 1, f"line 0x{line:x} committed {len(cycles)} times")
        check(cycles[0] <= answered,
              f"line 0x{line:x}: RELEASED at edge {answered} before its COMMIT at edge {cycles[0]}")
    check(not home.open_snoops, f"{len(home.open_snoops)} snoops never answered")
    asks = {}
    for _, _, _, line, _ in home.requests:
        asks[line] = asks.get(line, 0) + 1
    again = sorted(line for line, count in asks.items() if count != 1)
    first = f", the first 0x{again[0]:x}" if again else ""
    check(not again, f"{len(again)} lines asked for a grant more than once{first}")
    env.log.info("%d snoops, every one RELEASED after the COMMIT of its line", len(home.snoop_records))


# ============================================================================
# Setup
# ============================================================================

async def start_env(dut, dato_credits=DATO_CREDITS, grant_latency=GRANT_LATENCY):
    config = HomeConfig(grant_latency=grant_latency, comp_latency=COMP_LATENCY, rx_depth=WIDE_CREDITS)
    env = Env(dut, cocotb.RANDOM_SEED, config, writer="raw", max_cycles=MAX_CYCLES)
    env.ref = TimedRefModel(relaxed_en=bool(env.relaxed_en), merge_en=bool(env.merge_en))
    home = ForcingHome(dut, env.ref, config, env.seed, NODE_ID, bool(env.merge_en), env.log)
    home.trace = env.trace
    home.link.depth = {"dato": dato_credits}
    env.home = home
    _, params = build_cfg_expected()
    await env.start()
    check(env.relaxed_en, "this test needs relaxed ordering")
    return env, home, params["WR_TRACKERS"]


async def head_case(dut, failed):
    env, home, trackers = await start_env(dut)
    feeder = Feeder(env)
    await env.until(lambda: env.cycle >= HEAD_EDGE, HEAD_EDGE + 100)

    # Strict one-beat writes H, their strobes all zero, or full and answered ERROR
    heads = []
    for index in range(HEAD_COUNT):
        if index:
            count = feeder.issued + BURSTS_BETWEEN_HEADS
            await env.until(lambda: feeder.issued >= count)
        addr = feeder.fresh_page()
        if failed:
            home.inject(addr // LINE_BYTES, "error")
            env.ref.plan_write(addr, resp=RESP_SLVERR, commit=False)
        beats = [(env.rng.getrandbits(8 * LINE_BYTES), FULL_MASK if failed else 0)]
        heads.append(feeder.insert(HEAD_ID, addr, beats))
    feeder.stop_after(BURSTS_AFTER_HEAD)
    for index, slot in enumerate(heads):
        resp = await feeder.issued_write(slot)
        check(resp == (RESP_SLVERR if failed else RESP_OKAY), f"H{index} answered {resp}")
    await feeder.finish()
    await env.drain()

    # Each H against the head bound
    reached = []
    for index, slot in enumerate(heads):
        txn = next(txn for txn in env.ref.writes if txn.addr == slot.addr)
        what = f"{'failed' if failed else 'all-zero-mask'} H{index}"
        if head_wait(env, home, txn, trackers, what):
            reached.append(index)
    check(reached, "no H took over as the head with forced commits of younger lines waiting")
    check_snoops(env, home)
    await env.finish()


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def test_empty_head_forced_commits(dut):
    # Rule tested: section 4.3, a head with an all-zero mask retires without a COMMIT and
    # needs no DAT.O credit, so forced commits that wait for one do not hold it past the head bound
    await head_case(dut, failed=False)


@cocotb.test()
async def test_failed_head_forced_commits(dut):
    # Rule tested: section 4.3 as above, for a strict head failed by ERROR (section 8.1)
    await head_case(dut, failed=True)


@cocotb.test()
async def test_data_head_forced_commits(dut):
    # Rule tested: section 4.3, a ready head that carries data loses a bounded number of
    # selections in a row to forced commits, with one DAT.O credit and a home that spends every
    # SNP credit on a granted line younger than H
    env, home, trackers = await start_env(dut, SCARCE_CREDITS, SCARCE_GRANT_LATENCY)
    home.younger = True
    home.left = SCARCE_LEFT
    feeder = Feeder(env)
    await env.until(lambda: env.cycle >= HEAD_EDGE, HEAD_EDGE + 100)

    # Strict full-line H, never snooped
    addr = feeder.fresh_page()
    head = feeder.insert(HEAD_ID, addr, [(env.rng.getrandbits(8 * LINE_BYTES), FULL_MASK)])
    await env.until(lambda: head.pending is not None)
    feeder.stop_after(BURSTS_AFTER_HEAD)
    await env.until(lambda: any(txn.addr == addr for txn in env.ref.writes), 5_000)
    txn = next(txn for txn in env.ref.writes if txn.addr == addr)
    home.after = txn.index
    resp = await head.pending.wait()
    check(resp == RESP_OKAY, f"H answered {resp}")
    await feeder.finish()
    await env.drain()

    takeovers = head_passes(env, home, trackers)
    line = txn.lines[0]
    check(line.order in takeovers, f"H ({line}) did not commit as a ready head")

    # Forced commits of younger lines decided when H took over
    takeover = takeovers[line.order]
    pending = forced_pending(home, env.ref, line, takeover)
    env.log.info("H took over at edge %d and committed at edge %d, %d snoops of younger lines unanswered",
                 takeover, line.commit_cycle, pending)
    check(pending, "no snoop of a younger line was unanswered when H took over")
    check_snoops(env, home)
    await env.finish()


@cocotb.test()
async def test_empty_head_forced_random(dut):
    # Rule tested: section 4.3 as above, over relaxed bursts of random length and strobes with an
    # all-zero-mask write, mostly relaxed, slipped in at random gaps
    env, home, trackers = await start_env(dut)
    rng = env.rng
    feeder = Feeder(env, lengths=RANDOM_BEATS, partial=RANDOM_PARTIAL)
    reached = []
    for index in range(RANDOM_ROUNDS):
        await env.wait_cycles(rng.randint(*RANDOM_GAP))
        relaxed = rng.random() < RANDOM_RELAXED
        addr = feeder.fresh_page()
        empty = feeder.insert(EMPTY_RELAXED_ID if relaxed else HEAD_ID, addr,
                              [(rng.getrandbits(8 * LINE_BYTES), 0)], user=int(relaxed))
        resp = await feeder.issued_write(empty)
        check(resp == RESP_OKAY, f"all-zero-mask write {index} answered {resp}")
        txn = next(txn for txn in env.ref.writes if txn.addr == addr)
        kind = "relaxed" if relaxed else "strict"
        what = f"{kind} all-zero-mask write {index}"

        # A relaxed one may retire ahead of older lines, and then it never was the head
        behind = [each for each in env.ref.lines[:txn.lines[0].order] if not (each.committed or each.empty)]
        if behind:
            env.log.info("%s: B at edge %d, ahead of %d older lines", what, txn.b_cycle, len(behind))
        elif head_wait(env, home, txn, trackers, what):
            reached.append(kind)
    feeder.stop_after(0)
    await feeder.finish()
    await env.drain()
    env.log.info("all-zero-mask writes that took over as the head under forced commits: %s", reached)
    check("relaxed" in reached, "no relaxed all-zero-mask write took over as the head with forced commits waiting")
    check_snoops(env, home)
    await env.finish()
