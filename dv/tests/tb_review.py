# ============================================================================
# tb_review.py : containment windows meeting queued reads and clears
# ============================================================================

import warnings
from collections import Counter, deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge

from age_hold import QUARTER
from env import FIRE_AW, FIRE_R
from home import REQ_READ, RSPA_ERROR
from home_faults import MixRefModel, clear_written, watch_clears
from refmodel import Containment, LINE_BYTES, RESP_OKAY, RESP_SLVERR
from regs import HDR
from tb_control import FAST_HOME, build_cfg_expected, check, line_of, open_test
from tb_faults import CLEAR, PAGE, fail_strict, reads_sent, starve_reads

# Strict sequence numbers wrap at the width of the CONTAIN_FIRST field
SEQ_SPACE = (HDR["CONTAIN_FIRST_FIRST_MASK"] >> HDR["CONTAIN_FIRST_FIRST_SHIFT"]) + 1
SEQ_MASK = SEQ_SPACE - 1

# Reads of one long burst keep later ARs behind it in the AR queue
LONG_BURST_LINES = PAGE // LINE_BYTES


# ============================================================================
# Model and bench
# ============================================================================

class FirstWindowOnly(Containment):
    """Windows where a failure while a window is open opens no new one."""

    def open(self, first, opener):
        if self.open_windows():
            return None
        return super().open(first, opener)


class FirstWindowRefModel(MixRefModel):
    def __init__(self, relaxed_en=True, merge_en=True):
        super().__init__(relaxed_en=relaxed_en, merge_en=merge_en)
        self.contain = FirstWindowOnly()


async def review_test(dut, model=MixRefModel, max_cycles=40_000):
    ctl = await open_test(dut, max_cycles=max_cycles, **FAST_HOME)
    env = ctl.env
    env.ref = model(relaxed_en=bool(env.relaxed_en), merge_en=bool(env.merge_en))
    env.home.ref = env.ref
    ctl.clears = []
    ctl.mismatches = []
    watch_clears(env, ctl.clears)
    await ctl.write_reg("TIMEOUT", 0)
    return ctl


def note(ctl, message):
    """A register mismatch fails the test at its end, so the AXI outcomes are still checked."""
    message = f"cycle {ctl.env.cycle}: {message}"
    ctl.env.log.error(message)
    ctl.mismatches.append(message)


async def expect_register(ctl, name, value):
    seen = await ctl.read_reg(name)
    if seen != value:
        note(ctl, f"{name} reads {seen}, expected {value}")


async def expect_closed(ctl, what):
    if await ctl.status("CONTAIN_OPEN"):
        note(ctl, f"CONTAIN_OPEN set {what}")


async def finish(ctl):
    await ctl.finish()
    check(not ctl.mismatches, "; ".join(ctl.mismatches))


async def clear(ctl, last):
    """Clear containment and check that the model closed a window at `last`."""
    count = len(ctl.clears)
    await ctl.write_reg("CTRL", CLEAR)
    await ctl.cycles(2)
    check(len(ctl.clears) == count + 1, "the monitor saw no clear complete on APB")
    closed = ctl.clears[-1][1]
    check(closed and closed[-1].last == last, f"model closed {closed}, expected a window up to {last}")
    await expect_closed(ctl, f"after the clear at {last}")
    await expect_register(ctl, "CONTAIN_LAST", last & SEQ_MASK)


async def window_open(ctl, limit=200):
    """Wait for CONTAIN_OPEN and check CONTAIN_FIRST against the model's latest window."""
    for _ in range(limit):
        if await ctl.status("CONTAIN_OPEN"):
            break
        await ctl.cycles(10)
    else:
        raise AssertionError("CONTAIN_OPEN never set after the failing write")
    windows = ctl.ref.contain.open_windows()
    check(len(windows) == 1, f"the model holds open windows {windows}")
    await expect_register(ctl, "CONTAIN_FIRST", windows[0].first & SEQ_MASK)


async def accept_read(ctl, addr, arid, stamp, length=LINE_BYTES, limit=200):
    """Issue a read, wait for its AR and check the stamp the model gave it."""
    event = ctl.read_nowait(addr, length, arid=arid)
    await ctl.accepted("ar", ctl.watch.count["ar"] + 1, limit=limit)
    txn = ctl.ref.reads[-1]
    check(txn.stamp == stamp, f"{txn} stamped {txn.stamp}, the case needs {stamp}")
    return event, txn


async def older_reads(ctl, base):
    """Reads that fill every read tracker while R is held, each expected OKAY."""
    first = len(ctl.ref.reads)
    older, lines = await starve_reads(ctl, base)
    reads = [(event, ctl.ref.reads[first + index], RESP_OKAY, f"older read {index}")
             for index, event in enumerate(older)]
    return reads, lines


def expected_read(ctl, txn):
    return RESP_SLVERR if ctl.ref.read_contained(txn) else RESP_OKAY


async def release_reads(ctl, reads, limit=5_000):
    """Let R flow and check every read against the model and the case."""
    ctl.env.axi_read.r_channel.pause = False
    for event, txn, want, what in reads:
        check(expected_read(ctl, txn) == want,
              f"{what}: the model expects {expected_read(ctl, txn)}, the case {want}")
        seen = await ctl.wait_resp(event, limit, what)
        check(seen == want, f"{what}: RRESP {seen}, expected {want}")


async def expect_writes(ctl, writes, limit=5_000):
    for seq, (event, want) in writes.items():
        seen = await ctl.wait_resp(event, limit, f"B of strict write {seq}")
        check(seen == want, f"strict write {seq}: BRESP {seen}, expected {want}")


# ============================================================================
# Read held at the gate across three clears
# ============================================================================

