# ============================================================================
# tb_timeouts.py : timeout window of every wait under load
# ============================================================================

import random

import cocotb
from cocotb.triggers import RisingEdge

from env import NODE_ID, Env
from home import (DATI_READ_DATA, HELD, REQ_CRD_RETURN, REQ_READ, RSPA_CRD_GRANT, RSPA_RETRY,
                  TAG_READ_BIT, HomeConfig, HomeNode)
from refmodel import LINE_BYTES, RESP_OKAY, RESP_SLVERR, RefModel
from regs import HDR
from tb_control import ERR_BIT, ERR_TYPE, build_cfg_expected, field, offset

PAGE = 0x1000
WRITE_BASE = 0x0000_7100_0000
READ_BASE = 0x0000_7200_0000
BACKGROUND_BASE = 0x0000_7400_0000

LOG_DEPTH = HDR["ERR_LOG_DEPTH"]
ERR_CLEAR = sum(ERR_BIT.values())

# Cycles from a port event to the wait it starts or ends are not given by the
# Interface Specification, so an answer this close to either end of the
# timeout window may go either way, and the interrupt may follow this late.
SLACK = 10

# Home answers of the traffic around the waits under test
FAST_GRANT = 2
FAST_COMP = 4
FAST_READ = 10


# ============================================================================
# Waits seen at the home
# ============================================================================

class Wait:
    """One request, READ or COMMIT, from the edge it leaves to the edge its answer arrives."""

    __slots__ = ("kind", "tag", "addr", "start", "answer", "line", "read", "commit", "cancel",
                 "retry", "credit", "returned")

    def __init__(self, kind, tag, addr, start):
        self.kind = kind
        self.tag = tag
        self.addr = addr
        self.start = start
        self.answer = None
        self.line = None
        self.read = None
        self.commit = None
        self.cancel = None
        self.retry = None
        self.credit = None
        self.returned = None

    @property
    def axi_id(self):
        if self.read is not None:
            return self.read.arid
        return self.line.txn.awid if self.line is not None else None

    @property
    def delay(self):
        return None if self.answer is None else self.answer - self.start

    def key(self):
        """Error log fields (ID, tag, byte address) that its timeout leaves."""
        return self.axi_id, self.tag, self.addr * LINE_BYTES

    def __repr__(self):
        what = {"grant": "grant request", "read": "READ", "comp": "COMMIT"}[self.kind]
        owner = self.read if self.read is not None else (self.line.txn if self.line else "?")
        answer = "never answered" if self.answer is None else (
            f"answered at edge {self.answer}, {self.delay} cycles later")
        if self.retry is not None:
            answer = f"RETRY at edge {self.retry}, credit grant at edge {self.credit}, " + (
                f"CRD_RETURN at edge {self.returned}" if self.returned is not None else f"reissue {answer}")
        return (f"{what} of line 0x{self.addr:x} tag {self.tag:#x} for {owner}, sent at edge "
                f"{self.start}, {answer}")


# ============================================================================
# Reference model
# ============================================================================

