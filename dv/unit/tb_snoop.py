# ============================================================================
# tb_snoop.py : unit tests of the snoop and hazard unit
# ============================================================================

from collections import deque

import cocotb

from snoop_model import (CANCEL, CANCELLED, ERR_FABRIC, ERR_POISON, ERR_RETRY_LIMIT, ERR_TIMEOUT,
                         GRANT_FULL, GRANT_PART, RELEASED, RSPA_ERROR, RSPA_GRANT, RSPA_RETRY, Record,
                         SnoopModel)
from unit_common import FULL_MASK, CycleBench, expect, signal_int, test_rng, write_figure

INPUTS = {
    "rec_pop_i": 0, "line_valid_i": 0, "line_trk_i": 0, "line_rec_i": 0, "line_bslot_i": 0, "line_id_i": 0,
    "line_addr_i": 0, "line_mask_i": 0, "line_strict_i": 0, "line_last_i": 0, "line_rejected_i": 0,
    "line_seq_i": 0, "line_age_i": 0, "wreq_ready_i": 0,
    "rspa_valid_i": 0, "rspa_op_i": 0, "rspa_tag_i": 0, "rspc_valid_i": 0, "rspc_status_i": 0, "rspc_tag_i": 0,
    "dati_valid_i": 0, "dati_op_i": 0, "dati_tag_i": 0, "dati_poison_i": 0,
    "reissue_valid_i": 0, "reissue_tag_i": 0, "limit_valid_i": 0, "limit_tag_i": 0,
    "snp_valid_i": 0, "snp_stag_i": 0, "snp_addr_i": 0, "snp_rsp_ready_i": 0,
    "snp_query_eligible_i": 0, "snp_query_busy_i": 0,
    "retire_valid_i": 0, "retire_trk_i": 0, "retire_rec_i": 0, "retire_forced_i": 0,
    "retire_no_traffic_i": 0, "retire_failed_i": 0, "timeout_tick_i": 0,
}

PIPE = 2
TRACKERS = 8
UNIT_SNOOP_BOUND = 13

# The fabric engine returns a SNP credit with each answer, so no more snoops
# than the link credits are ever in the unit
SNP_CREDITS = 8


class Tracker:
    """Ordering engine entry as the testbench keeps it."""

    def __init__(self, record):
        self.record = record
        self.granted = False
        self.merging = False
        self.merge_due = -1
        self.failed = False
        self.forced = False
        self.selected = -1
        self.retired = False


