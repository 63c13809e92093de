# ============================================================================
# snoop_model.py : reference model of line records, chains and snoops
# ============================================================================

from dataclasses import dataclass, field

from unit_common import FULL_MASK, expect

GRANT_FULL = 0
GRANT_PART = 1
CANCEL = 2

RSPA_GRANT = 0
RSPA_RETRY = 1
RSPA_ERROR = 2

RELEASED = 0
CANCELLED = 1

ERR_FABRIC = 0
ERR_POISON = 1
ERR_RETRY_LIMIT = 2
ERR_TIMEOUT = 3

SNOOP_BOUND = 16
EVENT_BOUND = 6


@dataclass
class Record:
    index: int
    rec: int
    trk: int
    addr: int
    mask: int
    bslot: int
    age: int
    rejected: bool
    state: str = "new"
    requests: list = field(default_factory=list)
    granted: bool = False
    grant_data: bool = False
    poison: bool = False
    comp_error: bool = False
    end_cycle: int = -1
    cancel_expected: bool = False
    cancel_shown: int = -1
    committed: bool = False
    requeue_expected: bool = False

    @property
    def empty(self):
        return self.mask == 0 or self.rejected

    @property
    def kind(self):
        return GRANT_FULL if self.mask == FULL_MASK else GRANT_PART


@dataclass
class Snoop:
    stag: int
    addr: int
    sent: int
    record: object = None
    answered: int = -1
    status: int = -1
    query: tuple = None
    retire_cycle: int = -1
    cancel_cycle: int = -1