class TimeoutRefModel(RefModel):
    """Reference model whose lines may end by CANCEL, with B and R kept for the judge."""

    def __init__(self, relaxed_en=True, merge_en=True):
        super().__init__(relaxed_en=relaxed_en, merge_en=merge_en)
        self.failed = set()
        self.b_cycle = {}
        self.r_seen = {}
        self.read_of = {}

    def accept_ar(self, arid, addr, length, size, burst, cycle):
        txn = super().accept_ar(arid, addr, length, size, burst, cycle)
        for beat_addr in txn.beats:
            self.read_of[beat_addr // LINE_BYTES] = txn
        return txn

    def drop(self, addr, cycle):
        queue = self.pending_by_addr.get(addr)
        if not queue:
            return self._error(f"cycle {cycle}: CANCEL of line 0x{addr:x} with no write waiting")
        line = queue.popleft()
        self.failed.add(line.order)
        return line

    def excused(self, line):
        return line.order in self.failed

    # BRESP and RRESP are judged against the waits once the run has drained
    def on_b(self, bid, bresp, cycle):
        queue = self.b_pending.get(bid)
        if not queue:
            return self._error(f"cycle {cycle}: B with ID {bid} and no write outstanding")
        txn = queue.popleft()
        txn.bresp = bresp
        if not txn.complete:
            self._error(f"cycle {cycle}: B for {txn} before its last W beat")
        self.b_cycle[txn.index] = cycle
        return txn

    def on_r(self, rid, rdata, rresp, rlast, cycle, history):
        txn, beat, _ = self._take_r_beat(rid, rlast, cycle)
        line_addr = txn.beats[beat] // LINE_BYTES
        self.r_seen.setdefault(line_addr, []).append((rresp, cycle))
        if rresp == RESP_OKAY and rdata not in history.versions(line_addr):
            self._error(f"cycle {cycle}: {txn} beat {beat} line 0x{line_addr:x} data matches no version")
        return txn


# ============================================================================
# Home node
# ============================================================================

class TimeoutHome(HomeNode):
    """Home node that answers every wait after the number of cycles the test plans.

    plan(kind, line, start) gives the cycles from the edge at which a grant
    request, READ or COMMIT is sampled to the edge at which the bridge samples
    its answer, or None to withhold the answer until release().
    """

    def reset(self):
        super().reset()
        self.waits = []
        self.open = {}
        self.latest = {}
        self.withheld = []
        self.comp_plan = {}
        self.comp_edges = []
        self.next_ready = None
        self.retried = None
        self.plan = getattr(self, "plan", None)

    def _open(self, kind, msg):
        tag, addr = msg["tag"], msg["addr"]
        if (kind, tag) in self.open:
            self.fail(f"{kind} tag {tag:#x} of line 0x{addr:x} reused while the home still owes "
                      f"the answer to {self.open[(kind, tag)]}")
        wait = Wait(kind, tag, addr, msg["cycle"])
        self.open[(kind, tag)] = wait
        self.latest[(kind, tag)] = wait
        self.waits.append(wait)
        return wait

    def _close(self, kind, tag):
        wait = self.open.pop((kind, tag), None)
        if wait is None:
            self.fail(f"answer for {kind} tag {tag:#x} with no wait open")
        wait.answer = self.now + 1

    def _delay(self, kind, addr):
        delay = self.plan(kind, addr, self.now)
        if delay is not None and delay < 1:
            self.fail(f"{kind} of line 0x{addr:x} planned {delay} cycles, at least one is needed")
        return delay

    # Grant requests
    def _grant_request(self, msg, state):
        addr, tag = msg["addr"], msg["tag"]
        if msg["credited"]:
            # The reissue continues the wait that its RETRY left open
            wait = self.open.get(("grant", tag))
            if wait is None or wait.credit is None:
                self.fail(f"credited request of line 0x{addr:x} tag {tag:#x} with no retried wait")
        else:
            wait = self._open("grant", msg)
            wait.line = self.ref.requester(addr)
            credit = self.plan("retry", addr, self.now)
            if credit is not None:
                # RETRY at once, and the credit grant when the test plans it
                self._check_request(self.link, msg)
                self.stats["retries"] += 1
                self.retried = wait
                self.post("rspa", FAST_GRANT - 1, ("rspa", RSPA_RETRY, tag))
                self._grant_credit(self.link, credit - 1)
                return
        delay = self._delay("grant", addr)
        self.next_ready = HELD if delay is None else self.now + delay - 1
        super()._grant_request(msg, state)

    def _other_request(self, link, msg, state):
        if msg["op"] == REQ_CRD_RETURN:
            wait = self.retried
            if wait is None or wait.credit is None or wait.answer is not None:
                self.fail("CRD_RETURN with no retried wait holding a credit grant")
            wait.returned = self.now
            self.open.pop(("grant", wait.tag), None)
            self.ref.drop(wait.addr, self.now)
        super()._other_request(link, msg, state)

    def _grant_ready(self, delay):
        return self.next_ready

    def _cancelled(self, link, addr, tag):
        wait = self.latest.get(("grant", tag))
        if wait is None or wait.answer is None:
            self.fail(f"CANCEL of line 0x{addr:x} tag {tag:#x} before its GRANT")
        wait.cancel = self.now
        self.ref.drop(addr, self.now)

    # Reads
    def _take_reqr(self, link):
        inbox = link.inbox["reqr"]
        while inbox:
            msg = inbox.popleft()
            self._owe_credit(link, "reqr")
            op, addr, tag = msg["op"], msg["addr"], msg["tag"]
            if op != REQ_READ or msg["credited"]:
                self.fail(f"REQ.R opcode {op} credited {msg['credited']}, this home never retries")
            if not tag & TAG_READ_BIT or tag & 0x80:
                self.fail(f"READ for line 0x{addr:x} carries tag {tag:#x}")
            if self.line(addr).grant is not None:
                self.fail(f"READ of line 0x{addr:x}, which a write holds; the tests read other lines")
            wait = self._open("read", msg)
            wait.read = self.ref.read_of.get(addr)
            self.stats["reads"] += 1
            self.read_log.append((self.now, addr, tag, False))
            reply = ("dati", DATI_READ_DATA, tag, 0, self.history.memory(addr))
            delay = self._delay("read", addr)
            if delay is None:
                self.withheld.append(("dati", reply, None))
            else:
                self.post("dati", delay - 1, reply)

    # Commits
    def _process_dato(self):
        for msg in self.link.inbox["dato"]:
            wait = self._open("comp", msg)
            grant = self.latest.get(("grant", msg["tag"]))
            if grant is not None and grant.answer is not None and grant.commit is None:
                grant.commit = msg["cycle"]
                wait.line = grant.line
            self.comp_plan[msg["tag"]] = self._delay("comp", msg["addr"])
        super()._process_dato()

    def post(self, lane, delay, msg, on_send=None):
        if lane == "rspc":
            planned = self.comp_plan.pop(msg[2])
            if planned is None:
                self.withheld.append((lane, msg, on_send))
                return
            delay = planned - 1
        super().post(lane, delay, msg, on_send)

    # Answers as they leave
    def _put(self, lane, msg):
        if lane == "rspa" and msg[1] == RSPA_RETRY:
            self.open[("grant", msg[2])].retry = self.now + 1
        elif lane == "rspa" and msg[1] == RSPA_CRD_GRANT:
            if self.retried is None or self.retried.retry is None:
                self.fail("credit grant sent before its RETRY")
            self.retried.credit = self.now + 1
        elif lane == "rspa":
            self._close("read" if msg[2] & TAG_READ_BIT else "grant", msg[2])
        elif lane == "dati":
            self._close("read" if msg[2] & TAG_READ_BIT else "grant", msg[2])
        elif lane == "rspc":
            self._close("comp", msg[2])
            self.comp_edges.append(self.now + 1)
        super()._put(lane, msg)

    def release(self):
        withheld, self.withheld = self.withheld, []
        for lane, msg, on_send in withheld:
            HomeNode.post(self, lane, 0, msg, on_send)
        return len(withheld) + self._release_grants()

    def holding(self):
        return bool(self.withheld) or self._holding_grants()


# ============================================================================
# Judge
# ============================================================================

class Judge:
    """Outcome of every wait against the timeout window of its start.

    A wait answered no later than 3 periods minus SLACK after it started must
    not time out, and one answered 4 periods plus SLACK or more after it must
    have timed out. Between the two either outcome is allowed.
    """

    def __init__(self, prescale):
        self.problems = []
        self.set_prescale(prescale)

    def set_prescale(self, prescale):
        self.prescale = prescale
        self.period = prescale + 1
        self.on_time = 3 * self.period - SLACK
        self.too_late = 4 * self.period + SLACK

    def band(self, wait):
        if wait.retry is not None:
            # Only the wait for the credit grant surely ages, so the reissue's answer only clears it
            if wait.credit is None:
                return "held"
            if wait.credit - wait.start >= self.too_late:
                return "late"
            end = wait.answer if wait.answer is not None else wait.returned
            if end is None:
                return "held"
            return "early" if end - wait.start <= self.on_time else "either"
        delay = wait.delay
        if delay is None:
            return "held"
        if delay >= self.too_late:
            return "late"
        return "early" if delay <= self.on_time else "either"

    def fault(self, wait, text):
        self.problems.append(f"TIMEOUT {self.prescale} (window {3 * self.period} to {4 * self.period} "
                             f"cycles): {wait}: {text}")

    def judge(self, waits, ref, irq_rise, since):
        """Judge the waits, return the waits that timed out and those that may have."""
        timed_out = []
        maybe = []
        must_fail = {}
        may_fail = {}
        for wait in waits:
            band = self.band(wait)
            if band == "held":
                self.fault(wait, "no answer reached the bridge, or its credit grant was neither spent "
                                 "nor returned")
                continue
            if wait.kind == "grant":
                self._judge_grant(wait, band, timed_out, must_fail)
            elif wait.kind == "read":
                self._judge_read(wait, band, ref, timed_out)
            elif wait.line is None:
                self.fault(wait, "the COMMIT matches no granted line")
            else:
                txn = wait.line.txn
                if band == "late":
                    must_fail.setdefault(txn.index, (txn, []))[1].append(wait)
                elif band == "either":
                    may_fail.setdefault(txn.index, (txn, []))[1].append(wait)
        self._judge_bresp(waits, ref, must_fail, may_fail, timed_out, maybe)
        self._judge_irq(waits, irq_rise, since, timed_out)
        return timed_out, maybe

    def _judge_grant(self, wait, band, timed_out, must_fail):
        ended = [edge for edge in (wait.commit, wait.cancel, wait.returned) if edge is not None]
        if len(ended) != 1:
            self.fault(wait, f"ended by COMMIT at edge {wait.commit}, CANCEL at edge {wait.cancel} and "
                             f"CRD_RETURN at edge {wait.returned}, expected exactly one")
            return
        failed = wait.commit is None
        if band == "late" and not failed:
            self.fault(wait, f"COMMIT at edge {wait.commit}, but the wait had timed out before the "
                             + ("credit grant" if wait.retry is not None else "GRANT")
                             + " came, so the GRANT must be returned with CANCEL")
        if band == "early" and failed:
            self.fault(wait, f"ended without a commit at edge {ended[0]}, but the GRANT came before the "
                             "wait could time out")
        if failed:
            timed_out.append(wait)
        if (failed or band == "late") and wait.line is not None:
            must_fail.setdefault(wait.line.txn.index, (wait.line.txn, []))[1].append(wait)

    def _judge_read(self, wait, band, ref, timed_out):
        seen = ref.r_seen.get(wait.addr)
        if not seen:
            self.fault(wait, "no R beat for the line")
            return
        resp, cycle = seen[0]
        if band == "late" and resp != RESP_SLVERR:
            self.fault(wait, f"R OKAY at edge {cycle}, but READ_DATA came after the wait had timed out, "
                             "so RRESP must be SLVERR")
        if band == "early" and resp != RESP_OKAY:
            self.fault(wait, f"R {resp} at edge {cycle}, but READ_DATA came before the wait could time out")
        if resp == RESP_SLVERR:
            timed_out.append(wait)
            if cycle < wait.start + 3 * self.period - SLACK:
                self.fault(wait, f"R SLVERR at edge {cycle}, {cycle - wait.start} cycles after the READ, "
                                 "before the wait could time out")

    def _judge_bresp(self, waits, ref, must_fail, may_fail, timed_out, maybe):
        txns = {}
        for wait in waits:
            if wait.kind != "read" and wait.line is not None:
                txns[wait.line.txn.index] = wait.line.txn
        for index, txn in sorted(txns.items()):
            cycle = ref.b_cycle.get(index)
            what = f"TIMEOUT {self.prescale}: {txn}"
            if cycle is None:
                self.problems.append(f"{what}: no B")
                continue
            causes = must_fail.get(index, (txn, []))[1]
            doubtful = may_fail.get(index, (txn, []))[1]
            if causes and txn.bresp != RESP_SLVERR:
                more = f" and {len(causes) - 1} more" if len(causes) > 1 else ""
                self.problems.append(f"{what}: B {txn.bresp} at edge {cycle}, expected SLVERR because of "
                                     f"{causes[0]}{more}")
            if not causes and not doubtful and txn.bresp != RESP_OKAY:
                self.problems.append(f"{what}: B {txn.bresp} at edge {cycle}, but no wait of it could time out")

            # COMMIT waits that timed out show only in BRESP, exactly so when one alone can explain it
            if txn.bresp == RESP_SLVERR:
                comps = [wait for wait in causes + doubtful if wait.kind == "comp"]
                failed = any(wait.kind == "grant" and wait.commit is None for wait in causes)
                (timed_out if len(comps) == 1 and not failed else maybe).extend(comps)
                earliest = min((wait.start + 3 * self.period - SLACK for wait in causes + doubtful),
                               default=None)
                if earliest is not None and cycle < earliest:
                    self.problems.append(f"{what}: B SLVERR at edge {cycle}, before any of its waits "
                                         f"could time out (edge {earliest})")

    def _judge_irq(self, waits, irq_rise, since, timed_out):
        forced = [wait.start + 4 * self.period + SLACK for wait in waits if self.band(wait) == "late"]
        possible = [wait.start + 3 * self.period - SLACK for wait in waits
                    if self.band(wait) in ("late", "either")]
        if forced and (irq_rise is None or irq_rise > min(forced)):
            first = min((wait for wait in waits if self.band(wait) == "late"), key=lambda wait: wait.start)
            seen = "still low at the end of the round" if irq_rise is None else f"rose only at edge {irq_rise}"
            self.fault(first, f"irq_o {seen} (watched from edge {since}), expected high by edge {min(forced)}")
        if irq_rise is not None and (not possible or irq_rise < min(possible)):
            self.problems.append(f"irq_o rose at edge {irq_rise}, before any wait could time out"
                                 + (f" (edge {min(possible)})" if possible else ""))
        if timed_out and irq_rise is None:
            self.fault(timed_out[0], "timed out, but irq_o stayed low")


# ============================================================================
# Run
# ============================================================================

class TimeoutRun:
    def __init__(self, dut, prescale, max_cycles):
        self.dut = dut
        seed = cocotb.RANDOM_SEED
        config = HomeConfig(rx_depth=31)
        self.env = Env(dut, seed, config, max_cycles=max_cycles)
        env = self.env
        env.ref = TimeoutRefModel(relaxed_en=bool(env.relaxed_en), merge_en=bool(env.merge_en))
        env.home = TimeoutHome(dut, env.ref, config, seed, NODE_ID, bool(env.merge_en), env.log)
        env.home.trace = env.trace
        self.prescale = prescale
        self.judge = Judge(prescale)
        self.plans = {}
        env.home.plan = self.plan
        self.irq_changes = []
        self.irq_level = 0
        self.rounds = 0
        self.timeouts = 0

    @property
    def home(self):
        return self.env.home

    def plan(self, kind, addr, start):
        planned = self.plans.get((kind, addr))
        if planned is None:
            return background_plan(kind)
        return planned(start) if callable(planned) else planned

    @property
    def ref(self):
        return self.env.ref

    async def start(self):
        env = self.env
        await env.start()
        await env.until(lambda: int(self.dut.bridge_link_active.value), 50)
        env.watchers.append(self._watch_irq)
        await env.wait_cycles(20)
        await self.write_reg("TIMEOUT", self.prescale)
        await self.write_reg("IRQ_ENABLE", ERR_BIT["TIMEOUT"])

    def _watch_irq(self):
        level = int(self.dut.irq.value)
        if level != self.irq_level:
            self.irq_level = level
            self.irq_changes.append((self.env.cycle, level))

    def irq_rise(self, since):
        return next((cycle for cycle, level in self.irq_changes if level and cycle >= since), None)

    async def read_reg(self, name):
        return int.from_bytes(await self.env.apb.read(offset(name)), "little")

    async def write_reg(self, name, value):
        await self.env.apb.write(offset(name), value)

    async def set_prescale(self, prescale):
        self.prescale = prescale
        self.judge.set_prescale(prescale)
        await self.write_reg("TIMEOUT", prescale)

    async def contain_clear(self):
        # Failed relaxed lines open windows, which would fail the strict lines of the next round
        await self.write_reg("CTRL", HDR["CTRL_CONTAIN_CLEAR_MASK"])

    async def wait_events(self, events, limit, what):
        start = self.env.cycle
        for event in events:
            while not event.is_set():
                if self.env.cycle - start > limit:
                    raise AssertionError(f"{what}: {sum(not item.is_set() for item in events)} of "
                                         f"{len(events)} transfers unanswered after {limit} cycles")
                await RisingEdge(self.dut.clk)

    async def settle(self, limit=20_000):
        if self.home.holding():
            raise AssertionError("answers are still withheld at the end of the round")
        await self.env.drain(limit)

    async def close_round(self, name, first_wait, since):
        """Judge the waits from index first_wait on, then check and empty the error log."""
        waits = self.home.waits[first_wait:]
        judge = self.judge
        before = len(judge.problems)
        timed_out, maybe = judge.judge(waits, self.ref, self.irq_rise(since), since)
        await self._check_log(name, timed_out, maybe)
        self.rounds += 1
        self.timeouts += len(timed_out)
        bands = {band: sum(judge.band(wait) == band for wait in waits)
                 for band in ("early", "either", "late")}
        starts = [wait.start for wait in waits if judge.band(wait) != "early"]
        spread = f", sent over edges {min(starts)} to {max(starts)}" if starts else ""
        either_out = sum(judge.band(wait) == "either" for wait in timed_out)
        kinds = {kind: sum(wait.kind == kind and wait.retry is None for wait in timed_out)
                 for kind in ("grant", "comp", "read")}
        retried = sum(wait.retry is not None for wait in timed_out)
        self.env.log.info("%s: %d waits (%d answered in time, %d either way of which %d timed out, %d late%s), "
                          "%d timed out (%d grant, %d COMMIT, %d READ, %d retried), %d rule breaks", name,
                          len(waits), bands["early"], bands["either"], either_out, bands["late"], spread,
                          len(timed_out), kinds["grant"], kinds["comp"], kinds["read"], retried,
                          len(judge.problems) - before)

    async def _check_log(self, name, timed_out, maybe):
        judge = self.judge
        low = len(timed_out)
        high = low + len(maybe)
        status = await self.read_reg("ERR_STATUS")
        count = field(await self.read_reg("ERR_LOG_COUNT"), "ERR_LOG_COUNT", "COUNT")
        timeout_bit = status & ERR_BIT["TIMEOUT"]
        other = status & ~(ERR_BIT["TIMEOUT"] | ERR_BIT["LOG_OVERFLOW"])
        if other or (low and not timeout_bit) or (not high and timeout_bit):
            judge.problems.append(f"{name}: ERR_STATUS 0x{status:02x} after {low} to {high} timeouts")
        if low > LOG_DEPTH and not status & ERR_BIT["LOG_OVERFLOW"]:
            judge.problems.append(f"{name}: LOG_OVERFLOW clear after {low} timeouts")
        if high <= LOG_DEPTH and status & ERR_BIT["LOG_OVERFLOW"]:
            judge.problems.append(f"{name}: LOG_OVERFLOW set after at most {high} timeouts")
        if not min(low, LOG_DEPTH) <= count <= min(high, LOG_DEPTH):
            judge.problems.append(f"{name}: ERR_LOG_COUNT {count} after {low} to {high} timeouts")

        # Entries, each naming a distinct wait that timed out
        candidates = {}
        for wait in timed_out + maybe:
            candidates.setdefault(wait.key(), []).append(wait)
        for _ in range(count):
            info = await self.read_reg("ERR_LOG_INFO")
            addr = (field(await self.read_reg("ERR_LOG_ADDR_HI"), "ERR_LOG_ADDR_HI", "ADDR") << 32
                    | field(await self.read_reg("ERR_LOG_ADDR_LO"), "ERR_LOG_ADDR_LO", "ADDR"))
            await self.write_reg("ERR_LOG_POP", 1)
            key = (field(info, "ERR_LOG_INFO", "ID"), field(info, "ERR_LOG_INFO", "TAG"), addr)
            kind = field(info, "ERR_LOG_INFO", "TYPE")
            if not field(info, "ERR_LOG_INFO", "VALID") or kind != ERR_TYPE["TIMEOUT"] or not candidates.get(key):
                judge.problems.append(f"{name}: error log entry type {kind} ID {key[0]:#x} tag {key[1]:#x} "
                                      f"address 0x{key[2]:x} names no wait that timed out")
            else:
                candidates[key].pop()
        await self.write_reg("ERR_STATUS", ERR_CLEAR)
        if field(await self.read_reg("ERR_LOG_COUNT"), "ERR_LOG_COUNT", "COUNT"):
            judge.problems.append(f"{name}: error log not empty after {count} pops")

    def finish_check(self):
        problems = self.judge.problems
        self.env.log.info("%d rounds, %d waits, %d timed out, %d rule breaks", self.rounds,
                          len(self.home.waits), self.timeouts, len(problems))
        for problem in problems:
            self.env.log.error("%s", problem)
        if problems:
            raise AssertionError(f"{len(problems)} breaks of the timeout rule (Interface Specification, "
                                 f"section 8.2), first: {problems[0]}")

    async def finish(self):
        await self.env.finish()
        if self.home.crd_tokens:
            self.judge.problems.append(f"{self.home.crd_tokens} credit grants neither spent nor returned")
        self.finish_check()


def background_plan(kind):
    # Nothing else is retried
    return {"grant": FAST_GRANT, "comp": FAST_COMP, "read": FAST_READ}.get(kind)


# ============================================================================
# Tests
# ============================================================================

def write_trackers():
    _, params = build_cfg_expected()
    return params["WR_TRACKERS"]


async def filed_round(run, name):
    """Three relaxed 16-line writes and three 16-line reads, every answer just past the window."""
    env = run.env
    late = 4 * (run.prescale + 1) + SLACK
    burst = 16 * LINE_BYTES
    since = env.cycle
    first_wait = len(run.home.waits)
    events = []
    for index in range(3):
        write_addr = WRITE_BASE + index * PAGE
        read_addr = READ_BASE + index * PAGE
        for line in range(16):
            run.plans[("grant", write_addr // LINE_BYTES + line)] = late
            run.plans[("read", read_addr // LINE_BYTES + line)] = late
        events.append(env.write_nowait(write_addr, env.rng.randbytes(burst), awid=1 + index, user=1))
        events.append(env.read_nowait(read_addr, burst, arid=4 + index))
    await run.wait_events(events, 8 * late, name)
    await run.settle()
    await run.close_round(name, first_wait, since)
    await run.contain_clear()


async def commit_and_grant_round(run, name, head_delay, base, chain, relaxed_lines):
    """COMMIT waits and grant waits started in the same cycles, all answered after the window.

    A chain of strict single-line writes takes its GRANT while the head's is held back,
    so the chain commits one line per cycle once the head's GRANT arrives. The relaxed
    writes behind the chain send their grant requests in those same cycles, because
    their W beats follow the chain's or because each commit frees the write tracker
    that one of their lines waits for.
    """
    env = run.env
    late = 4 * (run.prescale + 1) + SLACK

    # No COMP arrives while the expired records are handled, so only their number delays them
    comp_late = late + 200

    since = env.cycle
    first_wait = len(run.home.waits)
    head_line = base // LINE_BYTES
    run.plans[("grant", head_line)] = head_delay
    events = [env.write_nowait(base, env.rng.randbytes(LINE_BYTES), awid=0x10, user=0)]
    for index in range(1, chain + 1):
        line = head_line + index
        run.plans[("comp", line)] = comp_late
        events.append(env.write_nowait(line * LINE_BYTES, env.rng.randbytes(LINE_BYTES),
                                       awid=0x80 + index, user=0))
    relaxed = base + (chain + 1) * LINE_BYTES + PAGE
    for index in range(relaxed_lines // 16):
        for line in range(16):
            run.plans[("grant", relaxed // LINE_BYTES + line)] = late
        events.append(env.write_nowait(relaxed, env.rng.randbytes(16 * LINE_BYTES), awid=0x20 + index, user=1))
        relaxed += PAGE
    await run.wait_events(events, 8 * late + 2000, name)
    await run.settle()
    await run.close_round(name, first_wait, since)
    await run.contain_clear()


@cocotb.test()
async def test_timeouts_expire_together(dut):
    """Many waits started in one tick period, every answer just past the window."""
    run = TimeoutRun(dut, 199, max_cycles=80_000)
    trackers = write_trackers()
    await run.start()
    await filed_round(run, "three writes and three reads, answers 4 periods and 10 cycles late")
    base = WRITE_BASE + 16 * PAGE

    # The head's GRANT comes once every strict line behind it holds its own, and moves the
    # start of their COMMIT messages across one tick period
    for phase in range(10):
        head_delay = trackers + 20 + 20 * phase
        await commit_and_grant_round(run, f"TIMEOUT 199, COMMIT and grant waits together, head GRANT after "
                                     f"{head_delay}", head_delay, base, trackers - 1, trackers)
        base += 16 * PAGE

    # With a short period about two records expire per cycle, whatever the phase of the tick
    await run.set_prescale(19)
    for head_delay in (36, 40, 44, 48):
        await commit_and_grant_round(run, f"TIMEOUT 19, COMMIT and grant waits together, head GRANT after "
                                     f"{head_delay}", head_delay, base, 31, 32)
        base += 16 * PAGE
    await run.finish()


@cocotb.test()
async def test_timeout_under_comp_stream(dut):
    """A strict head left unanswered while relaxed lines take a COMP in every cycle."""
    prescale = 99
    period = prescale + 1
    hold = 3000
    strict_addr = WRITE_BASE
    strict_line = strict_addr // LINE_BYTES
    run = TimeoutRun(dut, prescale, max_cycles=30_000)
    env = run.env
    home = run.home
    run.plans[("grant", strict_line)] = hold
    await run.start()

    # Strict head
    since = env.cycle
    strict = env.write_nowait(strict_addr, env.rng.randbytes(LINE_BYTES), awid=0x10, user=0)
    await env.until(lambda: any(wait.addr == strict_line for wait in home.waits), 200)
    head = next(wait for wait in home.waits if wait.addr == strict_line)

    # Relaxed 4 KiB bursts on four IDs, enough to outlast the withheld GRANT
    bursts = (hold + 600) // (PAGE // LINE_BYTES)
    events = [env.write_nowait(BACKGROUND_BASE + index * PAGE, env.rng.randbytes(PAGE), awid=1 + index % 4,
                               user=1) for index in range(bursts)]
    await run.wait_events([strict] + events, 4 * hold, "strict head and relaxed bursts")
    await run.settle()

    # COMP density over the window in which the head times out
    edges = set(home.comp_edges)
    first, last = head.start + 3 * period, head.start + 4 * period + SLACK
    covered = sum(edge in edges for edge in range(first, last + 1))
    env.log.info("COMP at %d of the %d edges from %d to %d, %d COMMIT messages while the GRANT was withheld, "
                 "irq_o rose at edge %s", covered, last - first + 1, first, last,
                 sum(head.start <= wait.start < head.answer for wait in home.waits if wait.kind == "comp"),
                 run.irq_rise(since))
    await run.close_round("strict head under a COMP stream", 0, since)

    # The failed head needs nothing from the home to retire
    b_cycle = run.ref.b_cycle.get(head.line.txn.index)
    if b_cycle is None or b_cycle >= head.answer:
        run.judge.fault(head, f"B at edge {b_cycle}, not before the withheld GRANT")
    await run.finish()


@cocotb.test()
async def test_timeouts_random_edges(dut):
    """Rounds of waits answered around both ends of the window, under streams of COMP and READ_DATA."""
    rng = random.Random(cocotb.RANDOM_SEED * 17 + 3)
    run = TimeoutRun(dut, 63, max_cycles=120_000)
    env = run.env
    plans = run.plans
    trackers = write_trackers()
    await run.start()
    next_line = WRITE_BASE // LINE_BYTES
    next_read = READ_BASE // LINE_BYTES
    next_background = BACKGROUND_BASE

    for round_index in range(10):
        # Short periods put most answers within a few cycles of the expiry
        prescale = rng.choice((15, 31, 63, 99, 127, 199))
        period = prescale + 1
        await run.set_prescale(prescale)

        def edge_delay():
            pick = rng.random()
            if pick < 0.4:
                return 4 * period + SLACK + rng.randint(0, 6)
            if pick < 0.55:
                return 4 * period + SLACK + rng.randint(7, 60)
            if pick < 0.75:
                return 3 * period - SLACK - rng.randint(0, 6)
            return rng.randint(3 * period - SLACK + 1, 4 * period + SLACK - 1)

        since = env.cycle
        first_wait = len(run.home.waits)
        events = []
        axi_id = 0x20

        # Reads whose READ_DATA comes around the window, stamped ahead of this round's strict writes
        reads_before = len(run.ref.reads)
        count = rng.randint(2, 5)
        for _ in range(count):
            lines = rng.randint(1, 3)
            for line in range(lines):
                plans[("read", next_read + line)] = edge_delay()
            events.append(env.read_nowait(next_read * LINE_BYTES, lines * LINE_BYTES, arid=axi_id))
            next_read += lines + 1
            axi_id += 1
        await env.until(lambda: len(run.ref.reads) == reads_before + count, 200)

        # A strict head whose GRANT holds back a chain of strict lines, whose COMP comes around the
        # window. The head and the chain commit before any relaxed line of the round can time out,
        # so no containment window reaches them.
        head_delay = rng.randint(min(40, period // 2), min(period, 3 * period - SLACK - 10))
        chain = rng.randint(0, trackers - 8)
        plans[("grant", next_line)] = head_delay
        events.append(env.write_nowait(next_line * LINE_BYTES, env.rng.randbytes(LINE_BYTES), awid=axi_id))
        next_line += 2
        axi_id += 1
        for _ in range(chain):
            plans[("comp", next_line)] = edge_delay()
            events.append(env.write_nowait(next_line * LINE_BYTES, env.rng.randbytes(LINE_BYTES), awid=axi_id))
            next_line += 2
            axi_id += 1

        # Relaxed writes whose GRANT comes around the window, queued for the trackers the chain frees
        for _ in range(rng.randint(2, 6)):
            lines = rng.randint(1, 4)
            for line in range(lines):
                plans[("grant", next_line + line)] = edge_delay()
            events.append(env.write_nowait(next_line * LINE_BYTES, env.rng.randbytes(lines * LINE_BYTES),
                                           awid=axi_id, user=1))
            next_line += lines + 1
            axi_id += 1

        # A relaxed write retried at once, whose credit grant comes around the window
        plans[("retry", next_line)] = edge_delay()
        events.append(env.write_nowait(next_line * LINE_BYTES, env.rng.randbytes(LINE_BYTES),
                                       awid=axi_id, user=1))
        next_line += 2
        axi_id += 1

        # Single-line relaxed writes whose COMP comes around the window
        for _ in range(rng.randint(1, 6)):
            plans[("comp", next_line)] = edge_delay()
            events.append(env.write_nowait(next_line * LINE_BYTES, env.rng.randbytes(LINE_BYTES),
                                           awid=axi_id, user=1))
            next_line += 2
            axi_id += 1

        # Relaxed writes and reads whose COMP and READ_DATA cover the expiry of every wait above
        def stream(lines):
            nonlocal next_background
            started = []
            for index in range((lines + 63) // 64):
                started.append(env.write_nowait(next_background, env.rng.randbytes(PAGE),
                                                awid=index % 4, user=1))
                next_background += PAGE
                if index % 2:
                    started.append(env.read_nowait(next_background, PAGE, arid=8 + index % 4))
                    next_background += PAGE
            return started

        await env.wait_cycles(max(0, 3 * period - 60))
        background = stream(period + head_delay + 200)

        # Probes answered within a few cycles of the tick that the first timeout of the round
        # shows on irq_o. The tick is taken one cycle before the rise, and the offsets cover
        # any other latency of the interrupt.
        limit = env.cycle + 6 * period + 400
        while run.irq_rise(since) is None and env.cycle < limit and not all(event.is_set() for event in events):
            await RisingEdge(dut.clk)
        rise = run.irq_rise(since)
        probes = 0
        if rise is not None:
            tick = rise - 1

            def at_expiry(start, offset):
                first = tick + -(-(start + 1 - tick) // period) * period
                return first + 3 * period + offset - start

            for _ in range(rng.randint(4, 10)):
                kind = rng.choice(("grant", "comp", "read"))
                offset = rng.randint(-6, 6)
                delay = (lambda start, offset=offset: at_expiry(start, offset))
                if kind == "read":
                    plans[("read", next_read)] = delay
                    events.append(env.read_nowait(next_read * LINE_BYTES, LINE_BYTES, arid=axi_id))
                    next_read += 2
                else:
                    plans[(kind, next_line)] = delay
                    events.append(env.write_nowait(next_line * LINE_BYTES, env.rng.randbytes(LINE_BYTES),
                                                   awid=axi_id, user=1))
                    next_line += 2
                axi_id += 1
                probes += 1
            await env.wait_cycles(max(0, 3 * period - 60))
            background += stream(period + 200)
        await run.wait_events(events + background, 40 * period + 4000, f"round {round_index}")
        await run.settle()
        await run.close_round(f"round {round_index}, TIMEOUT {prescale}, head GRANT after {head_delay}, "
                              f"chain of {chain}, {probes} probes", first_wait, since)
        await run.contain_clear()
    await run.finish()
