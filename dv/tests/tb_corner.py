# ============================================================================
# tb_corner.py : link, retry, aliasing and snoop corner cases
# ============================================================================

import cocotb

from env import Env
from home import BRIDGE_RX_CREDITS, HomeConfig
from refmodel import BURST_INCR, BURST_WRAP, FULL_MASK, LINE_BYTES, RESP_OKAY, mask_bits

BASE = 0x0000_6000_0000
PAGE = 0x1000


async def start(dut, **kwargs):
    env = Env(dut, seed=cocotb.RANDOM_SEED, **kwargs)
    await env.start()
    return env


def expect(condition, message):
    if not condition:
        raise AssertionError(message)


def commits_to(env, line_addr):
    return [cycle for cycle, addr, _ in env.home.commit_log if addr == line_addr]


def line_bytes(value):
    return value.to_bytes(LINE_BYTES, "little")


async def read_line(env, addr, arid):
    result = await env.axi_read.read(addr, LINE_BYTES, arid=arid)
    expect(int(result.resp) == RESP_OKAY, f"read of 0x{addr:x} answered {int(result.resp)}")
    return bytes(result.data)


# ============================================================================
# Reset skew on the link
# ============================================================================

async def reset_skew_case(dut, reset_skew, link_delay):
    home = HomeConfig(grant_latency=(10, 30), read_latency=(10, 30), reset_skew=reset_skew,
                      link_delay=link_delay)
    env = await start(dut, home=home, max_cycles=20_000)
    await env.wait_cycles(60)

    # Bridge receive credits, counted by the home as they come back
    for lane in ("snp", "rspa", "rspc", "dati"):
        count = env.home.credits[lane]
        expect(count == BRIDGE_RX_CREDITS,
               f"{lane}: home holds {count} credits after link-up, expected {BRIDGE_RX_CREDITS}")

    # Home receive credits, counted by how far the bridge sends with no return
    starved = ("reqw", "reqr", "dato")
    env.home.cfg.starve = set(starved)
    env.home.cfg.starve_until = 1 << 40
    before = dict(env.home.received)
    region = BASE + 0x10 * PAGE
    data = [env.rng.randbytes(LINE_BYTES) for _ in range(12)]
    writes = [env.write_nowait(region + index * 2 * LINE_BYTES, data[index], awid=index % 4)
              for index in range(12)]
    reads = [env.read_nowait(region + PAGE + index * LINE_BYTES, LINE_BYTES, arid=index % 4)
             for index in range(12)]
    await env.wait_cycles(400)
    depth = env.home.cfg.rx_depth
    for lane in starved:
        sent = env.home.received[lane] - before[lane]
        expect(sent == depth, f"{lane}: bridge sent {sent} messages on the initial credits, "
                              f"expected {depth}")

    env.home.cfg.starve_until = env.cycle
    for event in writes + reads:
        await event.wait()
    for index in range(12):
        got = await read_line(env, region + index * 2 * LINE_BYTES, 5)
        expect(got == data[index], f"line {index} read back other data")
    await env.finish()


@cocotb.test()
async def test_reset_skew_credits(dut):
    await reset_skew_case(dut, reset_skew=2, link_delay=2)


@cocotb.test()
async def test_reset_skew_home_late(dut):
    await reset_skew_case(dut, reset_skew=8, link_delay=2)


@cocotb.test()
async def test_reset_skew_link_late(dut):
    await reset_skew_case(dut, reset_skew=0, link_delay=8)


@cocotb.test()
async def test_reset_skew_home_first(dut):
    await reset_skew_case(dut, reset_skew=-5, link_delay=1)


# ============================================================================
# Retry of the head
# ============================================================================