@cocotb.test()
async def test_read_held_across_three_clears(dut):
    ctl = await review_test(dut)
    base = 0x0000_0A80_0000
    writes = {}

    def strict(seq, want=RESP_SLVERR):
        writes[seq] = (ctl.write_nowait(base + seq * PAGE, awid=2), want)

    async def failing(seq):
        writes[seq] = (await fail_strict(ctl, base + seq * PAGE), RESP_SLVERR)

    # R held, older reads fill every read tracker, so later reads wait in the AR queue
    reads, older_lines = await older_reads(ctl, base + 0x40_0000)

    # Strict writes 1 to 10, line 3 gets ERROR and opens window 1 at 3
    aw = ctl.watch.count["aw"]
    for seq in range(1, 11):
        if seq == 3:
            await failing(seq)
        else:
            strict(seq, RESP_OKAY if seq < 3 else RESP_SLVERR)
    await ctl.accepted("aw", aw + 10)
    await window_open(ctl)

    # Read A stamped 10, then clear 1 at 10
    a_event, a_txn = await accept_read(ctl, base + 1 * PAGE, arid=3, stamp=10)
    await clear(ctl, 10)

    # Reads X, Y and Z stamped 10 after clear 1. X is long enough to stall the line split
    # later, and Y and Z then keep B away from the head of the AR queue.
    x_addr = base + 0x80_0000
    x_lines = {line_of(x_addr) + index for index in range(LONG_BURST_LINES)}
    x_event, x_txn = await accept_read(ctl, x_addr, arid=4, stamp=10, length=PAGE)
    padding = []
    for index, name in ((1, "Y"), (2, "Z")):
        event, txn = await accept_read(ctl, x_addr + index * PAGE, arid=4, stamp=10)
        padding.append((event, txn, RESP_OKAY, f"read {name} stamped 10, accepted after clear 1"))
    padding_lines = {line_of(x_addr + index * PAGE) for index in (1, 2)}

    # Strict writes 11 and 12, read B stamped 12, line 11 gets ERROR and opens window 2 at 11
    aw = ctl.watch.count["aw"]
    await failing(11)
    strict(12)
    await ctl.accepted("aw", aw + 2)
    b_event, b_txn = await accept_read(ctl, base + 2 * PAGE, arid=5, stamp=12)
    await window_open(ctl)

    # Clear 2 at 12, then line 13 gets ERROR, opening window 3 at 13, and clear 3 at 13
    await clear(ctl, 12)
    aw = ctl.watch.count["aw"]
    await failing(13)
    await ctl.accepted("aw", aw + 1)
    await window_open(ctl)
    await clear(ctl, 13)
    check(reads_sent(ctl, older_lines) < len(older_lines),
          "the older reads no longer fill the trackers, so read A may have passed the gate")
    check(not reads_sent(ctl, x_lines), "read X was sent while read A should still be queued")

    # R flows until X reaches the fabric, which puts A past the gate, then stops again
    ctl.env.axi_read.r_channel.pause = False
    await ctl.until(lambda: reads_sent(ctl, x_lines) > 0, 5_000, "first READ of read X")
    ctl.env.axi_read.r_channel.pause = True
    await ctl.cycles(40)

    # Read D stamped 13 after clear 3, while B still waits behind X, Y and Z
    d_event, d_txn = await accept_read(ctl, base + 2 * PAGE, arid=6, stamp=13, limit=2_000)
    check(reads_sent(ctl, x_lines) < len(x_lines) and not reads_sent(ctl, padding_lines),
          "reads X, Y and Z reached the fabric, so read B may have passed the gate")

    # Line 14 gets ERROR, window 4 opens at 14, clear 4 at 14
    aw = ctl.watch.count["aw"]
    await failing(14)
    await ctl.accepted("aw", aw + 1)
    await window_open(ctl)
    await clear(ctl, 14)
    check(reads_sent(ctl, x_lines) < len(x_lines) and not reads_sent(ctl, padding_lines),
          "reads X, Y and Z reached the fabric before clear 4, so read B may have passed the gate")
    check(not b_event.is_set(), "read B answered while R was held")

    # Outcomes
    reads += [(a_event, a_txn, RESP_SLVERR, "read A stamped 10, accepted before clear 1"),
              (x_event, x_txn, RESP_OKAY, "read X stamped 10, accepted after clear 1"),
              *padding,
              (b_event, b_txn, RESP_SLVERR, "read B stamped 12, accepted before clear 2"),
              (d_event, d_txn, RESP_OKAY, "read D stamped 13, accepted after clear 3")]
    await release_reads(ctl, reads)
    await expect_writes(ctl, writes)

    # Traffic after the last clear
    check(await ctl.write_line(base + 15 * PAGE, awid=2) == RESP_OKAY, "strict write 15")
    check(await ctl.read_line(base + 15 * PAGE, arid=3) == RESP_OKAY, "read of strict write 15")
    await finish(ctl)


# ============================================================================
# Read waiting while the strict sequence runs ahead of its stamp
# ============================================================================

# AW is held once the accepted strict sequence is this far ahead of a queued stamp
SEQ_HOLD = 1 << 14

# Bulk writes in flight, well below the B slots, so only the hold can lower AWREADY
BULK_WINDOW = 32

# AWs offered past the hold point, and the cycles for which they must stay held
HELD_OFFERS = 8
HELD_CYCLES = 600

# The last read to leave the AR queue in cycle m holds AWREADY low up to cycle m+3. It
# leaves no earlier than the R beat that frees the tracker it needs, and sends READ no
# earlier than m+1, so an offered AW is taken between those bounds.
RESUME_AFTER_BEAT = 4
RESUME_AFTER_READ = 3


class HoldWatch:
    """Records AW handshakes, AW stalls and R beats, in the cycles of the testbench monitor."""

    def __init__(self, env):
        self.aw = []
        self.stalls = []
        self.r = []
        dut = env.dut
        sample = env._monitor

        def monitor():
            sample()
            fire = int(env.axi_fire.value)
            if fire & FIRE_AW:
                self.aw.append(env.cycle)
            elif int(dut.s_axi_awvalid.value) and not int(dut.s_axi_awready.value):
                self.stalls.append((env.cycle, len(env.ref.strict_txns), len(env.ref.writes),
                                    env.b_count))
            if fire & FIRE_R:
                self.r.append(env.cycle)

        env._monitor = monitor


