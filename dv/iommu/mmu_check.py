# ============================================================================
# mmu_check.py : port event checker over the IOMMU model
# ============================================================================

from bisect import bisect_right
from collections import deque

from mmu_model import (
    CONTAINED, CONTAINED_OUTCOME, FAULT, FORWARD, LEFT_FORWARDED, LEFT_TERMINATED, QUEUED, RECORD_REGISTERS,
    REG_FLT_POP, CheckError, ModelError, describe, record_from_registers)
from mmu_tables import PA_MASK, RESP_SLVERR

TERMINATE = "terminate"
ATTRIBUTES = ("axi_id", "length", "size", "burst", "lock", "cache", "prot", "qos", "region")


class MmuChecker:
    """Takes what the testbench sees at the ports and raises CheckError on
    anything the specification does not allow."""

    def __init__(self, model):
        self.model = model
        model.on_complete = self._completed
        self.up_b_order = {}
        self.up_r_order = {}
        self.down_b_wait = {}
        self.down_r_wait = {}
        self.w_owner = 0
        self.down_w_owner = 0
        self.record_words = {}
        self.record_next = {True: 0, False: 0}
        self.dropped = []
        self.matched_records = []

    # ------------------------------------------------------------------ upstream requests
    def aw_accepted(self, cycle, axi_id, addr, **fields):
        txn = self.model.accept_aw(cycle, axi_id, addr, **fields)
        self.up_b_order.setdefault(axi_id, deque()).append(txn)
        return txn

    def ar_accepted(self, cycle, axi_id, addr, **fields):
        txn = self.model.accept_ar(cycle, axi_id, addr, **fields)
        self.up_r_order.setdefault(axi_id, deque()).append(txn)
        return txn

    def w_accepted(self, cycle, data, strb, last):
        writes = self.model.writes
        if self.w_owner >= len(writes):
            raise ModelError(f"cycle {cycle}: W beat accepted with no AW to own it")
        txn = writes[self.w_owner]
        txn.beats.append((data, strb, int(bool(last))))
        if len(txn.beats) == txn.length + 1:
            self.w_owner += 1

    # ------------------------------------------------------------------ leaving the queues
    def terminated(self, txn, cycle):
        """The design moved `txn` from its queue head to the local response path."""
        self._check_order(txn, cycle)
        self.model.resolve(txn, TERMINATE, cycle)

    def down_aw(self, cycle, axi_id, addr, length, size, burst, lock=0, cache=0, prot=0, qos=0,
                region=0, user=0):
        observed = dict(axi_id=axi_id, length=length, size=size, burst=burst, lock=lock, cache=cache,
                        prot=prot, qos=qos, region=region)
        txn = self._leave(self.model.writes, cycle, addr, observed)
        if user != txn.relaxed:
            raise CheckError(f"cycle {cycle}: {txn} AWUSER {user}, expected relaxed bit {txn.relaxed}")
        self.down_b_wait.setdefault(axi_id, deque()).append(txn)
        return txn

    def down_ar(self, cycle, axi_id, addr, length, size, burst, lock=0, cache=0, prot=0, qos=0,
                region=0):
        observed = dict(axi_id=axi_id, length=length, size=size, burst=burst, lock=lock, cache=cache,
                        prot=prot, qos=qos, region=region)
        txn = self._leave(self.model.reads, cycle, addr, observed)
        self.down_r_wait.setdefault(axi_id, deque()).append(txn)
        return txn

    def _leave(self, queue, cycle, addr, observed):
        if addr > PA_MASK:
            raise CheckError(f"cycle {cycle}: downstream address 0x{addr:x} wider than 48 bits")
        skipped = []
        first_error = None
        for txn in queue[self.model.oldest_waiting(queue is self.model.writes):]:
            if txn.state != QUEUED:
                continue
            if all(getattr(txn, name) == value for name, value in observed.items()):
                if self._forward_allowed(txn, cycle, addr):
                    # Older entries passed over were terminated unseen
                    for older in skipped:
                        self.model.resolve(older, TERMINATE, cycle, exact=False)
                    self._check_order(txn, cycle)
                    self.model.resolve(txn, FORWARD, cycle, addr)
                    return txn
                error = f"is not an allowed outcome of {txn}: " + outcome_text(self.model.outcomes(txn))
            else:
                error = f"does not carry the attributes of {txn}"
            first_error = first_error or CheckError(
                f"cycle {cycle}: downstream {txn.channel} to 0x{addr:x} {error}")
            if not self._may_terminate(txn):
                break
            skipped.append(txn)
        raise first_error or CheckError(
            f"cycle {cycle}: downstream address 0x{addr:x} {observed} with no transaction waiting")

    def _forward_allowed(self, txn, cycle, addr):
        txn.leave_cycle = cycle
        txn.leave_stamp = self.model.memory.stamp
        try:
            return any(outcome.action == FORWARD and outcome.pa == addr
                       for outcome in self.model.outcomes(txn, final=True))
        finally:
            txn.leave_cycle = txn.leave_stamp = None

    def _may_terminate(self, txn):
        return any(outcome.action != FORWARD for outcome in self.model.outcomes(txn))

    def _check_order(self, txn, cycle):
        """Queue order and the read gate. An older entry that is still waiting in
        the model but must have left unseen is taken as terminated."""
        model = self.model
        queue = model.writes if txn.write else model.reads
        for older in queue[model.oldest_waiting(txn.write):txn.index]:
            if older.state == QUEUED:
                self._infer_termination(older, txn, cycle, "left its queue ahead of")
        if txn.write:
            return
        for older in model.writes[model.oldest_waiting(True):]:
            if not older.older_than(txn):
                break
            if older.strict and older.state == QUEUED:
                self._infer_termination(older, txn, cycle, "left the AR queue while it waited for")
        older_count = bisect_right(model.writes, txn.cycle, key=lambda write: write.cycle)
        for older in reversed(model.writes[:older_count]):
            if older.state == QUEUED:
                continue
            if older.leave_cycle < cycle:
                break
            if older.strict and (older.state == LEFT_FORWARDED or older.term_exact):
                raise CheckError(f"cycle {cycle}: {txn} left the AR queue while older {older} "
                                 f"was still in the AW queue")

    def _infer_termination(self, older, txn, cycle, text):
        if not self._may_terminate(older):
            raise CheckError(f"cycle {cycle}: {txn} {text} older {older}")
        self.model.resolve(older, TERMINATE, cycle, exact=False)

    # ------------------------------------------------------------------ write data
    def down_w(self, cycle, data, strb, last):
        writes = self.model.writes
        while self.down_w_owner < len(writes) and writes[self.down_w_owner].state == LEFT_TERMINATED:
            self.down_w_owner += 1
        if self.down_w_owner >= len(writes) or writes[self.down_w_owner].state != LEFT_FORWARDED:
            raise CheckError(f"cycle {cycle}: downstream W beat with no forwarded AW to own it")
        txn = writes[self.down_w_owner]
        if cycle < txn.leave_cycle:
            raise CheckError(f"cycle {cycle}: W beat of {txn} before its downstream AW")
        beat = txn.down_beats
        if beat >= len(txn.beats):
            raise CheckError(f"cycle {cycle}: downstream W beat {beat} of {txn} before it was accepted upstream")
        expected = txn.beats[beat]
        observed = (data, strb, int(bool(last)))
        if observed != expected:
            raise CheckError(f"cycle {cycle}: downstream W beat {beat} of {txn} differs "
                             f"(strb 0x{strb:x} last {int(bool(last))}, expected strb 0x{expected[1]:x} "
                             f"last {expected[2]}{', data differs' if data != expected[0] else ''})")
        txn.down_beats += 1
        if txn.down_beats == txn.length + 1:
            self.down_w_owner += 1

    # ------------------------------------------------------------------ responses
    def down_b(self, cycle, axi_id, resp):
        waiting = self.down_b_wait.get(axi_id)
        if not waiting:
            raise CheckError(f"cycle {cycle}: downstream B on ID {axi_id} with no write forwarded")
        txn = waiting.popleft()
        txn.down_responses.append(resp)

    def down_r(self, cycle, axi_id, data, resp, last):
        waiting = self.down_r_wait.get(axi_id)
        if not waiting:
            raise CheckError(f"cycle {cycle}: downstream R on ID {axi_id} with no read forwarded")
        txn = waiting[0]
        txn.down_responses.append((data, resp, int(bool(last))))
        if last:
            waiting.popleft()

    def up_b(self, cycle, axi_id, resp):
        txn = self._response_head(self.up_b_order, axi_id, cycle, "B")
        if txn.state == LEFT_FORWARDED:
            if not txn.down_responses:
                raise CheckError(f"cycle {cycle}: B on ID {axi_id} for {txn} before its downstream B "
                                 f"(a younger response overtook it)")
            expected = txn.down_responses[0]
        else:
            if len(txn.beats) < txn.length + 1:
                raise CheckError(f"cycle {cycle}: B for terminated {txn} before its last W beat was drained")
            expected = RESP_SLVERR
        if resp != expected:
            raise CheckError(f"cycle {cycle}: B for {txn} is {resp}, expected {expected}")
        self.up_b_order[axi_id].popleft()
        txn.responded = True
        txn.response_cycle = cycle

    def up_r(self, cycle, axi_id, data, resp, last):
        txn = self._response_head(self.up_r_order, axi_id, cycle, "R")
        beat = txn.up_beats
        if txn.state == LEFT_FORWARDED:
            if beat >= len(txn.down_responses):
                raise CheckError(f"cycle {cycle}: R beat {beat} on ID {axi_id} for {txn} before its "
                                 f"downstream beat (a younger response overtook it)")
            expected = txn.down_responses[beat]
        else:
            expected = (0, RESP_SLVERR, int(beat == txn.length))
        observed = (data, resp, int(bool(last)))
        if observed != expected:
            raise CheckError(f"cycle {cycle}: R beat {beat} for {txn} is resp {resp} last {int(bool(last))}"
                             f"{' data differs' if data != expected[0] else ''}, expected resp "
                             f"{expected[1]} last {expected[2]}")
        txn.up_beats += 1
        if observed[2]:
            self.up_r_order[axi_id].popleft()
            txn.responded = True
            txn.response_cycle = cycle

    def _response_head(self, order, axi_id, cycle, channel):
        pending = order.get(axi_id)
        if not pending:
            raise CheckError(f"cycle {cycle}: upstream {channel} on ID {axi_id} with nothing outstanding")
        txn = pending[0]
        if txn.state == QUEUED:
            # Terminated without being reported
            self._check_order(txn, cycle)
            self.model.resolve(txn, TERMINATE, cycle, exact=False)
        return txn

    # ------------------------------------------------------------------ registers
    def apb_write(self, cycle, addr, data, strb=0xF, pslverr=0):
        if addr & 0xFFF == REG_FLT_POP and not pslverr:
            self._pop(cycle)
        self.model.apb_write(cycle, addr, data, strb, pslverr)

    def apb_read(self, cycle, addr, prdata, pslverr=0):
        self.model.apb_read(cycle, addr, prdata, pslverr)
        if addr & 0xFFF in RECORD_REGISTERS:
            self.record_words[addr & 0xFFF] = prdata

    def _pop(self, cycle):
        if len(self.record_words) == len(RECORD_REGISTERS):
            record = record_from_registers(self.record_words)
            if any(self.record_words.values()):
                self.fault_record(cycle, record)
        self.record_words = {}

    def irq(self, cycle, value):
        allowed = self.model.irq_allowed(cycle)
        if value not in allowed:
            raise CheckError(f"cycle {cycle}: irq_o {value}, allowed {sorted(allowed)}")

    # ------------------------------------------------------------------ fault records
    def fault_record(self, cycle, record):
        """One record read from the fault queue, oldest first."""
        for write in (True, False):
            if self._match_record(write, record, cycle, skip_dropped=False):
                return
        if self.model.overflow_possible():
            for write in (True, False):
                if self._match_record(write, record, cycle, skip_dropped=True):
                    self.model.overflow_seen = True
                    return
        raise CheckError(f"cycle {cycle}: fault record {record} is not the next record of either queue")

    def _match_record(self, write, record, cycle, skip_dropped):
        model = self.model
        if record.write != int(write):
            return False
        queue = model.writes if write else model.reads
        passed = []
        for txn in queue[self.record_next[write]:]:
            if txn.state == LEFT_FORWARDED:
                continue
            if txn.state == QUEUED:
                # Entries leave in order, so a queued entry ahead of the record's
                # owner was terminated unseen, with or without a record of its own
                if not self._may_terminate(txn):
                    return False
                model.resolve(txn, TERMINATE, cycle, exact=False)
            options = model.allowed_terminations(txn)
            hits = [outcome for outcome in options if model.record(txn, outcome) == record]
            if hits:
                for earlier, settled in passed:
                    if settled is not None:
                        model.settle(earlier, settled)
                model.settle(txn, hits[0])
                self.record_next[write] = txn.index + 1
                self.matched_records.append((txn, record))
                return True
            quiet = [outcome for outcome in options if model.record(txn, outcome) is None]
            if quiet:
                passed.append((txn, quiet[0] if len(quiet) == 1 else None))
                continue
            if skip_dropped:
                # The queue was full when this record was pushed
                self.dropped.append(txn)
                passed.append((txn, next(iter(options)) if len(options) == 1 else None))
                continue
            return False
        return False

    # ------------------------------------------------------------------ invalidation
    def invalidation_completed(self, cycle):
        """Completion seen by the testbench (DONE, BUSY low or the interrupt)."""
        self.model.invalidation_completed(cycle)

    def _completed(self, command, cycle):
        """A transaction forwarded at or before the INV_CMD edge, or accepted by
        then and forwarded with an entry the command removed, has had its
        upstream response."""
        model = self.model
        for txn in model.writes + model.reads:
            if txn.state != LEFT_FORWARDED or txn.responded or txn.cycle > command.cycle:
                continue
            if txn.leave_cycle <= command.cycle:
                raise CheckError(f"cycle {cycle}: {command} completed before the response of "
                                 f"{txn}, forwarded at cycle {txn.leave_cycle}")
            if txn.outcome not in model.outcomes_without(txn, command):
                raise CheckError(f"cycle {cycle}: {command} completed before the response of "
                                 f"{txn}, which used an entry the command removed")

    # ------------------------------------------------------------------ end of test
    def finish(self):
        """Every accepted transaction left, was answered, and every W beat went where it belongs."""
        model = self.model
        for txn in model.writes + model.reads:
            if txn.state == QUEUED:
                raise CheckError(f"end of test: {txn} never left its queue")
            if not txn.responded:
                raise CheckError(f"end of test: {txn} never got its upstream response")
            if txn.write and txn.state == LEFT_FORWARDED and txn.down_beats != txn.length + 1:
                raise CheckError(f"end of test: {txn} sent {txn.down_beats} of {txn.length + 1} W beats downstream")
        if any(self.down_b_wait.values()) or any(self.down_r_wait.values()):
            raise CheckError("end of test: forwarded transactions without a downstream response")
        for txn in model.writes + model.reads:
            if txn.outcome == CONTAINED_OUTCOME and model.containment(txn) is False:
                raise CheckError(f"end of test: {txn} was terminated as contained, but no "
                                 f"terminated write contains it")

    def summary(self):
        counts = {FORWARD: 0, FAULT: 0, CONTAINED: 0, "open": 0}
        for txn in self.model.writes + self.model.reads:
            if txn.state == LEFT_FORWARDED:
                counts[FORWARD] += 1
            elif isinstance(txn.outcome, frozenset) or txn.outcome is None:
                counts["open"] += 1
            else:
                counts[txn.outcome.action] += 1
        return counts


def outcome_text(outcomes):
    return "; ".join(sorted(describe(outcome) for outcome in outcomes))
