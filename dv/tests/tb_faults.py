# ============================================================================
# tb_faults.py : containment windows and a random fault mix
# ============================================================================

import heapq
import os
import random
from collections import Counter, deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from cocotbext.axi import AxiBurstType

from age_hold import QUARTER, AgeHoldModel, AgeHome
from env import NODE_ID, Env
from home import REQ_READ, HomeConfig
from home_faults import (HELD, LOG_TYPE, READ_KINDS, WINDOW_KINDS, WRITE_KINDS, DenseHome, DenseRefModel,
                         MixHome, MixRefModel, clear_written, watch_clears)
from refmodel import BURST_INCR, LINE_BYTES, RESP_OKAY, RESP_SLVERR
from regs import HDR
from tb_control import (ERR_ALL, ERR_BIT, ERR_TYPE, build_cfg_expected, check, field, line_of, offset,
                        open_test, quiet_outputs)

PAGE = 0x1000
BACKGROUND_BASE = 0x0000_5000_0000
FRESH_BASE = 0x0000_5800_0000
VICTIM_BASE = 0x0000_5C00_0000

# A wait times out between three and four prescaler periods
PRESCALE = 127
TIMEOUT_SPAN = 4 * (PRESCALE + 1)
RELEASE_AGE = TIMEOUT_SPAN + 40

CLEAR = HDR["CTRL_CONTAIN_CLEAR_MASK"]
HOME_ACTION = {"write": {"error": "error", "retry_fail": "retry_fail", "hold": "hold",
                         "comp_error": "comp_error", "hold_comp": "hold_comp", "poison": "poison"},
               "read": {"error": "error", "poison": "poison", "hold": "hold", "retry_fail": "retry"}}


# ============================================================================
# Random fault mix
# ============================================================================

class Victim:
    __slots__ = ("kind", "read", "addr", "axi_id", "logged", "answered")

    def __init__(self, kind, read, addr, axi_id):
        self.kind = kind
        self.read = read
        self.addr = addr
        self.axi_id = axi_id
        self.logged = False
        self.answered = None