@cocotb.test()
async def test_read_waits_across_sequence_wrap(dut):
    ctl = await review_test(dut, max_cycles=150_000)
    env = ctl.env
    home = ctl.home
    base = 0x0000_0B00_0000
    bulk_base = 0x0001_0000_0000
    _, params = build_cfg_expected()
    watch = HoldWatch(env)
    check(not ctl.ref.writes, "the hold watch must see every AW of the test")

    # Strict writes 1 and 2 commit, then reads stamped 2 stay in the AR queue behind older reads
    check(await ctl.write_line(base, awid=2) == RESP_OKAY, "strict write 1")
    check(await ctl.write_line(base + PAGE, awid=2) == RESP_OKAY, "strict write 2")
    reads, older_lines = await older_reads(ctl, base + 0x40_0000)
    stamp = 2
    queued_lines = []
    for index, addr in enumerate((base, base + PAGE, base + 2 * PAGE)):
        event, txn = await accept_read(ctl, addr, arid=3 + index, stamp=stamp)
        reads.append((event, txn, RESP_OKAY, f"queued read {index} stamped {stamp}"))
        queued_lines.append(line_of(addr))
    check(len(ctl.ref.strict_txns) == stamp, f"{len(ctl.ref.strict_txns)} strict writes before the bulk")

    # Strict AWs numbered 3 to stamp + 2^14 must all be accepted, with no stall on the way
    # while B slots are free. The AXI master warns of a deprecated field on every write.
    last = stamp + SEQ_HOLD
    pending = deque()
    with warnings.catch_warnings():
        warnings.filterwarnings("ignore", category=DeprecationWarning, module=r"cocotbext\.axi")
        for index in range(last - stamp):
            while len(pending) >= BULK_WINDOW:
                seen = await ctl.wait_resp(pending.popleft(), 2_000, "B of a bulk write")
                check(seen == RESP_OKAY, f"bulk write: BRESP {seen}")
            pending.append(ctl.write_nowait(bulk_base + index * LINE_BYTES, awid=index % 8))
        held = [ctl.write_nowait(bulk_base + (last - stamp + index) * LINE_BYTES, awid=index % 8)
                for index in range(HELD_OFFERS)]
        while pending:
            seen = await ctl.wait_resp(pending.popleft(), 2_000, "B of a bulk write")
            check(seen == RESP_OKAY, f"bulk write: BRESP {seen}")
        await ctl.cycles(20)

        early = [stall for stall in watch.stalls
                 if stall[1] < last and stall[2] - stall[3] < params["B_SLOTS"] - 1]
        check(not early, f"AWREADY low with {early[0][1] if early else 0} strict AWs accepted, "
                         f"before the hold at {last}, with B slots free")
        check(len(ctl.ref.strict_txns) == last, f"{len(ctl.ref.strict_txns)} strict AWs accepted, "
                                                f"the hold must stop them at {last}")

        # No AW of either class while the reads stay queued
        await ctl.cycles(HELD_CYCLES)
        check(len(ctl.ref.writes) == last, f"AW accepted past strict number {last} while reads "
                                           f"stamped {stamp} were queued")
        check(reads_sent(ctl, older_lines) < len(older_lines),
              "the older reads no longer fill the trackers, so the queued reads may have left the queue")
        check(not reads_sent(ctl, set(queued_lines)), "a queued read was sent while R was held")

        # R flows, the queued reads leave and return data no older than strict writes 1 and 2
        beats_before = len(watch.r)
        await release_reads(ctl, reads, limit=10_000)
        await ctl.until(lambda: len(ctl.ref.writes) > last, 2_000, "AW after the reads left the AR queue")
        resumed = watch.aw[last]
        last_read = max(cycle for cycle, op, _, line, _ in home.requests
                        if op == REQ_READ and line == queued_lines[-1])
        check(resumed <= last_read + RESUME_AFTER_READ,
              f"AW resumed in cycle {resumed}, the last queued read sent READ in {last_read}")

        # Every line split ahead of the last queued read holds a tracker until its R beat
        ahead = len(older_lines) + len(queued_lines) - 1
        freeing = watch.r[beats_before + ahead - params["RD_TRACKERS"]]
        env.log.info("AW held after strict number %d, resumed in cycle %d, tracker freed in cycle %d, "
                     "last queued READ in cycle %d", last, resumed, freeing, last_read)
        check(resumed >= freeing + RESUME_AFTER_BEAT,
              f"AW resumed in cycle {resumed}, but the last queued read could not leave the AR "
              f"queue before the R beat in cycle {freeing} freed a tracker")

        # The offered writes complete, and traffic goes on
        for event in held:
            seen = await ctl.wait_resp(event, 2_000, "B of a write held by the sequence hold")
            check(seen == RESP_OKAY, f"held write: BRESP {seen}")
    check(await ctl.write_line(base + 4 * PAGE, awid=2) == RESP_OKAY, "strict write after the hold")
    check(await ctl.read_line(base + 4 * PAGE, arid=3) == RESP_OKAY, "read after the hold")
    await finish(ctl)


# ============================================================================
# Failure while a window is open, and errors after a clear
# ============================================================================

@cocotb.test()
async def test_failure_while_window_open(dut):
    # Rule tested: a failure while a window is open opens no new window, and a clear closes every window
    ctl = await review_test(dut, model=FirstWindowRefModel)
    check(ctl.env.relaxed_en, "this test needs relaxed ordering")
    base = 0x0000_0B80_0000
    writes = {}

    # Reads wait at the gate behind older reads while R is held
    reads, older_lines = await older_reads(ctl, base + 0x40_0000)

    # Strict writes 1 to 8, line 5 gets ERROR and opens the window at 5
    aw = ctl.watch.count["aw"]
    for seq in range(1, 9):
        addr = base + seq * PAGE
        if seq == 5:
            writes[seq] = (await fail_strict(ctl, addr), RESP_SLVERR)
        else:
            writes[seq] = (ctl.write_nowait(addr, awid=2), RESP_OKAY if seq < 5 else RESP_SLVERR)
    await ctl.accepted("aw", aw + 8)
    event, txn = await accept_read(ctl, base + 1 * PAGE, arid=3, stamp=8)
    reads.append((event, txn, RESP_SLVERR, "read stamped 8 in the window"))

    # A relaxed write gets ERROR and fails as the head while the window is open
    relaxed_addr = base + 0x20 * PAGE
    ctl.ref.victim(relaxed_addr, "error")
    ctl.home.inject(line_of(relaxed_addr), "error")
    aw = ctl.watch.count["aw"]
    relaxed = ctl.write_nowait(relaxed_addr, awid=3, relaxed=True)
    await ctl.accepted("aw", aw + 1)
    for seq in (9, 10):
        writes[seq] = (ctl.write_nowait(base + seq * PAGE, awid=2), RESP_SLVERR)
    await ctl.accepted("aw", aw + 3)
    check(await ctl.wait_resp(relaxed) == RESP_SLVERR, "relaxed write with ERROR")
    await expect_writes(ctl, writes)
    await window_open(ctl)

    # One clear at 10 closes every window
    await clear(ctl, 10)
    event, txn = await accept_read(ctl, base + 4 * PAGE, arid=4, stamp=10)
    reads.append((event, txn, RESP_OKAY, "read stamped 10 after the clear"))
    later = ctl.write_nowait(base + 11 * PAGE, awid=2)
    await release_reads(ctl, reads)
    check(await ctl.wait_resp(later) == RESP_OKAY, "strict write 11 after the clear")
    check(await ctl.read_line(base + 11 * PAGE, arid=4) == RESP_OKAY, "read of strict write 11")
    await expect_closed(ctl, "after strict write 11")
    await finish(ctl)


@cocotb.test()
async def test_error_after_clear(dut):
    # Rule tested: a line of a closed window whose request ends by ERROR opens no window
    ctl = await review_test(dut, model=FirstWindowRefModel)
    home = ctl.home
    base = 0x0000_0C00_0000
    writes = {}

    # Strict writes 1 and 2 commit, 3 to 10 get ERROR, every ERROR withheld at first
    for seq in (1, 2):
        check(await ctl.write_line(base + seq * PAGE, awid=2) == RESP_OKAY, f"strict write {seq}")
    aw = ctl.watch.count["aw"]
    for seq in range(3, 11):
        writes[seq] = (await fail_strict(ctl, base + seq * PAGE, held=True), RESP_SLVERR)
    await ctl.accepted("aw", aw + 8)
    await ctl.until(lambda: len(home.held) == 8, 400, "requests of lines 3 to 10 at the home")

    # Lines 3 to 5 end by ERROR, which opens the window at 3
    for seq in (3, 4, 5):
        check(home.release_tag("rspa", home.tag_of(line_of(base + seq * PAGE))),
              f"no withheld ERROR for line {seq}")
    await expect_writes(ctl, {seq: writes[seq] for seq in (3, 4, 5)})
    await window_open(ctl)
    check(not any(writes[seq][0].is_set() for seq in range(6, 11)), "lines 6 to 10 retired early")

    # Clear at 10 while lines 6 to 10 wait for their answers
    await clear(ctl, 10)
    event, txn = await accept_read(ctl, base + 2 * PAGE, arid=3, stamp=10)
    later = ctl.write_nowait(base + 11 * PAGE, awid=2)
    await ctl.cycles(50)

    # Their ERRORs arrive after the clear
    check(home.release() == 5, "lines 6 to 10 had no withheld ERROR")
    await expect_writes(ctl, {seq: writes[seq] for seq in range(6, 11)})
    await ctl.cycles(20)
    await expect_closed(ctl, "after the ERRORs of lines 6 to 10")
    windows = ctl.ref.contain.windows
    check(len(windows) == 1 and (windows[0].first, windows[0].last) == (3, 10),
          f"the model holds windows {windows}")
    await expect_register(ctl, "CONTAIN_FIRST", 3)
    await expect_register(ctl, "CONTAIN_LAST", 10)
    check(expected_read(ctl, txn) == RESP_OKAY, "the model contains the read stamped 10")
    check(await ctl.wait_resp(event) == RESP_OKAY, "read stamped 10, accepted after the clear")
    check(await ctl.wait_resp(later) == RESP_OKAY, "strict write 11 after the clear")
    check(await ctl.read_line(base + 11 * PAGE, arid=4) == RESP_OKAY, "read of strict write 11")
    await finish(ctl)


