# ============================================================================
# tb_phantom.py : phantom agent copies around bridge grants
# ============================================================================

import cocotb

from env import Env
from home import HomeConfig, SNP_CANCELLED
from refmodel import LINE_BYTES, RESP_OKAY, mask_bits

BASE = 0x0000_7000_0000
PAGE = 0x1000

# Grant delays that keep each phase apart
HELD_GRANT = 200
YOUNGER_GRANT = 100
OLDER_GRANT = 400


async def start_env(dut, home):
    env = Env(dut, seed=cocotb.RANDOM_SEED, home=home, max_cycles=20_000)
    await env.start()
    return env


def expect(condition, message):
    if not condition:
        raise AssertionError(message)


def line_bytes(value):
    return value.to_bytes(LINE_BYTES, "little")


def expected_image(env, line_addr):
    """Line value from the home's initial memory and the model's accepted writes."""
    image = env.home.history.initial(line_addr)
    for line in env.ref.lines:
        if line.addr == line_addr and not line.empty:
            bits = mask_bits(line.mask)
            image = (image & ~bits) | (line.data & bits)
    return image


def line_events(env, line_addr):
    return [(action, who) for _, addr, action, who in env.home.phantom_log if addr == line_addr]


def check_grants_find_no_copy(env, line_addr):
    """Replay the home's log of one line, every grant must find no phantom copy."""
    holders = set()
    grants = 0
    for cycle, addr, action, who in env.home.phantom_log:
        if addr != line_addr:
            continue
        if action == "read":
            holders.add(who)
        elif action == "invalidate":
            holders.discard(who)
        elif action == "grant":
            expect(not holders, f"cycle {cycle}: grant of line 0x{addr:x} while {sorted(holders)} hold copies")
            grants += 1
    return grants


async def phantom_read(env, line_addr, agent):
    read = env.home.phantom_read(line_addr, agent)
    await env.until(lambda: read.image is not None, limit=2_000)
    return read


async def read_line(env, addr, arid):
    result = await env.axi_read.read(addr, LINE_BYTES, arid=arid)
    expect(int(result.resp) == RESP_OKAY, f"read of 0x{addr:x} answered {int(result.resp)}")
    return bytes(result.data)


async def requested(env, line_addr):
    await env.until(lambda: any(addr == line_addr for _, addr, *_ in env.home.request_log))


async def check_after_commit(env, line_addr, written, agents, arid):
    """Each phantom agent and an AXI read see the model's value of the line."""
    expected = expected_image(env, line_addr)
    expect(line_bytes(expected) == written, f"model value of line 0x{line_addr:x} is not the data written")
    for agent in agents:
        read = await phantom_read(env, line_addr, agent)
        expect(not read.hit, f"phantom agent {agent} still held a copy of line 0x{line_addr:x}")
        expect(read.image == expected, f"phantom agent {agent} read line 0x{line_addr:x} without the write")
    got = await read_line(env, line_addr * LINE_BYTES, arid)
    expect(got == written, f"AXI read of line 0x{line_addr:x} returned other data")


# ============================================================================
# Shared copies invalidated by a grant
# ============================================================================

@cocotb.test()
async def test_grant_with_phantom_shared_copy(dut):
    first = BASE // LINE_BYTES
    younger = (BASE + PAGE) // LINE_BYTES
    older = younger + 1
    home = HomeConfig(grant_latency=(10, 20), read_latency=(10, 20),
                      slow_lines={first: HELD_GRANT, younger: YOUNGER_GRANT, older: OLDER_GRANT},
                      cancel_snoop_lines={younger})
    env = await start_env(dut, home)

    # One copy taken before the request, one while the grant is held
    initial = env.home.history.initial(first)
    read = await phantom_read(env, first, "P")
    expect(read.image == initial and not read.hit, "phantom P did not read the home's line")
    written = env.rng.randbytes(LINE_BYTES)
    expect(written != line_bytes(initial), "the write data equals memory")
    write = cocotb.start_soon(env.write(first * LINE_BYTES, written, awid=1))
    await requested(env, first)
    read = await phantom_read(env, first, "Q")
    expect(read.image == initial, "phantom Q did not read the home's line")
    expect(env.home.line(first).grant.state == "requested", "the grant left before phantom Q read the line")

    resp = await write
    expect(resp == RESP_OKAY, f"write answered {resp}")
    await check_after_commit(env, first, written, ("P", "Q"), arid=2)
    events = line_events(env, first)
    env.log.info("line 0x%x at the home: %s", first, events)
    expect(events[:5] == [("read", "P"), ("read", "Q"), ("invalidate", "P"), ("invalidate", "Q"),
                          ("grant", events[4][1])],
           f"line 0x{first:x} saw {events[:5]} at the home, expected both copies invalidated before the grant")
    expect(check_grants_find_no_copy(env, first) == 1, "line 0 was not granted exactly once")

    # A second strict write ahead of it, and the granted line snooped and cancelled
    read = await phantom_read(env, younger, "P")
    expect(read.image == env.home.history.initial(younger), "phantom P did not read the home's line")
    data = [env.rng.randbytes(LINE_BYTES) for _ in range(2)]
    writes = [cocotb.start_soon(env.write(older * LINE_BYTES, data[1], awid=1)),
              cocotb.start_soon(env.write(younger * LINE_BYTES, data[0], awid=2))]
    await env.until(lambda: any(addr == younger and status == SNP_CANCELLED
                                for _, addr, status, _ in env.home.response_log))
    read = await phantom_read(env, younger, "Q")
    expect(read.image == env.home.history.initial(younger), "phantom Q read a line no write has reached")
    expect(env.home.line(younger).grant is None or env.home.line(younger).grant.state == "requested",
           "the line was granted again before phantom Q read it")

    for write in writes:
        resp = await write
        expect(resp == RESP_OKAY, f"write answered {resp}")
    await check_after_commit(env, younger, data[0], ("P", "Q"), arid=3)
    await check_after_commit(env, older, data[1], (), arid=3)
    events = line_events(env, younger)
    env.log.info("line 0x%x at the home: %s", younger, events)
    order = [action for action, _ in events]
    expect(order[:6] == ["read", "invalidate", "grant", "read", "invalidate", "grant"],
           f"line 0x{younger:x} saw {events[:6]} at the home, expected a copy taken and invalidated "
           "before each grant")
    expect(check_grants_find_no_copy(env, younger) == 2, "the snooped line was not granted twice")
    await env.finish()
