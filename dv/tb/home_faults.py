# ============================================================================
# home_faults.py : home node with injected faults and its checker
# ============================================================================

from collections import deque
from dataclasses import dataclass

from home import (DATI_GRANT_DATA, DATI_READ_DATA, HELD, HomeNode, REQ_CANCEL, REQ_CRD_RETURN,
                  REQ_GRANT_FULL, REQ_GRANT_PART, REQ_READ, RSPA_ERROR, TAG_READ_BIT)
from refmodel import (FULL_MASK, Containment, ContainmentWorlds, LINE_BYTES, RESP_OKAY, RESP_SLVERR,
                      RefModel, mask_bits)
from regs import HDR


# ============================================================================
# Expected outcomes
# ============================================================================

@dataclass
class WritePlan:
    resp: int = RESP_OKAY
    commit: bool = True
    complete: bool = True


@dataclass
class ReadPlan:
    resp: int = RESP_SLVERR
    data: str = "zero"


class FaultRefModel(RefModel):
    """Reference model that also knows which transfers a test makes fail."""

    def __init__(self, relaxed_en=True, merge_en=True):
        super().__init__(relaxed_en=relaxed_en, merge_en=merge_en)
        self.write_plans = {}
        self.read_plans = {}
        self.waiting_write_plans = {}
        self.waiting_read_plans = {}
        self.dropped = set()

    # Plans matched by start address
    def plan_write(self, addr, resp=RESP_SLVERR, commit=False, complete=True):
        self.waiting_write_plans.setdefault(addr, deque()).append(WritePlan(resp, commit, complete))

    def plan_read(self, addr, resp=RESP_SLVERR, data="zero"):
        self.waiting_read_plans.setdefault(addr, deque()).append(ReadPlan(resp, data))

    def accept_aw(self, awid, addr, length, size, burst, lock, user, cycle):
        txn = super().accept_aw(awid, addr, length, size, burst, lock, user, cycle)
        waiting = self.waiting_write_plans.get(addr)
        if waiting:
            self.write_plans[txn.index] = waiting.popleft()
        return txn

    def accept_ar(self, arid, addr, length, size, burst, cycle):
        txn = super().accept_ar(arid, addr, length, size, burst, cycle)
        waiting = self.waiting_read_plans.get(addr)
        if waiting:
            self.read_plans[txn.index] = waiting.popleft()
        return txn

    def unmatched_plans(self):
        left = [hex(addr) for addr, queue in self.waiting_write_plans.items() if queue]
        left += [hex(addr) for addr, queue in self.waiting_read_plans.items() if queue]
        return left

    def write_plan(self, txn):
        return self.write_plans.get(txn.index)

    def read_plan(self, txn):
        return self.read_plans.get(txn.index) or ReadPlan(RESP_OKAY, "home")

    def may_commit(self, line):
        """Whether the plan lets the line commit; commit may be a list, one per line."""
        plan = self.write_plan(line.txn)
        if plan is None:
            return True
        if isinstance(plan.commit, (list, tuple)):
            return plan.commit[line.txn.lines.index(line)]
        return plan.commit

    def excused(self, line):
        return line.order in self.dropped or not self.may_commit(line)

    # Line ended without a commit
    def drop(self, addr, why, cycle):
        queue = self.pending_by_addr.get(addr)
        if not queue:
            return self._error(f"cycle {cycle}: {why} on line 0x{addr:x} with no write waiting")
        line = queue.popleft()
        if self.may_commit(line):
            return self._error(f"cycle {cycle}: {why} ended {line}, which must commit")
        self.dropped.add(line.order)
        return line

    def requester(self, addr):
        queue = self.pending_by_addr.get(addr)
        return queue[0] if queue else None

    def on_commit(self, addr, mask, data, pre_image, history_pos, cycle):
        queue = self.pending_by_addr.get(addr)
        if queue and self.excused(queue[0]):
            return self._error(f"cycle {cycle}: {queue[0]} committed, but it must fail")
        return super().on_commit(addr, mask, data, pre_image, history_pos, cycle)

    # Responses
    def on_b(self, bid, bresp, cycle):
        queue = self.b_pending.get(bid)
        if not queue:
            return self._error(f"cycle {cycle}: B with ID {bid} and no write outstanding")
        txn = queue.popleft()
        txn.bresp = bresp
        if not txn.complete:
            self._error(f"cycle {cycle}: B for {txn} before its last W beat")
        plan = self.write_plan(txn)
        expected = plan.resp if plan else (RESP_SLVERR if txn.rejected else RESP_OKAY)
        if bresp != expected:
            self._error(f"cycle {cycle}: B for {txn} is {bresp}, expected {expected}")
        for line in txn.lines:
            if line.empty:
                continue
            if self.excused(line):
                if line.committed:
                    self._error(f"cycle {cycle}: {line} committed, but it must fail")
            elif plan is not None and not plan.complete:
                continue
            elif line.comp_cycle is None or line.comp_cycle >= cycle:
                self._error(f"cycle {cycle}: B for {txn} before the COMP of {line}")
        return txn

    def on_r(self, rid, rdata, rresp, rlast, cycle, history):
        txn, beat, last = self._take_r_beat(rid, rlast, cycle)
        plan = self.read_plan(txn)
        if rresp != plan.resp:
            return self._error(f"cycle {cycle}: {txn} beat {beat} RRESP={rresp}, expected {plan.resp}")
        txn.values.append(rdata)
        if plan.data == "zero":
            if rdata != 0:
                self._error(f"cycle {cycle}: {txn} beat {beat} carries data, expected zero")
            return txn
        if plan.data == "any":
            return txn

        # Oldest acceptable version
        line_addr = txn.beats[beat] // LINE_BYTES
        floor = 0
        for line in self.strict_lines_by_addr.get(line_addr, ()):
            if line.txn.seq > txn.stamp:
                break
            if self.excused(line):
                continue
            if not line.committed:
                return self._error(f"cycle {cycle}: {txn} returned line 0x{line_addr:x} before "
                                   f"older strict {line} committed")
            floor = max(floor, line.history_pos)
        versions = history.versions(line_addr)
        if rdata not in versions[floor:]:
            self._error(f"cycle {cycle}: {txn} beat {beat} line 0x{line_addr:x} data matches no "
                        f"version at or after {floor} of {len(versions)}")
        return txn

    def final_check(self, history):
        self.check_drained()
        left = self.unmatched_plans()
        if left:
            self._error(f"end: planned transfers never accepted at {left}")
        return self.errors


