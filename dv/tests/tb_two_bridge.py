# ============================================================================
# tb_two_bridge.py : two bridges sharing one home and memory
# ============================================================================

import random
import warnings

import cocotb
from cocotb.triggers import Combine

from env2 import TwoBridgeEnv
from home import SNP_CANCELLED, HomeConfig
from refmodel import LINE_BYTES, RESP_OKAY, RESP_SLVERR
from regs import HDR

BASE = 0x0000_7000_0000
PAGE = 0x1000
CONTAIN_CLEAR = HDR["CTRL_CONTAIN_CLEAR_MASK"]
CONTAIN_OPEN = HDR["STATUS_CONTAIN_OPEN_MASK"]


async def start(dut, **kwargs):
    env = TwoBridgeEnv(dut, seed=cocotb.RANDOM_SEED, **kwargs)
    await env.start()
    await env.wait_cycles(20)
    return env


def expect(condition, message):
    if not condition:
        raise AssertionError(message)


def resp_of(event):
    with warnings.catch_warnings():
        warnings.simplefilter("ignore", DeprecationWarning)
        return int(event.data.resp)


async def done(env, event, limit, what):
    await env.until(event.is_set, limit, what)
    return resp_of(event)


def commits(env, link, line):
    return [cycle for cycle, index, addr, _ in env.home.commit_log
            if index == link and addr == line]


async def read_line(side, addr, arid=7):
    result = await side.axi_read.read(addr, LINE_BYTES, arid=arid)
    expect(int(result.resp) == RESP_OKAY, f"bridge {side.name}: read of 0x{addr:x} answered "
                                          f"{int(result.resp)}")
    return bytes(result.data)


# ============================================================================
# Model counterexamples
# ============================================================================

@cocotb.test()
async def test_snoop_drops_queued_cancel(dut):
    home = HomeConfig(grant_latency=(5, 10), read_latency=(5, 10), comp_latency=(5, 10))
    env = await start(dut, home=home, faults=True, depth={0: {"reqw": 1}}, max_cycles=20_000)
    a, b = env.a, env.b
    shared = env.home
    timed_addr = BASE
    other_addr = BASE + PAGE
    timed_line = timed_addr // LINE_BYTES

    # Bridge A holds its only REQ.W credit, and gets no more once it is spent
    await env.until(lambda: a.link.given["reqw"] == 1, 200, "initial REQ.W credit of bridge A")
    a.link.starve = {"reqw"}
    a.link.starve_until = 1 << 40

    # The write to line 0 times out while the home holds its grant
    await a.write_reg("TIMEOUT", 31)
    shared.inject(a.link, timed_line, "hold")
    a.ref.plan_write(timed_addr, RESP_SLVERR, commit=False)
    timed = a.write_nowait(timed_addr, env.rng.randbytes(LINE_BYTES), awid=1)
    expect(await done(env, timed, 1_000, "timeout of the held write") == RESP_SLVERR,
           "the timed-out write is not SLVERR")
    expect(a.link.given["reqw"] == 0, "bridge A still holds a REQ.W credit")
    status = await a.read_reg("STATUS")
    expect(status & CONTAIN_OPEN, "the timeout did not open containment")
    await a.write_reg("CTRL", CONTAIN_CLEAR)
    await a.write_reg("TIMEOUT", 0)

    # A younger request waits for a REQ.W credit, so the CANCEL queues behind it
    received = a.link.received["reqw"]
    younger_data = env.rng.randbytes(LINE_BYTES)
    younger = a.write_nowait(other_addr, younger_data, awid=2)
    await env.wait_cycles(40)
    expect(a.link.received["reqw"] == received, "bridge A sent on REQ.W without a credit")

    # Late grant, then the other bridge asks for the line
    shared.release()
    await env.until(lambda: shared.granted_to(timed_line) is a.link, 100, "late grant to bridge A")
    await env.wait_cycles(30)
    peer_data = env.rng.randbytes(LINE_BYTES)
    peer = b.write_nowait(timed_addr, peer_data, awid=3)

    def answers():
        return [(status, reason) for _, index, addr, status, reason in shared.response_log
                if index == 0 and addr == timed_line]

    await env.until(lambda: answers(), 300, "snoop answer of bridge A for line 0")
    await env.wait_cycles(30)
    a.link.starve_until = 0
    expect(await done(env, younger, 2_000, "younger write of bridge A") == RESP_OKAY,
           "the younger write of bridge A failed")
    expect(await done(env, peer, 2_000, "write of bridge B") == RESP_OKAY,
           "the write of bridge B to line 0 failed")
    await env.wait_cycles(100)

    seen = answers()
    cancels = [entry for entry in shared.cancel_log if entry[1] == 0 and entry[2] == timed_line]
    expect(len(seen) == 1 and seen[0] == (SNP_CANCELLED, "peer"),
           f"bridge A answered the snoop of line 0 with {seen}, expected one CANCELLED")
    expect(not cancels, f"bridge A sent {len(cancels)} CANCEL for line 0 after CANCELLED, "
                        "so the grant was released twice")
    expect(len(commits(env, 1, timed_line)) == 1, "bridge B did not commit line 0 once")
    expect(not commits(env, 0, timed_line), "the timed-out write of bridge A was committed")

    # The record has ended, so bridge A writes the line again
    a.ref.drop(timed_line, "CANCELLED", env.cycle)
    again = env.rng.randbytes(LINE_BYTES)
    expect(await done(env, a.write_nowait(timed_addr, again, awid=1), 2_000, "same-line write")
           == RESP_OKAY, "same-line write of bridge A after CANCELLED")
    expect(await read_line(b, timed_addr) == again, "line 0 does not hold the last write")
    expect(await read_line(b, other_addr) == younger_data, "line 1 does not hold bridge A's write")
    await env.finish()


