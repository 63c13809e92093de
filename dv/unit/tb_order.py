# ============================================================================
# tb_order.py : unit tests of the write ordering engine
# ============================================================================

import os
from collections import deque

import cocotb

from order_model import RX_CREDITS, OrderModel
from unit_common import FULL_MASK, CycleBench, expect, signal_int, test_rng, write_figure

INPUTS = {
    "trk_pop_i": 0, "line_valid_i": 0, "line_trk_i": 0, "line_rec_i": 0, "line_bslot_i": 0,
    "line_id_i": 0, "line_addr_i": 0, "line_mask_i": 0, "line_strict_i": 0, "line_last_i": 0,
    "line_rejected_i": 0, "line_seq_i": 0, "line_age_i": 0,
    "grant_valid_i": 0, "grant_trk_i": 0, "grant_merging_i": 0,
    "merge_done_valid_i": 0, "merge_done_trk_i": 0, "merge_done_poison_i": 0,
    "fail_valid_i": 0, "fail_trk_i": 0,
    "snp_query_valid_i": 0, "snp_query_trk_i": 0, "snp_query_grant_i": 0, "snp_force_i": 0, "snp_drop_i": 0,
    "dato_credit_i": 0, "wbuf_rdata_i": 0, "wmask_rdata_i": 0,
    "strict_seq_i": 0, "contain_clear_i": 0,
}