class SnoopModel:
    """Protocol rules the unit must keep, checked event by event."""

    def __init__(self):
        self.records = []
        self.live = {}
        self.expected = []
        self.snoops = {}
        self.answered = []
        self.requests = 0

    # ------------------------------------------------------------------
    # Records
    # ------------------------------------------------------------------

    def enter(self, cycle, record):
        old = self.live.get(record.rec)
        if old is not None and old.empty:
            # an empty record ends unseen, once retired and its predecessor has ended
            expect(old.state == "empty_retired" and not self.older_active(old),
                   f"cycle {cycle}: record {record.rec} of an empty line reused before its predecessor ended")
            self.end(cycle, old)
        expect(record.rec not in self.live, f"cycle {cycle}: record {record.rec} handed out while live")
        record.index = len(self.records)
        self.records.append(record)
        self.live[record.rec] = record
        if record.empty:
            record.state = "empty"

    def older_active(self, record):
        return [other for other in self.records[:record.index]
                if other.addr == record.addr and not other.empty and other.state != "ended"]

    def end(self, cycle, record):
        record.state = "ended"
        record.end_cycle = cycle
        self.live.pop(record.rec, None)

    def wreq(self, cycle, kind, rec, addr, age, credited):
        record = self.live.get(rec)
        expect(record is not None, f"cycle {cycle}: request kind {kind} for record {rec}, which is not live")
        expect(addr == record.addr, f"cycle {cycle}: record {rec} request address {addr:#x}, "
               f"expected {record.addr:#x}")
        if kind == CANCEL:
            expect(record.cancel_expected, f"cycle {cycle}: CANCEL for record {rec} with no grant to cancel")
            record.cancel_expected = False
            record.granted = False
            for snoop in self.snoops.values():
                if snoop.record is record and snoop.answered < 0:
                    snoop.cancel_cycle = cycle
            self.end(cycle, record)
            return record
        expect(not record.empty, f"cycle {cycle}: request for record {rec}, whose line has no data")
        expect(kind == record.kind, f"cycle {cycle}: record {rec} asked kind {kind}, expected {record.kind}")
        expect(age == record.age, f"cycle {cycle}: record {rec} request age {age}, expected {record.age}")
        expect(record.state in ("new", "retried_credit", "requeued"),
               f"cycle {cycle}: record {rec} requested in state {record.state}")
        if record.state == "retried_credit":
            expect(credited, f"cycle {cycle}: reissue of record {rec} not marked credited")
        else:
            expect(not credited, f"cycle {cycle}: record {rec} request marked credited without a credit grant")
        older = self.older_active(record)
        expect(not older, f"cycle {cycle}: record {rec} requested line {record.addr:#x} while older record "
               f"{older[0].rec if older else 0} ({older[0].state if older else ''}) is live")
        record.state = "requested"
        record.requests.append((cycle, credited))
        self.requests += 1
        return record

    def show(self, cycle, kind, rec):
        """A request on wreq_valid, whether or not the fabric engine takes it."""
        if kind != CANCEL:
            return
        record = self.live.get(rec)
        expect(record is not None and record.cancel_expected,
               f"cycle {cycle}: CANCEL shown for record {rec}, which has no grant to cancel")
        if record.cancel_shown < 0:
            record.cancel_shown = cycle

    # ------------------------------------------------------------------
    # Expected unit outputs
    # ------------------------------------------------------------------

    def expect_event(self, cycle, kind, value, what):
        self.expected.append((cycle, kind, value, what))

    def event(self, cycle, kind, value):
        for item in self.expected:
            if item[1] == kind and item[2] == value:
                self.expected.remove(item)
                return
        expect(False, f"cycle {cycle}: unexpected {kind} {value}; waiting for "
               f"{[(item[1], item[2]) for item in self.expected]}")

    def check_overdue(self, cycle):
        for item in self.expected:
            expect(cycle - item[0] <= EVENT_BOUND, f"cycle {cycle}: {item[1]} {item[2]} for {item[3]} "
                   f"expected since cycle {item[0]}")

    # ------------------------------------------------------------------
    # Snoops
    # ------------------------------------------------------------------

    def snoop(self, cycle, stag, addr):
        owner = [record for record in self.live.values()
                 if record.addr == addr and (record.granted or record.state == "committed")]
        snoop = Snoop(stag, addr, cycle, owner[0] if owner else None)
        self.snoops[stag] = snoop
        return snoop

    def answer(self, cycle, stag, status):
        snoop = self.snoops.get(stag)
        expect(snoop is not None and snoop.answered < 0, f"cycle {cycle}: SNP_RSP for unknown tag {stag}")
        snoop.answered = cycle
        snoop.status = status
        expect(cycle - snoop.sent <= SNOOP_BOUND, f"cycle {cycle}: snoop {stag} answered after "
               f"{cycle - snoop.sent} cycles")
        record = snoop.record
        if status == CANCELLED:
            expect(record is not None and (snoop.query is not None and snoop.query[1] == "drop"
                                           or record.cancel_expected),
                   f"cycle {cycle}: snoop {stag} CANCELLED with no dropped grant or queued CANCEL")
            if record.cancel_expected:
                # A CANCEL shown on wreq before the snoop entered the lookup counts as sent
                expect(record.cancel_shown < 0 or record.cancel_shown >= snoop.sent,
                       f"cycle {cycle}: snoop {stag} entered at {snoop.sent} answered CANCELLED, but the CANCEL "
                       f"of record {record.rec} was shown on wreq at {record.cancel_shown}")
                record.cancel_expected = False
                record.granted = False
                self.end(cycle, record)
        elif record is not None and snoop.query is not None:
            action = snoop.query[1]
            expect(action in ("force", "busy"), f"cycle {cycle}: snoop {stag} RELEASED after a {action}")
            expect(0 <= snoop.retire_cycle < cycle, f"cycle {cycle}: snoop {stag} RELEASED before the "
                   f"commit of record {record.rec} left the ordering engine")
        elif record is not None and record.granted and not record.committed:
            expect(0 <= snoop.cancel_cycle < cycle or 0 <= record.cancel_shown <= cycle,
                   f"cycle {cycle}: snoop {stag} sent at {snoop.sent} RELEASED while record {record.rec} holds a "
                   f"grant (state {record.state}, cancel queued {record.cancel_expected}, query {snoop.query})")
        self.answered.append(snoop)
        del self.snoops[stag]
        return snoop

    def check_end(self):
        expect(not self.snoops, f"snoops never answered: {sorted(self.snoops)}")
        expect(not self.expected, f"unit outputs never seen: {[(i[1], i[2], i[3]) for i in self.expected]}")
        left = [(record.rec, record.state) for record in self.live.values() if not record.empty]
        expect(not left, f"records still live: {left}")