# ============================================================================
# Home node with faults
# ============================================================================

class FaultHome(HomeNode):
    """Home node that answers chosen lines with errors, poison or silence.

    Write actions: error, retry, retry_fail (a RETRY past the limit), hold (grant
    withheld until release), hold_error, poison (GRANT_DATA poisoned),
    comp_error, hold_comp, hold_comp_error.
    Read actions: error, hold_error, retry, poison, hold (READ_DATA withheld
    until release), hold_poison.
    """

    def reset(self):
        super().reset()
        self.write_faults = getattr(self, "write_faults", {})
        self.read_faults = getattr(self, "read_faults", {})
        self.tags = {}
        self.data_actions = {}
        self.comp_actions = {}
        self.held = []
        self.requests = []
        self.commits = []
        self.cancels = []
        self.errors_sent = []
        self.snoop_responses = []
        self.crd_returns = 0
        self.error_delay = (2, 6)

    def inject(self, addr, action, read=False):
        table = self.read_faults if read else self.write_faults
        table.setdefault(addr, deque()).append(action)

    def _next(self, table, addr):
        queue = table.get(addr)
        return queue.popleft() if queue else None

    def _note_request(self, msg):
        self.tags[msg["tag"]] = msg["addr"]
        self.requests.append((self.now, msg["op"], msg["tag"], msg["addr"], msg["credited"]))

    def _send_error(self, tag, addr, hold=False):
        self.errors_sent.append((self.now, tag, addr))
        msg = ("rspa", RSPA_ERROR, tag)
        if hold:
            self.held.append(("rspa", msg, None))
        else:
            self.post("rspa", self.latency(self.error_delay), msg)

    # Write requests
    def _process_reqw(self):
        for msg in self.inbox["reqw"]:
            if msg.get("counted"):
                continue
            msg["counted"] = True
            if msg["op"] == REQ_CANCEL:
                self.cancels.append(msg)
                self.ref.drop(msg["addr"], "CANCEL", self.now)
            elif msg["op"] == REQ_CRD_RETURN:
                self.crd_returns += 1
        super()._process_reqw()

    def _grant_request(self, msg, state):
        addr, tag = msg["addr"], msg["tag"]
        self._note_request(msg)
        action = None if msg["credited"] else self._next(self.write_faults, addr)
        if action in ("error", "hold_error"):
            if tag & TAG_READ_BIT or state.grant is not None:
                self.fail(f"bad grant request for line 0x{addr:x} tag {tag:#x}")
            requester = self.ref.requester(addr)
            if requester is None or not requester.closed:
                self.fail(f"grant request for line 0x{addr:x} with no closed line waiting")
            self.ref.drop(addr, "ERROR", self.now)
            self._send_error(tag, addr, hold=action == "hold_error")
            return
        if action in ("retry", "retry_fail"):
            self._retry(tag)
            if action == "retry_fail":
                self.ref.drop(addr, "RETRY", self.now)
            return
        self._grant_with(action, msg, state)

    def _grant_with(self, action, msg, state):
        addr, tag = msg["addr"], msg["tag"]
        if action == "hold":
            self.cfg.slow_lines[addr] = HELD
        if action == "poison":
            self.data_actions[tag] = "poison"
        if action in ("comp_error", "hold_comp", "hold_comp_error"):
            self.comp_actions[tag] = action
        super()._grant_request(msg, state)
        self.cfg.slow_lines.pop(addr, None)

    # Read requests
    def _process_reqr(self):
        inbox = self.inbox["reqr"]
        kept = deque()
        while inbox:
            msg = inbox.popleft()
            if msg["op"] != REQ_READ or not self._read_fault(msg):
                kept.append(msg)
        inbox.extend(kept)
        super()._process_reqr()

    def _read_fault(self, msg):
        """Take the read's fault, and say whether it answered the read."""
        addr, tag = msg["addr"], msg["tag"]
        self._note_request(msg)
        action = None if msg["credited"] else self._next(self.read_faults, addr)
        if self._read_answered(action, tag, addr):
            return True
        if action in ("poison", "hold", "hold_poison"):
            self.data_actions[tag] = action
        return False

    def _read_answered(self, action, tag, addr):
        """Answer a read by its error or retry fault, and say whether it was."""
        if action in ("error", "hold_error"):
            self._consumed("reqr")
            self._send_error(tag, addr, hold=action == "hold_error")
            return True
        if action == "retry":
            self._consumed("reqr")
            self._retry(tag)
            return True
        return False

    # Snoop responses
    def _process_rsps(self):
        for msg in self.inbox["rsps"]:
            self.snoop_responses.append((self.now, msg["stag"], msg["status"]))
        super()._process_rsps()

    # Commits
    def _process_dato(self):
        for msg in self.inbox["dato"]:
            self.commits.append(msg)
            action = self.comp_actions.pop(msg["tag"], None)
            if action is not None:
                self.comp_actions[("comp", msg["tag"])] = action
        super()._process_dato()

    # Outgoing messages
    def post(self, lane, delay, msg, on_send=None):
        if lane == "dati":
            _, op, tag, poison, data = msg
            action = self.data_actions.pop(tag, None)
            if action in ("poison", "hold_poison") and op in (DATI_READ_DATA, DATI_GRANT_DATA):
                msg = ("dati", op, tag, 1, data)
            if action in ("hold", "hold_poison"):
                self.held.append((lane, msg, on_send))
                return
        elif lane == "rspc":
            _, status, tag = msg
            action = self.comp_actions.pop(("comp", tag), None)
            if action in ("comp_error", "hold_comp_error"):
                msg = ("rspc", 1, tag)
            if action in ("hold_comp", "hold_comp_error"):
                self.held.append((lane, msg, on_send))
                return
        super().post(lane, delay, msg, on_send)

    def release(self):
        """Send every withheld message and grant now."""
        held, self.held = self.held, []
        for lane, msg, on_send in held:
            super().post(lane, 0, msg, on_send)
        self._release_grants()
        return len(held)

    def release_tag(self, lane, tag):
        """Send the oldest withheld message on a lane that carries this tag."""
        for index, (held_lane, msg, on_send) in enumerate(self.held):
            if held_lane == lane and msg[2] == tag:
                del self.held[index]
                super().post(lane, 0, msg, on_send)
                return True
        return False

    def rewrite_held(self, lane, tag, data):
        """Give the oldest withheld data message of a tag new line data."""
        for index, (held_lane, msg, on_send) in enumerate(self.held):
            if held_lane == lane and msg[2] == tag:
                self.held[index] = (held_lane, msg[:4] + (data,), on_send)
                return True
        return False

    def holding(self):
        return bool(self.held) or self._holding_grants()

    # Link state
    def raise_link(self):
        """Raise fab_link_active_i, held low by a home built with link_delay=HELD."""
        self.link_cycle = self.now + 1

    # Queries for tests
    def commit_of(self, addr):
        return [msg for msg in self.commits if msg["addr"] == addr]

    def tag_of(self, addr, read=False):
        tags = [tag for _, op, tag, line, _ in self.requests
                if line == addr and (op == REQ_READ) == read]
        return tags[-1] if tags else None

    def request_cycle(self, addr, read=False):
        cycles = [cycle for cycle, op, _, line, _ in self.requests
                  if line == addr and (op == REQ_READ) == read]
        return cycles[0] if cycles else None