class FaultMix:
    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed * 31 + 5)
        config = HomeConfig(grant_latency=(2, 80), read_latency=(2, 80), comp_latency=(2, 50),
                            credit_grant_delay=(10, 60), enforce_snoop_bound=True)
        self.env = Env(dut, seed, config, max_cycles=80_000)
        env = self.env
        env.ref = MixRefModel(relaxed_en=bool(env.relaxed_en), merge_en=bool(env.merge_en))
        env.home = MixHome(dut, env.ref, config, seed, NODE_ID, bool(env.merge_en), env.log)
        env.home.trace = env.trace
        self.limit_zero = self.rng.random() < 0.5
        env.home.retry_chance = 0.0 if self.limit_zero else 0.03
        env.home.snoop_chance = 0.03
        self.paused = False
        self.done = False
        self.pending = []
        self.issued = {"aw": 0, "ar": 0}
        self.victims = {}
        self.window_pending = False
        self.next_line = line_of(BACKGROUND_BASE)
        self.next_victim = line_of(VICTIM_BASE)
        self.written = []
        self.overflow = False
        self.counts = {"clear": 0, "quiesce": 0, "reset": 0, "victims": 0}
        self.mismatches = []
        self.clears = []
        watch_clears(env, self.clears)

    @property
    def ref(self):
        return self.env.ref

    @property
    def home(self):
        return self.env.home

    # Registers
    async def read_reg(self, name):
        data = await self.env.apb.read(offset(name))
        return int.from_bytes(data, "little")

    async def write_reg(self, name, value):
        await self.env.apb.write(offset(name), value)

    async def program(self):
        await self.write_reg("TIMEOUT", PRESCALE)
        await self.write_reg("RETRY_LIMIT", 0 if self.limit_zero else 8)
        await self.write_reg("IRQ_ENABLE", 0x1F)

    async def start(self):
        await self.env.start()
        await self.until(lambda: int(self.dut.bridge_link_active.value), 50, "link active")
        await self.program()
        self.env.log.info("fault mix: retry limit %d, merge %d, relaxed %d",
                          0 if self.limit_zero else 8, self.env.merge_en, self.env.relaxed_en)

    # Cycles
    async def tick(self):
        await RisingEdge(self.dut.clk)
        self.home.release_due(RELEASE_AGE)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.tick()
        check(condition(), f"{what}: not reached within {limit} cycles")

    # Stimulus
    def fresh_lines(self, count):
        """Lines no transfer has used, inside one 4 KiB page."""
        line = self.next_line
        per_page = PAGE // LINE_BYTES

        # The AXI master splits an unaligned burst that ends on a page boundary, so the
        # last line of a page stays unused and every write makes exactly one AW.
        if line % per_page + count >= per_page:
            line += per_page - line % per_page
        self.next_line = line + count + self.rng.randrange(2)
        return line

    def write(self, addr, data, awid, relaxed, burst=AxiBurstType.INCR):
        self.issued["aw"] += 1
        self.pending.append(self.env.axi_write.init_write(addr, data, awid=awid, burst=burst,
                                                          size=6, user=int(relaxed)))

    def read(self, addr, length, arid, burst=AxiBurstType.INCR, size=6):
        self.issued["ar"] += 1
        self.pending.append(self.env.axi_read.init_read(addr, length, arid=arid, burst=burst,
                                                        size=size))

    def background_write(self):
        rng = self.rng
        lines = rng.choice((1, 1, 2, 3, 4, 8))
        line = self.fresh_lines(lines)
        addr = line * LINE_BYTES
        relaxed = bool(self.env.relaxed_en) and rng.random() < 0.3
        if rng.random() < 0.05:
            self.write(addr, rng.randbytes(2 * LINE_BYTES), rng.randrange(6), relaxed,
                       burst=AxiBurstType.FIXED)
            return
        start = rng.randrange(LINE_BYTES) if rng.random() < 0.3 else 0
        length = lines * LINE_BYTES - start
        if rng.random() < 0.3:
            length -= rng.randrange(min(length, LINE_BYTES))
        self.write(addr + start, rng.randbytes(max(length, 1)), rng.randrange(6), relaxed)
        self.written.append((addr, lines))

    def background_read(self):
        rng = self.rng
        if self.written and rng.random() < 0.8:
            addr, lines = rng.choice(self.written[-40:])
        else:
            lines = rng.randint(1, 4)
            addr = FRESH_BASE + rng.randrange(256) * PAGE
        arid = rng.randrange(6)
        if rng.random() < 0.03:
            self.read(addr, 2 * LINE_BYTES, arid, burst=AxiBurstType.FIXED)
            return
        size = rng.choice((6, 6, 5, 3))
        start = rng.randrange(0, lines * LINE_BYTES, 1 << size)
        self.read(addr + start, rng.randint(1, lines * LINE_BYTES - start), arid, size=size)

    def victim(self):
        rng = self.rng
        line = self.next_victim
        self.next_victim += 2
        addr = line * LINE_BYTES
        axi_id = 0x40 + rng.randrange(8)
        if rng.random() < 0.6:
            kinds = [kind for kind in WRITE_KINDS
                     if (kind not in WINDOW_KINDS or not self.window_pending)
                     and (kind != "retry_fail" or self.limit_zero)
                     and (kind != "poison" or self.env.merge_en)]
            kind = rng.choice(kinds)
            relaxed = bool(self.env.relaxed_en) and rng.random() < 0.3
            if kind in WINDOW_KINDS:
                self.window_pending = True
            start, length = (8, 24) if kind == "poison" else (0, LINE_BYTES)
            self.ref.victim(addr + start, kind)
            self.home.inject(line, HOME_ACTION["write"][kind])
            self.write(addr + start, rng.randbytes(length), axi_id, relaxed)
            read = False
        else:
            kinds = [kind for kind in READ_KINDS if kind != "retry_fail" or self.limit_zero]
            kind = rng.choice(kinds)
            self.ref.victim(addr, kind, read=True)
            self.home.inject(line, HOME_ACTION["read"][kind], read=True)
            self.read(addr, LINE_BYTES, axi_id)
            read = True
        self.home.victim_lines.add(line)
        self.victims[line] = Victim(kind, read, addr, axi_id)
        self.env.log.info("cycle %d: %s victim %s at 0x%x, ID 0x%x", self.env.cycle,
                          "read" if read else "write", kind, addr, axi_id)
        self.counts["victims"] += 1

    async def traffic(self):
        rng = self.rng
        while not self.done:
            self.pending = [event for event in self.pending if not event.is_set()]
            if self.paused or len(self.pending) > 40:
                await RisingEdge(self.dut.clk)
                continue
            self.traffic_step(rng.random())
            for _ in range(rng.choice((0, 0, 1, 2, 4, 10))):
                await RisingEdge(self.dut.clk)

    def traffic_step(self, roll):
        if roll < 0.07:
            self.victim()
        elif roll < 0.55:
            self.background_write()
        else:
            self.background_read()

    async def quiet(self):
        """Stop issuing and wait until every issued AW and AR is accepted."""
        self.paused = True
        await self.until(lambda: (len(self.ref.writes) >= self.issued["aw"]
                                  and len(self.ref.reads) >= self.issued["ar"]),
                         20_000, "acceptance of every issued AW and AR")
        await self.run(4)

    # Containment clear
    async def clear_step(self):
        # The failing victim may still wait for AW acceptance
        await self.until(lambda: self.ref.contain.open_windows(), 20_000,
                         "acceptance of the failing victim")
        windows = self.ref.contain.open_windows()
        for _ in range(400):
            if await self.read_reg("STATUS") & HDR["STATUS_CONTAIN_OPEN_MASK"]:
                break
            await self.run(20)
        else:
            raise AssertionError("CONTAIN_OPEN never set after a failing victim write")
        # A register mismatch fails the test at its end, so the traffic checks keep running
        first = await self.read_reg("CONTAIN_FIRST")
        if first != windows[-1].first:
            self.mismatches.append(f"cycle {self.env.cycle}: CONTAIN_FIRST reads {first}, the model "
                                   f"opens the window at {windows[-1].first}")

        # AW and AR stay quiet around the clear, so the mix never meets a clear in the cycle of an AW
        await self.quiet()
        clears = len(self.clears)
        await self.write_reg("CTRL", CLEAR)
        await self.run(4)
        check(len(self.clears) == clears + 1, "the monitor saw no clear complete on APB")
        closed = self.clears[-1][1]
        check(closed, "the clear closed no window in the model")
        status = await self.read_reg("STATUS")
        check(not status & HDR["STATUS_CONTAIN_OPEN_MASK"], "CONTAIN_OPEN still set after the clear")
        last = await self.read_reg("CONTAIN_LAST")
        if last != closed[-1].last:
            self.mismatches.append(f"cycle {self.env.cycle}: CONTAIN_LAST reads {last}, the model "
                                   f"closes the window at {closed[-1].last}")
        self.env.log.info("cycle %d: cleared %s", self.env.cycle, closed)
        self.window_pending = False
        self.paused = False
        self.counts["clear"] += 1

    # Quiesce
    async def quiesce_step(self):
        dut = self.dut
        ref = self.ref
        dut.quiesce_req.value = 1
        await self.run(4)
        writes, reads = len(ref.writes), len(ref.reads)

        def drained():
            return int(dut.quiesce_ack.value)

        for _ in range(20_000):
            if drained():
                break
            check(len(ref.writes) == writes and len(ref.reads) == reads,
                  f"cycle {self.env.cycle}: AW or AR accepted during quiesce")
            await self.tick()
        else:
            raise AssertionError("quiesce_ack not raised within 20000 cycles")
        open_writes = sum(len(queue) for queue in ref.b_pending.values())
        open_reads = sum(len(queue) for queue in ref.r_pending.values())
        check(not open_writes and not open_reads,
              f"quiesce_ack with {open_writes} writes and {open_reads} reads unanswered")
        check(not self.home.busy() and not self.home.holding(),
              "quiesce_ack while the home still holds a grant, request or message")
        for _ in range(20):
            await self.tick()
            check(int(dut.quiesce_ack.value), "quiesce_ack dropped while requested")
            check(len(ref.writes) == writes and len(ref.reads) == reads,
                  "AW or AR accepted while quiesced")
        dut.quiesce_req.value = 0
        await self.until(lambda: not int(dut.quiesce_ack.value), 10, "quiesce_ack drop")
        self.counts["quiesce"] += 1

    # Reset
    async def reset_step(self):
        dut = self.dut
        env = self.env
        self.paused = True
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
            await ReadOnly()
            quiet_outputs(dut, "in reset")
        await FallingEdge(dut.clk)
        env.ref = MixRefModel(relaxed_en=bool(env.relaxed_en), merge_en=bool(env.merge_en))
        env.home.ref = env.ref
        self.pending = []
        self.issued = {"aw": 0, "ar": 0}
        self.victims = {}
        self.window_pending = False
        self.overflow = False
        dut.rst_n.value = 1
        await self.until(lambda: int(dut.bridge_link_active.value), 20, "link active after reset")
        await self.program()
        check(await self.read_reg("ERR_LOG_COUNT") == 0, "error log not empty after reset")
        check(await self.read_reg("CONTAIN_FIRST") == 0, "CONTAIN_FIRST not zero after reset")
        self.paused = False
        self.counts["reset"] += 1

    # Error log
    def victim_txn(self, victim):
        txns = self.ref.reads if victim.read else self.ref.writes
        found = [txn for txn in txns if txn.addr in (victim.addr, victim.addr + 8)]
        return found[0] if found else None

    def expected_entry(self, victim):
        """True when the entry must be logged, False when it must not, None when either."""
        txn = self.victim_txn(victim)
        if txn is None:
            return False
        if victim.read:
            return not self.ref.read_contained(txn)
        if not self.ref.write_contained(txn):
            return True
        return None if victim.kind == "poison" else False

    async def check_log(self):
        # ERR_STATUS is cleared only at the end, so every bit of a popped entry stays set
        count = await self.read_reg("ERR_LOG_COUNT")
        status = await self.read_reg("ERR_STATUS")
        self.overflow |= bool(status & ERR_BIT["LOG_OVERFLOW"])
        for _ in range(count):
            info = await self.read_reg("ERR_LOG_INFO")
            low = await self.read_reg("ERR_LOG_ADDR_LO")
            high = await self.read_reg("ERR_LOG_ADDR_HI")
            await self.write_reg("ERR_LOG_POP", 1)
            addr = field(high, "ERR_LOG_ADDR_HI", "ADDR") << 32 | field(low, "ERR_LOG_ADDR_LO", "ADDR")
            kind = field(info, "ERR_LOG_INFO", "TYPE")
            tag = field(info, "ERR_LOG_INFO", "TAG")
            axi_id = field(info, "ERR_LOG_INFO", "ID")
            victim = self.victims.get(line_of(addr))
            check(victim is not None, f"log entry type {kind} at 0x{addr:x} names no victim line")
            want = LOG_TYPE[("read" if victim.read else "write", victim.kind)]
            check(kind == ERR_TYPE[want], f"victim {victim.kind} at 0x{addr:x} logged as type {kind}, "
                                          f"expected {want}")
            check(axi_id == victim.axi_id, f"victim at 0x{addr:x} logged with ID {axi_id:#x}, "
                                           f"expected {victim.axi_id:#x}")
            tags = {request[2] for request in self.home.requests if request[3] == line_of(addr)}
            tags |= {msg["tag"] for msg in self.home.commit_of(line_of(addr))}
            check(tag in tags, f"victim at 0x{addr:x} logged with tag {tag:#x}, its tags are {tags}")
            check(not victim.logged, f"victim at 0x{addr:x} logged twice")
            check(status & ERR_BIT[want], f"ERR_STATUS 0x{status:x} lacks the {want} bit")
            check(self.expected_entry(victim) is not False,
                  f"victim {victim.kind} at 0x{addr:x} logged, but it never reached the fabric "
                  f"or never committed")
            victim.logged = True

        # Every answered victim that must log has logged, unless the log overflowed
        now = self.env.cycle
        for line, victim in self.victims.items():
            txn = self.victim_txn(victim)
            if txn is None or victim.logged:
                continue
            answered = (txn.beats_seen == len(txn.beats)) if victim.read else txn.bresp is not None
            if answered and victim.answered is None:
                victim.answered = now
            if (victim.answered is not None and now - victim.answered > 30
                    and self.expected_entry(victim) and not self.overflow):
                raise AssertionError(f"victim {victim.kind} at 0x{victim.addr:x} answered in cycle "
                                     f"{victim.answered} and never logged")

    # Final checks
    def check_poison(self):
        for msg in self.home.commits:
            victim = self.victims.get(msg["addr"])
            poisoned = victim is not None and not victim.read and victim.kind == "poison"
            check(msg["poison"] == int(poisoned),
                  f"COMMIT of line 0x{msg['addr']:x} has poison {msg['poison']}")

    async def finish(self):
        self.done = True
        self.paused = True
        await self.until(lambda: self.env.axi_idle() and not self.home.busy()
                         and not self.home.holding(), 30_000, "drain at the end")
        await self.run(30)
        if self.window_pending:
            await self.clear_step()
        await self.run(40)
        await self.check_log()
        await self.run(40)
        await self.check_log()
        errors = await self.read_reg("ERR_STATUS")
        check(int(self.dut.irq.value) == int(errors != 0),
              f"irq_o is {int(self.dut.irq.value)} with ERR_STATUS 0x{errors:x} and every enable set")
        await self.write_reg("ERR_STATUS", ERR_ALL)
        check(await self.read_reg("ERR_STATUS") == 0, "ERR_STATUS not clear after W1C at the end")
        status = await self.read_reg("STATUS")
        idle = HDR["STATUS_WR_IDLE_MASK"] | HDR["STATUS_RD_IDLE_MASK"]
        check(status & idle == idle, f"STATUS 0x{status:x} not idle after the drain")
        self.check_poison()
        await self.env.finish()
        check(self.home.crd_tokens == 0,
              f"{self.home.crd_tokens} credit grants neither used nor returned")
        self.env.log.info("fault mix: %s, %d writes and %d reads since the last reset, log overflow %s",
                          self.counts, len(self.ref.writes), len(self.ref.reads), self.overflow)
        check(not self.mismatches, "; ".join(self.mismatches))