@cocotb.test()
async def test_head_retry_with_younger_grants(dut):
    region = BASE + 0x40 * PAGE
    head = region // LINE_BYTES
    count = 6
    home = HomeConfig(grant_latency=(10, 10), retry_latency=(2, 2), credit_grant_delay=(200, 200),
                      retry_lines={head})
    env = await start(dut, home=home, max_cycles=20_000)

    data = [env.rng.randbytes(LINE_BYTES) for _ in range(count)]
    writes = [env.write_nowait(region + index * LINE_BYTES, data[index], awid=index % 3)
              for index in range(count)]
    for event in writes:
        await event.wait()
    await env.drain()

    # The head asked twice, the second time credited
    asks = [(cycle, credited) for cycle, addr, _, credited in env.home.request_log if addr == head]
    expect(len(asks) == 2, f"head line requested {len(asks)} times, expected 2")
    expect(asks[0][1] == 0 and asks[1][1] == 1,
           f"head requests credited flags {[credited for _, credited in asks]}, expected [0, 1]")

    # Every younger line was granted before the reissue
    granted = {addr: cycle for cycle, addr, _ in env.home.grant_log}
    for index in range(1, count):
        cycle = granted.get(head + index)
        expect(cycle is not None and cycle < asks[1][0],
               f"younger line {index} was not granted while the head waited")

    # Head first, then acceptance order
    order = []
    for index in range(count):
        cycles = commits_to(env, head + index)
        expect(len(cycles) == 1, f"line {index} committed {len(cycles)} times")
        order.append(cycles[0])
    expect(order == sorted(order) and len(set(order)) == count,
           f"commit cycles {order} are not in acceptance order")
    for index in range(count):
        got = await read_line(env, region + index * LINE_BYTES, 4)
        expect(got == data[index], f"line {index} read back other data")
    await env.finish()


@cocotb.test()
async def test_head_retry_resource_reclaim(dut):
    region = BASE + 0x48 * PAGE
    head = region // LINE_BYTES
    count = 6
    home = HomeConfig(grant_latency=(10, 20), retry_latency=(2, 4), grant_resources=2,
                      retry_lines={head})
    env = await start(dut, home=home, max_cycles=20_000)

    data = [env.rng.randbytes(LINE_BYTES) for _ in range(count)]
    writes = [env.write_nowait(region + index * LINE_BYTES, data[index], awid=index % 3)
              for index in range(count)]
    for event in writes:
        await event.wait()
    await env.drain()

    # Two younger lines held both resources, so one was snooped back for the head
    stats = env.home.stats
    expect(stats["reclaims"] >= 1, "the home never had to reclaim a resource")
    expect(stats["cancels"] >= 1, "no younger grant was cancelled to free a resource")
    credited = [addr for _, addr, _, flag in env.home.request_log if flag]
    expect(credited and credited[0] == head,
           f"first credited reissue went to line {credited[:1]}, expected the head 0x{head:x}")

    order = []
    for index in range(count):
        cycles = commits_to(env, head + index)
        expect(len(cycles) == 1, f"line {index} committed {len(cycles)} times")
        order.append(cycles[0])
    expect(order == sorted(order), f"commit cycles {order} are not in acceptance order")
    for index in range(count):
        got = await read_line(env, region + index * LINE_BYTES, 4)
        expect(got == data[index], f"line {index} read back other data")
    await env.finish()


# ============================================================================
# WRAP burst over a partial write in flight
# ============================================================================

