# ============================================================================
# tb_age.py : age hold across the quarters of the AW count
# ============================================================================

from collections import deque

import cocotb

from age_hold import QUARTER, RELEASE_CYCLES, AgeHoldModel, AgeHome
from env import NODE_ID, Env
from home import HomeConfig
from refmodel import FULL_MASK, LINE_BYTES, RESP_OKAY
from tb_control import check, line_of, offset

STREAM_WRITES = 40_000
STREAM_BASE = 0x0001_0000_0000
STREAM_IDS = 8
CASE_BASE = 0x0000_6800_0000
PAGE = 0x1000
OWN_ID = 0xF0
YOUNG_ID = 0xE0
READ_ID = 0x0F

# The AW that would open the third quarter waits for the requests of the first
HOLD_COUNT = 2 * QUARTER - 1

# The younger request of a case is accepted as close to the hold as the case allows
YOUNG_AGE = HOLD_COUNT
YOUNG_READ_COUNT = HOLD_COUNT - 64

# Cycles each step of a case is left to run while AW stays held, and cycles between messages
HELD_CYCLES = 500
SETTLE_CYCLES = 50

MAX_CYCLES = 150_000


# ============================================================================
# Stream and setup
# ============================================================================

class Stream:
    """The case's own writes first, then relaxed single-line writes back to back."""

    def __init__(self, rng):
        self.rng = rng
        self.own = deque()
        self.running = False
        self.offered = 0
        self.first_age = None
        self.alone = {}

    def write(self, awid, addr, relaxed):
        self.own.append((awid, addr, int(relaxed), self.rng.getrandbits(8 * LINE_BYTES), FULL_MASK))

    def start(self, accepted):
        self.first_age = accepted + 1
        self.running = True

    def line_of_age(self, age):
        return line_of(STREAM_BASE) + age - self.first_age

    def single(self, age, awid):
        """Give the write of this age an ID of its own, so that no B waits behind it."""
        self.alone[age - self.first_age] = awid

    def feed(self):
        if self.own:
            return self.own.popleft()
        if not self.running or self.offered >= STREAM_WRITES:
            return None
        position = self.offered
        self.offered += 1
        return (self.alone.get(position, position % STREAM_IDS), STREAM_BASE + position * LINE_BYTES, 1,
                self.rng.getrandbits(8 * LINE_BYTES), FULL_MASK)


class Case:
    def __init__(self, env, home, model, stream):
        self.env = env
        self.home = home
        self.model = model
        self.stream = stream
        self.own = 0

    async def write(self, addr, relaxed):
        self.own += 1
        self.stream.write(OWN_ID + self.own - 1, addr, relaxed)
        count = self.model.count + 1
        await self.env.until(lambda: self.model.count == count, 200)
        return self.model.request("write", line_of(addr))

    async def read(self, addr):
        reads = len(self.env.ref.reads)
        event = self.env.read_nowait(addr, LINE_BYTES, arid=READ_ID)
        await self.env.until(lambda: len(self.env.ref.reads) > reads, 200)
        return event, self.model.request("read", line_of(addr))

    def start_stream(self):
        self.stream.start(self.model.count)

    async def young_write_held(self):
        """Start the stream with its write of age 32,767 held at the home, up to the hold point."""
        self.start_stream()
        young_line = self.stream.line_of_age(YOUNG_AGE)
        self.stream.single(YOUNG_AGE, YOUNG_ID)
        self.home.hold_next.add(young_line)
        await self.hold_reached()
        young = self.model.request("write", young_line)
        check(young.age == YOUNG_AGE and self.home.holding(young_line), f"{young} not held at the home")
        return young, young_line

    async def hold_reached(self):
        await self.env.until(lambda: self.model.count == HOLD_COUNT, 3 * STREAM_WRITES)
        await self.env.wait_cycles(HELD_CYCLES)
        holds = self.model.holds
        check(holds and holds[-1].count == HOLD_COUNT and self.model.count == HOLD_COUNT,
              f"AW count {self.model.count} after {HELD_CYCLES} cycles at the hold point, holds {holds}")

    async def retried(self, request):
        await self.env.until(lambda: request.retry_cycle is not None, 200)
        await self.env.wait_cycles(SETTLE_CYCLES)

    async def reissue(self, expected):
        """One credit grant, which must reissue the expected request and nothing else."""
        done = len(self.model.reissues)
        self.home.release_credit()
        await self.env.until(lambda: len(self.model.reissues) > done, 200)
        got = self.model.reissues[done]
        check(got is expected, f"the credit grant reissued {got}, expected {expected}")
        await self.env.wait_cycles(SETTLE_CYCLES)
        check(len(self.model.reissues) == done + 1,
              f"one credit grant reissued {len(self.model.reissues) - done} requests")

    async def finish(self, ender):
        env = self.env
        await env.until(lambda: env.pins.accepted == STREAM_WRITES + self.own, 3 * STREAM_WRITES)
        await env.finish()
        self.model.final_check()

        # One hold, at the third quarter, ended by the case's older request
        holds = self.model.holds
        check(len(holds) == 1, f"holds {holds}, expected one at count {HOLD_COUNT}")
        hold = holds[0]
        check(hold.ended == ender.end, f"{hold}, while {ender} ended in cycle {ender.end}")
        check(hold.accepted - hold.ended <= RELEASE_CYCLES, f"{hold}")
        env.log.info("AW held at count %d for %d cycles, %s ended in cycle %d, next AW %d cycles later",
                     hold.count, hold.last - hold.first + 1, ender, ender.end, hold.accepted - hold.ended)