@cocotb.test()
async def test_fault_mix(dut):
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    mix = FaultMix(dut, seed)
    rng = mix.rng
    await mix.start()
    cocotb.start_soon(mix.traffic())

    steps = 12
    reset_at = rng.randrange(2, steps) if rng.random() < 0.5 else None
    for step in range(steps):
        await mix.run(rng.randint(150, 500))
        if step == reset_at:
            await mix.reset_step()
        elif mix.window_pending:
            await mix.clear_step()
        elif rng.random() < 0.35:
            await mix.quiesce_step()
        await mix.check_log()
    await mix.finish()
    check(mix.counts["victims"] >= 5, f"only {mix.counts['victims']} victims were drawn")


# ============================================================================
# Window opened by a timeout
# ============================================================================

@cocotb.test()
async def test_timeout_after_contain_clear(dut):
    ctl = await open_test(dut, grant_latency=(4, 12), read_latency=(4, 12), comp_latency=(4, 12))
    home = ctl.home
    base = 0x0000_0CD0_0000
    await ctl.write_reg("TIMEOUT", 31)

    # First window from an ERROR on sequence 1, cleared at 1
    home.inject(line_of(base), "error")
    ctl.ref.plan_write(base)
    check(await ctl.write_line(base) == RESP_SLVERR, "sequence 1 with ERROR")
    await ctl.expect("CONTAIN_FIRST", 1)
    await ctl.write_reg("CTRL", CLEAR)
    await ctl.expect("CONTAIN_LAST", 1)
    check(await ctl.status("CONTAIN_OPEN") == 0, "window open after the clear")

    # Sequence 2 times out and opens a window of its own
    timed_out = base + 0x1000
    home.inject(line_of(timed_out), "hold")
    ctl.ref.plan_write(timed_out)
    check(await ctl.write_line(timed_out) == RESP_SLVERR, "sequence 2 with a withheld grant")
    await ctl.cycles(10)
    check(await ctl.status("CONTAIN_OPEN") == 1, "no window open after the timeout")
    await ctl.expect("CONTAIN_FIRST", 2)
    home.release()
    await ctl.cycles(50)
    await ctl.write_reg("CTRL", CLEAR)
    await ctl.expect("CONTAIN_LAST", 2)
    check(await ctl.write_line(base + 0x2000) == RESP_OKAY, "sequence 3 after the second clear")
    await ctl.finish()


# ============================================================================
# Reads waiting across several windows
# ============================================================================

async def window_test(dut):
    """Control bench whose model follows the containment windows."""
    ctl = await open_test(dut, grant_latency=(4, 12), read_latency=(4, 12), comp_latency=(4, 12))
    env = ctl.env
    env.ref = MixRefModel(relaxed_en=bool(env.relaxed_en), merge_en=bool(env.merge_en))
    env.home.ref = env.ref
    ctl.clears = []
    watch_clears(env, ctl.clears)
    await ctl.write_reg("TIMEOUT", 0)
    return ctl


async def starve_reads(ctl, base):
    """Older reads that fill every read tracker while R is held, so later ARs wait at the gate."""
    _, params = build_cfg_expected()
    burst = 16
    count = params["RD_TRACKERS"] // burst + 10
    ctl.env.axi_read.r_channel.pause = True
    older = [ctl.read_nowait(base + index * PAGE, burst * LINE_BYTES, arid=1) for index in range(count)]
    await ctl.accepted("ar", ctl.watch.count["ar"] + count, limit=400)
    lines = {line_of(base + index * PAGE) + offset for index in range(count) for offset in range(burst)}
    return older, lines


async def fail_strict(ctl, addr, held=False):
    """A strict write whose request gets ERROR, counted by the model as a failing victim."""
    ctl.ref.victim(addr, "error")
    ctl.home.inject(line_of(addr), "hold_error" if held else "error")
    return ctl.write_nowait(addr, awid=2)