# ============================================================================
# Windows opened at a point the test names
# ============================================================================

class TimedWindowRefModel(MixRefModel):
    """Victim windows that open only when the test says the failing line retired.

    The retirement is not visible at the ports, so the test tells the model
    whether a clear came before, in or after the cycle of the opening.
    """

    def __init__(self, relaxed_en=True, merge_en=True):
        super().__init__(relaxed_en=relaxed_en, merge_en=merge_en)
        self.pending_windows = deque()

    def victim_window(self, first, opener):
        self.pending_windows.append((first, opener))

    def window_opens(self, cycle=None):
        """The oldest failing victim retires, and opens a window unless one is open."""
        first, opener = self.pending_windows.popleft()
        if self.contain.open_windows():
            return None
        return self.contain.open(first, opener, cycle)

    def clear(self, cycle=None):
        return self.contain.clear(len(self.strict_txns), len(self.reads), cycle)


async def expect_model_registers(ctl, what):
    """STATUS.CONTAIN_OPEN, CONTAIN_FIRST and CONTAIN_LAST against the model."""
    is_open, first, last = ctl.ref.contain.registers()
    if is_open:
        for _ in range(20):
            if await ctl.status("CONTAIN_OPEN"):
                break
            await ctl.cycles(10)
    seen = await ctl.status("CONTAIN_OPEN")
    if seen != is_open:
        note(ctl, f"{what}: CONTAIN_OPEN reads {seen}, the model has {is_open}")
    await expect_register(ctl, "CONTAIN_FIRST", first & SEQ_MASK)
    await expect_register(ctl, "CONTAIN_LAST", last & SEQ_MASK)
    return is_open


# ============================================================================
# Window opening in the cycle of a clear
# ============================================================================

# Cycles from the failing line's ERROR on RSP.A to the completion of the clear, swept downwards
CLEAR_OFFSETS = range(16, -4, -1)


class ClearProbe:
    """Falling-edge record of ERROR messages, containment clears and ARREADY."""

    def __init__(self, ctl):
        self.dut = ctl.dut
        self.error_tag = None
        self.errors = []
        self.clears = []
        self.arready = {}
        ctl.watch.checks.append(self.sample)

    def sample(self, watch):
        dut = self.dut
        self.arready[watch.cycle] = int(dut.s_axi_arready.value)
        if (int(dut.rspa_valid.value) and int(dut.rspa_op.value) == RSPA_ERROR
                and int(dut.rspa_tag.value) == self.error_tag):
            self.errors.append(watch.cycle)
        if (int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value)
                and int(dut.apb_pwrite.value) and int(dut.apb_paddr.value) & ~3 == HDR["CTRL_OFFSET"]
                and int(dut.apb_pwdata.value) & CLEAR and int(dut.apb_pstrb.value) & 1):
            self.clears.append(watch.cycle)


async def timed_clear(ctl, probe, offset=None):
    """Complete a clear, `offset` cycles after the withheld ERROR reaches RSP.A when given.

    Returns the clear's cycle and ARREADY in the cycle after it. An APB write queued
    at a falling edge has its setup phase in the next cycle and completes after the
    wait states of the last access, and a message released at a falling edge is on
    RSP.A in the next cycle.
    """
    clears = len(probe.clears)
    errors = len(probe.errors)
    counts = (ctl.watch.count["aw"], ctl.watch.count["ar"])
    apb_cycles = 2 + ctl.watch.apb[-1]["wait"]
    if offset is None:
        apb_step, release_step = 0, None
    else:
        apb_step = max(0, offset + 1 - apb_cycles)
        release_step = apb_step + apb_cycles - 1 - offset
    for step in range(max(apb_step, release_step or 0) + 1):
        await FallingEdge(ctl.dut.clk)
        if step == release_step:
            check(ctl.home.release_tag("rspa", probe.error_tag), "no withheld ERROR to release")
        if step == apb_step:
            ctl.env.apb.write_nowait(HDR["CTRL_OFFSET"], CLEAR)
    await ctl.env.apb.wait()
    await ctl.cycles(3)
    check(len(probe.clears) == clears + 1, f"{len(probe.clears) - clears} clears seen on APB, expected one")
    cycle = probe.clears[-1]
    if offset is not None:
        check(len(probe.errors) == errors + 1, "the released ERROR was not seen on RSP.A")
        seen = cycle - probe.errors[-1]
        check(seen == offset, f"the clear completed {seen} cycles after the ERROR, the step needs {offset}")
    check((ctl.watch.count["aw"], ctl.watch.count["ar"]) == counts, "an AW or AR was accepted around the clear")
    return cycle, probe.arready[cycle + 1]