@cocotb.test()
async def test_contained_retry_ends_record(dut):
    home = HomeConfig(grant_latency=(5, 10), read_latency=(5, 10), comp_latency=(5, 10),
                      retry_latency=(2, 4), grant_resources=2)
    env = await start(dut, home=home, faults=True, max_cycles=20_000)
    a, b = env.a, env.b
    shared = env.home
    shared.error_delay = (40, 40)
    other = [BASE + 0x10 * PAGE + index * LINE_BYTES for index in range(2)]
    failed_addr = BASE + 0x20 * PAGE
    retried_addr = failed_addr + LINE_BYTES
    retried_line = retried_addr // LINE_BYTES

    # Bridge B holds both grant resources with grants the home withholds
    for addr in other:
        shared.inject(b.link, addr // LINE_BYTES, "hold")
    held = [b.write_nowait(addr, env.rng.randbytes(LINE_BYTES), awid=4) for addr in other]
    await env.until(lambda: len(shared.live_grants) == 2, 200, "both resources held by bridge B")

    # The first write gets ERROR late, the second is retried for lack of a resource
    shared.inject(a.link, failed_addr // LINE_BYTES, "error")
    a.ref.plan_write(failed_addr, RESP_SLVERR, commit=False)
    a.ref.plan_write(retried_addr, RESP_SLVERR, commit=False)
    failing = a.write_nowait(failed_addr, env.rng.randbytes(LINE_BYTES), awid=1)
    retried = a.write_nowait(retried_addr, env.rng.randbytes(LINE_BYTES), awid=2)
    expect(await done(env, failing, 500, "ERROR of the first write") == RESP_SLVERR,
           "the first write is not SLVERR")
    retries = [entry for entry in shared.retry_log if entry[1] == 0 and entry[2] == retried_line]
    expect(len(retries) == 1 and retries[0][4] == "resource",
           f"the second write was not retried once for lack of a resource: {retries}")
    expect(a.link in shared.owed_queue, "the credit grant of the retried write was already sent")
    await env.wait_cycles(50)
    early = retried.is_set()

    # Bridge B's grants go out, and a resource comes back for the credit grant
    shared.release()
    for event in held:
        expect(await done(env, event, 2_000, "writes of bridge B") == RESP_OKAY,
               "a write of bridge B failed")
    expect(await done(env, retried, 2_000, "containment of the retried write") == RESP_SLVERR,
           "the retried write in the window is not SLVERR")

    def settled():
        return a.link.crd_returns or any(entry[1] == 0 and entry[2] == retried_line
                                         for entry in shared.cancel_log)

    await env.until(settled, 2_000, "CRD_RETURN or a cancelled reissue of the contained line")
    await env.wait_cycles(50)

    # The credit grant is returned, or spent on a reissue whose grant is cancelled
    requests = [credited for _, index, addr, _, credited in shared.request_log
                if index == 0 and addr == retried_line]
    cancels = [entry for entry in shared.cancel_log if entry[1] == 0 and entry[2] == retried_line]
    returned = requests == [0] and a.link.crd_returns == 1 and not cancels
    reissued = requests == [0, 1] and a.link.crd_returns == 0 and len(cancels) == 1
    expect(returned or reissued, f"contained retried line: requests {requests}, "
                                 f"{a.link.crd_returns} CRD_RETURN, {len(cancels)} CANCEL")
    env.log.info("contained retried line answered B %s its credit grant, and %s", "before" if early
                 else "after", "returned the credit grant" if returned
                 else "spent it on a reissue whose grant it cancelled")
    expect(not commits(env, 0, retried_line), "the contained line was committed")

    # Its record has ended, so both lines take new writes after the clear
    await a.write_reg("CTRL", CONTAIN_CLEAR)
    if returned:
        a.ref.drop(retried_line, "containment", env.cycle)
    data = [env.rng.randbytes(LINE_BYTES) for _ in range(2)]
    for addr, body in zip((failed_addr, retried_addr), data):
        expect(await done(env, a.write_nowait(addr, body, awid=3), 2_000, "write after the clear")
               == RESP_OKAY, f"write of 0x{addr:x} after the clear")
    for addr, body in zip((failed_addr, retried_addr), data):
        expect(await read_line(b, addr) == body, f"line 0x{addr:x} does not hold the new write")
    await env.finish()


@cocotb.test()
async def test_both_heads_retried_resources_held(dut):
    home = HomeConfig(grant_latency=(10, 10), read_latency=(5, 10), comp_latency=(5, 10),
                      retry_latency=(30, 30), grant_resources=2)
    env = await start(dut, home=home, max_cycles=40_000)
    a, b = env.a, env.b
    shared = env.home
    sides = (a, b)

    # Both heads on line 0, then heads on each other's younger lines
    region = BASE + 0x40 * PAGE
    line = [region // LINE_BYTES + index for index in range(3)]
    rounds = (("one head line", ((line[0], line[1]), (line[0], line[2]))),
              ("crossed lines", ((line[0], line[1]), (line[1], line[0]))))

    for title, plan in rounds:
        first_log = {name: len(getattr(shared, name))
                     for name in ("retry_log", "grant_log", "request_log", "commit_log", "snoop_log")}
        reclaims = shared.stats["reclaims"]
        data = {}
        events = []
        for side, (head, younger) in zip(sides, plan):
            shared.inject(side.link, head, "retry")
        for side, (head, younger) in zip(sides, plan):
            for order, target in enumerate((head, younger)):
                data[side.index, target] = env.rng.randbytes(LINE_BYTES)
                events.append(side.write_nowait(target * LINE_BYTES, data[side.index, target],
                                                awid=order + 2 * side.index))
        for event in events:
            expect(await done(env, event, 5_000, f"{title}: writes") == RESP_OKAY,
                   f"{title}: a write failed")
        await env.drain()

        retries = shared.retry_log[first_log["retry_log"]:]
        grants = shared.grant_log[first_log["grant_log"]:]
        requests = shared.request_log[first_log["request_log"]:]
        log = shared.commit_log[first_log["commit_log"]:]
        for side, (head, younger) in zip(sides, plan):
            index = side.index
            retried = [cycle for cycle, link, addr, _, why in retries
                       if link == index and addr == head and why == "injected"]
            expect(len(retried) == 1, f"{title}: head of bridge {side.name} was not retried")
            credited = [cycle for cycle, link, addr, _, flag in requests
                        if link == index and addr == head and flag]
            expect(credited, f"{title}: head of bridge {side.name} was never reissued credited")
            granted = [cycle for cycle, link, addr, _ in grants if link == index and addr == younger]
            expect(granted and granted[0] < retried[0] + 30,
                   f"{title}: younger line of bridge {side.name} was not granted before the RETRY left")
            order = [addr for _, link, addr, _ in log if link == index]
            expect(order == [head, younger], f"{title}: bridge {side.name} committed lines "
                                             f"{[hex(addr) for addr in order]}, expected the head first")
        expect(shared.stats["reclaims"] > reclaims, f"{title}: the home never reclaimed a resource")
        snooped = [reason for _, _, _, reason in shared.snoop_log[first_log["snoop_log"]:]]
        env.log.info("%s: snoops %s", title, snooped)

        # Each line holds the data of the bridge that committed it last
        for target in sorted({addr for _, addr in data}):
            last = [link for _, link, addr, _ in log if addr == target][-1]
            got = await read_line(a, target * LINE_BYTES)
            expect(got == data[last, target], f"{title}: line 0x{target:x} does not hold the last "
                                              "commit's data")
    await env.finish()


# ============================================================================
# Random traffic
# ============================================================================

async def random_stream(env, side, lines, operations, window):
    rng = random.Random(env.seed * 31 + side.index)
    pending = []
    for _ in range(operations):
        pending = [event for event in pending if not event.is_set()]
        while len(pending) >= window:
            await pending[0].wait()
            pending = [event for event in pending if not event.is_set()]
        choice = rng.random()
        awid = rng.randrange(4)
        if choice < 0.4:
            # Strict data line, then a strict flag in another line
            data_line, flag_line = rng.sample(range(len(lines)), 2)
            pending.append(side.write_nowait(lines[data_line], rng.randbytes(LINE_BYTES), awid=awid))
            flag_offset = 8 * rng.randrange(8)
            pending.append(side.write_nowait(lines[flag_line] + flag_offset, rng.randbytes(8),
                                             awid=rng.randrange(4)))
        elif choice < 0.65:
            target = lines[rng.randrange(len(lines))]
            if rng.random() < 0.5:
                pending.append(side.write_nowait(target, rng.randbytes(LINE_BYTES), awid=awid,
                                                 relaxed=True))
            else:
                offset = rng.randrange(LINE_BYTES - 4)
                size = rng.randint(1, LINE_BYTES - offset)
                pending.append(side.write_nowait(target + offset, rng.randbytes(size), awid=awid,
                                                 relaxed=True))
        else:
            start_index = rng.randrange(len(lines))
            count = 2 if start_index + 1 < len(lines) and rng.random() < 0.3 else 1
            pending.append(side.read_nowait(lines[start_index], count * LINE_BYTES,
                                            arid=rng.randrange(4)))
        await env.wait_cycles(rng.randrange(12))
    for event in pending:
        await event.wait()


@cocotb.test()
async def test_two_bridge_random(dut):
    home = HomeConfig(grant_latency=(5, 40), read_latency=(5, 40), comp_latency=(5, 30),
                      retry_latency=(2, 6), retry_rate=0.05, same_cycle_snoop_rate=0.02,
                      grant_snoop_fraction=0.05, grant_snoop_delay=(0, 8), grant_resources=4,
                      snoop_bound=16, enforce_snoop_bound=True)
    env = await start(dut, home=home, max_cycles=200_000)
    for side in env.sides:
        side.backpressure(b_busy=0.2, r_busy=0.2)
    lines = [BASE + 0x80 * PAGE + index * LINE_BYTES for index in range(8)]
    streams = [cocotb.start_soon(random_stream(env, side, lines, 500, 12)) for side in env.sides]
    await Combine(*streams)
    await env.finish(limit=40_000)

    stats = env.home.stats
    for name in ("resource_retries", "random_retries", "reclaims", "peer_snoops", "phantom_snoops",
                 "read_snoops", "cancels"):
        expect(stats[name] > 0, f"the random run saw no {name.replace('_', ' ')}")
    for side in env.sides:
        committed = sum(1 for _, index, _, _ in env.home.commit_log if index == side.index)
        expect(committed > 100, f"bridge {side.name} committed only {committed} lines")
        expect(side.r_beats > 50, f"bridge {side.name} returned only {side.r_beats} R beats")