async def clear(ctl):
    count = len(ctl.clears)
    await ctl.write_reg("CTRL", CLEAR)
    await ctl.cycles(2)
    check(len(ctl.clears) == count + 1 and ctl.clears[-1][1], "the clear closed no window in the model")
    return ctl.clears[-1]


def reads_sent(ctl, lines):
    return len([request for request in ctl.home.requests
                if request[1] == REQ_READ and request[3] in lines])


async def first_window(ctl, base):
    """Sequence 1 commits, older reads fill the trackers, sequence 2 fails with a read stamped 2 waiting."""
    check(await ctl.write_line(base) == RESP_OKAY, "sequence 1")
    older, older_lines = await starve_reads(ctl, base + 0x10_0000)
    failing = await fail_strict(ctl, base + 0x1000, held=True)
    await ctl.accepted("aw", ctl.watch.count["aw"] + 1)
    waiting = ctl.read_nowait(base + 0x2000, arid=3)
    await ctl.accepted("ar", ctl.watch.count["ar"] + 1)
    await ctl.cycles(30)
    check(reads_sent(ctl, older_lines) < len(older_lines), "the older reads did not fill the trackers")
    ctl.home.release()
    check(await ctl.wait_resp(failing) == RESP_SLVERR, "sequence 2 with ERROR")
    await ctl.until(lambda: not ctl.home.holding(), 10, "release")
    check(await ctl.status("CONTAIN_OPEN") == 1, "first window not open")
    await ctl.expect("CONTAIN_FIRST", 2)
    return older, older_lines, waiting


@cocotb.test()
async def test_read_waits_across_two_windows(dut):
    ctl = await window_test(dut)
    base = 0x0000_0E80_0000

    # Window 1 from sequence 2, cleared at 2 while the read stamped 2 waits
    older, older_lines, waiting = await first_window(ctl, base)
    cycle, closed = await clear(ctl)
    check(closed[-1].first == 2 and closed[-1].last == 2, f"model closed {closed}")
    await ctl.expect("CONTAIN_LAST", 2)

    # Sequence 3 commits, sequence 4 fails and opens window 2
    check(await ctl.write_line(base + 0x3000, awid=4) == RESP_OKAY, "sequence 3 after the clear")
    second = await fail_strict(ctl, base + 0x4000)
    check(await ctl.wait_resp(second) == RESP_SLVERR, "sequence 4 with ERROR")
    check(await ctl.status("CONTAIN_OPEN") == 1, "second window not open")
    await ctl.expect("CONTAIN_FIRST", 4)
    check(not waiting.is_set(), "the read stamped 2 was answered while R was held")
    check(reads_sent(ctl, older_lines) < len(older_lines),
          "the older reads no longer fill the trackers, so the read stamped 2 may have passed the gate")
    waiting_txn = ctl.ref.reads[-1]
    check(waiting_txn.stamp == 2 and ctl.ref.read_contained(waiting_txn),
          f"the model does not contain {waiting_txn}")

    # R resumes, then a read accepted after a clear of window 2
    ctl.env.axi_read.r_channel.pause = False
    for event in older:
        check(await ctl.wait_resp(event) == RESP_OKAY, "read older than both windows")
    check(await ctl.wait_resp(waiting) == RESP_SLVERR,
          "read stamped in window 1 and judged after window 2 opened is not SLVERR")
    await clear(ctl)
    await ctl.expect("CONTAIN_LAST", 4)
    check(await ctl.read_line(base + 0x3000, arid=5) == RESP_OKAY, "read after the second clear")
    check(await ctl.write_line(base + 0x5000, awid=4) == RESP_OKAY, "sequence 5")
    check(await ctl.read_line(base + 0x5000, arid=5) == RESP_OKAY, "read of sequence 5")
    await ctl.finish()


@cocotb.test()
async def test_read_waits_across_two_clears(dut):
    ctl = await window_test(dut)
    base = 0x0000_0F80_0000

    # Window 1 from sequence 2, cleared at 2
    older, older_lines, waiting = await first_window(ctl, base)
    await clear(ctl)
    await ctl.expect("CONTAIN_LAST", 2)

    # Window 2 from sequence 4, cleared at 4, all while the read stamped 2 waits
    check(await ctl.write_line(base + 0x3000, awid=4) == RESP_OKAY, "sequence 3 after the clear")
    second = await fail_strict(ctl, base + 0x4000)
    check(await ctl.wait_resp(second) == RESP_SLVERR, "sequence 4 with ERROR")
    await ctl.expect("CONTAIN_FIRST", 4)
    cycle, closed = await clear(ctl)
    check(closed[-1].first == 4 and closed[-1].last == 4, f"model closed {closed}")
    await ctl.expect("CONTAIN_LAST", 4)
    check(await ctl.status("CONTAIN_OPEN") == 0, "second window open after its clear")
    check(not waiting.is_set(), "the read stamped 2 was answered while R was held")
    check(reads_sent(ctl, older_lines) < len(older_lines),
          "the older reads no longer fill the trackers, so the read stamped 2 may have passed the gate")

    # R resumes
    after = ctl.read_nowait(base + 0x3000, arid=6)
    ctl.env.axi_read.r_channel.pause = False
    for event in older:
        check(await ctl.wait_resp(event) == RESP_OKAY, "read older than both windows")
    check(await ctl.wait_resp(waiting) == RESP_SLVERR,
          "read stamped in window 1 and judged after two clears is not SLVERR")
    check(await ctl.wait_resp(after) == RESP_OKAY, "read accepted after the second clear")
    check(await ctl.write_line(base + 0x5000, awid=4) == RESP_OKAY, "sequence 5")
    check(await ctl.read_line(base + 0x5000, arid=6) == RESP_OKAY, "read of sequence 5")
    await ctl.finish()


# ============================================================================
# Failure of the first strict write after a clear
# ============================================================================

async def failure_after_clear(dut, kind, gap):
    """Window 1 at sequence 1 is cleared, then a read stamped below the next window waits at
    the gate while the next strict write fails by `kind` and opens window 2."""
    ctl = await window_test(dut)
    home = ctl.home
    base = 0x0000_0D80_0000
    await ctl.write_reg("TIMEOUT", 31)

    # Window 1 from sequence 1, cleared at 1 before any read waits
    first = await fail_strict(ctl, base)
    check(await ctl.wait_resp(first) == RESP_SLVERR, "sequence 1 with ERROR")
    await clear(ctl)
    await ctl.expect("CONTAIN_LAST", 1)
    if gap:
        check(await ctl.write_line(base + 0x2000, awid=5) == RESP_OKAY, "sequence 2")
    failing_seq = 2 + gap

    # A read stamped below the next window waits at the gate behind older reads
    older, older_lines = await starve_reads(ctl, base + 0x10_0000)
    spared = ctl.read_nowait(base + 0x3000, arid=3)
    await ctl.accepted("ar", ctl.watch.count["ar"] + 1)

    # The next strict write fails and opens window 2, with a read stamped inside it
    failing_addr = base + 0x1000
    ctl.ref.victim(failing_addr, kind)
    home.inject(line_of(failing_addr), "hold_error" if kind == "error" else "hold")
    failing = ctl.write_nowait(failing_addr, awid=2)
    await ctl.accepted("aw", ctl.watch.count["aw"] + 1)
    stamped = ctl.read_nowait(base + 0x4000, arid=4)
    if kind == "error":
        await ctl.cycles(100)
        home.release()
    check(await ctl.wait_resp(failing, 2_000) == RESP_SLVERR, f"sequence {failing_seq} with {kind}")
    await ctl.cycles(10)
    check(await ctl.status("CONTAIN_OPEN") == 1, "no window open after the failure")
    first_seen = await ctl.read_reg("CONTAIN_FIRST")
    check(not spared.is_set(), "the read below window 2 was answered while R was held")

    # The model judges every read as R resumes
    ctl.env.axi_read.r_channel.pause = False
    for event in older:
        check(await ctl.wait_resp(event) == RESP_OKAY, "read older than window 2")
    check(await ctl.wait_resp(spared) == RESP_OKAY, "read below window 2")
    check(await ctl.wait_resp(stamped) == RESP_SLVERR, "read stamped in window 2")
    check(first_seen == failing_seq, f"CONTAIN_FIRST reads {first_seen}, expected {failing_seq}")

    # The withheld grant of a timed-out write comes back late
    await ctl.cycles(50)
    home.release()
    await ctl.cycles(50)
    await clear(ctl)
    check(await ctl.write_line(base + 0x5000, awid=5) == RESP_OKAY, "strict write after the clear")
    await ctl.finish()