@cocotb.test()
async def test_window_opens_with_clear(dut):
    # Rule tested: a window that opens in the cycle a clear takes effect stays open. The opening
    # cycle is not visible at the ports, so the sweep shows one switch with a consistent outcome on
    # each side, and the rule alone places the meeting at the last offset that leaves the window
    # open. ARREADY in the cycle after the clear tells the model which side each offset is on.
    ctl = await open_test(dut, max_cycles=80_000, **FAST_HOME)
    env = ctl.env
    env.ref = TimedWindowRefModel(relaxed_en=bool(env.relaxed_en), merge_en=bool(env.merge_en))
    env.home.ref = env.ref
    ctl.mismatches = []
    await ctl.write_reg("TIMEOUT", 0)
    ref = ctl.ref
    probe = ClearProbe(ctl)
    base = 0x0000_0D40_0000
    closing = {}
    relations = {}

    for index, offset in enumerate(CLEAR_OFFSETS):
        failing_addr = base + 2 * index * PAGE
        later_addr = failing_addr + PAGE
        seq = len(ref.strict_txns) + 1
        check(not ref.contain.open_windows() and not ref.pending_windows,
              f"offset {offset}: the model still holds a window from the offset before")

        # Strict write with its ERROR withheld, the bridge otherwise idle
        failing = await fail_strict(ctl, failing_addr, held=True)
        await ctl.until(lambda: ctl.home.tag_of(line_of(failing_addr)) is not None and ctl.home.held,
                        400, f"offset {offset}: request of strict write {seq}")
        probe.error_tag = ctl.home.tag_of(line_of(failing_addr))
        await ctl.cycles(10)

        # ERROR and clear at the offset
        cycle, arready = await timed_clear(ctl, probe, offset)
        closed = not arready
        if closed:
            relation = "followed"
            ref.window_opens(cycle - 1)
        elif closing.get(offset + 1):
            relation = "met"
            ref.window_opens(cycle)
        else:
            relation = "preceded"
        ref.clear(cycle)
        if relation == "preceded":
            ref.window_opens(cycle + 1)
        closing[offset] = closed
        relations[offset] = relation
        ctl.env.log.info("offset %d: clear in cycle %d, ARREADY %d, clear %s the opening",
                         offset, cycle, arready, relation)

        check(await ctl.wait_resp(failing) == RESP_SLVERR, f"offset {offset}: strict write {seq} with ERROR")
        await ctl.cycles(20)
        still_open = await expect_model_registers(ctl, f"offset {offset}, after the clear")

        # A later strict write and a read of it proceed only when the clear closed the window
        want = RESP_SLVERR if still_open else RESP_OKAY
        later = await ctl.wait_resp(ctl.write_nowait(later_addr, awid=2), what=f"B of strict write {seq + 1}")
        check(later == want, f"offset {offset}: strict write {seq + 1} BRESP {later}, expected {want}")
        event, txn = await accept_read(ctl, later_addr, arid=3, stamp=seq + 1)
        check(expected_read(ctl, txn) == want, f"offset {offset}: the model expects {expected_read(ctl, txn)}")
        seen = await ctl.wait_resp(event, what=f"R of the read stamped {seq + 1}")
        check(seen == want, f"offset {offset}: read stamped {seq + 1} RRESP {seen}, expected {want}")

        # A window left open is closed before the next offset
        if still_open:
            cycle, arready = await timed_clear(ctl, probe)
            check(ref.clear(cycle), f"offset {offset}: the model has no window for the second clear")
            if arready:
                note(ctl, f"offset {offset}: ARREADY high after the clear that closed the window")
            await expect_model_registers(ctl, f"offset {offset}, after the second clear")

    # One switch along the sweep, with both outcomes present
    offsets = sorted(closing)
    pattern = "".join("C" if closing[offset] else "o" for offset in offsets)
    ctl.env.log.info("clear outcome by offset %d to %d (o left open, C closed): %s",
                     offsets[0], offsets[-1], pattern)
    check(pattern.count("oC") == 1 and "Co" not in pattern,
          f"the clear outcome does not switch exactly once along the sweep: {pattern}")
    met = [offset for offset, relation in relations.items() if relation == "met"]
    ctl.env.log.info("the window opens %d cycles after its ERROR reaches RSP.A, by the same-cycle rule", met[0])
    await finish(ctl)


# ============================================================================
# Read held past a clear while a relaxed write fails
# ============================================================================

@cocotb.test()
async def test_read_held_past_clear_relaxed_fail(dut):
    ctl = await review_test(dut, model=TimedWindowRefModel)
    check(ctl.env.relaxed_en, "this test needs relaxed ordering")
    ref = ctl.ref
    home = ctl.home
    base = 0x0000_0D80_0000
    strict_addr = base
    relaxed_addr = base + LINE_BYTES
    strict_line = line_of(strict_addr)

    # Older reads fill the read trackers while R is held, so the read of line 0 waits at the gate
    reads, older_lines = await older_reads(ctl, base + 0x40_0000)

    # Strict write to line 0 and relaxed write to line 1, both ERRORs withheld
    aw = ctl.watch.count["aw"]
    strict = await fail_strict(ctl, strict_addr, held=True)
    ref.victim(relaxed_addr, "error")
    home.inject(line_of(relaxed_addr), "hold_error")
    relaxed = ctl.write_nowait(relaxed_addr, awid=3, relaxed=True)
    await ctl.accepted("aw", aw + 2)
    event, txn = await accept_read(ctl, strict_addr, arid=4, stamp=1)
    await ctl.until(lambda: len(home.held) == 2, 400, "requests of lines 0 and 1 at the home")

    # ERROR for the strict write opens the window at 1
    check(home.release_tag("rspa", home.tag_of(strict_line)), "no withheld ERROR for line 0")
    check(await ctl.wait_resp(strict) == RESP_SLVERR, "strict write to line 0 with ERROR")
    ref.window_opens()
    await window_open(ctl)
    await expect_model_registers(ctl, "after the strict ERROR")

    # Clear at 1, then ERROR for the relaxed write, which fails as the head and opens a window at 2
    await clear(ctl, 1)
    check(home.release_tag("rspa", home.tag_of(line_of(relaxed_addr))), "no withheld ERROR for line 1")
    check(await ctl.wait_resp(relaxed) == RESP_SLVERR, "relaxed write to line 1 with ERROR")
    ref.window_opens()
    await expect_model_registers(ctl, "after the relaxed ERROR")
    windows = [(window.first, window.last) for window in ref.contain.windows]
    check(windows == [(1, 1), (2, None)], f"the model holds windows {ref.contain.windows}")
    check(reads_sent(ctl, older_lines) < len(older_lines),
          "the older reads no longer fill the trackers, so the read of line 0 may have passed the gate")
    check(not event.is_set(), "the read of line 0 was answered while R was held")

    # The read was accepted before the clear of the window that holds its stamp
    reads.append((event, txn, RESP_SLVERR, "read of line 0 stamped 1, accepted before the clear"))
    await release_reads(ctl, reads)
    check(reads_sent(ctl, {strict_line}) == 0, "the contained read of line 0 sent READ")
    check(not home.commit_of(strict_line) and not home.commit_of(line_of(relaxed_addr)),
          "a failed line was committed")

    # Traffic after the second window is cleared
    await clear(ctl, 1)
    check(await ctl.write_line(strict_addr, awid=2) == RESP_OKAY, "strict write 2 to line 0")
    check(await ctl.read_line(strict_addr, arid=4) == RESP_OKAY, "read of line 0 after strict write 2")
    await finish(ctl)


# ============================================================================
# AW acceptance while a window stays open
# ============================================================================

# Cycles for which the AWs offered past the hold must stay held
WINDOW_HELD_CYCLES = 2_000

# A window cleared in cycle m holds AWREADY low up to cycle m+3
RELEASE_AFTER_CLEAR = 4

# The AW and W input stages each hold two entries
AW_STAGE = 2
W_STAGE = 2

# The age hold can hold only the AW that would open the third quarter or a later one
AGE_HOLD_FIRST = 2 * QUARTER - 1

# Cycles of port trace logged before the first flagged cycle
TRACE_BEFORE = 5

# Strict writes pushed into an open window to look for AW stalls with room
ROOM_WRITES = 1_000


@dataclass(frozen=True)
class WritePorts:
    """AXI write ports of one cycle, sampled at the falling edge."""

    aw_ready: int
    aw_valid: int
    aw_fire: bool
    w_valid: int
    w_ready: int
    w_fire: bool
    w_last: bool
    b_fire: bool
    ar_fire: bool
    quiesce: int
    strict: int


