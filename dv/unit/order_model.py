# ============================================================================
# order_model.py : reference model of the write ordering engine
# ============================================================================

from dataclasses import dataclass, field

from unit_common import FULL_MASK, expect

PIPE_DEPTH = 2  # S1 select to S3 retire
RX_CREDITS = 8


@dataclass
class Line:
    index: int
    trk: int
    rec: int
    bslot: int
    addr: int
    mask: int
    strict: bool
    last: bool
    rejected: bool
    seq: int
    data: int
    enter_cycle: int
    granted: bool = False
    grant_cycle: int = -1
    grant_merging: bool = False
    merging: bool = False
    merge_cycle: int = -1
    poison: bool = False
    failed: bool = False
    force_cycle: int = -1
    drop_cycle: int = -1
    select_cycle: int = -1
    retire_cycle: int = -1
    head_turn: bool = False
    outcome: str = ""
    events: list = field(default_factory=list)

    @property
    def empty(self):
        return self.mask == 0 or self.rejected


@dataclass
class Window:
    first: int
    last: int = -1
    cleared: bool = False

    def covers(self, seq):
        if seq < self.first:
            return False
        return not self.cleared or seq <= self.last


@dataclass
class Query:
    cycle: int
    trk: int
    line: Line
    eligible: bool
    busy: bool