@cocotb.test()
async def test_error_right_after_clear(dut):
    await failure_after_clear(dut, "error", gap=False)


@cocotb.test()
async def test_timeout_right_after_clear(dut):
    await failure_after_clear(dut, "hold", gap=False)


@cocotb.test()
async def test_error_after_clear_and_write(dut):
    await failure_after_clear(dut, "error", gap=True)


# ============================================================================
# Containment meeting a merge in progress
# ============================================================================

@cocotb.test()
async def test_contain_meets_merge(dut):
    ctl = await window_test(dut)
    check(ctl.env.merge_en, "this test needs the merge engine")
    home = ctl.home
    base = 0x0000_0DC0_0000

    # The failing write's ERROR and the partial line's GRANT_DATA are both withheld, then
    # sent `skew` cycles apart, so containment can meet the merge at every step.
    for index, skew in enumerate(range(-4, 13)):
        failed_addr = base + index * 0x2000
        partial_addr = failed_addr + 0x1000 + 8
        partial_line = line_of(partial_addr)
        failing = await fail_strict(ctl, failed_addr, held=True)
        home.inject(partial_line, "hold")
        partial = ctl.write_nowait(partial_addr, ctl.data(24), awid=3)
        await ctl.until(lambda: any(ready >= HELD and addr == partial_line
                                    for ready, _, addr, _ in home.grant_queue), 300,
                        f"skew {skew}: request of the partial line")
        error_tag = ctl.home.tag_of(line_of(failed_addr))
        await ctl.cycles(10)

        first, second = ("error", "grant") if skew >= 0 else ("grant", "error")
        for step in (first, second):
            if step == "error":
                check(home.release_tag("rspa", error_tag), f"skew {skew}: no withheld ERROR")
            else:
                home.grant_queue = [(home.now if addr == partial_line else ready, order, addr, grant)
                                    for ready, order, addr, grant in home.grant_queue]
                heapq.heapify(home.grant_queue)
            if step == first:
                await ctl.cycles(abs(skew))
        check(await ctl.wait_resp(failing) == RESP_SLVERR, f"skew {skew}: failing write")
        check(await ctl.wait_resp(partial) == RESP_SLVERR, f"skew {skew}: partial line in the window")
        check(not home.commit_of(partial_line), f"skew {skew}: the contained partial line committed")
        await ctl.cycles(20)
        await clear(ctl)
    await ctl.finish()


# ============================================================================
# Partial line snooped after each of several grants
# ============================================================================

@cocotb.test()
async def test_partial_regranted_after_snoops(dut):
    ctl = await open_test(dut, grant_latency=(6, 14), read_latency=(4, 12), comp_latency=(4, 12))
    check(ctl.env.merge_en, "this test needs the merge engine")
    home = ctl.home
    base = 0x0000_0DE0_0000

    # A slow head keeps the partial line behind it from committing, so every snoop cancels
    for index, delay in enumerate(range(0, 8)):
        head_addr = base + index * 0x2000
        partial_addr = head_addr + 0x1000 + 24
        partial_line = line_of(partial_addr)
        home.inject(line_of(head_addr), "hold")
        head = ctl.write_nowait(head_addr, awid=1)
        partial = ctl.write_nowait(partial_addr, ctl.data(24), awid=2)
        for grant in range(3):
            await ctl.until(lambda: ctl.granted(partial_line), 400, f"delay {delay}: grant {grant}")
            await ctl.cycles(delay)
            answers = len(home.snoop_responses)
            home.snoop_line(partial_line)
            await ctl.until(lambda: len(home.snoop_responses) > answers, 40, "snoop answer")
            check(home.snoop_responses[-1][2] == 1, f"delay {delay}: a partial line behind the head "
                                                     f"was not cancelled")
        await ctl.until(lambda: ctl.granted(partial_line), 400, f"delay {delay}: last grant")
        home.release()
        check(await ctl.wait_resp(head) == RESP_OKAY, f"delay {delay}: head")
        check(await ctl.wait_resp(partial) == RESP_OKAY, f"delay {delay}: partial line")
        check(len(home.commit_of(partial_line)) == 1, f"delay {delay}: partial line commits")
    await ctl.finish()


# ============================================================================
# Record of a failed line taken over by a partial line
# ============================================================================

def grant_held(home, line):
    return any(ready >= HELD and addr == line for ready, _, addr, _ in home.grant_queue)


@cocotb.test()
async def test_partial_takes_failed_record(dut):
    ctl = await window_test(dut)
    check(ctl.env.merge_en and ctl.env.relaxed_en, "this test needs the merge engine and relaxed writes")
    home = ctl.home
    base = 0x0000_0E00_0000

    # A failed relaxed line keeps its tracker until it retires as the head, while its record
    # ends with the ERROR. A filler takes the record prepared for the next line, so the partial
    # line gets the freed one. The head's GRANT and the partial line's GRANT_DATA are withheld,
    # then sent `skew` cycles apart, so the failed line retires at every step around the
    # arrival of the GRANT_DATA.
    for index, skew in enumerate(range(0, 13)):
        head_addr = base + index * 0x4000
        failed_addr = head_addr + 0x1000
        filler_addr = head_addr + 0x2000
        partial_addr = head_addr + 0x3000 + 24
        head_line, failed_line, partial_line = line_of(head_addr), line_of(failed_addr), line_of(partial_addr)

        home.inject(head_line, "hold")
        head = ctl.write_nowait(head_addr, awid=1)
        await ctl.until(lambda: grant_held(home, head_line), 300, f"skew {skew}: request of the head")
        ctl.ref.victim(failed_addr, "error")
        home.inject(failed_line, "error")
        failed = ctl.write_nowait(failed_addr, awid=2, relaxed=True)
        await ctl.until(lambda: any(addr == failed_line for _, _, addr in home.errors_sent), 300,
                        f"skew {skew}: ERROR of the failed line")
        await ctl.cycles(20)

        filler = ctl.write_nowait(filler_addr, awid=3, relaxed=True)
        home.inject(partial_line, "hold")
        partial = ctl.write_nowait(partial_addr, ctl.data(24), awid=4, relaxed=True)
        await ctl.until(lambda: grant_held(home, partial_line), 300, f"skew {skew}: request of the partial line")
        check(home.tag_of(partial_line) == home.tag_of(failed_line),
              f"skew {skew}: the partial line did not take the record of the failed line")

        now = home.now
        release = {head_line: now, partial_line: now + skew}
        home.grant_queue = [(release[addr] if ready >= HELD and addr in release else ready, order, addr, grant)
                            for ready, order, addr, grant in home.grant_queue]
        heapq.heapify(home.grant_queue)
        for event, what in ((head, "head"), (failed, "failed line"), (filler, "filler"), (partial, "partial line")):
            await ctl.wait_resp(event, what=f"skew {skew}: B of the {what}")
        check(len(home.commit_of(partial_line)) == 1, f"skew {skew}: partial line commits")
        await clear(ctl)
    await ctl.finish()