# ============================================================================
# Random fault mix
# ============================================================================

# Victim faults, keyed by the kind the test draws
WINDOW_KINDS = ("error", "retry_fail", "hold")
WRITE_KINDS = WINDOW_KINDS + ("comp_error", "hold_comp", "poison")
READ_KINDS = ("error", "poison", "hold", "retry_fail")

# Error log type each victim fault leaves
LOG_TYPE = {("write", "error"): "FABRIC", ("write", "retry_fail"): "RETRY_LIMIT",
            ("write", "hold"): "TIMEOUT", ("write", "comp_error"): "FABRIC",
            ("write", "hold_comp"): "TIMEOUT", ("write", "poison"): "POISON",
            ("read", "error"): "FABRIC", ("read", "poison"): "POISON",
            ("read", "hold"): "TIMEOUT", ("read", "retry_fail"): "RETRY_LIMIT"}


class MixRefModel(FaultRefModel):
    """Outcomes of a random fault mix, from victim faults and the containment rule.

    Every victim is one line of its own AXI transfer, at a line no other
    transfer uses. A victim write that fails opens a window at its own strict
    number, or at the next strict number when it is relaxed.
    """

    def __init__(self, relaxed_en=True, merge_en=True):
        super().__init__(relaxed_en=relaxed_en, merge_en=merge_en)
        self.contain = Containment()
        self.waiting_victims = {"write": {}, "read": {}}
        self.write_kind = {}
        self.read_kind = {}

    def victim(self, addr, kind, read=False):
        table = self.waiting_victims["read" if read else "write"]
        table.setdefault(addr, deque()).append(kind)

    def accept_aw(self, awid, addr, length, size, burst, lock, user, cycle):
        txn = RefModel.accept_aw(self, awid, addr, length, size, burst, lock, user, cycle)
        waiting = self.waiting_victims["write"].get(addr)
        if waiting:
            kind = waiting.popleft()
            self.write_kind[txn.index] = kind
            if kind in WINDOW_KINDS:
                first = txn.seq if txn.strict else len(self.strict_txns) + 1
                self.victim_window(first, txn.index)
        return txn

    def victim_window(self, first, opener):
        """A failing victim opens its window at acceptance."""
        self.contain.open(first, opener)

    def accept_ar(self, arid, addr, length, size, burst, cycle):
        txn = RefModel.accept_ar(self, arid, addr, length, size, burst, cycle)
        waiting = self.waiting_victims["read"].get(addr)
        if waiting:
            self.read_kind[txn.index] = waiting.popleft()
        return txn

    def clear(self):
        """Clear taking effect now, after this cycle's AW and AR were accepted."""
        return self.contain.clear(len(self.strict_txns), len(self.reads))

    def unmatched_plans(self):
        return [hex(addr) for table in self.waiting_victims.values()
                for addr, queue in table.items() if queue]

    # Line and transfer outcomes
    def may_commit(self, line):
        if self.write_kind.get(line.txn.index) in WINDOW_KINDS:
            return False
        return self.contain.holds_write(line.txn) is None

    def write_plan(self, txn):
        kind = self.write_kind.get(txn.index)
        contained = self.contain.holds_write(txn) is not None
        if txn.rejected or kind or contained:
            return WritePlan(RESP_SLVERR, not contained, kind != "hold_comp" or contained)
        return WritePlan(RESP_OKAY, True, True)

    def read_plan(self, txn):
        kind = self.read_kind.get(txn.index)
        if txn.rejected or self.contain.holds_read(txn) is not None:
            return ReadPlan(RESP_SLVERR, "zero")
        if kind == "error":
            return ReadPlan(RESP_SLVERR, "zero")
        if kind == "poison":
            return ReadPlan(RESP_SLVERR, "home")
        if kind:
            return ReadPlan(RESP_SLVERR, "any")
        return ReadPlan(RESP_OKAY, "home")

    def read_contained(self, txn):
        return self.contain.holds_read(txn) is not None

    def write_contained(self, txn):
        return self.contain.holds_write(txn) is not None

    def drop(self, addr, why, cycle):
        # A line past the retry limit may still spend its credit grant on a reissue
        if why != "RETRY":
            return super().drop(addr, why, cycle)
        line = self.requester(addr)
        if line is None or self.may_commit(line):
            return self._error(f"cycle {cycle}: RETRY past the limit on line 0x{addr:x}, "
                               f"which must commit")
        self.dropped.add(line.order)
        return line