@cocotb.test()
async def test_wrap_aliases_partial_write(dut):
    region = BASE + 0x50 * PAGE
    rounds = 3
    slow = {(region + index * PAGE) // LINE_BYTES: 300 for index in range(rounds)}
    env = await start(dut, writer="raw", home=HomeConfig(grant_latency=(10, 30), slow_lines=slow),
                      max_cycles=40_000)

    for index in range(rounds):
        base = region + index * PAGE
        line = base // LINE_BYTES

        # Partial line, bytes 0x08 to 0x2f
        partial_mask = ((1 << 0x28) - 1) << 0x08
        partial = env.beats_for(base, 0, 6, BURST_INCR, strobes=lambda beat, lanes: partial_mask)
        accepted = len(env.ref.writes)
        first = env.raw_write(1, base, 0, 6, BURST_INCR, partial)
        await env.until(lambda: len(env.ref.writes) > accepted and env.ref.writes[accepted].complete)
        expect(not env.ref.writes[accepted].lines[0].committed,
               "the partial write committed before the WRAP burst was sent")

        # 16-byte beats from 0x30 in a 128-byte window: lines 0, 1 and 0 again
        start_addr = base + 0x30
        wrap = env.beats_for(start_addr, 7, 4, BURST_WRAP,
                             strobes=lambda beat, lanes: (env.rng.getrandbits(64) & lanes) | (lanes & -lanes))
        second = env.raw_write(2, start_addr, 7, 4, BURST_WRAP, wrap)
        for done in (first, second):
            resp = await done.wait()
            expect(resp == RESP_OKAY, f"round {index}: write answered {resp}")
        await env.drain()

        # Expected line 0, folded in acceptance order over the initial memory
        image = env.home.history.initial(line)
        for beat_data, strobes in partial:
            bits = mask_bits(strobes)
            image = (image & ~bits) | (beat_data & bits)
        for beat, (beat_data, strobes) in enumerate(wrap):
            beat_addr = base + (0x30 + beat * 16) % 128
            if beat_addr // LINE_BYTES == line:
                bits = mask_bits(strobes)
                image = (image & ~bits) | (beat_data & bits)

        cycles = commits_to(env, line)
        expect(len(cycles) == 3, f"round {index}: line 0 committed {len(cycles)} times, expected 3")
        expect(len(commits_to(env, line + 1)) == 1, f"round {index}: line 1 did not commit once")
        got = await read_line(env, base, 3)
        expect(got == line_bytes(image), f"round {index}: line 0 holds other bytes than the two "
                                         f"writes give in acceptance order")
    await env.finish()


# ============================================================================
# Dirty phantom line under a cancelled full-line grant
# ============================================================================

@cocotb.test()
async def test_phantom_dirty_cancelled_grant(dut):
    region = BASE + 0x60 * PAGE
    head = region // LINE_BYTES
    target = head + 4
    home = HomeConfig(grant_latency=(10, 20), read_latency=(10, 20), slow_lines={head: 500},
                      cancel_snoop_lines={target}, starve={"reqr"}, starve_until=300)
    env = await start(dut, home=home, max_cycles=20_000)
    dirty = env.rng.getrandbits(8 * LINE_BYTES)
    env.home.line(target).phantom = dirty
    expect(dirty != env.home.history.initial(target), "phantom data equals memory")

    # The read is stamped before both writes, and its READ waits for REQ.R credits
    read = env.read_nowait(target * LINE_BYTES, LINE_BYTES, arid=2)
    await env.until(lambda: env.ref.reads)
    env.write_nowait(head * LINE_BYTES, env.rng.randbytes(LINE_BYTES), awid=1)
    written = env.rng.randbytes(LINE_BYTES)
    write = env.write_nowait(target * LINE_BYTES, written, awid=1)

    await read.wait()
    result = read.data
    expect(int(result.resp) == RESP_OKAY, f"read answered {int(result.resp)}")
    got = bytes(result.data)
    expect(got != line_bytes(env.home.history.initial(target)),
           "the read returned stale memory, the phantom's dirty data was lost")
    expect(got == line_bytes(dirty), "the read returned neither the phantom's data nor memory")
    expect(env.home.stats["cancels"] >= 1, "no grant was cancelled by a snoop")
    reads = [cycle for cycle, addr, _, _ in env.home.read_log if addr == target]
    grants = [cycle for cycle, addr, _ in env.home.grant_log if addr == target]
    expect(grants and reads and grants[0] < reads[0], "the READ reached the home before the first grant")
    expect(not commits_to(env, target), "the write committed before the read was answered")

    await write.wait()
    got = await read_line(env, target * LINE_BYTES, 3)
    expect(got == written, "the later read did not return the write")
    expect(len(commits_to(env, target)) == 1, "the write did not commit exactly once")
    await env.finish()


# ============================================================================
# Read racing the COMMIT of its own line
# ============================================================================

@cocotb.test()
async def test_read_same_line_races_commit(dut):
    home = HomeConfig(grant_latency=(10, 20), read_latency=(5, 10), dato_delay=30)
    env = await start(dut, home=home, max_cycles=40_000)
    region = BASE + 0x70 * PAGE
    raced = 0
    for index in range(8):
        addr = region + index * 2 * LINE_BYTES
        line = addr // LINE_BYTES
        size = LINE_BYTES if index % 2 else 24
        data = env.rng.randbytes(size)
        accepted = len(env.ref.writes)
        write = env.write_nowait(addr, data, awid=1)
        await env.until(lambda: len(env.ref.writes) > accepted)
        got = await read_line(env, addr, 2)
        expect(got[:size] == data, f"read {index} did not include the strict write before it")
        commit = commits_to(env, line)
        arrivals = [(cycle, state) for cycle, read_addr, _, state in env.home.read_log if read_addr == line]
        expect(commit and arrivals, f"round {index}: no commit or no READ seen at the home")
        if arrivals[-1][0] < commit[0] and arrivals[-1][1] == "granted":
            raced += 1
        await write.wait()
    expect(raced >= 4, f"the READ overtook the delayed COMMIT in only {raced} of 8 rounds")
    await env.finish()


# ============================================================================
# Model counterexamples
# ============================================================================

@cocotb.test()
async def test_lookup_hit_ends_in_second_cycle(dut):
    home = HomeConfig(same_cycle_snoop_rate=1.0)
    env = await start(dut, writer="raw", home=home, max_cycles=40_000)
    region = BASE + 0x80 * PAGE
    rounds = 0

    # Sweep grant and COMP latency so the first line's COMP meets the third line's lookup
    for grant in range(0, 7):
        for comp in range(0, 4):
            env.home.cfg.grant_latency = (grant, grant)
            env.home.cfg.comp_latency = (comp, comp)
            first = region + rounds * 4 * LINE_BYTES
            other = first + LINE_BYTES
            pending = []
            for awid, addr in ((1, first), (2, other), (3, first)):
                body = env.beats_for(addr, 0, 6, BURST_INCR)
                pending.append(env.raw_write(awid, addr, 0, 6, BURST_INCR, body))
            for done in pending:
                resp = await done.wait()
                expect(resp == RESP_OKAY, f"grant {grant}, COMP {comp}: write answered {resp}")
            line = first // LINE_BYTES
            expect(len(commits_to(env, line)) == 2,
                   f"grant {grant}, COMP {comp}: line X committed {len(commits_to(env, line))} times")
            expect(len(commits_to(env, line + 1)) == 1, f"grant {grant}, COMP {comp}: line Y did not commit once")
            rounds += 1
    expect(env.home.stats["snoops"] >= rounds, "grants were not snooped in their own cycle")
    await env.finish()


@cocotb.test()
async def test_rerequest_overtakes_cancelled(dut):
    region = BASE + 0x90 * PAGE
    first = region // LINE_BYTES
    second = first + 1
    release = 300
    home = HomeConfig(grant_latency=(10, 10), slow_lines={first: 500}, cancel_snoop_lines={second},
                      starve={"rsps"}, starve_until=release)
    env = await start(dut, home=home, max_cycles=20_000)

    data = [env.rng.randbytes(LINE_BYTES) for _ in range(2)]
    writes = [env.write_nowait(region + index * LINE_BYTES, data[index], awid=index)
              for index in range(2)]
    for event in writes:
        await event.wait()
    await env.drain()

    # The home model fails a request that finds the line still granted
    stats = env.home.stats
    expect(stats["cancels"] >= 1, "the snoop of line 1 cancelled nothing")
    expect(stats["held"] >= 1, "the re-request did not reach the home before CANCELLED")
    grants = [cycle for cycle, addr, _ in env.home.grant_log if addr == second]
    expect(len(grants) >= 2 and grants[1] > release,
           f"line 1 grants at cycles {grants}, the second must follow CANCELLED after cycle {release}")
    expect(commits_to(env, first)[0] < commits_to(env, second)[0], "line 1 committed before line 0")
    for index in range(2):
        got = await read_line(env, region + index * LINE_BYTES, 3)
        expect(got == data[index], f"line {index} read back other data")
    await env.finish()


@cocotb.test()
async def test_two_commits_queued_on_dato(dut):
    region = BASE + 0xA0 * PAGE
    lines = {region // LINE_BYTES, region // LINE_BYTES + 1}
    home = HomeConfig(grant_latency=(10, 10), batch_lines=lines, dato_delay=12)
    env = await start(dut, home=home, max_cycles=20_000)

    # Line 1 first, then line 0, granted in one cycle
    data = [env.rng.randbytes(LINE_BYTES) for _ in range(2)]
    writes = [env.write_nowait(region + LINE_BYTES, data[1], awid=1),
              env.write_nowait(region, data[0], awid=2)]
    for event in writes:
        await event.wait()
    await env.drain()

    log = [(arrival, taken, addr) for arrival, taken, addr in env.home.dato_log if addr in lines]
    expect(len(log) == 2, f"{len(log)} commits seen, expected 2")
    expect(log[1][0] < log[0][1], "the second COMMIT was not on DAT.O before the home took the first")
    expect([addr for _, _, addr in log] == [region // LINE_BYTES + 1, region // LINE_BYTES],
           "line 0 became visible before line 1")
    for index in range(2):
        got = await read_line(env, region + index * LINE_BYTES, 3)
        expect(got == data[index], f"line {index} read back other data")
    await env.finish()