@dataclass
class AwRoom:
    """AWREADY and WREADY against the input stage rules, cycle by cycle."""

    stalls: list
    excused: Counter
    overfull: list
    clashes: list
    w_room: list
    aw_least: dict
    aw_most: dict
    beats_least: dict
    beats_most: dict
    owed: dict
    aw_before: dict
    beats_before: dict
    outstanding: dict


def latest_takes(lower):
    """Fewest beats taken before each cycle, at most one per edge, above every lower bound."""
    taken = list(lower)
    for index in range(1, len(taken)):
        taken[index] = max(taken[index], taken[index - 1])
    for index in range(len(taken) - 2, -1, -1):
        taken[index] = max(taken[index], taken[index + 1] - 1)
    return taken


def earliest_takes(upper):
    """Most beats taken before each cycle, at most one per edge, below every upper bound."""
    taken = list(upper)
    for index in range(1, len(taken)):
        taken[index] = min(taken[index], taken[index - 1] + 1)
    for index in range(len(taken) - 2, -1, -1):
        taken[index] = min(taken[index], taken[index + 1])
    return taken


def take_edges(taken, first):
    """The cycle ending at the edge at which each beat is taken."""
    return [first + index for index in range(len(taken) - 1) if taken[index + 1] > taken[index]]


def ctrl_written(dut):
    """Byte 0 of an APB write to CTRL that completes in this cycle, or None."""
    if not (int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value)
            and int(dut.apb_pwrite.value) and int(dut.apb_paddr.value) & ~3 == HDR["CTRL_OFFSET"]
            and int(dut.apb_pstrb.value) & 1):
        return None
    return int(dut.apb_pwdata.value) & 0xFF


class AwProbe:
    """Falling-edge record of the AXI write ports and of clears, with the test's own strict count."""

    def __init__(self, ctl):
        self.dut = ctl.dut
        self.relaxed_en = bool(ctl.env.relaxed_en)
        self.strict = 0
        self.handshakes = []
        self.cycles = {}
        self.ports = {}
        self.quiesce_bit = 0
        self.clears = []
        check(not ctl.watch.count["aw"], "the AW probe must see every AW of the test")
        ctl.watch.checks.append(self.sample)

    def sample(self, watch):
        dut = self.dut
        valid = int(dut.s_axi_awvalid.value)
        ready = int(dut.s_axi_awready.value)
        w_valid = int(dut.s_axi_wvalid.value)
        w_ready = int(dut.s_axi_wready.value)
        count = watch.count
        self.cycles[watch.cycle] = (valid, ready, self.strict, count["aw"] - count["b"],
                                    count["aw"] - count["w"], w_ready)

        # CTRL.QUIESCE acts from the cycle of the write that completes
        written = ctrl_written(dut)
        if written is not None:
            self.quiesce_bit = written & HDR["CTRL_QUIESCE_MASK"]
        w_fire = bool(w_valid and w_ready)
        self.ports[watch.cycle] = WritePorts(
            aw_ready=ready,
            aw_valid=valid,
            aw_fire=bool(valid and ready),
            w_valid=w_valid,
            w_ready=w_ready,
            w_fire=w_fire,
            w_last=w_fire and bool(int(dut.s_axi_wlast.value)),
            b_fire=bool(int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value)),
            ar_fire=bool(int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value)),
            quiesce=int(dut.quiesce_req.value) | self.quiesce_bit,
            strict=self.strict,
        )

        if valid and ready:
            number = None
            if not (self.relaxed_en and int(dut.s_axi_awuser.value) & 1):
                self.strict += 1
                number = self.strict
            self.handshakes.append((watch.cycle, number))
        if clear_written(dut):
            self.clears.append(watch.cycle)

    def room(self, below, b_slots):
        """AWREADY and WREADY against the input stages, with strict number `below` as the sequence hold point.

        The walker's takes are not seen at the ports. The beats it has taken before each cycle are
        bounded from both sides by the W input stage, and an AWREADY-low cycle is excused by a full
        AW input stage when the latest takes that fit every port sample leave two AWs there.
        """
        cycles = sorted(self.ports)
        check(cycles == list(range(cycles[0], cycles[-1] + 1)), "the AW probe missed a cycle")
        first, end = cycles[0], cycles[-1] + 1
        check(not any(self.ports[cycle].ar_fire for cycle in cycles),
              "an AR was accepted in the record, and the probe models no read reference of the sequence hold")

        # AW, W and B handshakes in acceptance order
        aw_cycles, beat_cycles, last_beats = [], [], []
        aw_before, beats_before, b_before, owed = {}, {}, {}, {}
        returned = 0
        for cycle in cycles:
            port = self.ports[cycle]
            aw_before[cycle] = len(aw_cycles)
            beats_before[cycle] = len(beat_cycles)
            b_before[cycle] = returned
            owed[cycle] = len(aw_cycles) - len(last_beats)
            if port.w_fire:
                check(owed[cycle] > 0, f"cycle {cycle}: W beat accepted with no earlier AW owed it")
                if port.w_last:
                    last_beats.append(len(beat_cycles))
                beat_cycles.append(cycle)
            if port.aw_fire:
                aw_cycles.append(cycle)
            if port.b_fire:
                returned += 1
        beats_before[end] = len(beat_cycles)

        # The cycle at which a B handshake frees its slot is not given, so a B counts from the cycle after
        def b_full(cycle):
            return aw_before[cycle] - b_before[max(cycle - 1, first)] >= b_slots

        # Beats taken by the walker before each cycle, from `first` to `end`. A beat accepted at
        # one edge is taken at a later edge, and a WREADY-high cycle has room for one more beat.
        span = range(first, end + 1)
        lower = [max(0, beats_before[cycle] - W_STAGE) for cycle in span]
        upper = [0] + [beats_before[cycle - 1] for cycle in span[1:]]
        for cycle in cycles:
            if self.ports[cycle].w_ready:
                lower[cycle - first] = max(lower[cycle - first], beats_before[cycle] - W_STAGE + 1)
        w_only = latest_takes(lower)
        most_unheld = earliest_takes(upper)

        # WREADY low with an AW owed a beat needs a full W input stage
        w_room, w_full = [], []
        for cycle in cycles:
            if self.ports[cycle].w_ready or not owed[cycle]:
                continue
            full = beats_before[cycle] - W_STAGE
            if w_only[cycle - first] > full:
                w_room.append(cycle)
            else:
                upper[cycle - first] = min(upper[cycle - first], full)
                w_full.append((cycle, full))
        most_taken = earliest_takes(upper)

        # The nearest WREADY-low cycle that keeps `need` beats from being taken before `cycle`
        def holding(cycle, need):
            return min((abs(cycle - low), low) for low, full in w_full
                       if full + max(0, cycle - low) < need)[1]

        # An AW leaves the input stage no earlier than the edge at which the walker takes the last
        # beat of the AW before it, and AWREADY high leaves room for one more AW there
        overfull, clashes = [], []
        leave_by = [end] * len(aw_cycles)
        settled = 0
        for cycle in cycles:
            if not self.ports[cycle].aw_ready:
                continue
            leaving = aw_before[cycle] - (AW_STAGE - 1)
            if leaving >= 2:
                walked = leaving - 2
                need = last_beats[walked] + 1 if walked < len(last_beats) else None
                if need is None or need > most_unheld[cycle - first]:
                    overfull.append(cycle)
                    continue
                if need > most_taken[cycle - first]:
                    clashes.append((cycle, holding(cycle, need)))
                    continue
                lower[cycle - first] = max(lower[cycle - first], need)
            while settled < leaving:
                leave_by[settled] = cycle - 1
                settled += 1
        least_taken = latest_takes(lower)
        check(all(least <= most for least, most in zip(least_taken, most_taken)),
              "the bounds on beats taken by the walker cross")
        latest_edges = take_edges(least_taken, first)
        earliest_edges = take_edges(most_taken, first)

        # AWs in the input stage, with the walker's takes at their earliest and at their latest. An
        # AW stays there at the latest while no B slot is free and up to the edge before its first beat.
        def stage_count(edges, latest):
            steps = [0] * (end - first + 2)
            for index, accepted in enumerate(aw_cycles):
                leave = accepted + 1
                if index:
                    previous = last_beats[index - 1] if index - 1 < len(last_beats) else None
                    leave = max(leave, edges[previous] if previous is not None and previous < len(edges) else end)
                if latest:
                    while leave < end and b_full(leave):
                        leave += 1
                    if index <= len(last_beats):
                        first_beat = last_beats[index - 1] + 1 if index else 0
                        if first_beat < len(edges):
                            leave = min(leave, edges[first_beat] - 1)
                    leave = min(leave, leave_by[index])
                steps[accepted + 1 - first] += 1
                steps[min(leave, end) + 1 - first] -= 1
            count, counts = 0, {}
            for cycle in cycles:
                count += steps[cycle - first]
                counts[cycle] = count
            return counts

        aw_least = stage_count(earliest_edges, latest=False)
        aw_most = stage_count(latest_edges, latest=True)

        # AWREADY low only for a full input stage, no B slot, quiesce, the sequence hold or the age hold
        result = AwRoom(stalls=[], excused=Counter(), overfull=overfull, clashes=clashes, w_room=w_room,
                        aw_least=aw_least, aw_most=aw_most,
                        beats_least={cycle: beats_before[cycle] - most_taken[cycle - first] for cycle in cycles},
                        beats_most={cycle: beats_before[cycle] - least_taken[cycle - first] for cycle in cycles},
                        owed=owed, aw_before=aw_before, beats_before=beats_before,
                        outstanding={cycle: aw_before[cycle] - b_before[cycle] for cycle in cycles})
        for cycle in cycles:
            port = self.ports[cycle]
            if port.aw_ready:
                continue
            if aw_least[cycle] >= AW_STAGE:
                result.excused["input stage full"] += 1
            elif aw_most[cycle] >= AW_STAGE:
                result.excused["input stage full behind W beats not yet taken"] += 1
            elif b_full(cycle):
                result.excused["no B slot free"] += 1
            elif cycle > first and self.ports[cycle - 1].quiesce:
                result.excused["quiesce"] += 1
            elif port.strict >= below:
                result.excused["sequence hold"] += 1
            elif aw_before[cycle] >= AGE_HOLD_FIRST and aw_before[cycle] % QUARTER == QUARTER - 1:
                result.excused["age hold"] += 1
            else:
                result.stalls.append(cycle)
        return result

    def stalls_with_room(self, below, b_slots):
        """AWREADY-low cycles that no rule excuses, and the number of excused ones."""
        result = self.room(below, b_slots)
        return result.stalls, sum(result.excused.values())

    def trace(self, room, cycle):
        """Write ports and stage bounds of a flagged cycle and the cycles before it."""
        rows = [f"{'cycle':>7} {'AWVALID':>7} {'AWREADY':>7} {'WVALID':>6} {'WREADY':>6} {'WLAST':>5} "
                f"{'B':>2} {'AWs':>5} {'beats':>5} {'owed':>4} {'W stage':>7} {'AW stage':>8}"]
        for each in range(max(cycle - TRACE_BEFORE, min(self.ports)), cycle + 1):
            port = self.ports[each]
            rows.append(f"{each:>7} {port.aw_valid:>7} {port.aw_ready:>7} {port.w_valid:>6} {port.w_ready:>6} "
                        f"{int(port.w_last):>5} {int(port.b_fire):>2} {room.aw_before[each]:>5} "
                        f"{room.beats_before[each]:>5} {room.owed[each]:>4} "
                        f"{room.beats_least[each]:>3}..{room.beats_most[each]:<2} "
                        f"{room.aw_least[each]:>4}..{room.aw_most[each]:<2}")
        return "\n".join(rows)