class MixHome(FaultHome):
    """Fault home whose victims are never snooped or retried at random."""

    def reset(self):
        super().reset()
        self.write_faults = {}
        self.read_faults = {}
        self.held_since = []
        self.victim_lines = getattr(self, "victim_lines", set())
        self.snoop_chance = getattr(self, "snoop_chance", 0.0)
        self.retry_chance = getattr(self, "retry_chance", 0.0)

    def _forget_stale(self, msg):
        # A victim that never committed leaves its actions behind on a tag now reused
        tag = msg["tag"]
        if self.tags.get(tag) != msg["addr"]:
            self.comp_actions.pop(tag, None)
            self.data_actions.pop(tag, None)

    def _grant_request(self, msg, state):
        addr = msg["addr"]
        self._forget_stale(msg)
        if (addr not in self.victim_lines and not msg["credited"]
                and self.rng.random() < self.retry_chance):
            self.inject(addr, "retry")
        super()._grant_request(msg, state)

    def _process_reqr(self):
        for msg in self.inbox["reqr"]:
            if msg.get("drawn"):
                continue
            msg["drawn"] = True
            self._forget_stale(msg)
            if (msg["addr"] not in self.victim_lines and not msg["credited"]
                    and self.rng.random() < self.retry_chance):
                self.inject(msg["addr"], "retry", read=True)
        super()._process_reqr()

    def post(self, lane, delay, msg, on_send=None):
        held = len(self.held)
        super().post(lane, delay, msg, on_send)
        self.held_since += [self.now] * (len(self.held) - held)

    def _phantoms(self):
        super()._phantoms()
        if self.snoop_chance and self.rng.random() < self.snoop_chance:
            granted = [(addr, state.grant) for addr, state in self._granted_lines()
                       if addr not in self.victim_lines]
            if granted:
                addr, grant = self.rng.choice(granted)
                self._snoop(addr, grant, "phantom")

    def release_due(self, age):
        """Send every withheld message and grant held for at least `age` cycles."""
        kept, kept_since, count = [], [], 0
        for entry, since in zip(self.held, self.held_since):
            if self.now - since >= age:
                lane, msg, on_send = entry
                HomeNode.post(self, lane, 0, msg, on_send)
                count += 1
            else:
                kept.append(entry)
                kept_since.append(since)
        self.held, self.held_since = kept, kept_since
        count += self._release_grants(lambda grant: self.now - grant.request_cycle >= age)
        return count


