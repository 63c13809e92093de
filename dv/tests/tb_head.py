# ============================================================================
# tb_head.py : head protection when two grants arrive together
# ============================================================================

import heapq

import cocotb

from env import FIRE_W, NODE_ID, Env
from home import DATI_GRANT_DATA, REQ_READ, RSPA_GRANT, SNP_CANCELLED, SNP_RELEASED, HomeConfig
from home_faults import FaultHome, FaultRefModel
from refmodel import BURST_INCR, FULL_MASK, LINE_BYTES, RESP_OKAY, mask_bits

BASE = 0x0000_6800_0000
PAGE = 0x1000
OFFSETS = (0, 1, 2, 3)
GRANT_LATENCIES = (12, 19, 27)


def expect(condition, message):
    if not condition:
        raise AssertionError(message)


# ============================================================================
# Home with timed snoops
# ============================================================================

class PairHome(FaultHome):
    """Home that snoops a line a set number of cycles after its grant leaves.

    It can also send a withheld READ_DATA in the cycle of a chosen grant.
    """

    def reset(self):
        super().reset()
        self.snoop_offsets = {}
        self.paired_reads = {}
        self.timed = []
        self.sent_log = []
        self.grant_sent = {}
        self.snoop_sent = {}

    def post(self, lane, delay, msg, on_send=None):
        grant = (lane == "rspa" and msg[1] == RSPA_GRANT) or (lane == "dati" and msg[1] == DATI_GRANT_DATA)
        line = self.tags.get(msg[2]) if grant else None
        if line in self.snoop_offsets or line in self.paired_reads:
            def sent(on_send=on_send, line=line):
                if on_send is not None:
                    on_send()
                self._grant_left(line)

            on_send = sent
        super().post(lane, delay, msg, on_send)

    def _grant_left(self, line):
        self.grant_sent[line] = self.now
        grant = self.line(line).grant
        tag = self.paired_reads.pop(line, None)
        if tag is not None:
            # DAT.I is driven after RSP.A in this cycle, so the data leaves with the grant
            self.release_tag("dati", tag)
        offset = self.snoop_offsets.pop(line, None)
        if offset == 0:
            self._snoop(line, grant, "test")
        elif offset is not None:
            self.order += 1
            heapq.heappush(self.timed, (self.now + offset, self.order, line, grant))

    def _phantoms(self):
        super()._phantoms()
        while self.timed and self.timed[0][0] <= self.now:
            _, _, line, grant = heapq.heappop(self.timed)
            state = self.line(line)
            if state.grant is grant and grant.state == "granted":
                self._snoop(line, grant, "test")

    def _put(self, lane, msg):
        self.sent_log.append((self.now, lane, msg[1], msg[2]))
        if lane == "snp":
            self.snoop_sent[msg[1]] = self.now
        super()._put(lane, msg)


# ============================================================================
# Head grant paired with a second DAT.I message
# ============================================================================