class OrderModel:
    """Legal behaviour of the ordering engine, checked event by event."""

    def __init__(self, merge_en, trackers):
        self.merge_en = merge_en
        self.trackers = trackers
        self.head_turn = min(RX_CREDITS, trackers // 2)
        self.forced_selects = {}
        self.queried = set()
        self.lines = []
        self.live = {}
        self.commit_seq = 0
        self.window = None
        self.windows = []
        self.commit_trace = []
        self.window_trace = []
        self.credit_trace = []
        self.bdone_expected = []
        self.bdone_seen = []
        self.queries = []
        self.query_history = []
        self.reserves = 0
        self.datos = 0
        self.commits = []
        self.early = []

    # ------------------------------------------------------------------
    # Inputs
    # ------------------------------------------------------------------

    def enter(self, cycle, spec, trk, data):
        expect(trk not in self.live, f"cycle {cycle}: tracker {trk} entered while still live")
        line = Line(index=len(self.lines), trk=trk, enter_cycle=cycle, data=data, **spec)
        self.lines.append(line)
        self.live[trk] = line
        return line

    def grant(self, cycle, trk, merging):
        line = self.live[trk]
        line.events.append((cycle, "grant", int(merging)))
        line.granted = True
        line.grant_cycle = cycle
        line.grant_merging = merging
        line.merging = merging
        if merging:
            line.merge_cycle = -1

    def merge_done(self, cycle, trk, poison):
        line = self.live[trk]
        line.events.append((cycle, "merge_done"))
        line.merging = False
        line.merge_cycle = cycle
        line.poison = poison

    def fail(self, cycle, trk):
        self.live[trk].failed = True
        self.live[trk].events.append((cycle, "fail"))

    def clear(self, cycle, strict_seq):
        if self.window is not None and not self.window.cleared:
            self.window.cleared = True
            self.window.last = strict_seq
            self.window.clear_cycle = cycle

    # ------------------------------------------------------------------
    # Queries
    # ------------------------------------------------------------------

    def query(self, cycle, trk, eligible, busy):
        expect(not (eligible and busy), f"cycle {cycle}: query of tracker {trk} is both eligible and busy")
        self.queries.append(Query(cycle, trk, self.live[trk], eligible, busy))
        self.query_history.append((cycle, trk, eligible, busy))
        self.queried.add((cycle, trk))

    def force(self, cycle, trk):
        self.live[trk].force_cycle = cycle
        self.live[trk].events.append((cycle, "force"))

    def drop(self, cycle, trk):
        line = self.live[trk]
        line.granted = False
        line.drop_cycle = cycle
        line.events.append((cycle, "drop"))

    def check_queries(self, now):
        """Queries are judged once every select up to their cycle is known."""
        waiting = []
        for query in self.queries:
            if now < query.cycle + PIPE_DEPTH and query.line.retire_cycle < 0:
                waiting.append(query)
                continue
            self.judge_query(query)
        self.queries = waiting

    def judge_query(self, query):
        line, cycle = query.line, query.cycle
        selected = line.select_cycle
        expect(selected != cycle, f"cycle {cycle}: tracker {line.trk} was selected in its own query cycle")
        if 0 <= selected < cycle:
            expect(query.busy and not query.eligible,
                   f"cycle {cycle}: tracker {line.trk} selected at {selected} must answer busy, "
                   f"saw eligible={query.eligible} busy={query.busy}")
            return
        # A line forced by an earlier snoop, merging or not, commits for this one too
        if 0 <= line.force_cycle < cycle:
            expect(query.busy and not query.eligible,
                   f"cycle {cycle}: tracker {line.trk} forced at {line.force_cycle} must answer busy, "
                   f"saw eligible={query.eligible} busy={query.busy}")
            return
        # A grant delivered in the query cycle counts, on the port or with the
        # query, and a drop in that cycle is this query's own answer. A merge
        # in progress does not matter, because the forced commit waits for its
        # done. A failure counts from the cycle after it arrived.
        granted = failed = False
        for event in line.events:
            if event[0] > cycle or (event[0] == cycle and event[1] != "grant"):
                continue
            if event[1] == "grant":
                granted = True
            elif event[1] == "drop":
                granted = False
            elif event[1] == "fail":
                failed = True
        head = all(0 <= older.select_cycle < cycle for older in self.lines[:line.index])
        eligible = granted and not failed and (not line.strict or head)
        expect(not query.busy, f"cycle {cycle}: tracker {line.trk} ({self.describe(line)}) not selected before "
               f"the query but answered busy; selected at {selected}, retired at {line.retire_cycle}, granted at "
               f"{line.grant_cycle}, forced at {line.force_cycle}, dropped at {line.drop_cycle}, queries "
               f"{[q for q in self.query_history if cycle - 20 <= q[0] <= cycle]}")
        expect(query.eligible == eligible,
               f"cycle {cycle}: tracker {line.trk} eligible expected {eligible} saw {query.eligible} "
               f"(granted={granted} merging={line.grant_merging and line.merge_cycle < cycle} head={head} "
               f"strict={line.strict})")

    # ------------------------------------------------------------------
    # Outputs
    # ------------------------------------------------------------------

    def reserve(self, cycle, credit):
        expect(credit, f"cycle {cycle}: DAT.O credit reserved while dato_credit_i was low")
        self.reserves += 1

    def retire(self, cycle, event, dato):
        trk = event["trk"]
        expect(trk in self.live, f"cycle {cycle}: retire of tracker {trk}, which holds no line")
        line = self.live.pop(trk)
        line.retire_cycle = cycle
        line.select_cycle = cycle - PIPE_DEPTH
        older = self.lines[:line.index]
        in_order = all(other.retire_cycle >= 0 for other in older)
        expect(event["rec"] == line.rec, f"cycle {cycle}: tracker {trk} retired with record "
               f"{event['rec']}, expected {line.rec}")
        self.check_head_turn(line)

        contained = line.strict and self.window is not None and self.window.covers(line.seq)
        no_traffic = line.empty or line.failed or contained
        if no_traffic:
            expect(event["no_traffic"], f"cycle {cycle}: tracker {trk} (seq {line.seq}) should retire "
                   f"without traffic (empty={line.empty} failed={line.failed} contained={contained})")
            expect(dato is None, f"cycle {cycle}: DAT.O beat for a line retiring without traffic")
            # An empty relaxed line needs no grant, so it may retire ahead of older lines
            order_free = line.empty and not line.strict and not line.failed
            if not in_order and not order_free:
                expect(False, f"cycle {cycle}: tracker {trk} ({self.describe(line)}) retired without traffic "
                       f"ahead of an older line ({self.describe(self.oldest_live(line))})")
            if not in_order:
                self.early.append(line)
            if not line.rejected or line.failed or contained:
                expect(event["failed"] == (line.failed or contained),
                       f"cycle {cycle}: tracker {trk} failed flag {event['failed']}, "
                       f"expected {line.failed or contained}")
            expect(not event["forced"], f"cycle {cycle}: tracker {trk} retired without traffic marked forced")
            error = line.rejected or line.failed or contained
            self.bdone_expected.append((cycle, line.bslot, int(error), trk))
            line.outcome = "failed" if (line.failed or contained) else "empty"
            if line.failed and self.window is None:
                first = line.seq if line.strict else self.commit_seq + 1
                self.window = Window(first)
                self.window.open_cycle = cycle
                self.windows.append(self.window)
        else:
            expect(not event["no_traffic"] and not event["failed"],
                   f"cycle {cycle}: tracker {trk} (seq {line.seq}) should commit, saw no_traffic="
                   f"{event['no_traffic']} failed={event['failed']}")
            expect(dato is not None, f"cycle {cycle}: commit of tracker {trk} without a DAT.O beat")
            expect(line.granted and 0 <= line.grant_cycle <= line.select_cycle,
                   f"cycle {cycle}: tracker {trk} committed without a grant before its select")
            expect(not line.merging and line.merge_cycle <= line.select_cycle,
                   f"cycle {cycle}: tracker {trk} committed before its merge finished")
            if line.strict:
                expect(in_order, f"cycle {cycle}: strict tracker {trk} (seq {line.seq}) passed an older line")
            if line.force_cycle >= 0:
                expect(event["forced"], f"cycle {cycle}: forced tracker {trk} retired without the forced flag")
                expect(line.force_cycle < line.select_cycle,
                       f"cycle {cycle}: forced tracker {trk} selected before its force")
                # A line forced during its merge is due from the merge done on
                start = max(line.force_cycle, line.merge_cycle)
                passed = [other for other in self.commits
                          if start < other.select_cycle < line.select_cycle
                          and not 0 <= other.force_cycle < other.select_cycle and not other.head_turn]
                if passed:
                    other = passed[0]
                    expect(False, f"cycle {cycle}: tracker {other.trk} ({self.describe(other)}) selected at "
                           f"{other.select_cycle} went ahead of tracker {trk} ({self.describe(line)}) forced at "
                           f"{line.force_cycle} and selected at {line.select_cycle}; queries between: "
                           f"{[q for q in self.query_history if line.force_cycle <= q[0] <= line.select_cycle]}")
                self.check_decision_order(line)
                stalls = sum(1 for c, credit in self.credit_trace
                             if start < c < line.select_cycle and not credit)
                forced = sum(1 for other in self.commits
                             if start < other.select_cycle < line.select_cycle)
                expect(line.select_cycle - start <= 1 + stalls + forced,
                       f"cycle {cycle}: forced tracker {trk} waited {line.select_cycle - start} "
                       f"cycles for select after its force and merge with {stalls} credit stalls and "
                       f"{forced} other forced commits")
            else:
                expect(not event["forced"], f"cycle {cycle}: tracker {trk} marked forced without a force")
            self.check_dato(cycle, line, dato)
            self.commits.append(line)
            if line.force_cycle >= 0:
                self.forced_selects[line.select_cycle] = line
            line.outcome = "committed"

        if line.strict and line.last:
            self.commit_seq = line.seq

    def check_decision_order(self, line):
        """Forced commits are selected in the order of the snoop decisions that forced them.

        A line forced earlier is due from the cycle after its force, or after
        its merge done if it was forced during its merge. A due line goes
        ahead of every line forced after it, except a head that takes its
        head turn.
        """
        if line.head_turn:
            return
        for other in self.lines:
            if other is line or not 0 <= other.force_cycle < line.force_cycle:
                continue
            if 0 <= other.select_cycle < line.select_cycle:
                continue
            _, merging, _ = self.state_at(other, line.select_cycle)
            if not merging:
                expect(False, f"cycle {line.select_cycle}: tracker {line.trk} ({self.describe(line)}) forced at "
                       f"{line.force_cycle} was selected ahead of tracker {other.trk} ({self.describe(other)}) "
                       f"forced earlier at {other.force_cycle}")

    def check_head_turn(self, line):
        """Selections that the line lost to forced commits while it was the open head.

        After HEAD_TURN such losses the head wins the next selection over the
        forced commits, so it never loses more. A head is open while it is
        ready, not under a query, and past the cycle after it entered.
        """
        older = self.lines[:line.index]
        if any(other.select_cycle < 0 or other.select_cycle >= line.select_cycle for other in older):
            return
        start = max([line.enter_cycle + 2] + [other.select_cycle + 1 for other in older])
        lost = 0
        for cycle in range(start, line.select_cycle):
            granted, merging, failed = self.state_at(line, cycle)
            ready = not merging and (granted or failed or line.empty)
            winner = self.forced_selects.get(cycle)
            if ready and (cycle, line.trk) not in self.queried and winner is not None and winner is not line:
                lost += 1
                expect(lost <= self.head_turn,
                       f"cycle {cycle}: head tracker {line.trk} ({self.describe(line)}) lost selection {lost} "
                       f"to forced tracker {winner.trk}, only {self.head_turn} are allowed")
        line.head_turn = lost == self.head_turn

    def oldest_live(self, line):
        return next(other for other in self.lines[:line.index] if other.retire_cycle < 0)

    @staticmethod
    def describe(line):
        kind = "strict" if line.strict else "relaxed"
        return (f"{kind} seq {line.seq} mask {line.mask:#x} rejected {int(line.rejected)} "
                f"failed {int(line.failed)} granted {int(line.granted)} tracker {line.trk} entered "
                f"{line.enter_cycle} events {line.events}")

    def check_dato(self, cycle, line, dato):
        mask = FULL_MASK if self.merge_en else line.mask
        expect(dato["tag"] == line.rec, f"cycle {cycle}: DAT.O tag {dato['tag']:#x}, expected record {line.rec}")
        expect(dato["addr"] == line.addr, f"cycle {cycle}: DAT.O address {dato['addr']:#x}, "
               f"expected {line.addr:#x}")
        expect(dato["mask"] == mask, f"cycle {cycle}: DAT.O mask {dato['mask']:#018x}, expected {mask:#018x}")
        expect(dato["data"] == line.data, f"cycle {cycle}: DAT.O data differs from tracker {line.trk}'s line")
        expect(dato["poison"] == int(line.poison), f"cycle {cycle}: DAT.O poison {dato['poison']}, "
               f"expected {int(line.poison)}")

    def dato_beat(self, cycle):
        self.datos += 1
        expect(self.datos <= self.reserves, f"cycle {cycle}: DAT.O beat without a reserved credit")

    def bdone(self, cycle, bslot, error):
        self.bdone_seen.append((cycle, bslot, error))

    # ------------------------------------------------------------------
    # Traces
    # ------------------------------------------------------------------

    def trace(self, cycle, commit_seq, contain, credit):
        if self.window is not None and self.window.cleared and self.commit_seq >= self.window.last:
            self.window = None
        self.commit_trace.append((self.commit_seq, commit_seq))
        state = None
        if self.window is not None:
            state = (self.window.first, self.window.cleared, self.window.last)
        self.window_trace.append((state, contain))
        self.credit_trace.append((cycle, credit))

    def check_end(self, slack=2):
        """Checks that need the cycles after an event, run once at the end."""
        for cycle, (_, seen) in enumerate(self.commit_trace):
            low, high = max(0, cycle - 1), min(len(self.commit_trace) - 1, cycle + slack)
            allowed = {self.commit_trace[c][0] for c in range(low, high + 1)}
            expect(seen in allowed, f"cycle {cycle}: commit_seq {seen}, model allows {sorted(allowed)}")

        for cycle, (_, contain) in enumerate(self.window_trace):
            low, high = max(0, cycle - 1), min(len(self.window_trace) - 1, cycle + slack)
            states = [self.window_trace[c][0] for c in range(low, high + 1)]
            expect(any(self.window_matches(state, contain) for state in states),
                   f"cycle {cycle}: containment {contain}, model {states}")

        for cycle in range(1, len(self.window_trace)):
            if self.window_trace[cycle][1]["epoch"] != self.window_trace[cycle - 1][1]["epoch"]:
                events = [getattr(w, name) for w in self.windows
                          for name in ("open_cycle", "clear_cycle") if hasattr(w, name)]
                expect(any(abs(cycle - event) <= slack + 1 for event in events),
                       f"cycle {cycle}: containment epoch changed with no open or clear near it")

        expect(len(self.bdone_seen) == len(self.bdone_expected),
               f"{len(self.bdone_seen)} bdone events, expected {len(self.bdone_expected)}")
        for (cycle, bslot, error, trk), (seen_cycle, seen_bslot, seen_error) in zip(self.bdone_expected,
                                                                                 self.bdone_seen):
            expect((bslot, error) == (seen_bslot, seen_error),
                   f"cycle {seen_cycle}: bdone slot {seen_bslot} error {seen_error}, expected slot {bslot} "
                   f"error {error} (tracker {trk} retired at {cycle})")
            expect(abs(seen_cycle - cycle) <= slack, f"cycle {seen_cycle}: bdone {abs(seen_cycle - cycle)} "
                   f"cycles away from its retirement at {cycle}")
        expect(self.reserves == self.datos, f"{self.reserves} credits reserved for {self.datos} DAT.O beats")
        expect(not self.live, f"trackers {sorted(self.live)} never retired")
        self.check_head_wait()

    # ------------------------------------------------------------------
    # Head bound
    # ------------------------------------------------------------------

    @staticmethod
    def state_at(line, cycle):
        """Grant, merge and failure of a line as the engine holds them in a cycle."""
        granted = merging = failed = False
        for event in line.events:
            if event[0] >= cycle:
                continue
            if event[1] == "grant":
                granted, merging = True, bool(event[2])
            elif event[1] == "merge_done":
                merging = False
            elif event[1] == "drop":
                granted = merging = False
            elif event[1] == "fail":
                failed = True
        return granted, merging, failed

    def check_head_wait(self):
        """A ready head is selected before it has waited WR_TRACKERS cycles.

        Cycles in which the head needs a DAT.O credit and none is free are not
        counted. A head that is contained, failed or empty needs no credit. A
        line is the head from the cycle after it entered until its select.
        """
        head, waited, worst, first = None, 0, 0, 0
        for cycle, credit in self.credit_trace:
            while first < len(self.lines) and 0 <= self.lines[first].select_cycle < cycle:
                first += 1
            oldest = None
            if first < len(self.lines) and self.lines[first].enter_cycle < cycle:
                oldest = self.lines[first]
            if oldest is not head:
                head, waited = oldest, 0
            if oldest is None:
                continue
            granted, merging, failed = self.state_at(oldest, cycle)
            ready = not merging and (granted or failed or oldest.empty)
            needs_credit = granted and not failed and oldest.outcome != "failed"
            if not ready or oldest.select_cycle == cycle:
                waited = 0
                continue
            if credit or not needs_credit:
                waited += 1
            worst = max(worst, waited)
            expect(waited < self.trackers,
                   f"cycle {cycle}: head tracker {oldest.trk} ({self.describe(oldest)}) has waited {waited} "
                   f"cycles ready, selected at {oldest.select_cycle}, credit {int(credit)}, needs credit "
                   f"{int(needs_credit)}")
        self.head_wait_worst = worst

    @staticmethod
    def window_matches(state, contain):
        if state is None:
            return not contain["open"]
        first, cleared, last = state
        if not cleared:
            return contain["open"] and contain["first"] == first
        return (not contain["open"] and contain["closed"] and contain["first"] == first
                and contain["last"] == last)
