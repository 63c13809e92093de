# ============================================================================
# tb_head.py : head protection when two grants arrive together
# ============================================================================

import heapq

import cocotb

from env import NODE_ID, Env
from home import DATI_GRANT_DATA, REQ_READ, RSPA_GRANT, SNP_RELEASED, HomeConfig
from home_faults import FaultHome, FaultRefModel
from refmodel import LINE_BYTES, RESP_OKAY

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