@cocotb.test()
async def test_head_grant_pair_snoop(dut):
    # SNP arrival to SNP_RSP is at most 16 cycles while DAT.O and RSP.S have credits
    config = HomeConfig(grant_latency=(12, 12), read_latency=(4, 8), comp_latency=(8, 16),
                        snoop_bound=16, enforce_snoop_bound=True)
    env = Env(dut, seed=cocotb.RANDOM_SEED, home=config, max_cycles=60_000)
    env.ref = FaultRefModel(relaxed_en=bool(env.relaxed_en), merge_en=bool(env.merge_en))
    env.home = PairHome(dut, env.ref, config, cocotb.RANDOM_SEED, NODE_ID, bool(env.merge_en), env.log)
    home = env.home
    await env.start()
    merge = bool(env.merge_en)
    rounds = 0

    # The head is the full line that gets GRANT, or in merge builds also the partial line
    # that gets GRANT_DATA, with a full younger line granted on RSP.A beside it.
    shapes = ("full head", "partial head") if merge else ("full head",)
    cases = [(shape, latency, offset) for shape in shapes for latency in GRANT_LATENCIES
             for offset in OFFSETS]
    for shape, latency, offset in cases:
        region = BASE + rounds * PAGE
        head = region // LINE_BYTES
        younger_line = head + 1
        home.cfg.grant_latency = (latency, latency)
        home.cfg.batch_lines = {head, younger_line}
        home.snoop_offsets[head] = offset

        # In builds without merge the partial line gets a plain GRANT on RSP.A, so DAT.I
        # carries a withheld READ_DATA in the head's grant cycle instead.
        read = None
        if not merge:
            read_addr = region + 0x800
            home.inject(read_addr // LINE_BYTES, "hold", read=True)
            read = env.read_nowait(read_addr, LINE_BYTES, arid=3)
            await env.until(lambda: any(lane == "dati" for lane, _, _ in home.held), 400)
            home.paired_reads[head] = [msg[2] for lane, msg, _ in home.held if lane == "dati"][0]

        # Head and younger line, granted together
        stamp = len(home.snoop_responses)
        if shape == "full head":
            first = env.write_nowait(region, env.rng.randbytes(LINE_BYTES), awid=1)
            second = env.write_nowait(region + LINE_BYTES + 8, env.rng.randbytes(24), awid=2)
        else:
            first = env.write_nowait(region + 8, env.rng.randbytes(24), awid=1)
            second = env.write_nowait(region + LINE_BYTES, env.rng.randbytes(LINE_BYTES), awid=2)
        for event in (first, second):
            await event.wait()
            expect(int(event.data.resp) == RESP_OKAY, f"round {rounds}: write answered SLVERR")
        if read is not None:
            await read.wait()
            expect(int(read.data.resp) == RESP_OKAY, f"round {rounds}: paired read answered SLVERR")
        await env.drain()
        what = f"{shape}, grant latency {latency}, snoop offset {offset}"

        # The two grant messages
        grant_cycle = home.grant_sent.get(head)
        expect(grant_cycle is not None, f"{what}: the head's grant was never sent")
        together = [(lane, op, tag) for cycle, lane, op, tag in home.sent_log
                    if cycle == grant_cycle and lane in ("rspa", "dati")]
        if merge:
            expect(any(lane == "dati" and op == DATI_GRANT_DATA for lane, op, _ in together),
                   f"{what}: no GRANT_DATA left with the head's GRANT, saw {together}")
        else:
            expect(any(lane == "dati" and tag >= 0x100 for lane, _, tag in together),
                   f"{what}: no READ_DATA left with the head's GRANT, saw {together}")

        # Snoop at its offset, answered RELEASED after the head's COMMIT
        responses = home.snoop_responses[stamp:]
        expect(len(responses) == 1, f"{what}: {len(responses)} snoop responses, expected 1")
        answered, stag, status = responses[0]
        expect(home.snoop_sent.get(stag) == grant_cycle + offset,
               f"{what}: snoop left in cycle {home.snoop_sent.get(stag)}, grant in {grant_cycle}")
        expect(status == SNP_RELEASED, f"{what}: the uncontained strict head was answered CANCELLED")
        commits = home.commit_of(head)
        expect(len(commits) == 1, f"{what}: head committed {len(commits)} times")
        expect(commits[0]["cycle"] <= answered,
               f"{what}: RELEASED in cycle {answered} before the head's COMMIT in {commits[0]['cycle']}")
        asks = [request for request in home.requests if request[3] == head and request[1] != REQ_READ]
        expect(len(asks) == 1, f"{what}: the head asked for its grant {len(asks)} times")
        younger = home.commit_of(younger_line)
        expect(len(younger) == 1 and younger[0]["cycle"] > commits[0]["cycle"],
               f"{what}: the younger line did not commit once after the head")
        rounds += 1

    await env.finish()

# ============================================================================
# Snoop against a partial line that is merging its GRANT_DATA
# ============================================================================

MERGE_BASE = 0x0000_6C00_0000
MERGE_OFFSETS = (0, 1, 2, 3, 4)
MERGE_GRANT_LATENCY = 12
SNOOP_BOUND = 16

# Traffic around the target's GRANT_DATA: none, two younger partial lines whose
# GRANT_DATA leaves in the two cycles before it, a younger burst of full lines granted
# while it arrives (relaxed where the build honours AWUSER), a younger burst whose W
# beats are taken while it arrives, no DAT.O credit left when it arrives, or an older
# full line granted just before it, so the target becomes the head while it merges
BACKGROUNDS = ("quiet", "merges ahead", "burst granted", "W stream", "DAT.O starved", "head hands over")
MERGES_AHEAD = 2
BURST_LINES = 16
BURST_FIRST = 16
BURST_GRANT_DELAY = 22
STREAM_LINES = 24
STREAM_LEAD = 6
HANDOVER_LEAD = 4

# The home takes each COMMIT a few cycles after it arrives, so a snoop sent up to four
# cycles after the grant still finds the grant live and can cross the COMMIT. Deeper
# DAT.O credits keep the delay from starving the bridge.
MERGE_DATO_DELAY = 4
MERGE_DATO_CREDITS = 16


class MergeSnoopHome(PairHome):
    """Timed-snoop home that also keeps the data of each GRANT_DATA it sends."""

    def reset(self):
        super().reset()
        self.grant_images = {}
        self.grant_data_log = []

    def _put(self, lane, msg):
        if lane == "dati" and msg[1] == DATI_GRANT_DATA:
            line = self.tags.get(msg[2])
            self.grant_images.setdefault(line, []).append(msg[4])
            self.grant_data_log.append((self.now, line))
        super()._put(lane, msg)


def partial_strobes(rng):
    """Sparse strobes that leave at least eight bytes to the home."""
    while True:
        strb = rng.getrandbits(LINE_BYTES)
        if strb and bin(strb).count("1") <= LINE_BYTES - 8:
            return strb


def unique_commits(home, line):
    # The home keeps a delayed COMMIT in its inbox, so it can be listed more than once
    seen = {}
    for msg in home.commit_of(line):
        seen.setdefault(id(msg), msg)
    return sorted(seen.values(), key=lambda msg: msg["cycle"])


@cocotb.test()
async def test_head_merge_snoop(dut):
    config = HomeConfig(grant_latency=(MERGE_GRANT_LATENCY, MERGE_GRANT_LATENCY), read_latency=(4, 8),
                        comp_latency=(8, 16), snoop_bound=SNOOP_BOUND, enforce_snoop_bound=True,
                        dato_delay=MERGE_DATO_DELAY, rx_depth=MERGE_DATO_CREDITS)
    env = Env(dut, seed=cocotb.RANDOM_SEED, home=config, writer="raw", max_cycles=250_000)
    expect(env.merge_en, "this test needs the merge engine")
    env.ref = FaultRefModel(relaxed_en=bool(env.relaxed_en), merge_en=True)
    env.home = MergeSnoopHome(dut, env.ref, config, cocotb.RANDOM_SEED, NODE_ID, True, env.log)
    home = env.home
    home.trace = env.trace
    await env.start()
    rng = env.rng
    relaxed_en = bool(env.relaxed_en)
    full_strobes = (1 << LINE_BYTES) - 1

    # Cycles in which a W beat is taken
    w_cycles = set()
    sample = env._monitor

    def monitor():
        sample()
        if int(env.axi_fire.value) & FIRE_W:
            w_cycles.add(env.cycle)

    env._monitor = monitor
    problems = []
    rounds = 0

    # The target is the strict head, or a partial line marked relaxed behind a strict line
    # whose grant is held. Without relaxed ordering that second target is strict and not the
    # head, so it must be cancelled, ask again and merge the new GRANT_DATA.
    cases = [(shape, background, dirty, offset) for shape in ("strict head", "relaxed line")
             for background in BACKGROUNDS for dirty in (False, True) for offset in MERGE_OFFSETS]
    for shape, background, dirty, offset in cases:
        start = env.cycle
        first_line = (MERGE_BASE + rounds * PAGE) // LINE_BYTES
        target = first_line + 4
        older_line = first_line + 8
        younger_lines = [first_line + index for index in range(MERGES_AHEAD)] if background == "merges ahead" else []
        burst_lines = ([first_line + BURST_FIRST + index for index in range(BURST_LINES)]
                       if background == "burst granted" else [])
        stream_line = first_line + BURST_FIRST
        starved = background == "DAT.O starved"
        relaxed = shape == "relaxed line"
        eligible = not relaxed or relaxed_en
        what = (f"{shape}, {background}, snoop {offset} cycles after its GRANT_DATA"
                f"{', dirty phantom copy' if dirty else ''}")

        # Lower addresses are granted first, so the younger lines' GRANT_DATA leaves first
        home.cfg.batch_lines = {target, *younger_lines} if younger_lines else set()
        home.snoop_offsets[target] = offset
        if burst_lines:
            home.cfg.slow_lines[target] = BURST_GRANT_DELAY
        if dirty:
            # Rule 2: the home writes the phantom's data back before it grants
            home.line(target).phantom = rng.getrandbits(8 * LINE_BYTES)

        # Older strict lines use up every DAT.O credit, which the home then keeps back
        home.cfg.enforce_snoop_bound = not starved
        if starved:
            home.cfg.starve = {"dato"}
            home.cfg.starve_until = 1 << 40
            used = env.raw_write(5, stream_line * LINE_BYTES, MERGE_DATO_CREDITS - 1, 6, BURST_INCR,
                                 [(rng.getrandbits(8 * LINE_BYTES), full_strobes)] * MERGE_DATO_CREDITS)
            expect(await used.wait() == RESP_OKAY, f"{what}: credit-using burst answered SLVERR")

        # Older full line granted a few cycles ahead of the target
        handover = None
        if background == "head hands over":
            handover_line = first_line + 2
            home.cfg.slow_lines[handover_line] = MERGE_GRANT_LATENCY - HANDOVER_LEAD
            handover = env.raw_write(6, handover_line * LINE_BYTES, 0, 6, BURST_INCR,
                                     [(rng.getrandbits(8 * LINE_BYTES), full_strobes)])

        # Older strict line, its grant held until the target has been decided
        older = None
        if relaxed:
            home.inject(older_line, "hold")
            older = env.raw_write(1, older_line * LINE_BYTES, 0, 6, BURST_INCR,
                                  [(rng.getrandbits(8 * LINE_BYTES), full_strobes)])
            await env.until(lambda: any(line == older_line for _, _, _, line, _ in home.requests), 400)

        # Partial target, then the younger lines
        data = rng.getrandbits(8 * LINE_BYTES)
        strb = partial_strobes(rng)
        stamp = len(home.snoop_responses)
        writes = [env.raw_write(2, target * LINE_BYTES, 0, 6, BURST_INCR, [(data, strb)], user=int(relaxed))]
        writes += [env.raw_write(3, line * LINE_BYTES, 0, 6, BURST_INCR,
                                 [(rng.getrandbits(8 * LINE_BYTES), partial_strobes(rng))])
                   for line in younger_lines]
        if burst_lines:
            beats = [(rng.getrandbits(8 * LINE_BYTES), full_strobes) for _ in burst_lines]
            writes.append(env.raw_write(4, burst_lines[0] * LINE_BYTES, len(beats) - 1, 6, BURST_INCR,
                                        beats, user=1))
        if background == "W stream":
            await env.until(lambda: any(line == target for _, _, _, line, _ in home.requests), 400)
            await env.wait_cycles(MERGE_GRANT_LATENCY - STREAM_LEAD)
            beats = [(rng.getrandbits(8 * LINE_BYTES), full_strobes) for _ in range(STREAM_LINES)]
            writes.append(env.raw_write(4, stream_line * LINE_BYTES, STREAM_LINES - 1, 6, BURST_INCR, beats))
        await env.until(lambda: target in home.grant_sent, 2_000)
        home.cfg.batch_lines = set()
        if starved:
            await env.wait_cycles(offset + 2 * SNOOP_BOUND)
            home.cfg.starve_until = 0
        await env.until(lambda: len(home.snoop_responses) > stamp, 400)
        answered, stag, status = home.snoop_responses[stamp]

        if relaxed:
            if status == SNP_CANCELLED:
                # Another agent writes the line before it is granted again
                await env.until(lambda: home.line(target).grant is not None, 400)
                home.line(target).phantom = rng.getrandbits(8 * LINE_BYTES)
                await env.until(lambda: len(home.grant_images.get(target, ())) == 2, 400)
            else:
                await env.until(lambda: unique_commits(home, target), 400)
            await env.wait_cycles(20)
            expect(not unique_commits(home, older_line), f"{what}: the held strict line committed")
            home.release()
        for index, event in enumerate(writes + [event for event in (older, handover) if event]):
            expect(await event.wait() == RESP_OKAY, f"{what}: write {index} answered SLVERR")
        await env.drain()

        # Snoop timing and bound, and the traffic around the GRANT_DATA
        found = []
        grant_cycle = home.grant_sent.get(target)
        sent = home.snoop_sent.get(stag)
        if grant_cycle is None or sent != grant_cycle + offset:
            found.append(f"snoop left in cycle {sent}, GRANT_DATA in {grant_cycle}")
            grant_cycle = grant_cycle or start
        # The bound holds only while DAT.O has credits
        wait = answered - sent - 1 if sent is not None else None
        if wait is None or (wait > SNOOP_BOUND and not starved):
            found.append(f"snoop answered after {wait} cycles")
        if background == "W stream" and not {grant_cycle - 1, grant_cycle, grant_cycle + 1} <= w_cycles:
            found.append("no W beat taken in the cycles around the GRANT_DATA")
        if handover is not None and not relaxed:
            handed = unique_commits(home, handover_line)
            if not handed or not grant_cycle - 2 <= handed[0]["cycle"] <= grant_cycle + 6:
                found.append(f"older line COMMIT in {[msg['cycle'] for msg in handed]}, "
                             f"GRANT_DATA in {grant_cycle}")
        if younger_lines:
            ahead = sorted(cycle for cycle, line in home.grant_data_log
                           if line in younger_lines and start <= cycle <= grant_cycle)
            if ahead != list(range(grant_cycle - MERGES_AHEAD, grant_cycle)):
                found.append(f"younger GRANT_DATA in cycles {ahead}, the target's in {grant_cycle}")
        if burst_lines:
            near = [cycle for cycle, line, _ in home.grant_log
                    if line in burst_lines and abs(cycle - grant_cycle) <= 4]
            if not near:
                found.append("no burst line was granted within four cycles of the GRANT_DATA")
            if relaxed_en and not any(abs(msg["cycle"] - grant_cycle) <= 6
                                      for line in burst_lines for msg in unique_commits(home, line)):
                found.append("no relaxed burst line committed within six cycles of the GRANT_DATA")

        # Decision: an eligible line is RELEASED after its COMMIT, any other is CANCELLED
        commits = unique_commits(home, target)
        asks = [request for request in home.requests if request[3] == target and request[1] != REQ_READ]
        if len(commits) != 1:
            found.append(f"{len(commits)} COMMIT messages")
        if eligible:
            if status != SNP_RELEASED:
                found.append(f"answered CANCELLED {answered - grant_cycle} cycles after GRANT_DATA")
            elif commits and commits[0]["cycle"] > answered:
                found.append(f"RELEASED in cycle {answered} before the COMMIT in {commits[0]['cycle']}")
            if len(asks) != 1:
                found.append(f"asked for its grant {len(asks)} times")
        else:
            if status != SNP_CANCELLED:
                found.append("answered RELEASED while not eligible")
            if len(asks) != 2:
                found.append(f"asked for its grant {len(asks)} times after a cancel")
        older_commits = unique_commits(home, older_line)
        if relaxed and commits and older_commits:
            if eligible and commits[0]["cycle"] > older_commits[0]["cycle"]:
                found.append("relaxed line committed after the held strict line")
            if not eligible and commits[0]["cycle"] < older_commits[0]["cycle"]:
                found.append("strict line committed ahead of the older strict line")
        for line in younger_lines:
            younger = unique_commits(home, line)
            if commits and younger and younger[0]["cycle"] < commits[0]["cycle"]:
                found.append(f"younger strict line 0x{line:x} committed ahead of the target")

        # Merged full line: written bytes under the mask, the latest GRANT_DATA elsewhere
        images = home.grant_images.get(target, [])
        if commits and images:
            bits = mask_bits(strb)
            merged = (images[-1] & ~bits) | (data & bits)
            if commits[0]["mask"] != FULL_MASK or commits[0]["data"] != merged:
                found.append("COMMIT is not the full line merged over the latest GRANT_DATA")
            if home.history.memory(target) != merged:
                found.append("home memory differs from the merged line")
        else:
            found.append("no GRANT_DATA or no COMMIT to compare")

        if found:
            env.log.error("%s: %s", what, "; ".join(found))
            problems.append(f"{what}: {', '.join(found)}")
        rounds += 1

    await env.finish()
    expect(not problems, f"{len(problems)} of {rounds} cases failed: " + " | ".join(problems))