def clear_written(dut):
    """An APB write of CTRL.CONTAIN_CLEAR completes in this cycle."""
    return bool(int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value)
                and int(dut.apb_pwrite.value) and int(dut.apb_paddr.value) & ~3 == HDR["CTRL_OFFSET"]
                and int(dut.apb_pwdata.value) & HDR["CTRL_CONTAIN_CLEAR_MASK"]
                and int(dut.apb_pstrb.value) & 1)


def watch_clears(env, clears):
    """Tell the model of each containment clear in the cycle its APB write completes.

    Every clear is appended to `clears` as (cycle, windows closed).
    """
    dut = env.dut
    sample = env._monitor

    def monitor():
        sample()
        if clear_written(dut):
            clears.append((env.cycle, env.ref.clear()))

    env._monitor = monitor


# ============================================================================
# Dense fault mix
# ============================================================================

# Faults that fail a write line on its own, so it may open a window
OWN_FAIL_KINDS = ("error", "retry_fail", "hold")


class DenseRefModel(RefModel):
    """Outcomes of a fault mix in which faults, windows and clears overlap.

    The home binds a fault to the line whose request takes it, so lines may be
    shared by any number of writes and reads. Which lines lie in a window can
    depend on retirement cycles that no port shows, so the containment state
    is a set of worlds (ContainmentWorlds) that observations narrow down.
    """

    def __init__(self, relaxed_en=True, merge_en=True):
        super().__init__(relaxed_en=relaxed_en, merge_en=merge_en)
        self.worlds = ContainmentWorlds()
        self.own_fail = {}
        self.line_fault = {}
        self.strict_before = {}
        self.read_faults = {}
        self.read_lines = {}
        self.unsure_reads = {}
        self.read_done = {}
        self.request_op = None

    # Acceptance
    def accept_aw(self, awid, addr, length, size, burst, lock, user, cycle):
        before = len(self.strict_txns)
        txn = super().accept_aw(awid, addr, length, size, burst, lock, user, cycle)
        self.strict_before[txn.index] = before
        return txn

    def accept_ar(self, arid, addr, length, size, burst, cycle):
        txn = super().accept_ar(arid, addr, length, size, burst, cycle)

        # ARREADY is low in the cycle after a clear that closes a window
        held = [index for index, clear in enumerate(self.worlds.clears) if clear[0] == cycle - 1]
        if held and not self.worlds.keep(lambda world, view: not any(view.closed[index] for index in held)):
            self._error(f"cycle {cycle}: {txn} accepted in the cycle after a clear that closed a window")
        return txn

    def clear(self, cycle):
        """Clear taking effect now, after this cycle's AW and AR were accepted."""
        self.worlds.clear(cycle, len(self.strict_txns), len(self.reads))

    # Per world
    def fails_in(self, view, line):
        return line.order in self.own_fail or self.worlds.holds_line(view, line)

    def maybe_contained(self, line):
        return any(self.worlds.holds_line(view, line) for view in self.worlds.views_all())

    def surely_contained(self, line):
        return all(self.worlds.holds_line(view, line) for view in self.worlds.views_all())

    # Requests, bound by the home
    def candidates(self, addr):
        """Lines that may have sent a request for `addr`: lines ahead of the sender have
        retired in a window without a request."""
        found = []
        for line in self.pending_by_addr.get(addr, ()):
            found.append(line)
            if line.order in self.own_fail or not self.maybe_contained(line):
                break
        return found

    def requester(self, addr):
        found = self.candidates(addr)
        if self.request_op is not None:
            for line in found:
                if (line.mask == FULL_MASK) == (self.request_op == 1):
                    return line
        return found[0] if found else None

    def sole_requester(self, addr):
        """The line that sent this request, when no other line can have sent it."""
        found = self.candidates(addr)
        if len(found) != 1 or found[0].order in self.own_fail or self.maybe_contained(found[0]):
            return None
        return found[0]

    def bind_write(self, line, kind, cycle):
        if kind in OWN_FAIL_KINDS:
            txn = line.txn
            first = txn.seq if txn.strict else self.strict_before[txn.index] + 1
            self.own_fail[line.order] = kind
            self.worlds.fail(line, first, cycle)
            # ERROR and a RETRY past the limit end the record at once (section 4.2)
            if kind in ("error", "retry_fail"):
                self.pending_by_addr[line.addr].remove(line)
        else:
            self.line_fault[line.order] = kind

    def poison_dropped(self, line):
        """The poisoned grant of the line was cancelled, so either response is allowed."""
        self.line_fault[line.order] = "poison_cancelled"

    def bind_read(self, addr, kind, tag, cycle):
        self.read_faults.setdefault(addr, []).append([kind, tag, cycle, None])

    def drop(self, addr, why, cycle):
        """A CANCEL ended the oldest live line of `addr`, which must be failing."""
        queue = self.pending_by_addr.get(addr)
        if not queue:
            return self._error(f"cycle {cycle}: {why} on line 0x{addr:x} with no write waiting")
        line = queue[0]
        if line.order not in self.own_fail:
            if not self.worlds.keep(lambda world, view: self.worlds.holds_line(view, line)):
                return self._error(f"cycle {cycle}: {why} ended {line}, which must commit")

            # A line in a window sends its CANCEL as the head
            self.worlds.retired_before(line.order, cycle)
        queue.popleft()
        return line

    # Commits
    def on_commit(self, addr, mask, data, pre_image, history_pos, cycle):
        queue = self.pending_by_addr.get(addr)
        if not queue:
            return self._error(f"cycle {cycle}: COMMIT to line 0x{addr:x} with no accepted write waiting")
        reasons = []
        chosen = {}

        def accept(world, view):
            ahead = [line for line in queue if not self.fails_in(view, line)]
            if not ahead:
                reasons.append("every waiting write fails")
                return False
            line = ahead[0]
            problem = self._commit_problem(line, view, mask, data, pre_image)
            if problem:
                reasons.append(problem)
                return False
            chosen.setdefault(line.order, line)
            return True

        self._advance_oldest()
        if not self.worlds.keep(accept):
            return self._error(f"cycle {cycle}: COMMIT to line 0x{addr:x}: {reasons[0]}")
        line = chosen[min(chosen)]
        if len(chosen) > 1:
            self.worlds.keep(lambda world, view: [item for item in queue
                                                  if not self.fails_in(view, item)][0] is line)

        # Lines ahead of it retired in a window
        while queue[0] is not line:
            queue.popleft()
        queue.popleft()
        line.committed = True
        line.history_pos = history_pos
        line.commit_cycle = cycle
        self.commits += 1
        if line.txn.strict:
            self.worlds.retired_before(line.order, cycle)
        return line

    def _commit_problem(self, line, view, mask, data, pre_image):
        if not line.closed:
            return f"{line} committed before its last beat was accepted"
        if line.txn.strict:
            for older in self.lines[self.oldest:line.order]:
                if not (older.committed or older.empty or self.fails_in(view, older)):
                    return f"strict {line} committed ahead of older {older}"
        bits = mask_bits(line.mask)
        if self.merge_en:
            if mask != FULL_MASK:
                return f"{line} COMMIT mask 0x{mask:016x}, merge builds commit full lines"
            if (data & ~bits) != (pre_image & ~bits):
                return f"{line} merged bytes differ from the home copy"
        elif mask != line.mask:
            return f"{line} COMMIT mask 0x{mask:016x}, expected 0x{line.mask:016x}"
        if (data & bits) != (line.data & bits):
            return f"{line} COMMIT data differs"
        return None

    def _advance_oldest(self):
        # A line in a window of every world stays in one, because worlds only narrow and a
        # later retirement never closes a window earlier
        lines = self.lines
        while self.oldest < len(lines):
            line = lines[self.oldest]
            if not (line.committed or line.empty or line.order in self.own_fail
                    or (line.closed and self.surely_contained(line))):
                break
            self.oldest += 1

    # AXI responses
    def expected_bresp(self, view, txn):
        """Allowed BRESP values in one world."""
        if txn.rejected:
            return {RESP_SLVERR}
        allowed = {RESP_OKAY}
        for line in txn.lines:
            if line.empty:
                continue
            fault = self.line_fault.get(line.order)
            if self.fails_in(view, line) or (fault and fault != "poison_cancelled"):
                return {RESP_SLVERR}
            if fault == "poison_cancelled":
                allowed.add(RESP_SLVERR)
        return allowed

    def on_b(self, bid, bresp, cycle):
        queue = self.b_pending.get(bid)
        if not queue:
            return self._error(f"cycle {cycle}: B with ID {bid} and no write outstanding")
        txn = queue.popleft()
        txn.bresp = bresp
        if not txn.complete:
            self._error(f"cycle {cycle}: B for {txn} before its last W beat")
        reasons = []

        def accept(world, view):
            expected = self.expected_bresp(view, txn)
            if bresp not in expected:
                reasons.append(f"B for {txn} is {bresp}, expected {sorted(expected)}")
                return False
            for line in txn.lines:
                if line.empty or self.fails_in(view, line) or self.line_fault.get(line.order) == "hold_comp":
                    continue
                if line.comp_cycle is None or line.comp_cycle >= cycle:
                    reasons.append(f"B for {txn} before the COMP of {line}")
                    return False
            return True

        self._advance_oldest()
        if not self.worlds.keep(accept):
            self._error(f"cycle {cycle}: {reasons[0]}")
        return txn

    def on_r(self, rid, rdata, rresp, rlast, cycle, history):
        txn, beat, last = self._take_r_beat(rid, rlast, cycle)
        if last:
            self.read_done[txn.index] = cycle
        txn.values.append(rdata)
        if txn.rejected:
            if rresp != RESP_SLVERR or rdata != 0:
                self._error(f"cycle {cycle}: rejected {txn} beat {beat} RRESP={rresp}, "
                            f"expected SLVERR with zero data")
            return txn

        # Beats of one line carry one answer
        line_addr = txn.beats[beat] // LINE_BYTES
        seen = self.read_lines.setdefault(txn.index, {})
        if line_addr in seen:
            if seen[line_addr] != (rresp, rdata):
                self._error(f"cycle {cycle}: {txn} beat {beat} answers line 0x{line_addr:x} "
                            f"differently from its earlier beat")
            return txn
        seen[line_addr] = (rresp, rdata)

        reasons = []
        fault = self._read_fault(line_addr, rresp, rdata, cycle, history) if rresp != RESP_OKAY else None

        def accept(world, view):
            if self.worlds.holds_read(view, txn):
                if rresp != RESP_SLVERR or rdata != 0:
                    reasons.append(f"{txn} beat {beat} RRESP={rresp}, expected SLVERR with zero data "
                                   f"from containment")
                    return False
                return True
            if rresp != RESP_OKAY:
                if fault is None:
                    reasons.append(f"{txn} beat {beat} RRESP={rresp} with no fault on line 0x{line_addr:x}")
                    return False
                return True
            problem = self._fresh_problem(view, txn, line_addr, rdata, history)
            if problem:
                reasons.append(problem)
                return False
            return True

        if not self.worlds.keep(accept):
            return self._error(f"cycle {cycle}: {reasons[0]}")

        # A fault is used up only when no world answers the read by containment
        if fault is not None:
            contained = [self.worlds.holds_read(view, txn) for view in self.worlds.views_all()]
            if not any(contained):
                fault[3] = txn
            elif not all(contained):
                self.unsure_reads[line_addr] = self.unsure_reads.get(line_addr, 0) + 1
        return txn

    def _read_fault(self, line_addr, rresp, rdata, cycle, history):
        """An unused read fault on the line that explains this answer, the most exact kind first."""
        if rresp != RESP_SLVERR:
            return None
        unused = [fault for fault in self.read_faults.get(line_addr, ())
                  if fault[3] is None and fault[2] < cycle]
        exact = "error" if rdata == 0 else "poison"
        for fault in sorted(unused, key=lambda fault: fault[0] != exact):
            kind = fault[0]
            if kind == "error" and rdata != 0:
                continue
            if kind == "poison" and rdata not in history.versions(line_addr):
                continue
            return fault
        return None

    def _fresh_problem(self, view, txn, line_addr, rdata, history):
        if txn.stamp and not self.strict_txns[txn.stamp - 1].complete:
            return f"{txn} returned before the data of older strict {self.strict_txns[txn.stamp - 1]} was accepted"
        floor = 0
        for line in self.strict_lines_by_addr.get(line_addr, ()):
            if line.txn.seq > txn.stamp:
                break
            if self.fails_in(view, line):
                continue
            if not line.committed:
                return f"{txn} returned line 0x{line_addr:x} before older strict {line} committed"
            floor = max(floor, line.history_pos)
        if rdata not in history.versions(line_addr)[floor:]:
            return f"{txn} line 0x{line_addr:x} data matches no version at or after {floor}"
        return None

    # Registers at the end, once every line has retired
    @staticmethod
    def window_registers_of(view):
        """(CONTAIN_OPEN, CONTAIN_FIRST, CONTAIN_LAST) of one world once every line has retired."""
        first = view.windows[-1].first if view.windows else 0
        closed = [window for window in view.windows if window.last is not None]
        last = closed[-1].last if closed else 0
        return int(view.open is not None), first & 0xFFFF, last & 0xFFFF

    def window_registers(self):
        return {self.window_registers_of(view) for view in self.worlds.views_all()}

    def final_check(self, history):
        reasons = []

        def accept(world, view):
            for line in self.lines:
                if line.empty or self.fails_in(view, line):
                    continue
                if not line.committed:
                    reasons.append(f"end: {line} never committed")
                    return False
                if line.comp_cycle is None:
                    reasons.append(f"end: {line} never completed")
                    return False
            return True

        if not self.worlds.keep(accept):
            self._error(reasons[0])
        for queue in self.b_pending.values():
            for txn in queue:
                self._error(f"end: {txn} never got B")
        for queue in self.r_pending.values():
            for txn in queue:
                self._error(f"end: {txn} got {txn.beats_seen} of {len(txn.beats)} R beats")
        for txn in self.w_queue:
            self._error(f"end: {txn} got {txn.beats_seen} of {len(txn.beats)} W beats")

        # Every read that took a fault answered SLVERR
        for addr, faults in self.read_faults.items():
            unused = sum(1 for fault in faults if fault[3] is None)
            if unused > self.unsure_reads.get(addr, 0):
                self._error(f"end: {unused} read faults on line 0x{addr:x} were never answered SLVERR")

        # Final memory image, folded from the commits seen
        for addr in history.addresses():
            image = history.initial(addr)
            for kind, payload in history.events(addr):
                if kind == "phantom":
                    image = payload
                else:
                    bits = mask_bits(payload.mask)
                    image = (image & ~bits) | (payload.data & bits)
            if image != history.memory(addr):
                self._error(f"end: memory line 0x{addr:x} differs from the model image")
        return self.errors


