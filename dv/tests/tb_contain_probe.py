# ============================================================================
# tb_contain_probe.py : reads waiting across containment windows and clears
# ============================================================================

import cocotb

from refmodel import LINE_BYTES, RESP_OKAY, RESP_SLVERR
from regs import HDR
from tb_control import check, line_of, open_test

CLEAR = HDR["CTRL_CONTAIN_CLEAR_MASK"]
OLDER_READS = 4
OLDER_LINES = 16
FILLER_READS = 6


# ============================================================================
# Containment rule
# ============================================================================

class WindowRule:
    """Read outcome from the window events, as the specification states it.

    A read fails when a window that was not yet closed at its acceptance
    starts at or below its stamp. The scenario is replayed here before it is
    driven, because a read's plan is taken when its AR is accepted.
    """

    def __init__(self):
        self.first = []
        self.closed = 0

    def open(self, first):
        check(len(self.first) == self.closed, "a window opened while another is open")
        self.first.append(first)

    def clear(self):
        if len(self.first) > self.closed:
            self.closed += 1

    def accept(self, stamp):
        return {"stamp": stamp, "closed": self.closed}

    def outcome(self, read):
        later = self.first[read["closed"]:]
        return RESP_SLVERR if any(first <= read["stamp"] for first in later) else RESP_OKAY


# ============================================================================
# Steps
# ============================================================================

async def hold_gate(ctl, base):
    """Older reads fill every read tracker while R is paused, and single-line
    reads behind them keep later ARs inside the AR queue."""
    ctl.env.axi_read.r_channel.pause = True
    older = [ctl.read_nowait(base + index * 0x1000, OLDER_LINES * LINE_BYTES, arid=1)
             for index in range(OLDER_READS)]
    older += [ctl.read_nowait(base + 0x8000 + index * 0x1000, arid=1) for index in range(FILLER_READS)]
    await ctl.accepted("ar", ctl.watch.count["ar"] + len(older))
    return older


async def fail_write(ctl, addr, seq):
    ctl.home.inject(line_of(addr), "error")
    ctl.ref.plan_write(addr)
    check(await ctl.write_line(addr) == RESP_SLVERR, f"failing strict write {seq}")
    await ctl.expect("CONTAIN_FIRST", seq)


async def clear(ctl, last):
    await ctl.write_reg("CTRL", CLEAR)
    await ctl.expect("CONTAIN_LAST", last)


def issue_read(ctl, addr, want, arid):
    if want == RESP_SLVERR:
        ctl.ref.plan_read(addr, RESP_SLVERR, "zero")
    return ctl.read_nowait(addr, arid=arid)


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def test_probe_read_across_two_windows(dut):
    ctl = await open_test(dut, grant_latency=(5, 10), read_latency=(5, 10), comp_latency=(5, 10))
    base = 0x0000_0D00_0000

    # Scenario: window at 2, clear at 2, strict write 3, window at 4
    rule = WindowRule()
    rule.open(2)
    first = rule.accept(2)
    rule.clear()
    between = rule.accept(3)
    rule.open(4)
    inside = rule.accept(4)
    want = {name: rule.outcome(read) for name, read in
            (("first", first), ("between", between), ("inside", inside))}

    check(await ctl.write_line(base) == RESP_OKAY, "strict write 1")
    older = await hold_gate(ctl, base + 0x10_0000)

    await fail_write(ctl, base + 0x1000, 2)
    first_event = issue_read(ctl, base + 0x2000, want["first"], arid=2)
    await ctl.accepted("ar", ctl.watch.count["ar"] + 1)
    await clear(ctl, 2)

    check(await ctl.write_line(base + 0x3000) == RESP_OKAY, "strict write 3 after the clear")
    between_event = issue_read(ctl, base + 0x3000, want["between"], arid=3)
    await ctl.accepted("ar", ctl.watch.count["ar"] + 1)

    await fail_write(ctl, base + 0x4000, 4)
    inside_event = issue_read(ctl, base + 0x5000, want["inside"], arid=4)
    await ctl.accepted("ar", ctl.watch.count["ar"] + 1)
    await ctl.cycles(20)
    check(not (first_event.is_set() or between_event.is_set() or inside_event.is_set()),
          "a read completed while R was paused")

    ctl.env.axi_read.r_channel.pause = False
    for event in older:
        check(await ctl.wait_resp(event) == RESP_OKAY, "read older than both windows")
    for name, event in (("first", first_event), ("between", between_event), ("inside", inside_event)):
        check(await ctl.wait_resp(event) == want[name], f"read {name}: expected RRESP {want[name]}")
    await ctl.finish()


@cocotb.test()
async def test_probe_read_across_two_clears(dut):
    ctl = await open_test(dut, grant_latency=(5, 10), read_latency=(5, 10), comp_latency=(5, 10))
    base = 0x0000_0D80_0000

    # Scenario: window at 2, clear at 2, strict write 3, window at 4, clear at 4
    rule = WindowRule()
    rule.open(2)
    first = rule.accept(2)
    rule.clear()
    rule.open(4)
    rule.clear()
    after = rule.accept(4)
    want = {"first": rule.outcome(first), "after": rule.outcome(after)}

    check(await ctl.write_line(base) == RESP_OKAY, "strict write 1")
    older = await hold_gate(ctl, base + 0x10_0000)

    await fail_write(ctl, base + 0x1000, 2)
    first_event = issue_read(ctl, base + 0x2000, want["first"], arid=2)
    await ctl.accepted("ar", ctl.watch.count["ar"] + 1)
    await clear(ctl, 2)

    check(await ctl.write_line(base + 0x3000) == RESP_OKAY, "strict write 3 after the clear")
    await fail_write(ctl, base + 0x4000, 4)
    await clear(ctl, 4)

    # The new AR waits until the first read has passed the gate
    accepted = ctl.watch.count["ar"]
    after_event = issue_read(ctl, base + 0x3000, want["after"], arid=3)
    await ctl.cycles(50)
    held = ctl.watch.count["ar"] == accepted
    check(not first_event.is_set(), "a read completed while R was paused")

    ctl.env.axi_read.r_channel.pause = False
    for event in older:
        check(await ctl.wait_resp(event) == RESP_OKAY, "read older than both windows")
    check(await ctl.wait_resp(first_event) == want["first"], "read stamped in the first window")
    check(await ctl.wait_resp(after_event) == want["after"], "read accepted after the second clear")
    check(held, "an AR was accepted while a read of an older epoch waited")
    await ctl.finish()
