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