class OrderBench(CycleBench):

    def __init__(self, dut, name, limit=3000):
        super().__init__(dut, limit)
        self.name = name
        self.rng = test_rng(name)
        self.merge_en = int(os.environ.get("AGL_MERGE_EN", "1")) == 1
        self.trackers = int(os.environ.get("AGL_WR_TRACKERS", "8"))
        self.model = OrderModel(self.merge_en, self.trackers)

        # front end
        self.pending = deque()
        self.popped = None
        self.strict_seq = 0
        self.age = 0
        self.bslot = 0

        # RAM models
        self.wbuf = [0] * self.trackers
        self.wmask = [0] * self.trackers
        self.wbuf_out = 0
        self.wmask_out = 0

        # home side
        self.auto_grant = True
        self.grant_delay = (2, 12)
        self.merge_delay = (1, 8)
        self.poison_rate = 0.0
        self.grants = deque()
        self.grant_due = []
        self.merges = deque()
        self.merge_due = []
        self.fails = deque()
        self.clear_now = False

        # DAT.O credits
        self.credits = 4
        self.credit_block = lambda cycle: False
        self.credit_delay = (3, 10)
        self.credit_returns = []

        # snoop query
        self.query = None
        self.query_log = []
        self.carried_log = []

        self.dato_cycles = []
        self.retired = []
        self.mask_reads = []

    # ------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------

    def write(self, lines=1, strict=True, masks=None, rejected=False, addr=None):
        """Queue one AXI write as its closed lines, in acceptance order."""
        if strict:
            self.strict_seq += 1
        self.age += 1
        self.bslot = (self.bslot + 1) % 256
        base = addr if addr is not None else self.rng.getrandbits(36) << 4
        specs = []
        for number in range(lines):
            mask = masks[number] if masks is not None else FULL_MASK
            spec = dict(rec=self.rng.randrange(256), bslot=self.bslot, addr=base + number, mask=mask,
                        strict=strict, last=number == lines - 1, rejected=rejected,
                        seq=self.strict_seq)
            self.pending.append(spec)
            specs.append(spec)
        return specs

    def grant(self, trk, merging=False):
        self.grants.append((trk, merging))

    def merge(self, trk, poison=False):
        self.merges.append((trk, poison))

    def fail(self, trk):
        self.fails.append(trk)

    def line_of(self, spec):
        for line in self.model.lines:
            if line.rec == spec["rec"] and line.seq == spec["seq"] and line.addr == spec["addr"]:
                return line
        return None

    # ------------------------------------------------------------------
    # Cycle
    # ------------------------------------------------------------------

    async def start(self):
        await super().start(INPUTS)
        self.dut.dato_credit_i.value = 0

    async def cycle(self):
        dut = self.dut
        now = self.now
        await self.settle()

        # front end
        entered = None
        if self.popped is not None:
            spec, trk = self.popped
            entered = (spec, trk, self.rng.getrandbits(512))
            dut.line_valid_i.value = 1
            dut.line_trk_i.value = trk
            dut.line_rec_i.value = spec["rec"]
            dut.line_bslot_i.value = spec["bslot"]
            dut.line_id_i.value = spec["bslot"] & 0xFF
            dut.line_addr_i.value = spec["addr"]
            dut.line_mask_i.value = spec["mask"]
            dut.line_strict_i.value = int(spec["strict"])
            dut.line_last_i.value = int(spec["last"])
            dut.line_rejected_i.value = int(spec["rejected"])
            dut.line_seq_i.value = spec["seq"] & 0xFFFF
            dut.line_age_i.value = self.age & 0xFFFF
            self.popped = None
        else:
            dut.line_valid_i.value = 0
        popped = None
        if self.pending and signal_int(dut.trk_avail_o):
            popped = (self.pending.popleft(), signal_int(dut.trk_idx_o))
            dut.trk_pop_i.value = 1
        else:
            dut.trk_pop_i.value = 0
        dut.strict_seq_i.value = self.strict_seq & 0xFFFF

        # A query may carry its tracker's waiting dataless grant, which then
        # leaves the port queues
        query = self.query
        self.query = None
        # The bridge holds at most RX_CREDITS unanswered snoops, and the snoop
        # of a forced line is answered after the line retires, so a snoop waits
        # while that many forced lines are live
        if query is not None and self.forced_live() >= RX_CREDITS:
            self.query, query = query, None
        carried = query is not None and len(query) > 2 and query[2]
        if carried:
            self.take_grant(query[0])

        # home: grants, merges, failures
        for due, trk, merging in [item for item in self.grant_due if item[0] <= now]:
            self.grant_due.remove((due, trk, merging))
            self.grants.append((trk, merging))
        grant = self.grants.popleft() if self.grants else None
        dut.grant_valid_i.value = int(grant is not None)
        if grant is not None:
            dut.grant_trk_i.value = grant[0]
            dut.grant_merging_i.value = int(grant[1])
        for due, trk, poison in [item for item in self.merge_due if item[0] <= now]:
            self.merge_due.remove((due, trk, poison))
            self.merges.append((trk, poison))
        merge = self.merges.popleft() if self.merges else None
        dut.merge_done_valid_i.value = int(merge is not None)
        if merge is not None:
            dut.merge_done_trk_i.value = merge[0]
            dut.merge_done_poison_i.value = int(merge[1])
        fail = self.fails.popleft() if self.fails else None
        dut.fail_valid_i.value = int(fail is not None)
        if fail is not None:
            dut.fail_trk_i.value = fail
        clear = self.clear_now
        self.clear_now = False
        dut.contain_clear_i.value = int(clear)
        strict_seq = self.strict_seq

        # DAT.O credits
        for due in [due for due in self.credit_returns if due <= now]:
            self.credit_returns.remove(due)
            self.credits += 1
        credit = self.credits > 0 and not self.credit_block(now)
        dut.dato_credit_i.value = int(credit)

        # RAM read data from last cycle's read
        dut.wbuf_rdata_i.value = self.wbuf_out
        dut.wmask_rdata_i.value = self.wmask_out

        # snoop query: ask, then force or drop in the same cycle
        dut.snp_query_valid_i.value = int(query is not None)
        dut.snp_query_grant_i.value = int(carried)
        dut.snp_force_i.value = 0
        dut.snp_drop_i.value = 0
        answer = None
        if query is not None:
            trk, policy = query[0], query[1]
            expect(not carried or grant is None or grant[0] != trk,
                   f"cycle {now}: tracker {trk} granted on the port and by its query together")
            expect(not carried or fail != trk,
                   f"cycle {now}: tracker {trk} failed in the cycle of its carried grant")
            dut.snp_query_trk_i.value = trk
            await self.settle()
            eligible = signal_int(dut.snp_query_eligible_o)
            busy = signal_int(dut.snp_query_busy_o)
            action = policy(eligible, busy) if callable(policy) else policy
            if action == "auto":
                action = "force" if eligible else ("none" if busy else "drop")
            dut.snp_force_i.value = int(action == "force")
            dut.snp_drop_i.value = int(action == "drop")
            answer = (trk, eligible, busy, action)
            self.query_log.append((now, trk, eligible, busy, action))
            if carried:
                self.carried_log.append((now, trk, eligible, busy, action))

        # sample
        await self.sample()
        out = {name: signal_int(getattr(dut, name)) for name in (
            "retire_valid_o", "retire_trk_o", "retire_rec_o", "retire_forced_o", "retire_no_traffic_o",
            "retire_failed_o", "bdone_valid_o", "bdone_bslot_o", "bdone_error_o", "dato_reserve_o",
            "dato_valid_o", "wbuf_re_o", "wbuf_raddr_o", "wmask_re_o", "wmask_raddr_o", "commit_seq_o",
            "contain_open_o", "contain_closed_o", "contain_epoch_o", "contain_first_o", "contain_last_o",
            "idle_o")}
        dato = None
        if out["dato_valid_o"]:
            dato = {"tag": signal_int(dut.dato_tag_o), "addr": signal_int(dut.dato_addr_o),
                    "mask": signal_int(dut.dato_mask_o), "data": signal_int(dut.dato_data_o),
                    "poison": signal_int(dut.dato_poison_o)}
        for name in ("retire_valid_o", "dato_valid_o", "dato_reserve_o", "bdone_valid_o", "trk_avail_o"):
            expect(getattr(dut, name).value.is_resolvable, f"cycle {now}: {name} is unknown")
        await self.step()

        # model update, in the order the engine sees the cycle
        model = self.model
        if entered is not None:
            spec, trk, data = entered
            self.wbuf[trk] = data
            self.wmask[trk] = spec["mask"]
            line = model.enter(now, spec, trk, data)
            if self.auto_grant and not line.empty:
                self.schedule_grant(line)
        if grant is not None:
            model.grant(now, grant[0], grant[1])
            if grant[1] and self.auto_grant:
                poison = self.rng.random() < self.poison_rate
                self.merge_due.append((now + self.rng.randint(*self.merge_delay), grant[0], poison))
        if merge is not None:
            model.merge_done(now, merge[0], merge[1])
        if fail is not None:
            model.fail(now, fail)
        if answer is not None:
            trk, eligible, busy, action = answer
            if carried:
                model.grant(now, trk, False)
            model.query(now, trk, eligible, busy)
            if action == "force":
                model.force(now, trk)
            elif action == "drop":
                # The merge of a dropped grant is abandoned, so no merge_done follows it
                self.merge_due = [item for item in self.merge_due if item[1] != trk]
                self.merges = deque(item for item in self.merges if item[0] != trk)
                model.drop(now, trk)
                if self.auto_grant:
                    self.schedule_grant(model.live[trk])
        if out["dato_reserve_o"]:
            model.reserve(now, credit)
            self.credits -= 1
            expect(self.credits >= 0, f"cycle {now}: DAT.O credits overdrawn")
        if out["dato_valid_o"]:
            model.dato_beat(now)
            self.dato_cycles.append(now)
            self.credit_returns.append(now + self.rng.randint(*self.credit_delay))
        if out["retire_valid_o"]:
            event = {"trk": out["retire_trk_o"], "rec": out["retire_rec_o"], "forced": out["retire_forced_o"],
                     "no_traffic": out["retire_no_traffic_o"], "failed": out["retire_failed_o"]}
            model.retire(now, event, dato)
            self.retired.append((now, event))
        else:
            expect(dato is None, f"cycle {now}: DAT.O beat without a retire event")
        if popped is not None:
            expect(popped[1] not in model.live,
                   f"cycle {now}: tracker {popped[1]} handed out while its line is live")
            self.popped = popped
        if out["bdone_valid_o"]:
            model.bdone(now, out["bdone_bslot_o"], out["bdone_error_o"])
        if clear:
            model.clear(now, strict_seq)
        contain = {"open": out["contain_open_o"], "closed": out["contain_closed_o"],
                   "epoch": out["contain_epoch_o"], "first": out["contain_first_o"],
                   "last": out["contain_last_o"]}
        model.trace(now, out["commit_seq_o"], contain, credit)
        model.check_queries(now)

        # RAM models: one cycle of read latency, output held between reads
        if out["wbuf_re_o"]:
            self.wbuf_out = self.wbuf[out["wbuf_raddr_o"] % self.trackers]
        if out["wmask_re_o"]:
            self.wmask_out = self.wmask[out["wmask_raddr_o"] % self.trackers]
            self.mask_reads.append((now, out["wmask_raddr_o"]))
        self.idle = out["idle_o"]
        return out

    def take_grant(self, trk):
        """Removes the waiting dataless grant of a tracker that a query carries."""
        line = self.model.live.get(trk)
        expect(line is not None and not line.granted and not line.empty and not line.failed,
               f"cycle {self.now}: tracker {trk} cannot take a grant with its query")
        expect(not any(item[0] == trk and item[1] for item in self.grants)
               and not any(item[1] == trk and item[2] for item in self.grant_due),
               f"cycle {self.now}: tracker {trk} waits for GRANT_DATA, which never rides on a query")
        self.grants = deque(item for item in self.grants if item[0] != trk)
        self.grant_due = [item for item in self.grant_due if item[1] != trk]

    def forced_live(self):
        return sum(1 for line in self.model.live.values() if line.force_cycle >= 0)

    def carriable(self, lines):
        """Lines whose dataless grant has been sent by the home and not yet delivered.

        The snoop unit decides a snoop several cycles after the line closed at
        the earliest, so a line younger than four cycles is left out.
        """
        waiting = {item[1] for item in self.grant_due if not item[2]} | {item[0] for item in self.grants
                                                                           if not item[1]}
        return [line for line in lines if line.trk in waiting and not line.granted and not line.failed
                and line.enter_cycle <= self.now - 4]

    def schedule_grant(self, line):
        merging = self.merge_en and line.mask != FULL_MASK
        self.grant_due.append((self.now + self.rng.randint(*self.grant_delay), line.trk, merging))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def until(self, condition, limit=2000, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await self.cycle()
        live = "; ".join(self.model.describe(line) for line in sorted(self.model.live.values(),
                                                                        key=lambda line: line.index))
        expect(condition(), f"cycle {self.now}: timed out waiting for {what}, live lines: {live}")

    def drained(self):
        return (not self.pending and self.popped is None and not self.model.live
                and not self.grant_due and not self.grants)

    async def finish(self):
        await self.until(self.drained, what="every line to retire")
        await self.run(6)
        expect(self.idle, f"cycle {self.now}: idle_o low after every line retired")
        self.model.check_end()
        expect(all(line.outcome for line in self.model.lines), "a line has no outcome")


async def started(dut, name, **kwargs):
    bench = OrderBench(dut, name, **kwargs)
    await bench.start()
    await bench.run(2)
    expect(bench.idle, "idle_o low after reset")
    return bench


def order_of(bench, outcome=None):
    return [line.index for line in sorted(bench.model.lines, key=lambda line: line.retire_cycle)
            if outcome is None or line.outcome == outcome]


def longest_run(cycles):
    best = run = 0
    previous = None
    for cycle in cycles:
        run = run + 1 if previous is not None and cycle == previous + 1 else 1
        best = max(best, run)
        previous = cycle
    return best


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def strict_in_order(dut):
    bench = await started(dut, "strict_in_order")
    for _ in range(16):
        lines = bench.rng.randint(1, 3)
        masks = [bench.rng.choice([FULL_MASK, bench.rng.getrandbits(64) | 1]) for _ in range(lines)]
        bench.write(lines=lines, masks=masks)
    await bench.finish()
    committed = order_of(bench, "committed")
    expect(committed == sorted(committed), f"strict commits out of order: {committed}")
    expect(len(committed) == len(bench.model.lines), "a strict line did not commit")
    expect(bench.model.commit_seq == bench.strict_seq, "commit_seq did not reach the last strict write")


@cocotb.test()
async def strict_back_to_back(dut):
    bench = await started(dut, "strict_back_to_back")
    figures = []

    # granted ahead, credits released at once
    bench.credits = 0
    for _ in range(bench.trackers):
        bench.write()
    await bench.until(lambda: not bench.pending and bench.popped is None and not bench.grant_due
                      and all(line.granted for line in bench.model.live.values()), what="grants")
    await bench.run(3)
    bench.credits = bench.trackers
    start = len(bench.dato_cycles)
    await bench.until(lambda: not bench.model.live, what="the granted lines")
    burst = bench.dato_cycles[start:]
    figures.append(f"pre-granted   {len(burst)} lines in {burst[-1] - burst[0] + 1} cycles")
    expect(longest_run(burst) == bench.trackers,
           f"pre-granted strict lines committed at cycles {burst}, not one per cycle")

    # head granted just in time, one grant per cycle in allocation order
    bench.auto_grant = False
    bench.credits = 2 * bench.trackers
    for _ in range(bench.trackers):
        bench.write()
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    await bench.run(3)
    for line in sorted(bench.model.live.values(), key=lambda line: line.index):
        bench.grant(line.trk)
    start = len(bench.dato_cycles)
    await bench.until(lambda: not bench.model.live, what="the lines granted in order")
    burst = bench.dato_cycles[start:]
    figures.append(f"granted live  {len(burst)} lines in {burst[-1] - burst[0] + 1} cycles")
    expect(longest_run(burst) == bench.trackers,
           f"strict lines granted one per cycle committed at cycles {burst}, not one per cycle")
    write_figure("strict_back_to_back", "\n".join(figures))
    await bench.finish()


@cocotb.test()
async def relaxed_passes_strict(dut):
    bench = await started(dut, "relaxed_passes_strict")
    bench.auto_grant = False
    bench.credits = 8
    bench.write(strict=True)
    relaxed = [bench.write(strict=False)[0] for _ in range(3)]
    younger = bench.write(strict=True)[0]
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    lines = sorted(bench.model.live.values(), key=lambda line: line.index)
    for line in lines[1:]:
        bench.grant(line.trk)
    await bench.run(20)
    for spec in relaxed:
        expect(bench.line_of(spec).outcome == "committed", "a granted relaxed line did not pass the strict head")
    expect(bench.line_of(younger).outcome == "", "a granted strict line passed the ungranted strict head")
    bench.grant(lines[0].trk)
    await bench.finish()
    expect(order_of(bench)[-2:] == [0, 4], f"strict lines retired in order {order_of(bench)}")


@cocotb.test()
async def head_beats_relaxed(dut):
    bench = await started(dut, "head_beats_relaxed", limit=4000)
    bench.auto_grant = False
    bench.credits = 8
    delays = []
    for _ in range(6):
        bench.write(strict=True)
        for _ in range(bench.trackers):
            bench.write(strict=False)
        head = None
        for _ in range(40):
            for line in bench.model.live.values():
                if not line.strict and not line.granted and (line.trk, False) not in bench.grants:
                    bench.grant(line.trk)
            strict = [line for line in bench.model.live.values() if line.strict]
            oldest = min((line.index for line in bench.model.live.values()), default=-1)
            if strict and head is None and strict[0].index == oldest and bench.now % 7 == 3:
                head = strict[0]
                bench.grant(head.trk)
            await bench.cycle()
        expect(head is not None and head.retire_cycle >= 0, "the granted strict head never committed")
        delays.append(head.retire_cycle - head.grant_cycle)
        expect(head.retire_cycle - head.grant_cycle <= 4,
               f"strict head granted at {head.grant_cycle} waited behind relaxed commits until "
               f"{head.retire_cycle}")
    write_figure("head_beats_relaxed", f"grant to head retire  {delays} cycles")
    await bench.finish()


@cocotb.test()
async def empty_and_rejected_lines(dut):
    bench = await started(dut, "empty_and_rejected_lines")
    for _ in range(6):
        bench.write(lines=3, masks=[FULL_MASK, 0, FULL_MASK])
        bench.write(lines=1, masks=[0], rejected=True)
        bench.write(lines=2, masks=[FULL_MASK, 0])
        bench.write(lines=1, strict=False)
    await bench.finish()
    empty = [line for line in bench.model.lines if line.empty]
    expect(all(line.outcome == "empty" for line in empty), "an empty line did not retire without traffic")
    expect(len(bench.model.bdone_seen) == len(empty), "bdone count differs from the empty lines")


@cocotb.test()
async def relaxed_empty_order_free(dut):
    bench = await started(dut, "relaxed_empty_order_free")
    bench.auto_grant = False
    bench.credits = 8

    # relaxed lines behind an ungranted head
    bench.write()
    bench.write(strict=False, masks=[0])
    bench.write(strict=False, masks=[0], rejected=True)
    bench.write(strict=False)
    bench.write(strict=False)
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    directed = sorted(bench.model.live.values(), key=lambda line: line.index)
    head, empty, rejected, failed, granted = directed
    bench.fail(failed.trk)
    bench.grant(granted.trk)
    await bench.run(15)
    expect(granted.outcome == "committed", "a granted relaxed line did not pass the strict head")
    expect(failed.outcome == "", "a failed relaxed line retired ahead of the older strict head")
    expect(bench.model.window is None, "containment opened before the failed relaxed line was the head")
    early = [line.index for line in (empty, rejected) if line.outcome]

    # head, then the failed line
    bench.grant(head.trk)
    await bench.until(lambda: not bench.model.live, what="the head and the failed line")
    expect(failed.outcome == "failed" and failed.retire_cycle > head.retire_cycle,
           f"failed relaxed line retired at {failed.retire_cycle}, head at {head.retire_cycle}")
    expect(empty.outcome == "empty" and rejected.outcome == "empty", "an empty relaxed line did not retire")
    expect(bench.model.window is not None and bench.model.window.first == head.seq + 1,
           "window did not open at the committed sequence plus one")
    bench.clear_now = True
    await bench.run(4)

    # mixed traffic
    bench.auto_grant = True
    bench.grant_delay = (4, 20)
    for _ in range(30):
        strict = bench.rng.random() < 0.5
        lines = bench.rng.randint(1, 3)
        masks = [bench.rng.choice([FULL_MASK, 0, 0, bench.rng.getrandbits(64) | 4]) for _ in range(lines)]
        rejected = not strict and bench.rng.random() < 0.2
        if rejected:
            lines, masks = 1, [0]
        bench.write(lines=lines, strict=strict, masks=masks, rejected=rejected)
    await bench.finish()
    mixed = [line for line in bench.model.lines[len(directed):] if line.empty and not line.strict]
    passed = [line for line in bench.model.early if line in mixed]
    write_figure("relaxed_empty_order_free",
                 f"directed  lines {early} retired ahead of the strict head\n"
                 f"mixed     {len(passed)} of {len(mixed)} empty relaxed lines retired ahead of an older line")


@cocotb.test()
async def failed_lines(dut):
    bench = await started(dut, "failed_lines")
    bench.auto_grant = False
    bench.credits = 8
    for _ in range(3):
        bench.write(lines=2)
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    lines = sorted(bench.model.live.values(), key=lambda line: line.index)
    for line in lines[:2] + lines[3:]:
        bench.grant(line.trk)
    bench.fail(lines[2].trk)
    await bench.run(20)
    expect(lines[2].outcome == "failed", "the failed strict line did not retire")
    expect(all(line.outcome == "failed" for line in lines[3:]),
           "granted strict lines behind a failed line committed while containment was open")
    expect(lines[0].outcome == lines[1].outcome == "committed", "older strict lines did not commit")
    bench.clear_now = True
    await bench.run(4)
    bench.auto_grant = True
    bench.write(lines=2)
    await bench.finish()
    expect(bench.model.lines[-1].outcome == "committed", "a strict write accepted after the clear failed")


@cocotb.test()
async def dato_credit_stalls(dut):
    bench = await started(dut, "dato_credit_stalls", limit=6000)
    bench.credits = 2
    bench.credit_block = lambda cycle: (cycle // 17) % 3 == 1
    for _ in range(40):
        strict = bench.rng.random() < 0.6
        lines = bench.rng.randint(1, 3)
        masks = [bench.rng.choice([FULL_MASK, FULL_MASK, 0 if strict else 1, bench.rng.getrandbits(64) | 1])
                 for _ in range(lines)]
        bench.write(lines=lines, strict=strict, masks=masks)
    await bench.finish()
    stalls = sum(1 for _, credit in bench.model.credit_trace if not credit)
    expect(stalls > 50, f"only {stalls} cycles without a DAT.O credit")


async def carried_grants(bench):
    """Queries that carry the dataless grant of their tracker."""
    bench.auto_grant = False
    bench.credits = 0
    bench.credit_returns.clear()
    bench.write()
    bench.write()
    bench.write()
    bench.write(strict=False)
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    head, second, third, relaxed = sorted(bench.model.live.values(), key=lambda line: line.index)
    await bench.run(4)

    # head: the carried grant makes it eligible, so it keeps the grant
    bench.query = (head.trk, "auto", True)
    await bench.cycle()
    expect(bench.carried_log[-1][2:] == (1, 0, "force"), f"head with a carried grant answered "
           f"{bench.carried_log[-1]}")

    # strict behind the head: the carried grant is dropped at once
    bench.query = (second.trk, "auto", True)
    await bench.cycle()
    expect(bench.carried_log[-1][2:] == (0, 0, "drop"), f"strict line with a carried grant answered "
           f"{bench.carried_log[-1]}")

    # relaxed: eligible, forced while a port grant reaches another tracker
    bench.grant(third.trk)
    bench.query = (relaxed.trk, "auto", True)
    await bench.cycle()
    expect(bench.carried_log[-1][2:] == (1, 0, "force"), f"relaxed line with a carried grant answered "
           f"{bench.carried_log[-1]}")
    await bench.run(3)
    expect(all(line.outcome == "" for line in (head, second, third, relaxed)), "a line committed without credit")
    bench.credits = 8
    await bench.run(12)
    expect(head.outcome == "committed" and relaxed.outcome == "committed",
           "the lines forced with carried grants did not commit")
    expect(second.outcome == "" and third.outcome == "",
           "a strict line committed behind a line whose carried grant was dropped")
    bench.grant(second.trk)
    await bench.finish()
    expect(max(head.retire_cycle, relaxed.retire_cycle) < second.retire_cycle < third.retire_cycle,
           f"lines retired at {[line.retire_cycle for line in (head, second, third, relaxed)]}")

    # merging head on the port while a younger relaxed line takes a carried grant
    bench.write(masks=[0xFF])
    bench.write(strict=False)
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    head, relaxed = sorted(bench.model.live.values(), key=lambda line: line.index)
    await bench.run(4)
    bench.grant(head.trk, merging=True)
    bench.query = (relaxed.trk, "auto", True)
    await bench.cycle()
    expect(bench.carried_log[-1][2:] == (1, 0, "force"), f"relaxed line beside GRANT_DATA answered "
           f"{bench.carried_log[-1]}")
    await bench.run(6)
    expect(relaxed.outcome == "committed" and head.outcome == "",
           "the forced relaxed line did not pass the merging head")
    bench.merge(head.trk)
    await bench.finish()


@cocotb.test()
async def snoop_query(dut):
    bench = await started(dut, "snoop_query")
    bench.auto_grant = False
    bench.credits = 0
    for _ in range(4):
        bench.write()
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    lines = sorted(bench.model.live.values(), key=lambda line: line.index)
    for line in lines:
        bench.grant(line.trk)
    await bench.run(6)

    # head, not selected for lack of credit: eligible, forced
    bench.query = (lines[0].trk, "auto")
    await bench.cycle()
    expect(bench.query_log[-1][2:] == (1, 0, "force"), f"head query answered {bench.query_log[-1]}")

    # strict behind the head: not eligible, dropped
    bench.query = (lines[2].trk, "auto")
    await bench.cycle()
    expect(bench.query_log[-1][2:] == (0, 0, "drop"), f"non-head query answered {bench.query_log[-1]}")
    bench.credits = 8
    await bench.run(20)
    expect(lines[0].outcome == "committed" and lines[1].outcome == "committed",
           "lines ahead of the dropped one did not commit")
    expect(lines[2].outcome == "" and lines[3].outcome == "", "the dropped line committed without a new grant")
    bench.grant(lines[2].trk)
    await bench.run(12)
    expect(lines[3].outcome == "committed", "lines did not commit after the new grant")

    # busy: query in the cycle after the head's reserve
    bench.credits = 8
    for _ in range(3):
        bench.write()
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    lines = sorted(bench.model.live.values(), key=lambda line: line.index)
    await bench.run(2)
    bench.grant(lines[0].trk)
    while True:
        out = await bench.cycle()
        if out["dato_reserve_o"]:
            break
    bench.query = (lines[0].trk, "auto")
    await bench.cycle()
    expect(bench.query_log[-1][2:] == (0, 1, "none"), f"query after select answered {bench.query_log[-1]}")

    # query racing the select: either answer, judged by the model
    for line in lines[1:]:
        bench.grant(line.trk)
        await bench.cycle()
        bench.query = (line.trk, "auto")
        await bench.run(4)

    # merging head: eligible, forced once the merge ends
    bench.write(masks=[0xFF])
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    await bench.until(lambda: not bench.model.live or len(bench.model.live) == 1, what="older lines")
    line = next(iter(bench.model.live.values()))
    bench.grant(line.trk, merging=True)
    await bench.run(3)
    bench.query = (line.trk, "auto")
    await bench.cycle()
    expect(bench.query_log[-1][2:] == (1, 0, "force"), f"merging head query answered {bench.query_log[-1]}")
    await bench.run(3)
    expect(line.outcome == "", "a merging head committed before its merge done")
    bench.merge(line.trk)
    await bench.finish()
    await carried_grants(bench)


@cocotb.test()
async def snoop_force_ahead(dut):
    bench = await started(dut, "snoop_force_ahead")
    bench.auto_grant = False
    bench.credits = 0
    bench.write(strict=True)
    bench.write(strict=False)
    bench.write(strict=False)
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    lines = sorted(bench.model.live.values(), key=lambda line: line.index)
    for line in lines:
        bench.grant(line.trk)
    await bench.run(5)
    bench.query = (lines[2].trk, "auto")
    await bench.cycle()
    expect(bench.query_log[-1][2:] == (1, 0, "force"), f"relaxed query answered {bench.query_log[-1]}")
    await bench.run(2)
    bench.credits = 8
    await bench.finish()
    expect(order_of(bench, "committed")[0] == 2, f"forced relaxed line not first: {order_of(bench)}")

    # forces while strict lines stream out
    bench.auto_grant = True
    bench.grant_delay = (1, 3)
    for _ in range(24):
        bench.write(strict=bench.rng.random() < 0.5)
    for _ in range(120):
        granted = [line for line in bench.model.live.values()
                   if line.granted and not line.merging and line.force_cycle < 0]
        if granted and bench.rng.random() < 0.3:
            bench.query = (bench.rng.choice(granted).trk, "auto")
        await bench.cycle()
    await bench.finish()
    forced = [entry for entry in bench.query_log if entry[4] == "force"]
    expect(len(forced) >= 3, f"only {len(forced)} forced commits exercised")


@cocotb.test()
async def force_after_credit_stall(dut):
    bench = await started(dut, "force_after_credit_stall")
    bench.auto_grant = False
    for stall in range(1, 6):
        for head_strict in (False, True):
            bench.credits = 0
            bench.credit_returns.clear()
            bench.write(strict=head_strict)
            bench.write(strict=False)
            bench.write(strict=False)
            await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
            lines = sorted(bench.model.live.values(), key=lambda line: line.index)
            for line in lines:
                bench.grant(line.trk)
            await bench.run(4)
            bench.query = (lines[2].trk, "auto")
            await bench.run(stall)
            bench.credits = 1
            await bench.run(8)
            bench.credits += 4
            await bench.until(lambda: not bench.model.live, what="the three lines")
            expect(lines[2].retire_cycle < min(lines[0].retire_cycle, lines[1].retire_cycle),
                   f"forced line retired at {lines[2].retire_cycle} behind the others at "
                   f"{lines[0].retire_cycle} and {lines[1].retire_cycle} after a {stall}-cycle credit stall, "
                   f"head strict {head_strict}, query {bench.query_log[-1]}")
    await bench.finish()


async def forced_without_credit(bench, lines):
    """Grants the given relaxed lines and forces each of them while DAT.O has no credit."""
    for line in lines:
        bench.grant(line.trk)
    await bench.run(3)
    for line in lines:
        bench.query = (line.trk, "auto")
        await bench.cycle()
        expect(bench.query_log[-1][2:] == (1, 0, "force"), f"granted relaxed line answered {bench.query_log[-1]}")
    await bench.run(2)


@cocotb.test()
async def head_needs_no_credit(dut):
    bench = await started(dut, "head_needs_no_credit", limit=4000)
    bench.auto_grant = False
    bench.credits = 0
    bench.credit_returns.clear()
    limit = bench.trackers + 3

    # failed head, then an empty head inside its window
    bench.write()
    bench.write(masks=[0])
    for _ in range(3):
        bench.write(strict=False)
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    failed, empty, *relaxed = sorted(bench.model.live.values(), key=lambda line: line.index)
    await forced_without_credit(bench, relaxed)
    bench.fail(failed.trk)
    await bench.run(limit)
    expect(failed.outcome == "failed" and empty.outcome == "failed",
           f"heads needing no credit did not retire beside forced commits waiting for DAT.O credit: "
           f"{bench.model.describe(failed)}; {bench.model.describe(empty)}")
    expect(all(line.outcome == "" for line in relaxed), "a forced line committed without DAT.O credit")
    bench.clear_now = True
    bench.credits = 4
    await bench.finish()

    # Empty head behind a forced head. One credit goes to a forced commit,
    # and the head is checked once the forced strict line has taken it.
    bench.credits = 0
    bench.credit_returns.clear()
    bench.write()
    bench.write(masks=[0])
    for _ in range(bench.trackers - 2):
        bench.write(strict=False)
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    older, empty, *relaxed = sorted(bench.model.live.values(), key=lambda line: line.index)
    bench.grant(older.trk)
    await bench.cycle()
    bench.query = (older.trk, "auto")
    await bench.cycle()
    expect(bench.query_log[-1][2:] == (1, 0, "force"), f"granted head answered {bench.query_log[-1]}")
    await forced_without_credit(bench, relaxed)
    while older.outcome == "":
        expect(any(line.outcome == "" for line in relaxed), "every forced relaxed line went before the head")
        bench.credits = 1
        await bench.until(lambda: bench.credits == 0, limit=8, what="a forced commit")
        bench.credit_returns.clear()
        await bench.run(3)
        bench.credit_returns.clear()
    waiting = [line for line in relaxed if line.outcome == ""]
    expect(len(waiting) >= 2, f"only {len(waiting)} forced lines still wait for credit behind the head")
    await bench.run(limit)
    expect(empty.outcome == "empty" and empty.select_cycle - older.select_cycle <= limit,
           f"empty head did not retire beside forced commits waiting for DAT.O credit: "
           f"{bench.model.describe(empty)}, older line selected at {older.select_cycle}")
    expect(all(line.outcome == "" for line in waiting), "a forced line committed without DAT.O credit")
    bench.credits = 4
    await bench.finish()

    # A stream of forced relaxed lines on scarce credit, with an empty
    # strict line in its middle
    bench.auto_grant = True
    bench.grant_delay = (1, 2)
    bench.credits = 2
    for number in range(60):
        bench.write(strict=number == 30, masks=[0] if number == 30 else None)
    while bench.pending or bench.popped is not None or bench.model.live:
        granted = [line for line in bench.model.live.values()
                   if line.granted and not line.strict and line.force_cycle < 0]
        if granted:
            bench.query = (granted[0].trk, "auto")
        await bench.cycle()
    await bench.finish()
    forced = sum(1 for entry in bench.query_log if entry[4] == "force")
    write_figure("head_needs_no_credit", f"forced commits {forced}, longest counted head wait "
                 f"{bench.model.head_wait_worst} cycles")


@cocotb.test()
async def data_head_turn(dut):
    bench = await started(dut, "data_head_turn", limit=3000)
    bench.grant_delay = (1, 2)
    bench.credits = 1
    bench.credit_delay = (1, 1)

    # One DAT.O credit, returned in the cycle after its beat, and every
    # younger relaxed line forced once granted
    for number in range(81):
        bench.write(strict=number == 20)
    head = None
    while bench.pending or bench.popped is not None or bench.model.live:
        if head is None:
            head = next((line for line in bench.model.lines if line.strict), None)
        younger = [line for line in bench.model.live.values()
                   if head is not None and line.index > head.index and line.granted and line.force_cycle < 0]
        if younger:
            bench.query = (younger[0].trk, "auto")
        await bench.cycle()
    await bench.finish()
    forced = sum(1 for line in bench.model.commits if line.force_cycle >= 0)
    passed = sum(1 for line in bench.model.commits
                 if line.force_cycle >= 0 and line.index > head.index and line.select_cycle < head.select_cycle)
    expect(head.outcome == "committed", f"the strict head did not commit: {bench.model.describe(head)}")
    expect(head.head_turn, f"the head never lost {bench.model.head_turn} selections to forced commits, so the "
           f"stimulus did not reach the head turn")
    write_figure("data_head_turn", f"forced commits {forced}, {passed} of them ahead of the head, head turn "
                 f"{int(head.head_turn)}, longest counted head wait {bench.model.head_wait_worst} cycles")


async def forced_in_reverse(bench, merge_first):
    """Forces the relaxed lines behind an ungranted head from the highest tracker down.

    One of them is forced during its merge, which ends before the credits
    return or after the others have committed. Returns the lines in
    decision order and the merging one.
    """
    bench.auto_grant = False
    bench.credits = 0
    bench.credit_returns.clear()
    bench.write()
    for _ in range(bench.trackers - 1):
        bench.write(strict=False)
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    head, *relaxed = sorted(bench.model.live.values(), key=lambda line: line.index)
    relaxed.sort(key=lambda line: line.trk, reverse=True)
    merging = relaxed[2]
    for line in relaxed:
        bench.grant(line.trk, merging=line is merging)
    await bench.run(3)
    for line in relaxed:
        bench.query = (line.trk, "auto")
        await bench.cycle()
        expect(bench.query_log[-1][2:] == (1, 0, "force"), f"granted relaxed line answered {bench.query_log[-1]}")
    await bench.run(2)
    expect(all(line.outcome == "" for line in relaxed), "a forced line committed without DAT.O credit")

    if merge_first:
        bench.merge(merging.trk)
        await bench.run(3)
    bench.credits = RX_CREDITS
    await bench.run(12)
    if not merge_first:
        expect(merging.outcome == "", "the line forced during its merge committed before its merge done")
        bench.merge(merging.trk)
    await bench.until(lambda: all(line.outcome for line in relaxed), limit=40, what="the forced lines")
    bench.grant(head.trk)
    await bench.finish()
    return relaxed, merging


@cocotb.test()
async def forced_decision_order(dut):
    bench = await started(dut, "forced_decision_order")
    expect(bench.merge_en, "this test runs on a build with the merge engine")
    figures = []

    # merge ends before the credits: every line in decision order
    relaxed, merging = await forced_in_reverse(bench, merge_first=True)
    order = [line.trk for line in sorted(relaxed, key=lambda line: line.select_cycle)]
    expect(order == [line.trk for line in relaxed],
           f"forced lines selected as trackers {order}, decided as {[line.trk for line in relaxed]}")
    figures.append(f"merge first  decided {[line.trk for line in relaxed]} selected {order}")

    # merge ends late: the lines decided after it pass it, then it goes
    relaxed, merging = await forced_in_reverse(bench, merge_first=False)
    order = [line.trk for line in sorted(relaxed, key=lambda line: line.select_cycle)]
    expected = [line.trk for line in relaxed if line is not merging] + [merging.trk]
    expect(order == expected, f"forced lines selected as trackers {order}, expected {expected} with tracker "
           f"{merging.trk} merging")
    figures.append(f"merge late   decided {[line.trk for line in relaxed]} selected {order}")
    write_figure("forced_decision_order", "\n".join(figures))


@cocotb.test()
async def merge_wait(dut):
    bench = await started(dut, "merge_wait")
    bench.auto_grant = False
    bench.credits = 8
    bench.write(masks=[0x0F0F])
    bench.write()
    bench.write(strict=False, masks=[0xF0])
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    lines = sorted(bench.model.live.values(), key=lambda line: line.index)
    bench.grant(lines[0].trk, merging=True)
    bench.grant(lines[1].trk)
    bench.grant(lines[2].trk, merging=True)
    await bench.run(20)
    expect(all(line.outcome == "" for line in lines), "a line committed before its merge or behind a merging head")
    bench.merge(lines[2].trk, poison=True)
    await bench.run(8)
    expect(lines[2].outcome == "committed" and lines[0].outcome == "", "relaxed merged line did not pass")
    bench.merge(lines[0].trk, poison=False)
    await bench.finish()
    bench.auto_grant = True
    bench.poison_rate = 0.3
    for _ in range(20):
        bench.write(strict=bench.rng.random() < 0.7,
                    masks=[bench.rng.choice([FULL_MASK, bench.rng.getrandbits(64) | 2])])
    await bench.finish()


@cocotb.test()
async def merging_forced(dut):
    bench = await started(dut, "merging_forced")
    bench.auto_grant = False
    bench.credits = 8
    bench.write(masks=[0x00FF])
    bench.write()
    bench.write(strict=False, masks=[0xFF00])
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    head, second, relaxed = sorted(bench.model.live.values(), key=lambda line: line.index)

    # head snooped in the cycle its GRANT_DATA reaches the engine
    bench.grant(head.trk, merging=True)
    bench.query = (head.trk, "auto")
    await bench.cycle()
    expect(bench.query_log[-1][2:] == (1, 0, "force"), f"head granted with data answered {bench.query_log[-1]}")
    await bench.run(2)
    bench.query = (head.trk, "auto")
    await bench.cycle()
    expect(bench.query_log[-1][2:] == (0, 1, "none"), f"second snoop of a pending head answered "
           f"{bench.query_log[-1]}")
    await bench.run(3)
    expect(head.outcome == "", "the forced head committed before its merge done")
    bench.merge(head.trk, poison=True)
    await bench.until(lambda: head.outcome != "", limit=20, what="the forced head")
    expect(head.outcome == "committed" and head.poison and head.force_cycle >= 0,
           f"the head forced during its merge did not commit forced with poison: {bench.model.describe(head)}")

    # relaxed line snooped while merging, passing the granted strict line
    await bench.run(12)
    bench.credits = 0
    bench.credit_returns.clear()
    bench.grant(relaxed.trk, merging=True)
    bench.grant(second.trk)
    await bench.run(3)
    bench.query = (relaxed.trk, "auto")
    await bench.cycle()
    expect(bench.query_log[-1][2:] == (1, 0, "force"), f"merging relaxed line answered {bench.query_log[-1]}")
    await bench.run(2)
    bench.merge(relaxed.trk)
    await bench.run(3)
    bench.credits = 8
    await bench.until(lambda: relaxed.outcome != "" and second.outcome != "", limit=20, what="both lines")
    expect(relaxed.outcome == "committed" and relaxed.retire_cycle < second.retire_cycle,
           f"the relaxed line forced during its merge did not commit ahead of the strict head: "
           f"{bench.model.describe(relaxed)}")
    await bench.finish()

    # head snooped in the cycle of its merge done
    bench.write(masks=[0x0F])
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    line = next(iter(bench.model.live.values()))
    bench.grant(line.trk, merging=True)
    await bench.run(2)
    bench.query = (line.trk, "auto")
    bench.merge(line.trk, poison=True)
    await bench.cycle()
    expect(bench.query_log[-1][2:] == (1, 0, "force"), f"head in its merge done cycle answered "
           f"{bench.query_log[-1]}")
    await bench.finish()
    expect(line.outcome == "committed" and line.poison, "the head forced at its merge done did not commit")


@cocotb.test()
async def merging_drop_then_fail(dut):
    bench = await started(dut, "merging_drop_then_fail")
    bench.auto_grant = False
    bench.credits = 8
    bench.write()
    bench.write(masks=[0x00FF])
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    head, younger = sorted(bench.model.live.values(), key=lambda line: line.index)
    bench.grant(younger.trk, merging=True)
    await bench.run(3)
    bench.query = (younger.trk, "auto")
    await bench.run(4)
    expect(bench.query_log[-1][2:] == (0, 0, "drop"), f"merging line behind the head answered "
           f"{bench.query_log[-1]}")
    bench.fail(younger.trk)
    await bench.run(3)
    bench.grant(head.trk)
    bench.clear_now = False
    await bench.run(12)
    expect(younger.outcome == "failed", f"a line failed after its merging grant was dropped never retired: "
           f"{bench.model.describe(younger)}")
    bench.clear_now = True
    await bench.finish()


@cocotb.test()
async def strict_drop_then_fail(dut):
    bench = await started(dut, "strict_drop_then_fail")
    bench.auto_grant = False
    bench.credits = 8
    bench.write()
    bench.write()
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    head, younger = sorted(bench.model.live.values(), key=lambda line: line.index)
    bench.grant(younger.trk)
    await bench.run(3)
    bench.query = (younger.trk, "auto")
    await bench.run(4)
    expect(bench.query_log[-1][2:] == (0, 0, "drop"), f"strict line behind the head answered {bench.query_log[-1]}")
    bench.fail(younger.trk)
    await bench.run(3)
    bench.grant(head.trk)
    await bench.run(12)
    expect(head.outcome == "committed", "the head did not commit")
    expect(younger.outcome == "failed" and younger.retire_cycle > head.retire_cycle,
           f"a line failed after its grant was dropped did not retire as head: {bench.model.describe(younger)}")
    bench.clear_now = True
    await bench.finish()


async def open_window(bench, failing_strict=True):
    """Lines 1..3 strict with the second failed; returns the lines."""
    bench.auto_grant = False
    bench.credits = 8
    for _ in range(3):
        bench.write()
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    return sorted(bench.model.live.values(), key=lambda line: line.index)


@cocotb.test()
async def containment_window(dut):
    bench = await started(dut, "containment_window")
    lines = await open_window(bench)
    bench.grant(lines[0].trk)
    bench.grant(lines[2].trk)
    bench.fail(lines[1].trk)
    await bench.run(12)
    expect(bench.model.window is not None and bench.model.window.first == lines[1].seq, "window not opened")
    expect(lines[2].outcome == "failed", "granted strict line inside the open window committed")

    # relaxed lines go on, strict lines of the window fail, the rest after the clear commit
    bench.auto_grant = True
    bench.write(strict=False)
    inside = bench.write(lines=2)
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    await bench.run(15)
    epoch = signal_int(dut.contain_epoch_o)
    late = bench.write(lines=2)
    bench.clear_now = True
    await bench.run(3)
    expect(signal_int(dut.contain_closed_o) == 1 and signal_int(dut.contain_open_o) == 0,
           "the clear did not close the window")
    expect(signal_int(dut.contain_last_o) == bench.strict_seq,
           "window last is not the strict sequence at the clear")
    after = bench.write(lines=2)
    await bench.finish()
    expect(all(bench.line_of(spec).outcome == "failed" for spec in inside + late),
           "strict lines accepted before the clear did not fail")
    expect(all(bench.line_of(spec).outcome == "committed" for spec in after),
           "strict lines accepted after the clear did not commit")
    expect(bench.model.lines[3].outcome == "committed", "the relaxed line inside the window did not commit")
    write_figure("containment_window", f"epoch before clear {epoch}, after {signal_int(dut.contain_epoch_o)}")


@cocotb.test()
async def failed_relaxed_opens_window(dut):
    bench = await started(dut, "failed_relaxed_opens_window")
    bench.auto_grant = False
    bench.credits = 8
    older = bench.write()[0]
    relaxed = bench.write(strict=False)[0]
    younger = bench.write(lines=2)
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    lines = sorted(bench.model.live.values(), key=lambda line: line.index)
    bench.fail(lines[1].trk)
    await bench.run(15)
    expect(lines[1].outcome == "", "the failed relaxed line retired ahead of the older strict head")
    expect(bench.model.window is None, "window opened before the failed relaxed line was the head")
    bench.grant(lines[0].trk)
    bench.grant(lines[2].trk)
    await bench.run(15)
    expect(lines[1].outcome == "failed", "the failed relaxed line did not retire as head")
    expect(bench.model.window is not None and bench.model.window.first == older["seq"] + 1,
           "window did not open at the committed sequence plus one")
    expect(lines[2].outcome == "failed", "strict line after a failed relaxed line committed")
    bench.grant(lines[3].trk)
    bench.clear_now = True
    await bench.run(3)
    bench.auto_grant = True
    after = bench.write()
    await bench.finish()
    expect(bench.line_of(after[0]).outcome == "committed", "strict line after the clear did not commit")


@cocotb.test()
async def random_traffic(dut):
    bench = await started(dut, "random_traffic", limit=12000)
    rng = bench.rng
    bench.credits = 3
    bench.poison_rate = 0.1
    bench.credit_block = lambda cycle: (cycle // 23) % 4 == 3
    window_cycle = None
    for _ in range(900):
        if len(bench.pending) < 4 and rng.random() < 0.5:
            lines = rng.randint(1, 4)
            masks = [rng.choice([FULL_MASK, FULL_MASK, FULL_MASK, 0, rng.getrandbits(64)]) for _ in range(lines)]
            strict = rng.random() < 0.7
            rejected = strict and rng.random() < 0.03
            if rejected:
                lines, masks = 1, [0]
            if not strict:
                masks = [mask or FULL_MASK for mask in masks]
            bench.write(lines=lines, strict=strict, masks=masks, rejected=rejected)
        live = list(bench.model.live.values())
        granted = [line for line in live if line.granted and line.force_cycle < 0]
        scheduled = [item for item in bench.grant_due if item[1] in bench.model.live]
        if bench.model.window is None and window_cycle is None and scheduled and rng.random() < 0.02:
            # an ERROR answers the request in place of its grant
            item = rng.choice(scheduled)
            bench.grant_due.remove(item)
            bench.fail(item[1])
            window_cycle = bench.now
        if window_cycle is not None and bench.model.window is not None and bench.now - window_cycle > 60:
            if not bench.model.window.cleared:
                bench.clear_now = True
        if window_cycle is not None and bench.model.window is None and bench.now - window_cycle > 80:
            window_cycle = None
        carriable = bench.carriable(live)
        if (granted or carriable) and window_cycle is None and rng.random() < 0.1:
            # Most granted lines are strict lines behind the head, which can only be dropped, so
            # half of the snoops aim at a line that may keep its grant and commit as forced. Some
            # meet a line whose grant has not been delivered yet and carry it.
            oldest = min(line.index for line in live)
            keepers = [line for line in granted if not line.strict or line.index == oldest]
            targets = keepers if keepers and rng.random() < 0.5 else granted
            if carriable and (not granted or rng.random() < 0.3):
                bench.query = (rng.choice(carriable).trk, "auto", True)
            else:
                bench.query = (rng.choice(targets).trk, "auto")
        await bench.cycle()
    if bench.model.window is not None and not bench.model.window.cleared:
        bench.clear_now = True
    await bench.finish()
    outcomes = {}
    for line in bench.model.lines:
        outcomes[line.outcome] = outcomes.get(line.outcome, 0) + 1
    actions = {}
    for entry in bench.query_log:
        actions[entry[4]] = actions.get(entry[4], 0) + 1
    carried = {}
    for entry in bench.carried_log:
        carried[entry[4]] = carried.get(entry[4], 0) + 1
    write_figure("random_traffic", f"lines {outcomes}\nqueries {actions}\ncarried grants {carried}\n"
                 f"windows {len(bench.model.windows)}")
    expect(outcomes.get("committed", 0) > 100, "too few commits to mean anything")
    expect(len(bench.model.windows) >= 2, "fewer than two containment windows exercised")
    expect(actions.get("force", 0) >= 5 and actions.get("drop", 0) >= 5, "too few forces or drops exercised")
    expect(carried.get("force", 0) >= 3 and carried.get("drop", 0) >= 3,
           "too few forces or drops of a grant carried by its query")


# ============================================================================
# Tests without the merge engine
# ============================================================================

def mask_read_misses(bench, lines):
    """Committed lines whose tracker was not read from the mask RAM before retiring."""
    return [line.index for line in lines if line.outcome == "committed"
            and not any(line.select_cycle <= cycle < line.retire_cycle and address == line.trk
                        for cycle, address in bench.mask_reads)]


@cocotb.test()
async def partial_masks_directed(dut):
    bench = await started(dut, "partial_masks_directed")
    expect(not bench.merge_en, "this test runs on a build without the merge engine")
    bench.auto_grant = False
    bench.credits = 8

    # Consecutive masks differ to keep a stale mask RAM output from passing.
    masks = [0x1, 1 << 63, 0x00FF00FF00FF00FF, FULL_MASK, 0xF0F0, FULL_MASK >> 8, 0x8000000000000001, 0x3C]
    bench.write(lines=3, masks=masks[0:3])
    bench.write(strict=False, masks=[masks[3]])
    bench.write(lines=2, masks=masks[4:6])
    bench.write(strict=False, masks=[masks[6]])
    bench.write(masks=[masks[7]])
    await bench.until(lambda: not bench.pending and bench.popped is None, what="lines")
    first = sorted(bench.model.live.values(), key=lambda line: line.index)

    # relaxed line first
    relaxed = first[6]
    bench.grant(relaxed.trk)
    await bench.run(8)
    expect(relaxed.outcome == "committed", "a granted relaxed partial line did not pass the strict head")

    # strict lines back to back
    for line in first:
        if line is not relaxed:
            bench.grant(line.trk)
    await bench.until(lambda: not bench.model.live, what="the first lines")

    # trackers reused, masks inverted
    bench.auto_grant = True
    bench.grant_delay = (1, 4)
    bench.write(lines=4, masks=[~mask & FULL_MASK or 0x2 for mask in masks[0:4]])
    bench.write(strict=False, lines=4, masks=[~mask & FULL_MASK or 0x2 for mask in masks[4:8]])
    await bench.finish()
    misses = mask_read_misses(bench, bench.model.lines)
    expect(not misses, f"lines {misses} committed without a mask RAM read of their tracker")


@cocotb.test()
async def partial_masks_mixed(dut):
    bench = await started(dut, "partial_masks_mixed", limit=6000)
    expect(not bench.merge_en, "this test runs on a build without the merge engine")
    rng = bench.rng
    bench.credits = 2
    bench.credit_block = lambda cycle: (cycle // 13) % 4 == 2
    bench.grant_delay = (1, 10)
    for _ in range(500):
        if len(bench.pending) < 4 and rng.random() < 0.5:
            lines = rng.randint(1, 3)
            masks = [rng.choice([FULL_MASK, 0, rng.getrandbits(64) | 1, 1 << rng.randrange(64)])
                     for _ in range(lines)]
            bench.write(lines=lines, strict=rng.random() < 0.6, masks=masks)
        granted = [line for line in bench.model.live.values() if line.granted and line.force_cycle < 0]
        carriable = bench.carriable(bench.model.live.values())
        if (granted or carriable) and rng.random() < 0.1:
            if carriable and (not granted or rng.random() < 0.3):
                bench.query = (rng.choice(carriable).trk, "auto", True)
            else:
                bench.query = (rng.choice(granted).trk, "auto")
        await bench.cycle()
    await bench.finish()
    partial = [line for line in bench.model.commits if line.mask != FULL_MASK]
    actions = [entry[4] for entry in bench.query_log]
    carried = [entry[4] for entry in bench.carried_log]
    write_figure("partial_masks_mixed", f"commits {len(bench.model.commits)}, partial {len(partial)}, "
                 f"forced {actions.count('force')}, dropped {actions.count('drop')}, with a carried grant "
                 f"forced {carried.count('force')}, dropped {carried.count('drop')}")
    expect(len(partial) >= 50, f"only {len(partial)} partial lines committed")
    expect(actions.count("force") >= 3 and actions.count("drop") >= 3, "too few forces or drops exercised")
    misses = mask_read_misses(bench, bench.model.lines)
    expect(not misses, f"lines {misses} committed without a mask RAM read of their tracker")
