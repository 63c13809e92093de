# ============================================================================
# tb_directed.py : directed top-level tests of the bridge
# ============================================================================

import json
import os

import cocotb
from cocotb.triggers import Event

from env import Env
from regs import HDR
from home import HomeConfig
from refmodel import (BURST_FIXED, BURST_INCR, BURST_WRAP, FULL_MASK, LINE_BYTES,
                      RESP_OKAY, RESP_SLVERR)

BASE = 0x0000_4000_0000
PAGE = 0x1000


async def start(dut, offset=0, **kwargs):
    env = Env(dut, seed=cocotb.RANDOM_SEED + offset, **kwargs)
    await env.start()
    return env


def expect(condition, message):
    if not condition:
        raise AssertionError(message)


def commits_to(env, line_addr):
    return [cycle for cycle, addr, _ in env.home.commit_log if addr == line_addr]


async def write_and_check(env, addr, data, **kwargs):
    resp = await env.write(addr, data, **kwargs)
    expect(resp == RESP_OKAY, f"write to 0x{addr:x} answered {resp}")


async def read_and_compare(env, addr, expected, size=6, arid=0, burst=BURST_INCR):
    result = await env.axi_read.read(addr, len(expected), arid=arid, burst=burst, size=size)
    expect(int(result.resp) == RESP_OKAY, f"read of 0x{addr:x} answered {int(result.resp)}")
    expect(bytes(result.data) == bytes(expected),
           f"read of 0x{addr:x} returned {bytes(result.data)[:16].hex()}..., "
           f"expected {bytes(expected)[:16].hex()}...")


# ============================================================================
# Bursts
# ============================================================================

@cocotb.test()
async def test_incr_full_lines(dut):
    env = await start(dut)
    region = BASE
    for index, lines in enumerate((1, 2, 4, 16, 3)):
        data = env.rng.randbytes(lines * LINE_BYTES)
        await write_and_check(env, region, data, awid=index)
        await read_and_compare(env, region, data, arid=index + 8)
        region += PAGE
    await env.finish()


@cocotb.test()
async def test_axsize_sweep(dut):
    env = await start(dut)
    region = BASE + 0x10 * PAGE
    for size in range(7):
        nbytes = 1 << size
        for beats in (1, 3, 8):
            # Start just below a line boundary, so the burst crosses it
            addr = region + LINE_BYTES - nbytes * min(beats, 2)
            data = env.rng.randbytes(beats * nbytes)
            await write_and_check(env, addr, data, awid=size, size=size)
            await read_and_compare(env, addr, data, size=size, arid=size)
            region += 4 * LINE_BYTES
    await env.finish()


@cocotb.test()
async def test_unaligned_first_beats(dut):
    env = await start(dut)
    region = BASE + 0x20 * PAGE
    for size in (6, 5, 3, 2):
        for offset in (1, 7, 33, 63):
            addr = region + offset
            data = env.rng.randbytes(150)
            await write_and_check(env, addr, data, awid=1, size=size)
            await read_and_compare(env, addr, data, size=size, arid=2)
            region += 8 * LINE_BYTES
    await env.finish()


@cocotb.test()
async def test_wrap_bursts(dut):
    env = await start(dut, writer="raw")
    region = BASE + 0x30 * PAGE
    for beats in (2, 4, 8, 16):
        for size in (6, 5, 3):
            span = beats << size
            # Start in the middle of the wrap window
            addr = region + span // 2
            body = env.beats_for(addr, beats - 1, size, BURST_WRAP)
            resp = await env.raw_write(1, addr, beats - 1, size, BURST_WRAP, body).wait()
            expect(resp == RESP_OKAY, f"WRAP write {beats}x{1 << size} answered {resp}")
            resp = await env.read(addr, span, arid=3, burst=BURST_WRAP, size=size)
            expect(resp == RESP_OKAY, f"WRAP read {beats}x{1 << size} answered {resp}")
            region += PAGE
    await env.finish()