async def age_test(dut):
    config = HomeConfig(grant_latency=(2, 8), read_latency=(2, 8), comp_latency=(2, 8),
                        retry_latency=(2, 2))
    env = Env(dut, cocotb.RANDOM_SEED, config, writer="pins", max_cycles=MAX_CYCLES)
    stream = Stream(env.rng)
    env.feed = stream.feed
    home = AgeHome(dut, env.ref, config, env.seed, NODE_ID, bool(env.merge_en), env.log)
    home.trace = env.trace
    env.home = home
    check(env.relaxed_en, "this test needs relaxed ordering")
    model = AgeHoldModel(env, home)
    await env.start()
    await env.until(lambda: int(dut.bridge_link_active.value), 50)

    # Requests wait far longer than any timeout
    await env.apb.write(offset("TIMEOUT"), 0)
    return Case(env, home, model, stream)


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def test_age_hold_read_behind_strict(dut):
    # Rule tested: section 3.7, a read waiting at the gate behind a strict write holds the AW that
    # opens the third quarter until its last R beat, and section 3.5 rule 6, the read is reissued
    # ahead of a younger write retried before it
    case = await age_test(dut)
    home = case.home
    strict_addr = CASE_BASE
    read_addr = CASE_BASE + PAGE

    # Strict write with its grant withheld, then a read stamped behind it
    home.hold_next.add(line_of(strict_addr))
    strict = await case.write(strict_addr, relaxed=False)
    read_event, read = await case.read(read_addr)
    check(read.age == strict.age, f"{read} accepted after {strict}")

    # The stream, its write of age 32,767 left unanswered
    young, young_line = await case.young_write_held()

    # The younger write is retried first
    home.retry_held(young_line)
    await case.retried(young)

    # The strict write is granted and commits, and the read leaves the gate and is retried
    home.retry_next.add(line_of(read_addr))
    home.grant_held(line_of(strict_addr))
    await case.retried(read)
    check(strict.end is not None and strict.end < read.retry_cycle,
          f"{read} retried in cycle {read.retry_cycle}, {strict} ended in cycle {strict.end}")
    await case.env.wait_cycles(HELD_CYCLES)

    # Reissue in acceptance order, the read first
    await case.reissue(read)
    await case.reissue(young)

    await read_event.wait()
    check(int(read_event.data.resp) == RESP_OKAY, f"{read}: RRESP {int(read_event.data.resp)}")
    await case.finish(read)


@cocotb.test()
async def test_age_hold_unanswered_write(dut):
    # Rule tested: section 3.7, a write request left unanswered holds the AW that opens the third
    # quarter until its COMP, and section 3.5 rule 6, it is reissued ahead of a younger write
    # retried before it
    case = await age_test(dut)
    home = case.home
    held_addr = CASE_BASE + 2 * PAGE

    home.hold_next.add(line_of(held_addr))
    held = await case.write(held_addr, relaxed=False)

    young, young_line = await case.young_write_held()
    check(home.holding(line_of(held_addr)), f"{held} not held at the home")

    # Both are retried, the younger first
    home.retry_held(young_line)
    await case.retried(young)
    home.retry_held(line_of(held_addr))
    await case.retried(held)
    await case.env.wait_cycles(HELD_CYCLES)

    await case.reissue(held)
    await case.reissue(young)
    await case.finish(held)


@cocotb.test()
async def test_age_hold_chained_write(dut):
    # Rule tested: section 3.7, the second line of a same-line chain holds the AW that opens the
    # third quarter from its AW, while its request waits for the first line's COMP, until its own
    # COMP, and section 3.5 rule 6, it is reissued ahead of a younger read retried before it
    case = await age_test(dut)
    home = case.home
    env = case.env
    chain_addr = CASE_BASE + 3 * PAGE
    read_addr = CASE_BASE + 4 * PAGE
    chain_line = line_of(chain_addr)

    # Two relaxed writes to one line, the first one's COMP withheld
    home.hold_comp_next.add(chain_line)
    first = await case.write(chain_addr, relaxed=True)
    second = await case.write(chain_addr, relaxed=True)

    # The stream, with a read accepted close to the hold and its READ left unanswered
    case.start_stream()
    home.hold_next.add(line_of(read_addr))
    await env.until(lambda: case.model.count >= YOUNG_READ_COUNT, 3 * STREAM_WRITES)
    read_event, read = await case.read(read_addr)
    await case.hold_reached()
    check(home.holding(line_of(read_addr)), f"{read} not held at the home")
    check(home.comp_held(chain_line), f"the COMP of {first} is not withheld")
    requests = [entry for entry in home.request_log if entry[1] == chain_line]
    check(len(requests) == 1, f"{len(requests)} requests for line 0x{chain_line:x} while the first COMP is held")

    # The read is retried, then the first COMP lets the second line request, and it is retried
    home.retry_held(line_of(read_addr))
    await case.retried(read)
    home.retry_next.add(chain_line)
    home.release_comp(chain_line)
    await case.retried(second)
    check(first.end is not None and first.end < second.retry_cycle,
          f"{second} retried in cycle {second.retry_cycle}, {first} ended in cycle {first.end}")
    await env.wait_cycles(HELD_CYCLES)

    await case.reissue(second)
    await case.reissue(read)

    await read_event.wait()
    check(int(read_event.data.resp) == RESP_OKAY, f"{read}: RRESP {int(read_event.data.resp)}")
    env.log.info("%s and %s reissued in acceptance order", second, read)
    await case.finish(second)