async def open_window_at_two(ctl, probe, base):
    """Strict write 1 commits, strict write 2 gets ERROR and opens the window at its own number."""
    check(await ctl.write_line(base, awid=2) == RESP_OKAY, "strict write 1")
    failing = await fail_strict(ctl, base + PAGE)
    check(await ctl.wait_resp(failing, what="B of strict write 2") == RESP_SLVERR, "strict write 2 with ERROR")
    first = probe.strict
    check(first == 2, f"{first} strict AWs counted before the window, the case needs 2")
    await window_open(ctl)
    windows = ctl.ref.contain.open_windows()
    check(windows[0].first == first, f"the model opened {windows}")
    return first


async def window_writes(ctl, pending, base, count):
    """Single-line strict writes with BULK_WINDOW in flight, each failed by the open window."""
    for index in range(count):
        while len(pending) >= BULK_WINDOW:
            await window_write_done(ctl, pending)
        pending.append(ctl.write_nowait(base + index * LINE_BYTES, awid=index % 8))


async def window_write_done(ctl, pending):
    seen = await ctl.wait_resp(pending.popleft(), 2_000, "B of a write in the window")
    check(seen == RESP_SLVERR, f"strict write in the open window: BRESP {seen}")


@cocotb.test()
async def test_long_open_window(dut):
    # Rule tested: a window with first number F admits the strict AWs numbered up to F+2^14-1,
    # holds every later AW of either class while it stays open, and a clear in cycle m lets
    # AWREADY rise in cycle m+4. The numbers are counted at the AW port by the test itself.
    ctl = await review_test(dut, max_cycles=60_000)
    env = ctl.env
    ref = ctl.ref
    base = 0x0000_0E00_0000
    bulk_base = 0x0001_4000_0000
    _, params = build_cfg_expected()
    probe = AwProbe(ctl)
    first = await open_window_at_two(ctl, probe, base)
    hold_point = first + SEQ_HOLD - 1

    # Strict AWs numbered 3 to F+2^14-1 in flight, then AWs offered past them, a relaxed one first
    # where the build honours AWUSER. The AXI master warns of a deprecated field on every write.
    pending = deque()
    with warnings.catch_warnings():
        warnings.filterwarnings("ignore", category=DeprecationWarning, module=r"cocotbext\.axi")
        await window_writes(ctl, pending, bulk_base, hold_point - first)
        held = []
        for index in range(HELD_OFFERS):
            addr = bulk_base + (hold_point - first + index) * LINE_BYTES
            relaxed = bool(env.relaxed_en) and index == 0
            held.append((ctl.write_nowait(addr, awid=index % 8, relaxed=relaxed), addr, relaxed))
        while pending:
            await window_write_done(ctl, pending)
        await ctl.cycles(20)

        # The last AW accepted is strict number F+2^14-1
        accepted = len(probe.handshakes)
        check(probe.strict == hold_point and probe.handshakes[-1][1] == hold_point,
              f"{probe.strict} strict AWs accepted, the last one numbered {probe.handshakes[-1][1]}, "
              f"the window must stop them after {hold_point}")
        check(len(ref.strict_txns) == hold_point, f"the model counted {len(ref.strict_txns)} strict AWs")
        held_from = probe.handshakes[-1][0] + 1
        early, excused = probe.stalls_with_room(hold_point, params["B_SLOTS"])
        env.log.info("AW held after strict number %d from cycle %d, after %d earlier stall cycles with "
                     "room and %d without", hold_point, held_from, len(early), excused)

        # AWs stay held for the whole stretch, with every B returned, no W beat owed and the write side idle
        await ctl.until(lambda: ctl.watch.cycle >= held_from + WINDOW_HELD_CYCLES, WINDOW_HELD_CYCLES + 20,
                        "end of the held stretch")
        check(len(probe.handshakes) == accepted,
              f"AW accepted in cycle {probe.handshakes[-1][0]} with the window open after {hold_point}")
        _, _, _, outstanding, owed, _ = probe.cycles[ctl.watch.cycle]
        check(outstanding == 0 and owed == 0, f"{outstanding} B and {owed} W beats outstanding in the stretch")
        check(await ctl.status("WR_IDLE") == 1, "WR_IDLE clear during the held stretch")
        check(await ctl.status("CONTAIN_OPEN") == 1, "CONTAIN_OPEN clear during the held stretch")

        # The clear closes the window at F+2^14-1, and AWREADY rises exactly RELEASE_AFTER_CLEAR cycles later
        await clear(ctl, hold_point)
        check(len(probe.clears) == 1, f"{len(probe.clears)} clears seen on APB, expected one")
        cleared = probe.clears[0]
        await ctl.until(lambda: len(probe.handshakes) > accepted, 200, "AW after the clear")
        resumed = probe.handshakes[accepted][0]
        stretch = range(held_from, cleared + RELEASE_AFTER_CLEAR)
        ready = [cycle for cycle in stretch if probe.cycles[cycle][1]]
        idle = [cycle for cycle in stretch if not probe.cycles[cycle][0]]
        check(not idle, f"AWVALID low in cycle {idle[0] if idle else 0}, so the stretch offered no AW")
        check(not ready, f"AWREADY high in cycle {ready[0] if ready else 0} with the window open or just cleared "
                         f"in cycle {cleared}")
        check(resumed == cleared + RELEASE_AFTER_CLEAR,
              f"first AW after the clear in cycle {resumed}, the clear completed in cycle {cleared}")
        env.log.info("AWREADY low from cycle %d to %d, clear in cycle %d, first AW in cycle %d",
                     held_from, resumed - 1, cleared, resumed)

        # The offered AWs lie after the clear sequence, so they commit
        for index, (event, addr, relaxed) in enumerate(held):
            kind = "relaxed" if relaxed else "strict"
            seen = await ctl.wait_resp(event, 2_000, f"B of offered {kind} write {index}")
            check(seen == RESP_OKAY, f"offered {kind} write {index}: BRESP {seen}")
        check(probe.strict == hold_point + HELD_OFFERS - int(bool(env.relaxed_en)),
              f"{probe.strict} strict AWs after the offered writes")

    # Reads after the clear, of an offered write and of a line whose write the window failed
    check(await ctl.read_line(held[-1][1], arid=3) == RESP_OKAY, "read of the last offered write")
    check(await ctl.read_line(bulk_base, arid=3) == RESP_OKAY, "read of a line failed by the window")
    await finish(ctl)