class DenseHome(MixHome):
    """Fault home that binds each fault to the request that takes it.

    Faults are queued per line and taken by the next request of that line
    whose sender the model can name. A request that may come from a line
    already retired in a window leaves the fault for a later request.
    """

    def reset(self):
        super().reset()
        self.consumed = []
        self.poisoned_tags = set()
        self.poison_lines = {}

    def post(self, lane, delay, msg, on_send=None):
        # A snoop may cancel a poisoned grant, and the line then merges a clean GRANT_DATA
        if lane == "dati" and msg[1] == DATI_GRANT_DATA:
            tag = msg[2]
            if self.data_actions.get(tag) == "poison":
                self.poisoned_tags.add(tag)
            elif tag in self.poisoned_tags:
                self.poisoned_tags.discard(tag)
                self.ref.poison_dropped(self.poison_lines[tag])
        super().post(lane, delay, msg, on_send)

    def _process_dato(self):
        # A merged line carries the poison of its GRANT_DATA
        for msg in self.inbox["dato"]:
            if msg.get("seen"):
                continue
            msg["seen"] = True
            expected = int(msg["tag"] in self.poisoned_tags)
            self.poisoned_tags.discard(msg["tag"])
            if msg["poison"] != expected:
                self.fail(f"COMMIT of line 0x{msg['addr']:x} tag {msg['tag']:#x} has poison "
                          f"{msg['poison']}, expected {expected}")
        super()._process_dato()

    def _process_reqw(self):
        for msg in self.inbox["reqw"]:
            if msg["op"] == REQ_CANCEL and not msg.get("seen"):
                msg["seen"] = True
                self.comp_actions.pop(msg["tag"], None)
                self.data_actions.pop(msg["tag"], None)
                self.poisoned_tags.discard(msg["tag"])
        super()._process_reqw()

    def _grant_request(self, msg, state):
        addr, tag, op = msg["addr"], msg["tag"], msg["op"]
        self._forget_stale(msg)
        self._note_request(msg)
        self.ref.request_op = op
        if msg["credited"]:
            HomeNode._grant_request(self, msg, state)
            return

        # The fault waits while the sender cannot be named, or for a partial grant
        line = self.ref.sole_requester(addr)
        queue = self.write_faults.get(addr)
        action = None
        if line is not None and queue and (queue[0] != "poison" or (self.merge_en and op == REQ_GRANT_PART)):
            action = queue.popleft()
        if action is None and addr not in self.victim_lines and self.rng.random() < self.retry_chance:
            self._retry(tag)
            return
        if action is None:
            HomeNode._grant_request(self, msg, state)
            return
        if (line.mask == FULL_MASK) != (op == REQ_GRANT_FULL):
            self.fail(f"grant request op {op} for {line}")

        self.consumed.append(("write", action, addr, tag, line))
        self.ref.bind_write(line, action, self.now)
        if action == "error":
            self._send_error(tag, addr)
            return
        if action == "retry_fail":
            self._retry(tag)
            return
        if action == "poison":
            self.poison_lines[tag] = line
        self._grant_with(action, msg, state)

    def _process_reqr(self):
        # Random retries are drawn here, not by the mix home
        FaultHome._process_reqr(self)

    def _read_fault(self, msg):
        addr, tag = msg["addr"], msg["tag"]
        self._forget_stale(msg)
        self._note_request(msg)
        action = None if msg["credited"] else self._next(self.read_faults, addr)
        if action is None:
            if (not msg["credited"] and addr not in self.victim_lines
                    and self.rng.random() < self.retry_chance):
                self._consumed("reqr")
                self._retry(tag)
                return True
            return False
        self.consumed.append(("read", action, addr, tag, None))
        self.ref.bind_read(addr, action, tag, self.now)
        if self._read_answered(action, tag, addr):
            return True
        self.data_actions[tag] = action
        return False
