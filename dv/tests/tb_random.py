# ============================================================================
# tb_random.py : random mixed traffic on fixed seeds
# ============================================================================

import cocotb

from env import Env
from home import HomeConfig
from refmodel import BURST_FIXED, BURST_INCR, BURST_WRAP

BASE = 0x0000_8000_0000
PAGE = 0x1000

TRANSACTIONS = 400
IDS = 6


def pick_burst(rng):
    """Address, AXLEN, AXSIZE and burst type of one legal request."""
    roll = rng.random()
    size = rng.choice((6, 6, 6, 5, 4, 3, 2, 1, 0))
    nbytes = 1 << size
    # A small pool of lines, so that writes chain and reads meet them
    page = BASE + rng.randrange(3) * PAGE
    if roll < 0.22:
        beats = rng.choice((2, 4, 8, 16))
        span = beats * nbytes
        window = page + rng.randrange(0, 512, 128) // span * span
        addr = window + rng.randrange(beats) * nbytes
        return addr, beats - 1, size, BURST_WRAP
    if roll < 0.25:
        return page + rng.randrange(0, 512, nbytes), rng.randrange(4), size, BURST_FIXED
    beats = rng.choice((1, 1, 2, 3, 4, 8, 16))
    addr = page + rng.randrange(0, 512)
    if rng.random() < 0.5:
        addr &= ~(nbytes - 1)
    # Stay inside the 4 KiB page
    while (addr & ~(nbytes - 1)) + beats * nbytes > page + PAGE:
        beats -= 1
    return addr, max(beats, 1) - 1, size, BURST_INCR


def pick_strobes(rng):
    roll = rng.random()
    if roll < 0.6:
        return lambda index, lanes: lanes
    if roll < 0.9:
        return lambda index, lanes: rng.getrandbits(64)
    return lambda index, lanes: 0 if rng.random() < 0.7 else lanes


def pool_lines():
    return [(BASE + page * PAGE) // 64 + index for page in range(3) for index in range(8)]


async def run_random(dut, home):
    env = Env(dut, seed=cocotb.RANDOM_SEED, home=home, writer="raw", max_cycles=150_000)
    await env.start()
    env.backpressure(b_busy=0.3, r_busy=0.3)
    rng = env.rng

    pending = []
    for _ in range(TRANSACTIONS):
        addr, length, size, burst = pick_burst(rng)
        ident = rng.randrange(IDS)
        if rng.random() < 0.6:
            beats = env.beats_for(addr, length, size, burst, strobes=pick_strobes(rng))
            user = int(rng.random() < 0.3)
            pending.append(env.raw_write(ident, addr, length, size, burst, beats, user=user))
        elif burst != BURST_FIXED:
            nbytes = 1 << size
            total = (length + 1) * nbytes - (addr & (nbytes - 1))
            pending.append(env.read_nowait(addr, total, arid=ident, burst=burst, size=size))
        if rng.random() < 0.2:
            await env.wait_cycles(rng.randrange(1, 40))

    for item in pending:
        await item.wait()
    await env.finish(limit=40_000)
    env.log.info("%d writes, %d reads, %d lines",
                 len(env.ref.writes), len(env.ref.reads), len(env.ref.lines))
    if len(env.ref.lines) < 200:
        raise AssertionError(f"only {len(env.ref.lines)} lines reached the bridge")
    return env


@cocotb.test()
async def test_random_mixed(dut):
    home = HomeConfig(grant_latency=(2, 100), read_latency=(2, 100), comp_latency=(2, 60))
    await run_random(dut, home)


@cocotb.test()
async def test_phantom_dirty_lines_random(dut):
    home = HomeConfig(grant_latency=(2, 100), read_latency=(2, 100), comp_latency=(2, 60),
                      snoop_rate=0.05, same_cycle_snoop_rate=0.05, retry_rate=0.05,
                      phantom_rate=0.02, phantom_lines=pool_lines(), enforce_snoop_bound=True)
    env = await run_random(dut, home)
    stats = env.home.stats
    if not (stats["snoops"] and stats["retries"] and stats["cancels"]):
        raise AssertionError(f"snoops {stats['snoops']}, retries {stats['retries']} and "
                             f"cancels {stats['cancels']} must all occur")
