# ============================================================================
# tb_resources.py : random retries against a home with few grant resources
# ============================================================================

from collections import Counter

import cocotb

from env import NODE_ID, Env
from home import (REQ_CRD_RETURN, REQ_GRANT_FULL, REQ_GRANT_PART, RSPA_CRD_GRANT, RSPA_RETRY,
                  TAG_READ_BIT, HomeConfig, HomeNode)
from refmodel import BURST_INCR, LINE_BYTES
from regs import HDR

BASE = 0x0000_9000_0000
POOL_LINES = 48
IDS = 6
TRANSACTIONS = 300
LIMITS = (2, 4)
RETRY_LIMIT = 15

# Counts that every phase must produce. A CRD_RETURN needs a credit grant that finds no retried
# request, which this home never sends, so it is counted but not required.
REQUIRED = ("write_retries", "read_retries", "credit_grants", "credited_writes", "credited_reads",
            "reclaim_snoops")


def expect(condition, message):
    if not condition:
        raise AssertionError(message)


# ============================================================================
# Home with retry bookkeeping
# ============================================================================

class CountingHome(HomeNode):
    """Single-bridge home that counts retry traffic and checks its resource books."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.counts = Counter()
        self.asked = {}
        self.retried = Counter()
        self.line_retries = Counter()

    def _capture(self, link, lane):
        msg = super()._capture(link, lane)
        op, addr = msg.get("op"), msg.get("addr")
        if lane == "reqw" and op == REQ_CRD_RETURN:
            self.counts["credit_returns"] += 1
        elif lane == "reqw" and op in (REQ_GRANT_FULL, REQ_GRANT_PART):
            self._request("write", addr, msg)
        elif lane == "reqr":
            self._request("read", addr, msg)
        return msg

    def _request(self, kind, addr, msg):
        key = (kind, addr)
        self.asked[(kind, msg["tag"])] = addr
        if msg["credited"]:
            self.counts[f"credited_{kind}s"] += 1
            if not self.retried[key]:
                self.fail(f"credited {kind} request for line 0x{addr:x} with no retried request waiting")
            self.retried[key] -= 1
        elif kind == "write" and self.retried[key]:
            # The chain lets one record of a line ask at a time, and a retried one asks again
            # only on a credit grant
            self.fail(f"uncredited write request for line 0x{addr:x} while its retried request waits")

    def _put(self, lane, msg):
        if lane == "rspa":
            _, op, tag = msg
            if op == RSPA_CRD_GRANT:
                self.counts["credit_grants"] += 1
            elif op == RSPA_RETRY:
                kind = "read" if tag & TAG_READ_BIT else "write"
                self.counts[f"{kind}_retries"] += 1
                addr = self.asked[(kind, tag)]
                self.retried[(kind, addr)] += 1
                if kind == "write":
                    self.line_retries[id(self.ref.requester(addr))] += 1
        super()._put(lane, msg)

    def step(self, cycle, in_reset):
        super().step(cycle, in_reset)
        limit = self.cfg.grant_resources
        if limit and not in_reset:
            if self.reserved < 0:
                self.fail(f"{self.reserved} grant resources reserved")
            if len(self.live_grants) + self.reserved > limit:
                self.fail(f"{len(self.live_grants)} live grants and {self.reserved} reserved "
                          f"resources exceed the limit of {limit}")

    def snapshot(self):
        counts = Counter(self.counts)
        counts["reclaim_snoops"] = self.stats["reclaim_snoops"]
        counts["cancels"] = self.stats["cancels"]
        return counts


# ============================================================================
# Stimulus
# ============================================================================

def issue_write(env, rng, line):
    addr = BASE + line * LINE_BYTES
    user = int(rng.random() < 0.3)
    ident = rng.randrange(IDS)
    roll = rng.random()
    if roll < 0.5:
        length = rng.randrange(3)
        beats = env.beats_for(addr, length, 6, BURST_INCR)
        return env.raw_write(ident, addr, length, 6, BURST_INCR, beats, user=user)
    if roll < 0.75:
        beats = env.beats_for(addr, 0, 6, BURST_INCR, strobes=lambda index, lanes: rng.getrandbits(64))
        return env.raw_write(ident, addr, 0, 6, BURST_INCR, beats, user=user)

    # Narrow burst inside one line
    size = rng.choice((2, 3, 4, 5))
    count = LINE_BYTES >> size
    first = rng.randrange(count)
    length = rng.randrange(count - first)
    start = addr + (first << size)
    beats = env.beats_for(start, length, size, BURST_INCR)
    return env.raw_write(ident, start, length, size, BURST_INCR, beats, user=user)


async def traffic(env, rng):
    pending = []
    line = None
    for _ in range(TRANSACTIONS):
        if rng.random() < 0.65:
            # A few writes follow the last one on the same line
            if line is None or rng.random() >= 0.1:
                line = rng.randrange(POOL_LINES)
            pending.append(issue_write(env, rng, line))
        else:
            addr = BASE + rng.randrange(POOL_LINES) * LINE_BYTES
            lines = rng.choice((1, 1, 2))
            pending.append(env.read_nowait(addr, lines * LINE_BYTES, arid=rng.randrange(IDS)))
        if rng.random() < 0.15:
            await env.wait_cycles(rng.randrange(1, 30))
    for item in pending:
        await item.wait()


# ============================================================================
# Test
# ============================================================================

@cocotb.test()
async def test_resource_limit_random_retries(dut):
    config = HomeConfig(grant_latency=(2, 60), read_latency=(2, 60), comp_latency=(2, 40),
                        retry_latency=(2, 6), retry_rate=0.15, grant_resources=LIMITS[0])
    env = Env(dut, seed=cocotb.RANDOM_SEED, home=config, writer="raw", max_cycles=150_000)
    home = env.home = CountingHome(dut, env.ref, config, env.seed, NODE_ID, bool(env.merge_en), env.log)
    home.trace = env.trace
    await env.start()
    env.backpressure(b_busy=0.3, r_busy=0.3)

    # A reclaimed line asks again and can be retried again, so the limit is raised to its
    # largest value to keep such a line from failing
    await env.apb.write(HDR["RETRY_LIMIT_OFFSET"], RETRY_LIMIT)

    for limit in LIMITS:
        # Resources change only between phases, with nothing reserved or live
        home.cfg.grant_resources = limit
        before = home.snapshot()
        home.line_retries.clear()
        start = env.cycle
        await traffic(env, env.rng)
        await env.drain(limit=40_000)
        home.final_check()

        counts = home.snapshot() - before
        counts_text = ", ".join(f"{name} {counts[name]}" for name in
                                REQUIRED + ("credit_returns", "cancels"))
        env.log.info("limit %d: %d cycles, %s, most retries of one write line %d", limit,
                     env.cycle - start, counts_text, max(home.line_retries.values(), default=0))
        missing = [name for name in REQUIRED if not counts[name]]
        expect(not missing, f"limit {limit}: no {', '.join(missing)} in the run")

        # Every credit grant follows a retry and is spent once
        retries = counts["write_retries"] + counts["read_retries"]
        expect(counts["credit_grants"] == retries,
               f"limit {limit}: {counts['credit_grants']} credit grants for {retries} retries")
        spent = counts["credited_writes"] + counts["credited_reads"] + counts["credit_returns"]
        expect(spent == counts["credit_grants"],
               f"limit {limit}: {spent} reissues and returns for {counts['credit_grants']} credit grants")
        waiting = {key: count for key, count in home.retried.items() if count}
        expect(not waiting, f"limit {limit}: retried requests never reissued: {waiting}")

    await env.finish(limit=40_000)
    status = int.from_bytes(await env.apb.read(HDR["ERR_STATUS_OFFSET"]), "little")
    expect(status == 0, f"ERR_STATUS 0x{status:x} after the run, no error was expected")