@cocotb.test()
async def test_aw_ready_with_room_in_window(dut):
    # Rule tested: AWREADY is low only while the AW input stage holds two AWs, no B slot is free,
    # quiesce holds AW, or the sequence or age hold applies, and never high with two AWs there.
    # Inside an open window every strict line sends a request and a CANCEL on REQ.W, so the write
    # side runs short of lines, the walker stops taking beats and the W input stage fills. The
    # ports bound the beats the walker has taken, and through them the AWs left in the input stage.
    ctl = await review_test(dut)
    base = 0x0000_0E40_0000
    bulk_base = 0x0001_8000_0000
    _, params = build_cfg_expected()
    probe = AwProbe(ctl)
    first = await open_window_at_two(ctl, probe, base)

    pending = deque()
    with warnings.catch_warnings():
        warnings.filterwarnings("ignore", category=DeprecationWarning, module=r"cocotbext\.axi")
        await window_writes(ctl, pending, bulk_base, ROOM_WRITES)
        while pending:
            await window_write_done(ctl, pending)
    check(probe.strict == first + ROOM_WRITES, f"{probe.strict} strict AWs accepted")

    # AWREADY and WREADY against the input stages, B slot, quiesce and hold rules
    room = probe.room(first + SEQ_HOLD - 1, params["B_SLOTS"])
    ctl.env.log.info("AWREADY low in %d cycles with room and %d without (%s), high in %d cycles with the "
                     "input stage full and in %d against a WREADY-low cycle, WREADY low with room in %d "
                     "cycles, largest B count %d",
                     len(room.stalls), sum(room.excused.values()),
                     ", ".join(f"{count} {reason}" for reason, count in sorted(room.excused.items())),
                     len(room.overfull), len(room.clashes), len(room.w_room), max(room.outstanding.values()))
    findings = [("AWREADY low with room in the AW input stage", room.stalls, None),
                ("AWREADY high with the AW input stage full", room.overfull, None),
                ("WREADY low with an AW owed a beat and room in the W input stage", room.w_room, None)]
    if room.clashes:
        cycle, low = room.clashes[0]
        findings.append((f"AWREADY high where WREADY low with an AW owed a beat in cycle {low} leaves two AWs "
                         f"in the AW input stage", [each for each, _ in room.clashes], low))
    for name, cycles, low in findings:
        if not cycles:
            continue
        cycle = cycles[0]
        port = probe.ports[cycle]
        note(ctl, f"{name} in {len(cycles)} cycles, first in cycle {cycle} after strict number {port.strict}, "
                  f"with {room.outstanding[cycle]} B outstanding of {params['B_SLOTS']}, "
                  f"{room.aw_least[cycle]} to {room.aw_most[cycle]} AWs in the AW input stage, "
                  f"{room.beats_least[cycle]} to {room.beats_most[cycle]} beats in the W input stage and "
                  f"{room.owed[cycle]} AWs owed a beat. Ports and stage bounds up to that cycle:\n"
                  f"{probe.trace(room, max(cycle, low or cycle))}")

    await clear(ctl, first + ROOM_WRITES)
    check(await ctl.write_line(bulk_base, awid=2) == RESP_OKAY, "strict write after the clear")
    check(await ctl.read_line(bulk_base, arid=3) == RESP_OKAY, "read after the clear")
    await finish(ctl)