# ============================================================================
# Partial line snooped as its GRANT_DATA arrives
# ============================================================================

@cocotb.test()
async def test_partial_snooped_with_grant_data(dut):
    ctl = await open_test(dut, grant_latency=(6, 14), read_latency=(4, 12), comp_latency=(4, 12))
    check(ctl.env.merge_en, "this test needs the merge engine")
    home = ctl.home
    cfg = home.cfg
    base = 0x0000_0E80_0000

    # A held head keeps the partial line from committing, so every snoop cancels it. The home
    # snoops each GRANT_DATA in the cycle it is sent, or `delay` cycles later, which are the
    # earliest snoops that the protocol allows against a merge.
    for index, delay in enumerate((None, 0, 1, 2, 3)):
        head_addr = base + index * 0x2000
        partial_addr = head_addr + 0x1000 + 24
        partial_line = line_of(partial_addr)
        rounds = 1 if delay is None else 3
        home.inject(line_of(head_addr), "hold")
        head = ctl.write_nowait(head_addr, awid=1)
        await ctl.until(lambda: grant_held(home, line_of(head_addr)), 300, f"delay {delay}: request of the head")
        answers = len(home.snoop_responses)
        if delay is None:
            cfg.cancel_snoop_lines.add(partial_line)
        else:
            cfg.grant_snoop_fraction = 1.0
            cfg.grant_snoop_delay = (delay, delay)
        partial = ctl.write_nowait(partial_addr, ctl.data(24), awid=2)
        await ctl.until(lambda: len(home.snoop_responses) >= answers + rounds, 400 * rounds,
                        f"delay {delay}: snoop answers")
        cfg.grant_snoop_fraction = 0.0
        check(all(status == 1 for _, _, status in home.snoop_responses[answers:]),
              f"delay {delay}: a partial line behind the head was not cancelled")

        await ctl.until(lambda: ctl.granted(partial_line) and home.lines[partial_line].snoop is None, 400,
                        f"delay {delay}: last grant")
        home.release()
        await ctl.wait_resp(head, what=f"delay {delay}: B of the head")
        await ctl.wait_resp(partial, what=f"delay {delay}: B of the partial line")
        check(len(home.commit_of(partial_line)) == 1, f"delay {delay}: partial line commits")
    await ctl.finish()
# Dense fault mix
# ============================================================================

SHARED_BASE = 0x0000_5E00_0000
SHARED_LINES = 48

DENSE_WRITE_KINDS = ("error", "retry_fail", "hold", "comp_error", "hold_comp", "poison")
OWN_FAIL = ("error", "retry_fail", "hold")


def watch_dense_clears(env, clears, presented):
    """Tell the dense model of each clear in the cycle its APB write completes.

    The cycle of every clear followed by ARVALID in the next cycle goes to `presented`.
    """
    dut = env.dut
    sample = env._monitor

    def monitor():
        sample()
        if clears and clears[-1] == env.cycle - 1 and int(dut.s_axi_arvalid.value):
            presented.append(clears[-1])
        if clear_written(dut):
            env.ref.clear(env.cycle)
            clears.append(env.cycle)

    env._monitor = monitor