class SnoopBench(CycleBench):

    def __init__(self, dut, name, limit=4000):
        super().__init__(dut, limit)
        self.rng = test_rng(name)
        self.model = SnoopModel()
        self.trackers_free = list(range(TRACKERS))
        self.pending = deque()
        self.popped = None
        self.presenting = None
        self.age = 0
        self.order = []
        self.by_trk = {}
        self.retires = []
        self.hold = False
        self.pipe = PIPE
        self.tick_period = 0
        self.ticks = []

        # home and fabric engine
        self.responses = []
        self.policy = lambda record, attempt: "grant"
        self.retry_policy = lambda record, retries: "reissue"
        self.comp_delay = (3, 12)
        self.comp_status = lambda record: 0
        self.grant_poison = lambda record: False
        self.grant_delay = (3, 10)
        self.merge_en = True
        self.wreq_ready = lambda cycle: True
        self.snoop_queue = deque()
        self.relaxed = False
        self.stag = 0
        self.retries = {}
        self.late = []
        self.log = []
        self.shown = None

    async def start(self):
        await super().start(INPUTS)

    # ------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------

    def write(self, addr, mask=FULL_MASK, rejected=False):
        self.age += 1
        spec = dict(addr=addr, mask=mask, rejected=rejected, age=self.age, bslot=self.rng.randrange(256))
        self.pending.append(spec)
        return spec

    def snoop(self, addr, delay=0):
        self.stag = (self.stag + 1) % 256
        self.snoop_queue.append((self.now + delay, self.stag, addr))
        return self.stag

    def respond(self, delay, kind, record, **extra):
        self.responses.append((self.now + delay, kind, record, extra))

    def record_of(self, spec):
        for record in self.model.records:
            if record.age == spec["age"]:
                return record
        return None

    # ------------------------------------------------------------------
    # Cycle
    # ------------------------------------------------------------------

    async def cycle(self):
        dut = self.dut
        now = self.now
        model = self.model
        await self.settle()

        # front end: pop a record, then offer the line until it is taken
        popped = None
        if self.pending and self.popped is None and self.presenting is None and self.trackers_free \
                and signal_int(dut.rec_avail_o):
            popped = (self.pending.popleft(), signal_int(dut.rec_idx_o), self.trackers_free.pop(0))
            dut.rec_pop_i.value = 1
        else:
            dut.rec_pop_i.value = 0
        if self.presenting is None and self.popped is not None:
            self.presenting = self.popped
            self.popped = None
        if self.presenting is not None:
            spec, rec, trk = self.presenting
            dut.line_valid_i.value = 1
            dut.line_trk_i.value = trk
            dut.line_rec_i.value = rec
            dut.line_bslot_i.value = spec["bslot"]
            dut.line_addr_i.value = spec["addr"]
            dut.line_mask_i.value = spec["mask"]
            dut.line_strict_i.value = 1
            dut.line_last_i.value = 1
            dut.line_rejected_i.value = int(spec["rejected"])
            dut.line_seq_i.value = spec["age"]
            dut.line_age_i.value = spec["age"]
        else:
            dut.line_valid_i.value = 0

        # home and fabric engine messages due this cycle, one per lane
        lanes = {}
        for item in sorted(self.responses, key=lambda item: item[0]):
            due, kind, record, extra = item
            lane = {"grant_data": "dati"}.get(kind, "comp" if kind == "comp" else
                                             ("side" if kind in ("reissue", "limit") else "rspa"))
            if due <= now and lane not in lanes:
                lanes[lane] = item
                self.responses.remove(item)
        rspa = lanes.get("rspa")
        dut.rspa_valid_i.value = int(rspa is not None)
        if rspa is not None:
            op = {"grant": RSPA_GRANT, "retry": RSPA_RETRY, "error": RSPA_ERROR}[rspa[1]]
            dut.rspa_op_i.value = op
            dut.rspa_tag_i.value = rspa[2].rec
        dati = lanes.get("dati")
        dut.dati_valid_i.value = int(dati is not None)
        if dati is not None:
            dut.dati_op_i.value = 1
            dut.dati_tag_i.value = dati[2].rec
            dut.dati_poison_i.value = int(dati[3].get("poison", False))
        comp = lanes.get("comp")
        dut.rspc_valid_i.value = int(comp is not None)
        if comp is not None:
            dut.rspc_status_i.value = comp[3].get("status", 0)
            dut.rspc_tag_i.value = comp[2].rec
        side = lanes.get("side")
        dut.reissue_valid_i.value = int(side is not None and side[1] == "reissue")
        dut.limit_valid_i.value = int(side is not None and side[1] == "limit")
        if side is not None:
            dut.reissue_tag_i.value = side[2].rec
            dut.limit_tag_i.value = side[2].rec

        # snoops
        snoop = None
        if self.snoop_queue and self.snoop_queue[0][0] <= now and len(self.model.snoops) < SNP_CREDITS:
            snoop = self.snoop_queue[0]
            dut.snp_valid_i.value = 1
            dut.snp_stag_i.value = snoop[1]
            dut.snp_addr_i.value = snoop[2]
        else:
            dut.snp_valid_i.value = 0
        dut.snp_rsp_ready_i.value = 1
        tick = self.tick_period > 0 and now % self.tick_period == 0
        dut.timeout_tick_i.value = int(tick)
        if tick:
            self.ticks.append(now)
        ready = int(self.wreq_ready(now))
        dut.wreq_ready_i.value = ready

        # ordering engine: retire what was selected PIPE cycles ago
        retire = None
        for entry in self.order:
            if entry.selected >= 0 and not entry.retired and entry.selected + self.pipe == now:
                retire = entry
        dut.retire_valid_i.value = int(retire is not None)
        if retire is not None:
            record = retire.record
            no_traffic = record.empty or retire.failed
            dut.retire_trk_i.value = record.trk
            dut.retire_rec_i.value = record.rec
            dut.retire_forced_i.value = int(retire.forced)
            dut.retire_no_traffic_i.value = int(no_traffic)
            dut.retire_failed_i.value = int(retire.failed)

        # snoop query, answered from the ordering engine's state
        await self.settle()
        query = None
        if signal_int(dut.snp_query_valid_o):
            trk = signal_int(dut.snp_query_trk_o)
            entry = self.by_trk.get(trk)
            expect(entry is not None, f"cycle {now}: snoop query for tracker {trk}, which holds no line; "
                   f"log {self.log[-10:]}, retires "
                   f"{[(c, e.record.rec, e.record.trk, e.failed) for c, e in self.retires[-4:]]}")
            head = self.head()
            busy = entry.selected >= 0 and not entry.retired
            # The ordering engine counts a dataless grant that reaches it in the query cycle,
            # on the grant port or with the query itself
            query_grant = signal_int(dut.snp_query_grant_o)
            expect(not (query_grant and entry.granted), f"cycle {now}: query grant for tracker {trk}, "
                   f"which holds its grant already")
            granted = entry.granted or self.grant_in_cycle(trk) or query_grant
            eligible = (granted and not entry.merging and not busy and (entry is head or self.relaxed)
                        and not entry.failed)
            dut.snp_query_eligible_i.value = int(eligible)
            dut.snp_query_busy_i.value = int(busy)
            await self.settle()
            force, drop = signal_int(dut.snp_force_o), signal_int(dut.snp_drop_o)
            expect(not (force and drop), f"cycle {now}: force and drop together")
            if eligible:
                expect(force and not drop, f"cycle {now}: eligible tracker {trk} not forced")
            elif busy:
                expect(not force and not drop, f"cycle {now}: busy tracker {trk} forced or dropped")
            else:
                expect(drop and not force, f"cycle {now}: tracker {trk} neither eligible nor busy (granted "
                       f"{int(entry.granted)}, merging {int(entry.merging)}, head {int(entry is head)}) saw force "
                       f"{force} drop {drop}; log {self.log[-8:]}")
            query = (entry, "force" if force else ("drop" if drop else "busy"), query_grant)
        else:
            expect(not signal_int(dut.snp_query_grant_o), f"cycle {now}: query grant without a query")
            dut.snp_query_eligible_i.value = 0
            dut.snp_query_busy_i.value = 0
            expect(not signal_int(dut.snp_force_o) and not signal_int(dut.snp_drop_o),
                   f"cycle {now}: force or drop without a query")

        # sample
        await self.sample()
        out = {name: signal_int(getattr(dut, name)) for name in (
            "line_ready_o", "wreq_valid_o", "wreq_kind_o", "wreq_rec_o", "wreq_addr_o", "wreq_age_o",
            "wreq_credited_o", "snp_rsp_valid_o", "snp_rsp_status_o", "snp_rsp_stag_o",
            "grant_valid_o", "grant_trk_o", "grant_merging_o", "fail_valid_o", "fail_trk_o", "gdata_trk_o",
            "gdata_live_o", "bdone_valid_o", "bdone_bslot_o", "bdone_error_o", "err_valid_o", "err_kind_o",
            "err_tag_o", "err_addr_o", "idle_o")}
        for name in ("line_ready_o", "wreq_valid_o", "snp_rsp_valid_o", "grant_valid_o",
                     "fail_valid_o", "bdone_valid_o", "err_valid_o", "rec_avail_o"):
            expect(getattr(dut, name).value.is_resolvable, f"cycle {now}: {name} is unknown")
        await self.step()

        # ---------------- model update ----------------
        if popped is not None:
            self.popped = popped
        if self.presenting is not None and out["line_ready_o"]:
            spec, rec, trk = self.presenting
            self.presenting = None
            record = Record(index=0, rec=rec, trk=trk, addr=spec["addr"], mask=spec["mask"],
                            bslot=spec["bslot"], age=spec["age"], rejected=spec["rejected"])
            model.enter(now, record)
            entry = Tracker(record)
            self.order.append(entry)
            self.by_trk[trk] = entry

        if query is not None:
            entry, action, query_grant = query
            if query_grant:
                self.log.append((now, "query_grant", entry.record.trk))
                model.event(now, "grant", (entry.record.trk, 0))
                entry.granted = True
                entry.merging = False
            owner = [item for item in model.snoops.values() if item.record is entry.record and item.answered < 0]
            expect(owner, f"cycle {now}: query for tracker {entry.record.trk} with no snoop to its line")
            owner[0].query = (now, action)
            if action == "force":
                entry.forced = True
            elif action == "drop":
                entry.granted = False
                entry.merging = False
                entry.record.granted = False
                entry.record.state = "requeued"

        # fabric messages delivered this cycle
        if rspa is not None:
            self.deliver(now, rspa)
        if dati is not None:
            self.deliver(now, dati)
        if comp is not None and comp[2].state == "orphan":
            # the late COMP of a timed-out commit only ends its record
            model.end(now, comp[2])
        elif comp is not None:
            record = comp[2]
            error = comp[3].get("status", 0) == 1 or record.poison
            model.expect_event(now, "bdone", (record.bslot, int(error)), f"COMP of record {record.rec}")
            if comp[3].get("status", 0) == 1:
                model.expect_event(now, "err", (ERR_FABRIC, record.rec, record.addr), f"COMP error {record.rec}")
            model.end(now, record)
        if snoop is not None:
            self.log.append((now, "snoop", snoop[1], snoop[2]))
            self.snoop_queue.popleft()
            model.snoop(now, snoop[1], snoop[2])
        if side is not None:
            record = side[2]
            if side[1] == "reissue":
                record.state = "retried_credit"
            else:
                model.expect_event(now, "fail", record.trk, f"retry limit of record {record.rec}")
                model.expect_event(now, "err", (ERR_RETRY_LIMIT, record.rec, record.addr),
                                   f"retry limit of record {record.rec}")
                self.by_trk[record.trk].failed = True
                model.end(now, record)

        if retire is not None:
            self.log.append((now, "retire", retire.record.rec, int(retire.failed)))
            retire.retired = True
            self.retires.append((now, retire))
            record = retire.record
            del self.by_trk[record.trk]
            self.trackers_free.append(record.trk)
            for item in model.snoops.values():
                if item.record is record:
                    item.retire_cycle = now
            if record.empty:
                record.state = "empty_retired"
            elif retire.failed and record.granted:
                record.cancel_expected = True
            elif not retire.failed:
                record.state = "committed"
                record.committed = True
                status = self.comp_status(record)
                self.respond(self.rng.randint(*self.comp_delay), "comp", record, status=status)

        # unit outputs
        if out["wreq_valid_o"]:
            model.show(now, out["wreq_kind_o"], out["wreq_rec_o"])
            self.shown = (now, out["wreq_kind_o"], out["wreq_rec_o"])
        if out["wreq_valid_o"] and ready:
            record = model.wreq(now, out["wreq_kind_o"], out["wreq_rec_o"], out["wreq_addr_o"],
                                out["wreq_age_o"], out["wreq_credited_o"])
            self.log.append((now, "wreq", out["wreq_kind_o"], record.rec, out["wreq_credited_o"]))
            if out["wreq_kind_o"] != CANCEL:
                attempt = len(record.requests)
                self.home_answer(record, attempt)
        if out["snp_rsp_valid_o"]:
            answered = model.answer(now, out["snp_rsp_stag_o"], out["snp_rsp_status_o"])
            self.log.append((now, "snp_rsp", answered.stag, out["snp_rsp_status_o"]))
        if out["grant_valid_o"]:
            self.log.append((now, "grant_valid", out["grant_trk_o"]))
            model.event(now, "grant", (out["grant_trk_o"], out["grant_merging_o"]))
            entry = self.by_trk.get(out["grant_trk_o"])
            expect(entry is not None, f"cycle {now}: grant for tracker {out['grant_trk_o']} with no line")
            entry.granted = True
            entry.merging = bool(out["grant_merging_o"])
            if entry.merging:
                entry.merge_due = now + 3
        if out["fail_valid_o"]:
            model.event(now, "fail", out["fail_trk_o"])
            if out["fail_trk_o"] in self.by_trk:
                self.by_trk[out["fail_trk_o"]].failed = True
        if out["bdone_valid_o"]:
            model.event(now, "bdone", (out["bdone_bslot_o"], out["bdone_error_o"]))
        if out["err_valid_o"]:
            model.event(now, "err", (out["err_kind_o"], out["err_tag_o"] & 0xFF, out["err_addr_o"]))
        if dati is not None:
            record = dati[2]
            expect(out["gdata_live_o"] and out["gdata_trk_o"] == record.trk,
                   f"cycle {now}: GRANT_DATA for record {record.rec} gave gdata live {out['gdata_live_o']} "
                   f"tracker {out['gdata_trk_o']}, expected {record.trk}")
        model.check_overdue(now)
        self.idle = out["idle_o"]

        # ordering engine: merges finish, then one select per cycle
        for entry in self.order:
            if entry.merging and 0 <= entry.merge_due <= now:
                entry.merging = False
        self.select(now + 1, query)
        return out

    def grant_in_cycle(self, trk):
        dut = self.dut
        return (signal_int(dut.grant_valid_o) and signal_int(dut.grant_trk_o) == trk
                and not signal_int(dut.grant_merging_o))

    def deliver(self, now, item):
        _, kind, record, extra = item
        model = self.model
        self.log.append((now, "deliver", kind, record.rec))
        if kind in ("grant", "grant_data") and record.state == "orphan":
            # a late grant for a timed-out request goes straight back as CANCEL
            record.cancel_expected = True
            record.granted = True
            return
        if kind in ("grant", "grant_data"):
            record.granted = True
            record.state = "granted"
            record.poison = record.poison or extra.get("poison", False)
            model.expect_event(now, "grant", (record.trk, int(kind == "grant_data")), f"record {record.rec}")
            if extra.get("poison", False):
                # the poison event may be logged at the grant or at the COMP
                model.expect_event(now + 60, "err", (ERR_POISON, record.rec, record.addr), f"poison {record.rec}")
        elif kind == "retry":
            record.state = "retried"
            retries = self.retries.get(record.rec, 0) + 1
            self.retries[record.rec] = retries
            action = self.retry_policy(record, retries)
            self.respond(self.rng.randint(2, 8), action, record)
        elif kind == "error":
            model.expect_event(now, "fail", record.trk, f"ERROR on record {record.rec}")
            model.expect_event(now, "err", (ERR_FABRIC, record.rec, record.addr), f"ERROR on record {record.rec}")
            self.by_trk[record.trk].failed = True
            model.end(now, record)

    def home_answer(self, record, attempt):
        action = self.policy(record, attempt)
        if action == "grant":
            data = self.merge_en and record.kind == GRANT_PART
            self.respond(self.rng.randint(*self.grant_delay), "grant_data" if data else "grant", record,
                         poison=data and self.grant_poison(record))
        elif action == "late":
            self.late.append(record)
        elif action in ("retry", "error"):
            self.respond(self.rng.randint(*self.grant_delay), action, record)

    def head(self):
        for entry in self.order:
            if not entry.retired and entry.selected < 0:
                return entry
        return None

    def select(self, cycle, query):
        """Select for the next cycle: forced first, then the head."""
        if any(entry.selected == cycle for entry in self.order):
            return
        for entry in self.order:
            if entry.forced and entry.selected < 0 and not entry.retired:
                entry.selected = cycle
                return
        head = self.head()
        if head is None or self.hold:
            return
        record = head.record
        if record.empty or head.failed or (head.granted and not head.merging):
            head.selected = cycle

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def until(self, condition, limit=1500, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await self.cycle()
        expect(condition(), f"cycle {self.now}: timed out waiting for {what}; records "
               f"{[(r.rec, r.addr, r.state) for r in self.model.live.values()]}")

    async def finish(self):
        await self.until(lambda: not self.pending and self.popped is None and self.presenting is None
                         and all(entry.retired for entry in self.order) and not self.responses
                         and not self.snoop_queue and not self.model.snoops and not self.model.expected
                         and not [r for r in self.model.live.values() if not r.empty],
                         limit=3000, what="every line and snoop to finish")
        await self.run(8)
        self.model.check_end()
        expect(self.idle, f"cycle {self.now}: idle_o low after every record ended")


async def started(dut, name, **kwargs):
    bench = SnoopBench(dut, name, **kwargs)
    await bench.start()
    await bench.run(2)
    return bench


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def grant_kinds(dut):
    bench = await started(dut, "grant_kinds")
    specs = [bench.write(0x100 + number, mask) for number, mask in
             enumerate([FULL_MASK, 0xFF, 0, FULL_MASK >> 1, 1 << 63])]
    specs.append(bench.write(0x200, 0, rejected=True))
    await bench.finish()
    kinds = [(bench.record_of(spec).requests, spec["mask"]) for spec in specs]
    expect(len(bench.record_of(specs[0]).requests) == 1, "full line did not request once")
    expect(not bench.record_of(specs[2]).requests and not bench.record_of(specs[5]).requests,
           "an empty or rejected line requested a grant")
    wanted = [GRANT_FULL, GRANT_PART, None, GRANT_PART, GRANT_PART, None]
    seen = [None if not bench.record_of(spec).requests else
            next(entry[2] for entry in bench.log if entry[1] == "wreq" and entry[3] == bench.record_of(spec).rec)
            for spec in specs]
    expect(seen == wanted, f"request kinds {seen}, expected {wanted} ({kinds})")


@cocotb.test()
async def same_line_chain(dut):
    bench = await started(dut, "same_line_chain")
    bench.comp_delay = (15, 25)
    specs = [bench.write(0x777) for _ in range(5)]
    bench.write(0x778)
    await bench.finish()
    records = [bench.record_of(spec) for spec in specs]
    firsts = [record.requests[0][0] for record in records]
    ends = [record.end_cycle for record in records]
    expect(all(first > end for first, end in zip(firsts[1:], ends)),
           f"chained request before its predecessor's COMP: requests {firsts}, ends {ends}")
    write_figure("same_line_chain", f"requests {firsts}\nCOMP     {ends}")


@cocotb.test()
async def comp_during_lookup(dut):
    bench = await started(dut, "comp_during_lookup")
    seen = []
    for offset in range(0, 6):
        older = bench.write(0x900)
        await bench.until(lambda: bench.record_of(older) is not None
                          and bench.record_of(older).state == "committed", what="the older commit")
        record = bench.record_of(older)
        comp = [item for item in bench.responses if item[1] == "comp" and item[2] is record]
        bench.responses.remove(comp[0])
        younger = bench.write(0x900)
        await bench.until(lambda: bench.popped is not None, what="the younger record")
        # the younger line is offered in the next cycle and its lookup starts there
        bench.respond(offset, "comp", record, status=0)
        await bench.until(lambda: bench.record_of(younger) is not None
                          and bench.record_of(younger).requests, limit=200,
                          what=f"the younger request with COMP at offset {offset}")
        seen.append(bench.record_of(younger).requests[0][0] - record.end_cycle)
    await bench.finish()
    write_figure("comp_during_lookup", f"COMP to younger request  {seen} cycles")


@cocotb.test()
async def full_empty_full(dut):
    bench = await started(dut, "full_empty_full")
    bench.comp_delay = (30, 30)
    first = bench.write(0x500)
    bench.write(0x500, 0)
    third = bench.write(0x500)
    await bench.finish()
    expect(bench.record_of(third).requests[0][0] > bench.record_of(first).end_cycle,
           "the empty line woke the third line before the first line's COMP")


@cocotb.test()
async def snoop_no_record(dut):
    bench = await started(dut, "snoop_no_record")
    bench.write(0x10)
    bench.snoop(0x20)
    bench.snoop(0x30, delay=3)
    await bench.finish()
    statuses = [snoop.status for snoop in bench.model.answered]
    expect(statuses == [RELEASED, RELEASED], f"snoops of lines with no record answered {statuses}")
    expect(all(snoop.query is None for snoop in bench.model.answered), "a snoop with no record queried a tracker")


async def granted_pair(bench, address):
    """Two lines granted and held out of the commit select."""
    bench.hold = True
    first = bench.write(address)
    second = bench.write(address + 1)
    await bench.until(lambda: all(bench.record_of(spec) is not None and bench.record_of(spec).granted
                                  and bench.by_trk[bench.record_of(spec).trk].granted
                                  for spec in (first, second)), what="two grants")
    return bench.record_of(first), bench.record_of(second)


@cocotb.test()
async def snoop_force(dut):
    bench = await started(dut, "snoop_force")
    head, _ = await granted_pair(bench, 0x40)
    stag = bench.snoop(head.addr)
    await bench.until(lambda: not bench.model.snoops and not bench.snoop_queue, what="the snoop answer")
    snoop = bench.model.answered[-1]
    expect(snoop.query is not None and snoop.query[1] == "force", f"head snoop query {snoop.query}")
    expect(snoop.status == RELEASED, f"forced head answered {snoop.status}")
    bench.hold = False

    # the snoop arrives in the same cycle as the grant
    bench.grant_delay = (6, 6)
    spec = bench.write(0x60)
    await bench.until(lambda: bench.record_of(spec) is not None and bench.record_of(spec).requests,
                      what="the request")
    bench.hold = True
    # the grant was scheduled six cycles after the request's update cycle
    bench.snoop(0x60, delay=6)
    await bench.until(lambda: not bench.model.snoops and not bench.snoop_queue, what="the snoop answer")
    snoop = bench.model.answered[-1]
    expect(snoop.query is not None, f"snoop in the grant cycle missed the grant: {snoop}")
    bench.hold = False
    await bench.finish()


@cocotb.test()
async def snoop_forced_stream(dut):
    """Snoops in every cycle, the first eight forcing commits, answered within the bound from their arrival."""
    bench = await started(dut, "snoop_forced_stream")
    # Every granted line is eligible, as relaxed lines are
    bench.relaxed = True
    bench.hold = True
    specs = [bench.write(0x7000 + number) for number in range(TRACKERS)]
    await bench.until(lambda: all(bench.record_of(spec) is not None and bench.record_of(spec).granted
                                  and bench.by_trk[bench.record_of(spec).trk].granted for spec in specs),
                      what="the grants")
    # A snoop waits in the queue of the bench only for a SNP credit, as it
    # would at the home, so its wait is counted from its admission
    stags = [bench.snoop(bench.record_of(spec).addr, delay=number) for number, spec in enumerate(specs)]
    stags += [bench.snoop(0x7800 + number, delay=TRACKERS + number) for number in range(TRACKERS)]
    await bench.until(lambda: not bench.model.snoops and not bench.snoop_queue, what="the snoop answers")
    answers = {snoop.stag: snoop for snoop in bench.model.answered}
    waits = [answers[stag].answered - answers[stag].sent for stag in stags]
    forced = [answers[stag].query[1] for stag in stags[:TRACKERS] if answers[stag].query]
    write_figure("snoop_forced_stream", f"admission to answer  {waits} cycles, worst {max(waits)}")
    expect(forced == ["force"] * TRACKERS, f"snooped lines were not all forced: {forced}")
    # The SNP input register and snoop stage take two of the 16 cycles from SNP arrival,
    # and the RSP.S register one
    expect(max(waits) <= UNIT_SNOOP_BOUND, f"a snoop took {max(waits)} cycles from its admission to its "
           f"answer: {waits}")
    bench.hold = False
    await bench.finish()


@cocotb.test()
async def snoop_drop(dut):
    bench = await started(dut, "snoop_drop")
    _, second = await granted_pair(bench, 0x80)
    bench.snoop(second.addr)
    await bench.until(lambda: not bench.model.snoops and not bench.snoop_queue, what="the snoop answer")
    snoop = bench.model.answered[-1]
    expect(snoop.query is not None and snoop.query[1] == "drop", f"non-head snoop query {snoop.query}")
    expect(snoop.status == CANCELLED, f"dropped grant answered {snoop.status}")
    await bench.until(lambda: len(second.requests) == 2, what="the re-request after the drop")
    expect(not second.requests[1][1], "re-request after a drop marked credited")
    bench.hold = False
    await bench.finish()


@cocotb.test()
async def snoop_committed(dut):
    bench = await started(dut, "snoop_committed")
    bench.comp_delay = (40, 40)
    spec = bench.write(0xA0)
    await bench.until(lambda: bench.record_of(spec) is not None and bench.record_of(spec).state == "committed",
                      what="the commit")
    await bench.run(3)
    bench.snoop(0xA0)
    await bench.until(lambda: not bench.model.snoops and not bench.snoop_queue, what="the snoop answer")
    snoop = bench.model.answered[-1]
    expect(snoop.status == RELEASED and snoop.query is None, f"committed line snoop {snoop}")
    expect(snoop.answered - snoop.sent <= 8, f"committed line snoop took {snoop.answered - snoop.sent} cycles")
    await bench.finish()


@cocotb.test()
async def snoop_busy(dut):
    bench = await started(dut, "snoop_busy")
    bench.pipe = 8
    bench.hold = True
    spec = bench.write(0xB0)
    await bench.until(lambda: bench.record_of(spec) is not None and bench.record_of(spec).granted
                      and bench.by_trk[bench.record_of(spec).trk].granted, what="the grant")
    bench.snoop(0xB0)
    await bench.run(1)
    bench.hold = False
    await bench.until(lambda: not bench.model.snoops and not bench.snoop_queue, what="the snoop answer")
    snoop = bench.model.answered[-1]
    expect(snoop.query is not None and snoop.query[1] in ("busy", "force"), f"selected line snoop {snoop}")
    expect(snoop.status == RELEASED, f"selected line answered {snoop.status}")
    await bench.finish()


@cocotb.test()
async def snoop_meets_retire(dut):
    bench = await started(dut, "snoop_meets_retire")
    outcomes = []
    for offset in range(-5, 3):
        bench.hold = True
        spec = bench.write(0x2000 + offset + 8)
        await bench.until(lambda: bench.record_of(spec) is not None and bench.record_of(spec).granted
                          and bench.by_trk[bench.record_of(spec).trk].granted, what="the grant")
        await bench.run(2)
        # released now, the line is selected next cycle and retires PIPE cycles later
        bench.hold = False
        bench.snoop(bench.record_of(spec).addr, delay=1 + PIPE + offset)
        await bench.until(lambda: not bench.model.snoops and not bench.snoop_queue, what="the snoop answer")
        snoop = bench.model.answered[-1]
        outcomes.append((offset, snoop.status, snoop.query[1] if snoop.query else None))
    write_figure("snoop_meets_retire", f"offset, status, query  {outcomes}")
    await bench.finish()


@cocotb.test()
async def head_grant_pair_snoop(dut):
    """The head's GRANT arrives with a GRANT_DATA, and its snoop meets the grant still undelivered."""
    bench = await started(dut, "head_grant_pair_snoop")
    bench.policy = lambda record, attempt: "held"
    outcomes = []
    for offset in range(4):
        for run in (False, True):
            base = 0x6000 + 0x10 * (2 * offset + int(run))
            head = bench.write(base)
            partials = [bench.write(base + 1 + number, 0xFF) for number in range(offset + 2)]
            specs = [head] + partials
            await bench.until(lambda: all(bench.record_of(spec) is not None and bench.record_of(spec).requests
                                          for spec in specs), what="the requests")
            bench.hold = True
            record = bench.record_of(head)
            bench.respond(0, "grant", record)
            bench.respond(0, "grant_data", bench.record_of(partials[0]))
            # With a run, GRANT_DATA keeps the grant port busy up to the snoop decision,
            # which comes two cycles after the snoop enters
            if run:
                for number, spec in enumerate(partials[1:], start=1):
                    bench.respond(number, "grant_data", bench.record_of(spec))
            stag = bench.snoop(record.addr, delay=offset)
            await bench.until(lambda: not bench.model.snoops and not bench.snoop_queue, what="the snoop answer")
            snoop = bench.model.answered[-1]
            expect(snoop.stag == stag, f"answer {snoop.stag} is not the head snoop {stag}")
            carried = any(entry[1] == "query_grant" and entry[2] == record.trk and entry[0] >= snoop.sent
                          for entry in bench.log)
            outcomes.append((offset, int(run), "RELEASED" if snoop.status == RELEASED else "CANCELLED",
                             snoop.query[1] if snoop.query else None, int(carried)))
            if not run:
                for number, spec in enumerate(partials[1:]):
                    bench.respond(number, "grant_data", bench.record_of(spec))
            bench.hold = False
            await bench.finish()
    write_figure("head_grant_pair_snoop", f"offset, GRANT_DATA run, status, query, grant with query  {outcomes}")
    bad = [outcome for outcome in outcomes if outcome[2] != "RELEASED" or outcome[3] != "force"]
    expect(not bad, f"the strict head lost its grant to a snoop: {bad}")
    # Every run keeps the grant port busy at the decision, so the case is reached only if
    # the head's grant went with the query there
    missed = [outcome for outcome in outcomes if outcome[1] and not outcome[4]]
    expect(not missed, f"GRANT_DATA runs that never held the head's grant off the port: {missed}")


async def failed_with_grant(bench, address):
    """A granted line held out of the commit select and marked failed."""
    spec = bench.write(address)
    bench.hold = True
    await bench.until(lambda: bench.record_of(spec) is not None and bench.record_of(spec).granted
                      and bench.by_trk[bench.record_of(spec).trk].granted, what="the grant")
    record = bench.record_of(spec)
    bench.by_trk[record.trk].failed = True
    return record


def cancels_of(bench, record, since=0):
    return [entry for entry in bench.log
            if entry[0] >= since and entry[1] == "wreq" and entry[2] == CANCEL and entry[3] == record.rec]


@cocotb.test()
async def snoop_cancel_queued(dut):
    bench = await started(dut, "snoop_cancel_queued")
    blocked = {"on": False}
    bench.wreq_ready = lambda cycle: not blocked["on"]

    # CANCEL shown and held
    record = await failed_with_grant(bench, 0xC0)
    blocked["on"] = True
    bench.hold = False
    await bench.until(lambda: record.cancel_shown >= 0, what="the CANCEL on wreq")
    await bench.run(2)
    expect(bench.shown is not None and bench.shown == (bench.now - 1, CANCEL, record.rec),
           f"wreq no longer shows the CANCEL of record {record.rec}: {bench.shown}")
    bench.snoop(0xC0)
    await bench.until(lambda: not bench.model.snoops and not bench.snoop_queue, what="the snoop answer")
    answer = bench.model.answered[-1]
    expect(answer.status == RELEASED,
           f"snoop of a CANCEL shown on wreq answered {answer.status}, expected RELEASED")
    blocked["on"] = False
    after = bench.write(0xC0)
    await bench.finish()
    cancels = cancels_of(bench, record, since=answer.answered)
    expect(len(cancels) == 1, f"CANCEL of record {record.rec} sent {len(cancels)} times after the RELEASED")
    expect(bench.record_of(after).requests, "the next line to the address never requested")

    # CANCEL queued behind a held request
    record = await failed_with_grant(bench, 0xC4)
    blocked["on"] = True
    other = bench.write(0xE4)
    await bench.until(lambda: bench.shown is not None and bench.record_of(other) is not None
                      and bench.shown[0] == bench.now - 1 and bench.shown[2] == bench.record_of(other).rec,
                      what="the blocked request of the other line")
    queued_at = bench.now
    bench.hold = False
    await bench.until(lambda: record.cancel_expected, what="the failed retire")
    await bench.run(2)
    expect(record.cancel_shown < 0, f"CANCEL of record {record.rec} shown on wreq at {record.cancel_shown} "
           f"ahead of the held request, so the queued case was not reached")
    bench.snoop(0xC4)
    await bench.until(lambda: not bench.model.snoops and not bench.snoop_queue, what="the snoop answer")
    answer = bench.model.answered[-1]
    expect(answer.status == CANCELLED,
           f"snoop of a CANCEL queued behind another request answered {answer.status}, expected CANCELLED")
    blocked["on"] = False
    await bench.finish()
    expect(not cancels_of(bench, record, since=queued_at), f"the dropped CANCEL of record {record.rec} was sent")
    expect(bench.record_of(other).requests, "the request held by the fabric engine never left")

    # CANCEL already sent
    record = await failed_with_grant(bench, 0xC8)
    bench.hold = False
    await bench.until(lambda: record.state == "ended", what="the CANCEL")
    bench.snoop(0xC8)
    await bench.finish()
    expect(bench.model.answered[-1].status == RELEASED, "snoop after the CANCEL left not answered RELEASED")


@cocotb.test()
async def retry_reissue(dut):
    bench = await started(dut, "retry_reissue")
    bench.policy = lambda record, attempt: "retry" if attempt <= 2 else "grant"
    specs = [bench.write(0xD0 + number) for number in range(3)]
    await bench.finish()
    for spec in specs:
        credited = [credited for _, credited in bench.record_of(spec).requests]
        expect(credited == [0, 1, 1], f"requests of a retried line marked {credited}")


@cocotb.test()
async def retry_limit(dut):
    bench = await started(dut, "retry_limit")
    bench.policy = lambda record, attempt: "retry"
    bench.retry_policy = lambda record, retries: "limit" if retries >= 2 else "reissue"
    failing = bench.write(0xE0)
    await bench.until(lambda: bench.record_of(failing) is not None and bench.record_of(failing).state == "ended",
                      what="the retry limit")
    bench.policy = lambda record, attempt: "grant"
    after = bench.write(0xE0)
    await bench.finish()
    expect(len(bench.record_of(failing).requests) == 2, "retried line did not reissue once before the limit")
    expect(bench.record_of(after).requests, "the line after a retry-limit failure never requested")


@cocotb.test()
async def error_fails(dut):
    bench = await started(dut, "error_fails")
    bench.comp_delay = (20, 30)
    first = bench.write(0xF0)
    bench.policy = lambda record, attempt: "error" if record.age == first["age"] else "grant"
    second = bench.write(0xF0)
    bench.write(0xF8)
    await bench.finish()
    expect(bench.record_of(second).requests, "the line after an ERROR never requested")
    expect(bench.record_of(second).requests[0][0] > bench.record_of(first).end_cycle,
           "the line after an ERROR requested before the ERROR")

    # COMP with error status
    bench.comp_status = lambda record: 1
    bench.write(0xF4)
    await bench.finish()


@cocotb.test()
async def timeout_late_grant(dut):
    bench = await started(dut, "timeout_late_grant")
    bench.tick_period = 20
    bench.policy = lambda record, attempt: "late"
    spec = bench.write(0x5000)
    await bench.until(lambda: bench.late, what="the request")
    record = bench.late[0]
    asked = record.requests[0][0]
    bench.model.expect_event(bench.now + 100, "fail", record.trk, "timeout")
    bench.model.expect_event(bench.now + 100, "err", (ERR_TIMEOUT, record.rec, record.addr), "timeout")
    await bench.until(lambda: not bench.model.expected, limit=300, what="the timeout")
    ticks = [tick for tick in bench.ticks if tick > asked]
    record.state = "orphan"
    expect(2 <= len(ticks) <= 4, f"request timed out after {len(ticks)} timeout ticks")
    bench.policy = lambda record, attempt: "grant"
    after = bench.write(0x5000)
    await bench.run(20)
    bench.respond(0, "grant", record)
    await bench.finish()
    cancels = [entry for entry in bench.log
               if entry[1] == "wreq" and entry[2] == CANCEL and entry[3] == record.rec]
    expect(len(cancels) == 1, f"late grant of a timed-out request answered with {len(cancels)} CANCEL messages")
    expect(bench.record_of(after).requests, "the line after a timed-out request never requested")


def fourth_tick(bench, start):
    """The tick on which a wait that counts ticks from cycle start times out."""
    period = bench.tick_period
    first = -(-start // period) * period
    return first + 3 * period


def expect_timeout(bench, record, cycle, committed=False):
    if committed:
        bench.model.expect_event(cycle, "bdone", (record.bslot, 1), f"timeout of record {record.rec}")
    else:
        bench.model.expect_event(cycle, "fail", record.trk, f"timeout of record {record.rec}")
    bench.model.expect_event(cycle, "err", (ERR_TIMEOUT, record.rec, record.addr), f"timeout of record {record.rec}")


@cocotb.test()
async def timeout_many_expire(dut):
    """Every request times out on one tick, and each GRANT comes after that tick."""
    bench = await started(dut, "timeout_many_expire")
    bench.tick_period = 40
    bench.policy = lambda record, attempt: "late"
    for number in range(TRACKERS):
        bench.write(0x5100 + number)
    await bench.until(lambda: len(bench.late) == TRACKERS, what="the requests")
    records = list(bench.late)

    # A request counts the ticks after its request cycle
    expiry = {record.rec: fourth_tick(bench, record.requests[0][0] + 1) for record in records}
    last = max(expiry.values())
    for record in records:
        # The follow-up of several records may leave one per cycle
        expect_timeout(bench, record, expiry[record.rec] + len(records))
    await bench.until(lambda: bench.now > last, what="the timeout tick")
    for record in records:
        record.state = "orphan"

    # The grants come one per cycle from the cycle after the tick, in reverse
    # record order
    for delay, record in enumerate(sorted(records, key=lambda record: record.rec, reverse=True)):
        bench.respond(delay, "grant", record)
    write_figure("timeout_many_expire", f"records {len(records)}, ticks of expiry {sorted(set(expiry.values()))}, "
                 f"grants from cycle {bench.now}")
    await bench.finish()
    for record in records:
        cancels = cancels_of(bench, record)
        expect(len(cancels) == 1, f"late grant of timed-out record {record.rec} answered with {len(cancels)} "
               f"CANCEL messages")


@cocotb.test()
async def timeout_beside_comps(dut):
    """A waiting request and a waiting commit time out while a COMP of other records arrives in every cycle."""
    bench = await started(dut, "timeout_beside_comps")
    period = 64
    bench.tick_period = period
    bench.comp_delay = (10 ** 6, 10 ** 6)
    await bench.until(lambda: bench.now % period == 1, what="a tick")

    # The commit that times out
    target = bench.write(0x5200)
    await bench.until(lambda: bench.record_of(target) is not None and bench.record_of(target).committed,
                      what="the first commit")
    committed = bench.record_of(target)
    retired = [cycle for cycle, entry in bench.retires if entry.record is committed][0]

    # Older lines granted and held out of the commit select, then the request
    # that times out
    bench.hold = True
    others = [bench.write(0x5210 + number) for number in range(TRACKERS - 1)]
    waiting_spec = bench.write(0x5300)
    bench.policy = lambda record, attempt: "late" if record.addr == 0x5300 else "grant"
    await bench.until(lambda: bench.late and all(bench.record_of(spec) is not None and bench.record_of(spec).granted
                                                 for spec in others), what="the grants and the request")
    waiting = bench.record_of(waiting_spec)

    # The record table enters its commit wait two cycles after the retire
    expiry = fourth_tick(bench, retired + 2)
    expect(fourth_tick(bench, waiting.requests[0][0] + 1) == expiry,
           f"the request at cycle {waiting.requests[0][0]} and the commit at cycle {retired} time out on "
           f"different ticks")

    # The other lines commit in the next tick period, so they are not timed out
    await bench.until(lambda: bench.now > expiry - 2 * period, what="the next tick period")
    bench.hold = False
    await bench.until(lambda: all(bench.record_of(spec).committed for spec in others), what="the other commits")
    expect(bench.now < expiry - 8, f"cycle {bench.now}: the other lines committed too late for the test")

    # One COMP in every cycle from two cycles before the tick to five after it,
    # the last being the late COMP of the timed-out commit. The late GRANT
    # comes in the middle of the run.
    held = {item[2].rec: item for item in bench.responses if item[1] == "comp"}
    order = [bench.record_of(spec) for spec in others] + [committed]
    for offset, record in enumerate(order):
        item = held[record.rec]
        bench.responses.remove(item)
        bench.responses.append((expiry - 2 + offset, item[1], item[2], item[3]))
    bench.responses.append((expiry + 3, "grant", waiting, {}))
    await bench.until(lambda: bench.now > expiry, what="the timeout tick")
    committed.state = "orphan"
    waiting.state = "orphan"
    expect_timeout(bench, committed, expiry + 1, committed=True)
    expect_timeout(bench, waiting, expiry + 1)
    write_figure("timeout_beside_comps", f"tick of expiry {expiry}, COMP run from {expiry - 2} to "
                 f"{expiry - 3 + len(order)}, late GRANT at {expiry + 3}")
    await bench.finish()
    cancels = cancels_of(bench, waiting)
    expect(len(cancels) == 1, f"late grant of timed-out record {waiting.rec} answered with {len(cancels)} CANCEL "
           f"messages")


@cocotb.test()
async def merge_grant_data(dut):
    bench = await started(dut, "merge_grant_data")
    bench.grant_poison = lambda record: record.addr == 0x1234
    bench.write(0x1230, 0xFFFF)
    bench.write(0x1234, 0xFF00)
    bench.write(0x1238, FULL_MASK)
    await bench.finish()
    poisoned = [record for record in bench.model.records if record.addr == 0x1234]
    expect(poisoned and poisoned[0].poison, "the poisoned GRANT_DATA was not delivered")


@cocotb.test()
async def random_snoops(dut):
    bench = await started(dut, "random_snoops", limit=12000)
    rng = bench.rng
    bench.policy = lambda record, attempt: rng.choice(["grant"] * 8 + ["retry"])
    bench.retry_policy = lambda record, retries: "limit" if retries > 3 else "reissue"
    addresses = [0x3000 + number for number in range(4)]
    for _ in range(1500):
        if len(bench.pending) < 3 and rng.random() < 0.4:
            mask = rng.choice([FULL_MASK, FULL_MASK, 0, rng.getrandbits(64)])
            bench.write(rng.choice(addresses), mask)
        bench.hold = rng.random() < 0.3
        snooped = {snoop.addr for snoop in bench.model.snoops.values()} | {item[2] for item in bench.snoop_queue}
        granted = [record for record in bench.model.live.values()
                   if record.granted and record.addr not in snooped]
        if granted and rng.random() < 0.08:
            bench.snoop(rng.choice(granted).addr)
        await bench.cycle()
    bench.hold = False
    await bench.finish()
    statuses = [snoop.status for snoop in bench.model.answered]
    worst = max(snoop.answered - snoop.sent for snoop in bench.model.answered)
    write_figure("random_snoops", f"records {len(bench.model.records)}, snoops {len(statuses)}, "
                 f"cancelled {statuses.count(CANCELLED)}, longest answer {worst} cycles")
    expect(statuses.count(CANCELLED) >= 3 and statuses.count(RELEASED) >= 3, f"snoop outcomes {statuses}")