@cocotb.test()
async def test_wrap_returns_to_first_line(dut):
    env = await start(dut, writer="raw")
    region = BASE + 0x40 * PAGE
    # 32-byte beats from 0x20 in a 128-byte window touch lines 0, 1 and 0 again
    addr = region + 0x20
    body = env.beats_for(addr, 3, 5, BURST_WRAP)
    resp = await env.raw_write(2, addr, 3, 5, BURST_WRAP, body).wait()
    expect(resp == RESP_OKAY, f"WRAP write answered {resp}")
    await env.drain()
    first = region // LINE_BYTES
    expect(len(commits_to(env, first)) == 2,
           f"line 0 of the window committed {len(commits_to(env, first))} times, expected 2")
    expect(len(commits_to(env, first + 1)) == 1, "line 1 of the window did not commit once")
    resp = await env.read(region, 128, arid=4)
    expect(resp == RESP_OKAY, f"read answered {resp}")
    await env.finish()


@cocotb.test()
async def test_fixed_burst_slverr(dut):
    env = await start(dut)
    region = BASE + 0x50 * PAGE
    for size, beats in ((6, 4), (3, 2), (6, 1)):
        grants = env.home.stats["grants"]
        resp = await env.write(region, env.rng.randbytes(beats << size), awid=5,
                               burst=BURST_FIXED, size=size)
        expect(resp == RESP_SLVERR, f"FIXED write answered {resp}, expected SLVERR")
        await env.wait_cycles(200)
        expect(env.home.stats["grants"] == grants, "FIXED write made fabric traffic")
        expect(not commits_to(env, region // LINE_BYTES), "FIXED write committed")
        region += PAGE
    await env.finish()


@cocotb.test()
async def test_illegal_wrap_length_slverr(dut):
    env = await start(dut, writer="raw")
    region = BASE + 0x58 * PAGE
    for beats in (3, 5, 32):
        body = env.beats_for(region, beats - 1, 6, BURST_INCR)
        resp = await env.raw_write(6, region, beats - 1, 6, BURST_WRAP, body).wait()
        expect(resp == RESP_SLVERR, f"WRAP of {beats} beats answered {resp}, expected SLVERR")
        region += PAGE
    await env.wait_cycles(200)
    expect(env.home.stats["grants"] == 0, "illegal WRAP made fabric traffic")
    await env.finish()


@cocotb.test()
async def test_rejected_read_slverr(dut):
    env = await start(dut)
    region = BASE + 0x5C * PAGE
    # FIXED, a three-beat WRAP and a WRAP from an address off its beat size
    for burst, addr, length, size in ((BURST_FIXED, region, 4 * LINE_BYTES, 6),
                                      (BURST_WRAP, region + PAGE, 3 * LINE_BYTES, 6),
                                      (BURST_WRAP, region + 2 * PAGE + 4, 32, 3)):
        reads = env.home.stats["reads"]
        resp = await env.read(addr, length, arid=9, burst=burst, size=size)
        expect(resp == RESP_SLVERR, f"rejected read at 0x{addr:x} answered {resp}")
        expect(env.home.stats["reads"] == reads, f"rejected read at 0x{addr:x} reached the home")
    await env.finish()


@cocotb.test()
async def test_fixed_write_then_read(dut):
    env = await start(dut)
    region = BASE + 0x60 * PAGE
    # The read is stamped behind the rejected strict write and must still return
    fixed = env.write_nowait(region, env.rng.randbytes(128), awid=1, burst=BURST_FIXED)
    first = env.read_nowait(region, LINE_BYTES, arid=2)
    second = env.read_nowait(region + PAGE, 2 * LINE_BYTES, arid=3)
    await fixed.wait()
    await first.wait()
    await second.wait()
    await env.finish()


# ============================================================================
# Strobes and sizes
# ============================================================================

@cocotb.test()
async def test_strobe_patterns(dut):
    env = await start(dut, writer="raw")
    region = BASE + 0x70 * PAGE
    patterns = [
        ("full", lambda index, lanes: lanes),
        ("even bytes", lambda index, lanes: 0x5555_5555_5555_5555),
        ("single byte", lambda index, lanes: 1 << (17 + index)),
        ("random", lambda index, lanes: env.rng.getrandbits(64)),
        ("zero", lambda index, lanes: 0),
        ("zero middle beat", lambda index, lanes: 0 if index == 1 else lanes),
        ("top half", lambda index, lanes: FULL_MASK ^ ((1 << 32) - 1)),
    ]
    for name, pattern in patterns:
        for size, beats in ((6, 3), (4, 6)):
            body = env.beats_for(region, beats - 1, size, BURST_INCR, strobes=pattern)
            resp = await env.raw_write(7, region, beats - 1, size, BURST_INCR, body).wait()
            expect(resp == RESP_OKAY, f"strobe pattern '{name}' answered {resp}")
            resp = await env.read(region, 3 * LINE_BYTES, arid=8)
            expect(resp == RESP_OKAY, f"read after '{name}' answered {resp}")
            region += PAGE

    # A burst with no strobes at all stays off the fabric
    grants = env.home.stats["grants"]
    body = env.beats_for(region, 3, 6, BURST_INCR, strobes=lambda index, lanes: 0)
    resp = await env.raw_write(7, region, 3, 6, BURST_INCR, body).wait()
    expect(resp == RESP_OKAY, f"all-zero-strobe burst answered {resp}")
    await env.wait_cycles(200)
    expect(env.home.stats["grants"] == grants, "all-zero-strobe burst made fabric traffic")
    await env.finish()


@cocotb.test()
async def test_bursts_4k(dut):
    env = await start(dut)
    region = BASE + 0x100 * PAGE
    blocks = [env.rng.randbytes(PAGE) for _ in range(4)]
    events = [env.write_nowait(region + index * PAGE, block, awid=index % 2)
              for index, block in enumerate(blocks)]
    for event in events:
        await event.wait()
    for index, block in enumerate(blocks):
        await read_and_compare(env, region + index * PAGE, block, arid=index)
    await env.finish()


# ============================================================================
# Same-line chains
# ============================================================================

@cocotb.test()
async def test_same_line_chain(dut):
    env = await start(dut)
    line = BASE + 0x110 * PAGE
    events = []
    for index in range(16):
        offset = env.rng.choice((0, 0, 8, 20, 40))
        length = LINE_BYTES - offset if index % 3 else env.rng.randint(1, LINE_BYTES - offset)
        events.append(env.write_nowait(line + offset, env.rng.randbytes(length),
                                       awid=index % 2))
    for event in events:
        await event.wait()
    await env.drain()
    expect(len(commits_to(env, line // LINE_BYTES)) == 16, "the chain did not commit 16 lines")
    await env.read(line, LINE_BYTES, arid=4)
    await env.finish()


@cocotb.test()
async def test_same_line_write_meets_comp(dut):
    home = HomeConfig(grant_latency=(20, 20), comp_latency=(30, 30))
    env = await start(dut, home=home)
    region = BASE + 0x120 * PAGE
    # Sweep the second write across the cycles around the first one's COMP
    for delay in range(14, 46):
        line = region + delay * LINE_BYTES
        seen = Event()
        env.home.commit_watch[line // LINE_BYTES] = seen
        first = env.write_nowait(line, env.rng.randbytes(LINE_BYTES), awid=1)
        await seen.wait()
        await env.wait_cycles(delay)
        second = env.write_nowait(line, env.rng.randbytes(LINE_BYTES), awid=2)
        await first.wait()
        await second.wait()
        expect(len(commits_to(env, line // LINE_BYTES)) == 2,
               f"delay {delay}: second write to the line never committed")
    await env.finish()


@cocotb.test()
async def test_full_empty_full_same_line(dut):
    env = await start(dut, writer="raw", home=HomeConfig(grant_latency=(20, 40), comp_latency=(20, 60)))
    region = BASE + 0x130 * PAGE
    for round_index in range(12):
        line = region + round_index * LINE_BYTES
        strobes = [lambda index, lanes: lanes, lambda index, lanes: 0, lambda index, lanes: lanes]
        pending = []
        for step, pattern in enumerate(strobes):
            body = env.beats_for(line, 0, 6, BURST_INCR, strobes=pattern)
            pending.append(env.raw_write(step, line, 0, 6, BURST_INCR, body))
            if round_index % 3 and step == 0:
                await env.wait_cycles(round_index)
        for done in pending:
            resp = await done.wait()
            expect(resp == RESP_OKAY, f"round {round_index}: write answered {resp}")
        expect(len(commits_to(env, line // LINE_BYTES)) == 2,
               f"round {round_index}: expected two commits to the line")
    await env.finish()


# ============================================================================
# Ordering
# ============================================================================

@cocotb.test()
async def test_read_behind_strict_write(dut):
    env = await start(dut)
    region = BASE + 0x140 * PAGE
    for index in range(24):
        addr = region + index * 2 * LINE_BYTES
        data = env.rng.randbytes(2 * LINE_BYTES if index % 2 else LINE_BYTES)
        accepted = len(env.ref.writes)
        write = env.write_nowait(addr, data, awid=index % 4)
        await env.until(lambda: len(env.ref.writes) > accepted)
        result = await env.axi_read.read(addr, len(data), arid=4 + index % 4)
        expect(bytes(result.data) == data,
               f"read {index} of 0x{addr:x} did not see the strict write before it")
        await write.wait()
    await env.finish()


@cocotb.test()
async def test_relaxed_passes_strict(dut):
    region = BASE + 0x150 * PAGE
    slow = region // LINE_BYTES
    env = await start(dut, home=HomeConfig(grant_latency=(10, 20), slow_lines={slow: 600}))
    strict = env.write_nowait(region, env.rng.randbytes(LINE_BYTES), awid=1, user=0)
    relaxed = [env.write_nowait(region + (index + 1) * LINE_BYTES, env.rng.randbytes(LINE_BYTES),
                                awid=2, user=1) for index in range(4)]
    await strict.wait()
    for event in relaxed:
        await event.wait()
    await env.drain()
    slow_cycle = commits_to(env, slow)[0]
    passed = [index for index in range(4)
              if commits_to(env, slow + index + 1)[0] < slow_cycle]
    if env.relaxed_en:
        expect(passed, "no relaxed write committed ahead of the slow strict write")
    else:
        expect(not passed, f"writes {passed} passed a strict write with relaxed ordering left out")
    await env.finish()


@cocotb.test()
async def test_strict_never_passes(dut):
    region = BASE + 0x160 * PAGE
    slow_strict = region // LINE_BYTES
    slow_relaxed = slow_strict + 8
    env = await start(dut, home=HomeConfig(grant_latency=(10, 20),
                                           slow_lines={slow_strict: 400, slow_relaxed: 400}))
    first = env.write_nowait(region, env.rng.randbytes(LINE_BYTES), awid=1, user=0)
    fast = [env.write_nowait(region + (index + 1) * LINE_BYTES, env.rng.randbytes(LINE_BYTES),
                             awid=2, user=0) for index in range(3)]
    for event in [first] + fast:
        await event.wait()
    relaxed = env.write_nowait(region + 8 * LINE_BYTES, env.rng.randbytes(LINE_BYTES), awid=3, user=1)
    behind = env.write_nowait(region + 9 * LINE_BYTES, env.rng.randbytes(LINE_BYTES), awid=3, user=0)
    await relaxed.wait()
    await behind.wait()
    await env.drain()
    slow_cycle = commits_to(env, slow_strict)[0]
    for index in range(3):
        expect(commits_to(env, slow_strict + index + 1)[0] > slow_cycle,
               f"strict write {index} passed the older slow strict write")
    expect(commits_to(env, slow_strict + 9)[0] > commits_to(env, slow_relaxed)[0],
           "a strict write passed an older relaxed write")
    await env.finish()


@cocotb.test()
async def test_exclusive_access_okay(dut):
    env = await start(dut)
    region = BASE + 0x170 * PAGE
    data = env.rng.randbytes(LINE_BYTES)
    resp = await env.write(region, data, awid=3, lock=1)
    expect(resp == RESP_OKAY, f"exclusive write answered {resp}, expected OKAY")
    result = await env.axi_read.read(region, LINE_BYTES, arid=3, lock=1)
    expect(int(result.resp) == RESP_OKAY, f"exclusive read answered {int(result.resp)}, expected OKAY")
    expect(bytes(result.data) == data, "exclusive read returned other data")
    await env.finish()


@cocotb.test()
async def test_response_order_with_backpressure(dut):
    region = BASE + 0x180 * PAGE
    slow = region // LINE_BYTES
    env = await start(dut, home=HomeConfig(grant_latency=(5, 30), read_latency=(5, 120),
                                           slow_lines={slow: 300}))
    env.backpressure(b_busy=0.5, r_busy=0.5)
    writes = []
    for index, lines in enumerate((4, 1, 8, 1, 2)):
        addr = region + index * PAGE
        writes.append(env.write_nowait(addr, env.rng.randbytes(lines * LINE_BYTES), awid=3))
        writes.append(env.write_nowait(addr + 0x800, env.rng.randbytes(LINE_BYTES), awid=4))
    for event in writes:
        await event.wait()
    reads = []
    for index, lines in enumerate((8, 1, 4, 1, 16, 2)):
        reads.append(env.read_nowait(region + index * PAGE, lines * LINE_BYTES, arid=5))
        reads.append(env.read_nowait(region + index * PAGE + 0x800, LINE_BYTES, arid=6))
    for event in reads:
        await event.wait()
    await env.finish()


@cocotb.test()
async def test_grant_and_grant_data_same_cycle(dut):
    region = BASE + 0x190 * PAGE
    lines = {region // LINE_BYTES, region // LINE_BYTES + 1}
    env = await start(dut, home=HomeConfig(grant_latency=(10, 10), batch_lines=lines))
    # A full line then a partial one, granted in one cycle on RSP.A and DAT.I
    data = env.rng.randbytes(LINE_BYTES + 24)
    await write_and_check(env, region, data, awid=1)
    await read_and_compare(env, region, data, arid=2)
    await env.finish()


# ============================================================================
# Snoops
# ============================================================================

@cocotb.test()
async def test_snoop_same_cycle_as_grant(dut):
    # SNP arrival to SNP_RSP is at most 16 cycles while DAT.O and RSP.S have credits
    home = HomeConfig(grant_latency=(5, 30), same_cycle_snoop_rate=1.0, snoop_bound=16,
                      enforce_snoop_bound=True)
    env = await start(dut, home=home)
    region = BASE + 0x1A0 * PAGE
    # The head keeps its grant, younger strict lines are cancelled and ask again
    data = env.rng.randbytes(4 * LINE_BYTES)
    await write_and_check(env, region, data, awid=1)
    await read_and_compare(env, region, data, arid=2)
    stats = env.home.stats
    expect(stats["snoops"] >= 4, f"only {stats['snoops']} snoops were sent")
    expect(stats["cancels"] >= 1, "no younger line was cancelled by a snoop")
    await env.finish()


@cocotb.test()
async def test_snoop_rsps_starved(dut):
    # RSP.S gets no credit for the first 600 cycles, so re-requests overtake CANCELLED
    home = HomeConfig(grant_latency=(5, 20), snoop_rate=0.5, starve={"rsps"}, starve_until=600)
    env = await start(dut, home=home)
    region = BASE + 0x1B0 * PAGE
    writes = [env.write_nowait(region + index * PAGE, env.rng.randbytes(4 * LINE_BYTES), awid=index % 2)
              for index in range(6)]
    for event in writes:
        await event.wait()
    stats = env.home.stats
    expect(stats["held"] >= 1, "no request arrived while its line's snoop was unanswered")
    expect(stats["cancels"] >= 1, "no snoop cancelled a grant")
    await env.finish()


@cocotb.test()
async def test_read_behind_strict_under_snoops(dut):
    home = HomeConfig(grant_latency=(5, 60), snoop_rate=0.3, enforce_snoop_bound=True)
    env = await start(dut, home=home)
    region = BASE + 0x1C0 * PAGE
    for index in range(16):
        flag = region + index * 2 * LINE_BYTES
        accepted = len(env.ref.writes)
        write = env.write_nowait(flag, env.rng.randbytes(LINE_BYTES), awid=1)
        await env.until(lambda: len(env.ref.writes) > accepted)
        # Reads of another line must still wait for the strict write
        other = flag + LINE_BYTES
        await env.read(other, LINE_BYTES, arid=3)
        lines = env.ref.writes[accepted].lines
        expect(lines and lines[0].committed,
               f"read {index} of another line returned before the strict write committed")
        await write.wait()
    expect(env.home.stats["snoops"] > 0, "no snoops were sent")
    await env.finish()


# ============================================================================
# Registers
# ============================================================================

REG_ID = HDR["ID_OFFSET"]
REG_BUILD_CFG = HDR["BUILD_CFG_OFFSET"]
REG_STATUS = HDR["STATUS_OFFSET"]
REG_SCRATCH = HDR["SCRATCH_OFFSET"]
REG_UNMAPPED = 0xFF0
ID_VALUE = HDR["ID_RESET"]
STATUS_LINK_UP = HDR["STATUS_LINK_UP_SHIFT"]


@cocotb.test()
async def test_registers_id_scratch(dut):
    env = await start(dut)
    apb = env.apb
    apb.return_int = True
    value = await apb.read(REG_ID)
    expect(value == ID_VALUE, f"ID reads 0x{value:08x}, expected 0x{ID_VALUE:08x}")

    params = json.loads(os.environ["AGL_BUILD_PARAMS"])
    sizes = {"WR_TRACKERS": 128, "RD_TRACKERS": 128, "LINE_RECORDS": 256, "B_SLOTS": 256,
             "AR_QUEUE": 128}
    sizes.update({key: value for key, value in params.items() if key in sizes})
    expected = params["MERGE_EN"] | params["RELAXED_EN"] << 1
    for shift, key in ((8, "WR_TRACKERS"), (12, "RD_TRACKERS"), (16, "LINE_RECORDS"),
                       (20, "B_SLOTS"), (24, "AR_QUEUE")):
        expected |= (sizes[key].bit_length() - 1) << shift
    value = await apb.read(REG_BUILD_CFG)
    expect(value == expected, f"BUILD_CFG reads 0x{value:08x}, expected 0x{expected:08x}")

    await apb.write(REG_SCRATCH, 0xA5A5_5A5A)
    value = await apb.read(REG_SCRATCH)
    expect(value == 0xA5A5_5A5A, f"SCRATCH reads 0x{value:08x} after a full write")
    await apb.write(REG_SCRATCH, 0x1234_5678, strb=0b0101)
    value = await apb.read(REG_SCRATCH)
    expect(value == 0xA534_5A78, f"SCRATCH reads 0x{value:08x} after a strobed write")

    # PSLVERR is checked by the APB host itself
    await apb.read(REG_UNMAPPED, error_expected=True)

    await env.wait_cycles(40)
    value = await apb.read(REG_STATUS)
    expect(value >> STATUS_LINK_UP & 1, f"STATUS 0x{value:08x} does not show the link up")
    await env.finish()
