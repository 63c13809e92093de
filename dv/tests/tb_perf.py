# ============================================================================
# tb_perf.py : throughput targets of the bridge
# ============================================================================

import os
from pathlib import Path

import cocotb

from env import Env
from home import HomeConfig
from refmodel import LINE_BYTES

BASE = 0x0001_0000_0000
PAGE = 0x1000
LINES = 20_480
BURSTS = LINES * LINE_BYTES // PAGE

# Targets, lines per cycle
WRITE_TARGET = 0.90
READ_TARGET = 0.85


def report(name, figure, target, detail):
    verdict = "PASS" if figure >= target else "FAIL"
    text = (f"{name}: {figure:.3f} lines per cycle, target {target:.2f}, {verdict}\n"
            f"{name}: {detail}\n")
    folder = Path(os.environ.get("AGL_RESULTS_DIR", ".")) / "perf"
    folder.mkdir(parents=True, exist_ok=True)
    (folder / f"{name}.txt").write_text(text)
    return verdict == "PASS", text


@cocotb.test()
async def test_write_throughput(dut):
    home = HomeConfig(grant_latency=(80, 80), comp_latency=(80, 80))
    env = Env(dut, seed=cocotb.RANDOM_SEED, home=home, max_cycles=250_000)
    await env.start()

    # Strict full-line writes on one ID, 4 KiB bursts
    events = [env.write_nowait(BASE + index * PAGE, env.rng.randbytes(PAGE), awid=0, user=0)
              for index in range(BURSTS)]
    for event in events:
        await event.wait()
    await env.finish(limit=50_000)

    stats = env.home.stats
    window = stats["last_commit"] - env.first_w + 1
    figure = stats["commits"] / window
    ok, text = report("test_write_throughput", figure, WRITE_TARGET,
                      f"{stats['commits']} lines committed in {window} cycles from the first W beat, "
                      f"80-cycle grants, no snoops")
    env.log.info(text)
    if stats["commits"] < LINES:
        raise AssertionError(f"only {stats['commits']} of {LINES} lines committed")
    if not ok:
        raise AssertionError(text)


@cocotb.test()
async def test_read_throughput(dut):
    home = HomeConfig(read_latency=(100, 100))
    env = Env(dut, seed=cocotb.RANDOM_SEED, home=home, max_cycles=250_000)
    await env.start()

    # 4 KiB reads spread over 16 IDs
    events = [env.read_nowait(BASE + index * PAGE, PAGE, arid=index % 16)
              for index in range(BURSTS)]
    for event in events:
        await event.wait()
    await env.finish(limit=50_000)

    window = env.last_r - env.first_ar + 1
    figure = env.r_beats / window
    ok, text = report("test_read_throughput", figure, READ_TARGET,
                      f"{env.r_beats} lines returned in {window} cycles from the first AR, "
                      f"16 IDs, 100-cycle data latency")
    env.log.info(text)
    if env.r_beats < LINES:
        raise AssertionError(f"only {env.r_beats} of {LINES} lines returned")
    if not ok:
        raise AssertionError(text)


# ============================================================================
# Mixed traffic
# ============================================================================

MIX_TARGET = 1.2
SNOOP_LIMIT = 24
SNOOP_SHARE = 0.05

# A snoop finds no grant once the line has committed, so a little more is offered
SNOOP_OFFERED = 0.07
MIX_IDS = 16


async def mix_run(dut, name, single, comp_latency=80):
    home = HomeConfig(grant_latency=(80, 80), comp_latency=(comp_latency, comp_latency),
                      read_latency=(100, 100),
                      grant_snoop_fraction=SNOOP_OFFERED, grant_snoop_delay=(0, 1),
                      snoop_bound=SNOOP_LIMIT, enforce_snoop_bound=True)
    env = Env(dut, seed=cocotb.RANDOM_SEED, home=home, max_cycles=250_000)
    await env.start()
    rng = env.rng

    # Half the lines written, half read, in separate regions
    write_base = BASE
    read_base = BASE + 0x1000_0000
    events = []
    written = 0
    read = 0
    index = 0
    while written + read < LINES:
        lines = 1 if single else rng.randint(1, 64)
        if index % 2 == 0:
            events.append(env.write_nowait(write_base, rng.randbytes(lines * LINE_BYTES),
                                           awid=(index // 2) % MIX_IDS, user=0))
            write_base += PAGE
            written += lines
        else:
            events.append(env.read_nowait(read_base, lines * LINE_BYTES, arid=(index // 2) % MIX_IDS))
            read_base += PAGE
            read += lines
        index += 1
    for event in events:
        await event.wait()
    await env.finish(limit=50_000)

    stats = env.home.stats
    start = min(env.first_w, env.first_ar)
    end = max(stats["last_commit"], env.last_r)
    window = end - start + 1
    total = stats["commits"] + env.r_beats
    figure = total / window
    snoop_ok = stats["snoop_max"] <= SNOOP_LIMIT
    ok, text = report(name, figure, MIX_TARGET,
                      f"{stats['commits']} lines committed and {env.r_beats} returned in {window} cycles, "
                      f"{'single-line' if single else '1 to 64 line'} transfers, {comp_latency}-cycle COMP, "
                      f"{stats['snoops']} snoops "
                      f"of {stats['grants']} grants, longest snoop {stats['snoop_max']} cycles "
                      f"(limit {SNOOP_LIMIT}, {'PASS' if snoop_ok else 'FAIL'})")
    env.log.info(text)
    if total < LINES:
        raise AssertionError(f"only {total} of {LINES} lines moved")
    share = stats["snoops"] / max(stats["grants"], 1)
    if share < SNOOP_SHARE:
        raise AssertionError(f"only {share:.3f} of granted lines were snooped, the target needs {SNOOP_SHARE}")
    if not (ok and snoop_ok):
        raise AssertionError(text)


@cocotb.test()
async def test_mix_throughput_bursts(dut):
    await mix_run(dut, "test_mix_throughput_bursts", single=False)


@cocotb.test()
async def test_mix_throughput_single(dut):
    await mix_run(dut, "test_mix_throughput_single", single=True)