class DenseMix(FaultMix):
    """Fault mix with overlapping windows, clears under traffic and faults on shared lines."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        env = self.env
        config = env.home.cfg
        env.ref = DenseRefModel(relaxed_en=bool(env.relaxed_en), merge_en=bool(env.merge_en))
        env.home = DenseHome(dut, env.ref, config, seed, NODE_ID, bool(env.merge_en), env.log)
        env.home.trace = env.trace
        env.home.retry_chance = 0.0 if self.limit_zero else 0.03
        env.home.snoop_chance = 0.03
        self.shared = [line_of(SHARED_BASE) + index for index in range(SHARED_LINES)]
        env.home.victim_lines.update(self.shared)
        self.dense_clears = []

        # The dense model takes the cycle of each clear, so the fault mix's own watch is removed
        del env._monitor
        self.ar_after_clear = []
        watch_dense_clears(env, self.dense_clears, self.ar_after_clear)
        self.logged = {}

    def own_failures(self):
        return sum(1 for entry in self.home.consumed if entry[0] == "write" and entry[1] in OWN_FAIL)

    # Stimulus on shared lines
    def shared_write(self):
        rng = self.rng
        index = rng.randrange(SHARED_LINES - 1)
        lines = 2 if index < SHARED_LINES - 2 and rng.random() < 0.25 else 1
        addr = (line_of(SHARED_BASE) + index) * LINE_BYTES
        relaxed = bool(self.env.relaxed_en) and rng.random() < 0.35
        start = rng.choice((0, 0, 8, rng.randrange(LINE_BYTES)))
        length = lines * LINE_BYTES - start
        if length > 1 and rng.random() < 0.3:
            length -= rng.randrange(min(length - 1, LINE_BYTES))
        self.write(addr + start, rng.randbytes(length), rng.randrange(6), relaxed)

    def shared_read(self):
        rng = self.rng
        index = rng.randrange(SHARED_LINES - 2)
        addr = (line_of(SHARED_BASE) + index) * LINE_BYTES
        size = rng.choice((6, 6, 5, 3))
        start = rng.randrange(0, LINE_BYTES, 1 << size)
        self.read(addr + start, rng.randint(1, 2 * LINE_BYTES - start), rng.randrange(6), size=size)

    def victim(self):
        rng = self.rng
        line = rng.choice(self.shared[:-1])
        addr = line * LINE_BYTES
        axi_id = 0x40 + rng.randrange(8)
        if rng.random() < 0.6:
            kinds = [kind for kind in DENSE_WRITE_KINDS
                     if (kind != "retry_fail" or self.limit_zero) and (kind != "poison" or self.env.merge_en)]
            kind = rng.choice(kinds)
            relaxed = bool(self.env.relaxed_en) and rng.random() < 0.35
            start, length = (8, 24) if kind == "poison" else (0, LINE_BYTES)
            self.home.inject(line, HOME_ACTION["write"][kind])
            self.write(addr + start, rng.randbytes(length), axi_id, relaxed)
        else:
            kinds = [kind for kind in READ_KINDS if kind != "retry_fail" or self.limit_zero]
            kind = rng.choice(kinds)
            self.home.inject(line, HOME_ACTION["read"][kind], read=True)
            self.read(addr, LINE_BYTES, axi_id)
        self.counts["victims"] += 1

    def traffic_step(self, roll):
        if roll < 0.10:
            self.victim()
        elif roll < 0.30:
            self.shared_write()
        elif roll < 0.45:
            self.shared_read()
        elif roll < 0.75:
            self.background_write()
        else:
            self.background_read()

    # Quiesce
    async def quiesce_step(self):
        """Quiesce under the dense mix.

        A snoop may still be in flight at the acknowledge when it meets a line whose
        CANCEL has just left, because section 9 drains trackers, records, B slots and R
        beats but not snoops. The home must be idle by the end of the quiesced cycles,
        and no request or commit may leave while quiesced.
        """
        dut = self.dut
        ref = self.ref
        home = self.home
        dut.quiesce_req.value = 1
        await self.run(4)
        writes, reads = len(ref.writes), len(ref.reads)
        for _ in range(20_000):
            if int(dut.quiesce_ack.value):
                break
            check(len(ref.writes) == writes and len(ref.reads) == reads,
                  f"cycle {self.env.cycle}: AW or AR accepted during quiesce")
            await self.tick()
        else:
            raise AssertionError("quiesce_ack not raised within 20000 cycles")
        open_writes = sum(len(queue) for queue in ref.b_pending.values())
        open_reads = sum(len(queue) for queue in ref.r_pending.values())
        check(not open_writes and not open_reads,
              f"quiesce_ack with {open_writes} writes and {open_reads} reads unanswered")
        requests, commits = len(home.requests), len(home.commits)
        for _ in range(20):
            await self.tick()
            check(int(dut.quiesce_ack.value), "quiesce_ack dropped while requested")
            check(len(ref.writes) == writes and len(ref.reads) == reads,
                  "AW or AR accepted while quiesced")
            check(len(home.requests) == requests and len(home.commits) == commits,
                  f"cycle {self.env.cycle}: request or COMMIT sent while quiesced")
        live = [hex(addr) for addr, state in home.lines.items() if state.grant is not None or state.reads]
        check(not live and not home.snoops and not home.holding(),
              f"quiesced for 20 cycles while the home holds grants or reads of {live}, "
              f"{len(home.snoops)} snoops or a withheld message")
        dut.quiesce_req.value = 0
        await self.until(lambda: not int(dut.quiesce_ack.value), 10, "quiesce_ack drop")
        self.counts["quiesce"] += 1

    # Clears under traffic
    async def clear_now(self):
        count = len(self.dense_clears)
        await self.write_reg("CTRL", CLEAR)
        await self.until(lambda: len(self.dense_clears) > count, 20, "clear seen on APB")
        self.counts["clear"] += 1

    async def wait_or_failure(self, cycles):
        """Run up to `cycles`, returning early once a write fails on its own."""
        seen = self.own_failures()
        for _ in range(cycles):
            await self.tick()
            if self.own_failures() > seen:
                return True
        return False

    # Error log
    def fault_of(self, kind, addr, axi_id, tag):
        """The bound fault that explains one log entry, or a reason why none does."""
        for index, (side, action, line, fault_tag, model_line) in enumerate(self.home.consumed):
            if self.logged.get(index) or line != line_of(addr):
                continue
            want = ERR_TYPE[LOG_TYPE[(side, DENSE_KIND[side][action])]]
            if want != kind:
                continue
            if side == "write" and model_line.txn.awid != axi_id:
                continue
            if side == "read" and axi_id not in {txn.arid for txn in self.ref.reads
                                                 if line in {beat // LINE_BYTES for beat in txn.beats}}:
                continue
            tags = {request[2] for request in self.home.requests if request[3] == line}
            if tag not in tags:
                continue
            return index
        return None

    async def check_log(self):
        count = await self.read_reg("ERR_LOG_COUNT")
        status = await self.read_reg("ERR_STATUS")
        self.overflow |= bool(status & ERR_BIT["LOG_OVERFLOW"])
        for _ in range(count):
            info = await self.read_reg("ERR_LOG_INFO")
            low = await self.read_reg("ERR_LOG_ADDR_LO")
            high = await self.read_reg("ERR_LOG_ADDR_HI")
            await self.write_reg("ERR_LOG_POP", 1)
            addr = field(high, "ERR_LOG_ADDR_HI", "ADDR") << 32 | field(low, "ERR_LOG_ADDR_LO", "ADDR")
            kind = field(info, "ERR_LOG_INFO", "TYPE")
            axi_id = field(info, "ERR_LOG_INFO", "ID")
            tag = field(info, "ERR_LOG_INFO", "TAG")
            index = self.fault_of(kind, addr, axi_id, tag)
            check(index is not None, f"log entry type {kind} ID {axi_id:#x} tag {tag:#x} at 0x{addr:x} "
                                     f"matches no fault the home bound")
            self.logged[index] = True
            name = [name for name, value in ERR_TYPE.items() if value == kind][0]
            check(status & ERR_BIT[name], f"ERR_STATUS 0x{status:x} lacks the {name} bit")

    def check_log_complete(self):
        """Every bound fault on a line that no world contains has logged, unless the log overflowed."""
        if self.overflow:
            return
        for index, (side, action, line, tag, model_line) in enumerate(self.home.consumed):
            if self.logged.get(index):
                continue
            if side == "write" and (self.ref.maybe_contained(model_line)
                                    or self.ref.line_fault.get(model_line.order) == "poison_cancelled"):
                continue
            raise AssertionError(f"{side} fault {action} on line 0x{line:x} tag {tag:#x} never logged")

    async def check_windows(self, when):
        status = await self.read_reg("STATUS")
        first = await self.read_reg("CONTAIN_FIRST")
        last = await self.read_reg("CONTAIN_LAST")
        seen = (int(bool(status & HDR["STATUS_CONTAIN_OPEN_MASK"])), first, last)
        allowed = self.ref.window_registers()
        if not self.ref.worlds.keep(lambda world, view: seen == self.ref.window_registers_of(view)):
            self.mismatches.append(f"{when}: CONTAIN_OPEN, CONTAIN_FIRST, CONTAIN_LAST read {seen}, "
                                   f"the model allows {sorted(allowed)}")

    async def finish(self):
        self.done = True
        self.paused = True
        await self.until(lambda: self.env.axi_idle() and not self.home.busy()
                         and not self.home.holding(), 30_000, "drain at the end")
        await self.run(30)

        # Drained, so every failed line has retired
        self.ref.worlds.retired_before(len(self.ref.lines) + 1, self.env.cycle)
        await self.check_windows("end")
        await self.clear_now()
        await self.run(4)
        await self.check_windows("after the last clear")
        await self.run(40)
        await self.check_log()
        await self.run(40)
        await self.check_log()
        self.check_log_complete()
        errors = await self.read_reg("ERR_STATUS")
        check(int(self.dut.irq.value) == int(errors != 0),
              f"irq_o is {int(self.dut.irq.value)} with ERR_STATUS 0x{errors:x} and every enable set")
        await self.write_reg("ERR_STATUS", ERR_ALL)
        check(await self.read_reg("ERR_STATUS") == 0, "ERR_STATUS not clear after W1C at the end")
        status = await self.read_reg("STATUS")
        idle = HDR["STATUS_WR_IDLE_MASK"] | HDR["STATUS_RD_IDLE_MASK"]
        check(status & idle == idle, f"STATUS 0x{status:x} not idle after the drain")
        await self.env.finish()
        check(self.home.crd_tokens == 0,
              f"{self.home.crd_tokens} credit grants neither used nor returned")
        faults = Counter(f"{side} {action}" for side, action, *_ in self.home.consumed)
        views = self.ref.worlds.views_all()
        clears = self.ref.worlds.clears
        spanning = sum(1 for txn in self.ref.reads if txn.values and any(
            txn.cycle <= clear[0] < self.ref.read_done.get(txn.index, 0) for clear in clears))
        tested = sorted({sum(1 for index, clear in enumerate(clears)
                             if view.closed[index] and clear[0] in self.ar_after_clear) for view in views})
        self.env.log.info("dense fault mix: %s, faults taken %s, %d writes and %d reads, %d worlds left, "
                          "windows %s, clears closing one %s, of them followed by ARVALID %s, "
                          "reads answered after a clear that followed their AR %d, "
                          "log overflow %s", self.counts, dict(faults),
                          len(self.ref.writes), len(self.ref.reads), len(views),
                          sorted({len(view.windows) for view in views}),
                          sorted({sum(view.closed) for view in views}), tested, spanning, self.overflow)
        check(not self.mismatches, "; ".join(self.mismatches))


DENSE_KIND = {"write": {value: key for key, value in HOME_ACTION["write"].items()},
              "read": {value: key for key, value in HOME_ACTION["read"].items()}}


@cocotb.test()
async def test_fault_mix_dense(dut):
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    mix = DenseMix(dut, seed)
    rng = mix.rng
    await mix.start()
    if rng.random() < 0.5:
        mix.env.backpressure(b_busy=0.2, r_busy=0.4)
    cocotb.start_soon(mix.traffic())

    for step in range(30):
        failed = await mix.wait_or_failure(rng.randint(40, 300))

        # Every clear can double the worlds of lines not yet known to have retired
        if len(mix.ref.worlds.worlds) > 256:
            continue
        if failed and rng.random() < 0.6:
            # A clear soon after the failure, while its line may still be retiring
            await mix.run(rng.randrange(30))
            await mix.clear_now()
        elif rng.random() < 0.55:
            await mix.clear_now()
        elif rng.random() < 0.1:
            await mix.quiesce_step()
        if step % 3 == 2:
            await mix.check_log()
    await mix.finish()
    check(mix.counts["victims"] >= 10, f"only {mix.counts['victims']} victims were drawn")
    check(mix.own_failures() >= 3, f"only {mix.own_failures()} writes failed on their own")


# ============================================================================
# Retry across the age range
# ============================================================================

# Bulk AWs after the head, enough to pass the first quarter boundary of the AW count
AGE_BULK = QUARTER
RETRY_BASE = 0x0000_6000_0000
AGE_BULK_BASE = 0x0001_4000_0000
AGE_WINDOW = 48
AGE_OFFERS = 8
AGE_SETTLE_CYCLES = 400
HEAD_ID = 0xF0
READ_ID = 0x0F
# Bulk AWs, counted after the head's AW, that the home also retries
AGE_RETRIED = (100, 8_000, AGE_BULK)


@cocotb.test()
async def test_retry_waits_across_age_wrap(dut):
    # Rule tested: section 3.7, requests of the current quarter never hold AW, so retried requests
    # waiting for their credit grants let the AW count pass 2^14, and section 3.5 rule 6, each
    # credit grant reissues the oldest retried request, reads and writes together
    config = HomeConfig(grant_latency=(2, 8), read_latency=(2, 8), comp_latency=(2, 8),
                        retry_latency=(2, 2))
    env = Env(dut, cocotb.RANDOM_SEED, config, writer="raw", max_cycles=80_000)
    home = AgeHome(dut, env.ref, config, env.seed, NODE_ID, bool(env.merge_en), env.log)
    home.trace = env.trace
    env.home = home
    check(env.relaxed_en, "this test needs relaxed ordering")
    model = AgeHoldModel(env, home)
    await env.start()
    await env.until(lambda: int(dut.bridge_link_active.value), 50)

    # The head waits far longer than the reset timeout
    await env.apb.write(offset("TIMEOUT"), 0)

    def bulk_addr(position):
        return AGE_BULK_BASE + (position - 1) * LINE_BYTES

    def write(awid, addr, relaxed):
        return env.raw_write(awid, addr, 0, 6, BURST_INCR, env.beats_for(addr, 0, 6, BURST_INCR),
                             user=int(relaxed))

    # A read accepted before any AW is retried, so its age is 0
    read_addr = RETRY_BASE + PAGE
    home.retry_next.add(line_of(read_addr))
    read = env.read_nowait(read_addr, LINE_BYTES, arid=READ_ID)
    await env.until(lambda: home.retries, 200)
    read_request = model.request("read", line_of(read_addr))
    check(read_request.age == 0, f"{read_request} accepted before any AW")

    # The strict head is retried next
    home.retry_next.update(line_of(addr) for addr in [RETRY_BASE] + [bulk_addr(position)
                                                                   for position in AGE_RETRIED])
    head = write(HEAD_ID, RETRY_BASE, relaxed=False)
    await env.until(lambda: len(home.retries) == 2, 200)
    env.log.info("read RETRY in cycle %d, head RETRY in cycle %d", home.retries[0][0], home.retries[1][0])

    # Relaxed single-line AWs, each retried one on an ID of its own so that no B waits behind it
    pending = deque()
    retried = {}
    offered = []
    for position in range(1, AGE_BULK + AGE_OFFERS + 1):
        if position < AGE_BULK:
            while len(pending) >= AGE_WINDOW:
                resp = await pending.popleft().wait()
                check(resp == RESP_OKAY, f"bulk write: BRESP {resp}")
        if position in AGE_RETRIED:
            retried[position] = write(HEAD_ID + 1 + AGE_RETRIED.index(position), bulk_addr(position), True)
        elif position < AGE_BULK:
            pending.append(write(position % 8, bulk_addr(position), True))
        else:
            offered.append(write(position % 8, bulk_addr(position), True))
    while pending:
        resp = await pending.popleft().wait()
        check(resp == RESP_OKAY, f"bulk write: BRESP {resp}")

    # Every AW is accepted with the credit grants withheld, past 2^14 and without a hold
    total = 1 + AGE_BULK + AGE_OFFERS
    await env.until(lambda: model.count == total, 2_000)
    await env.until(lambda: len(home.retries) == 2 + len(AGE_RETRIED), 200)
    await env.wait_cycles(AGE_SETTLE_CYCLES)
    check(not model.holds, f"AW held with only requests of the current quarter pending: {model.holds}")
    check(not home.credited, f"credited requests {home.credited} before any credit grant")
    env.log.info("%d AWs accepted with %d requests waiting for credit grants, longest AWREADY-low run %d cycles",
                 model.count, len(model.retried), model.longest_stall)

    # Each credit grant reissues the oldest retried request: the read, the head, then the bulk writes
    expected = [read_request, model.request("write", line_of(RETRY_BASE))]
    expected += [model.request("write", line_of(bulk_addr(position))) for position in AGE_RETRIED]
    check([request.age for request in expected] == [0, 1] + [position + 1 for position in AGE_RETRIED],
          f"retried requests {expected}")
    for count, request in enumerate(expected):
        home.release_credit()
        await env.until(lambda: len(model.reissues) > count, 200)
        check(model.reissues[count] is request,
              f"credit grant {count + 1} reissued {model.reissues[count]}, expected {request}")
        await env.wait_cycles(AGE_SETTLE_CYCLES)
        check(len(model.reissues) == count + 1,
              f"{len(model.reissues)} requests reissued for {count + 1} credit grants")

    # Every transfer completes, and the reference model checks the data
    await read.wait()
    check(int(read.data.resp) == RESP_OKAY, f"retried read: RRESP {int(read.data.resp)}")
    check(await head.wait() == RESP_OKAY, "head write")
    for position, event in retried.items():
        resp = await event.wait()
        check(resp == RESP_OKAY, f"retried write {position}: BRESP {resp}")
    for event in offered:
        resp = await event.wait()
        check(resp == RESP_OKAY, f"offered write: BRESP {resp}")
    await env.finish()
    model.final_check()
