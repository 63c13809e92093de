# ============================================================================
# resp_model.py : per-ID response order of the response unit
# ============================================================================

from collections import deque
from dataclasses import dataclass, field

from findings import Findings
from unit_common import expect

RESP_OKAY = 0
RESP_EXOKAY = 1
RESP_SLVERR = 2
RESP_DECERR = 3

# A register stage may hold the busy flag back this many cycles after a load
DRAIN_LOAD_LAG = 1

# Cycles after the last counted delivery by which the busy flag must fall
DRAIN_CLEAR_LIMIT = 2


@dataclass
class Response:
    serial: int
    channel: str
    rid: int
    local: bool
    beats: int
    issue_cycle: int
    down: list = field(default_factory=list)
    up: int = 0
    drained_cycle: int = -1
    last_presented: int = -1
    done_cycle: int = -1

    @property
    def name(self):
        kind = "local" if self.local else "forwarded"
        return f"{kind} {self.channel}#{self.serial} ID {self.rid:#x}"


class ChannelModel:
    """Responses of one channel in issue order per ID."""

    def __init__(self, channel):
        self.channel = channel
        self.order = {}
        self.forwarded_open = 0
        self.local_open = 0
        self.undrained = deque()
        self.delivered = []

    def issue(self, response):
        self.order.setdefault(response.rid, deque()).append(response)
        if response.local:
            self.local_open += 1
            if self.channel == "B":
                self.undrained.append(response)
        else:
            self.forwarded_open += 1

    def head(self, rid):
        queue = self.order.get(rid)
        return queue[0] if queue else None

    def waiting_down(self, rid):
        """Oldest forwarded response of the ID still owed beats by the downstream port."""
        for response in self.order.get(rid, ()):
            if not response.local and len(response.down) < response.beats:
                return response
        return None

    def open_responses(self):
        return [response for queue in self.order.values() for response in queue]


class RespModel:
    """Expected upstream B and R of the response unit.

    Responses of one ID leave in the order their transactions left the
    translation queue, whether forwarded or terminated. A forwarded one counts
    until its last beat's upstream handshake."""

    def __init__(self, findings=None):
        self.findings = findings or Findings()
        self.channels = {"B": ChannelModel("B"), "R": ChannelModel("R")}
        self.serial = 0
        self.drain_must = set()
        self.drain_may = set()
        self.drain_load_cycle = None
        self.drain_last_delivery = -1
        self.delivered_serials = set()

    # ------------------------------------------------------------------ issue
    def _new(self, channel, cycle, rid, length, local):
        beats = 1 if channel == "B" else length + 1
        response = Response(self.serial, channel, rid, local, beats, cycle)
        self.serial += 1
        self.channels[channel].issue(response)
        return response

    def forward(self, channel, cycle, rid, length=0):
        return self._new(channel, cycle, rid, length, local=False)

    def local(self, channel, cycle, rid, length=0):
        return self._new(channel, cycle, rid, length, local=True)

    def drop_done(self, cycle):
        undrained = self.channels["B"].undrained
        expect(undrained, f"cycle {cycle}: drop done with no terminated write waiting")
        response = undrained.popleft()
        expect(response.issue_cycle < cycle, f"cycle {cycle}: drop done in the cycle of its own push")
        response.drained_cycle = cycle

    # ------------------------------------------------------------------ downstream
    def down(self, channel, cycle, rid, data, resp, last):
        """A downstream handshake of one beat or B."""
        model = self.channels[channel]
        response = model.waiting_down(rid)
        expect(response is not None, f"cycle {cycle}: downstream {channel} on ID {rid:#x} with nothing forwarded")
        expect(response.issue_cycle < cycle,
               f"cycle {cycle}: downstream {channel} of {response.name} in its own forward cycle")
        response.down.append((cycle, data, resp, last))

        # A younger downstream response is held while an older local one of its ID waits
        for older in model.order[rid]:
            if older is response:
                break
            if older.local:
                self.findings.check(0 <= older.last_presented <= cycle, "held-response",
                                    f"cycle {cycle}: downstream {channel} of {response.name} taken while the "
                                    f"older {older.name} had not yet reached the upstream port")
        return response

    def held_inside(self, channel):
        """True when the unit has taken a downstream response that must wait for
        an older local response of its ID not yet at the upstream port."""
        for queue in self.channels[channel].order.values():
            local_waiting = False
            for response in queue:
                if response.local and response.last_presented < 0:
                    local_waiting = True
                elif local_waiting and not response.local and response.down:
                    return True
        return False

    # ------------------------------------------------------------------ upstream
    def expected(self, channel, rid):
        """The response and beat number that the next upstream beat of the ID must be."""
        response = self.channels[channel].head(rid)
        return response, (response.up if response else None)

    def available(self, channel, cycle, rid):
        """True when the head of the ID could be presented upstream in this cycle."""
        response, beat = self.expected(channel, rid)
        if response is None:
            return False
        if response.local:
            if response.issue_cycle >= cycle:
                return False
            return channel == "R" or 0 <= response.drained_cycle < cycle
        return beat < len(response.down) and response.down[beat][0] < cycle

    def present(self, channel, cycle, rid, data, resp, last):
        """First cycle of an upstream beat: it must be the next beat of its ID and be ready."""
        response, beat = self.expected(channel, rid)
        expect(response is not None, f"cycle {cycle}: upstream {channel} on ID {rid:#x} with nothing open")
        where = f"cycle {cycle}: upstream {channel} beat {beat} of {response.name}"
        if response.local:
            expect(response.issue_cycle < cycle, f"{where} presented in its own push cycle")
            if channel == "B":
                expect(0 <= response.drained_cycle < cycle, f"{where} presented before its W beats were drained")
            expect(resp == RESP_SLVERR, f"{where} response {resp}, expected SLVERR")
            expect(data == 0, f"{where} data not zero")
            expect(last == (beat == response.beats - 1), f"{where} RLAST {last} of {response.beats} beats")
        else:
            expect(beat < len(response.down) and response.down[beat][0] < cycle,
                   f"{where} presented before it arrived downstream")
            _, down_data, down_resp, down_last = response.down[beat]
            expect(resp == down_resp, f"{where} response {resp}, downstream gave {down_resp}")
            expect(data == down_data, f"{where} data differs from the downstream beat")
            expect(last == down_last, f"{where} RLAST {last}, downstream gave {down_last}")
        if beat == response.beats - 1 and response.last_presented < 0:
            response.last_presented = cycle
        return response

    def deliver(self, channel, cycle, rid, data, resp, last):
        """An upstream handshake, already checked by present()."""
        model = self.channels[channel]
        response, beat = self.expected(channel, rid)
        expect(response is not None, f"cycle {cycle}: upstream {channel} handshake on ID {rid:#x} with nothing open")
        response.up += 1
        if response.up < response.beats:
            return response
        model.order[rid].popleft()
        response.done_cycle = cycle
        model.delivered.append(response)
        if response.local:
            model.local_open -= 1
        else:
            model.forwarded_open -= 1
        self.delivered_serials.add(response.serial)
        if response.serial in self.drain_must or response.serial in self.drain_may:
            self.drain_must.discard(response.serial)
            self.drain_may.discard(response.serial)
            self.drain_last_delivery = cycle
        return response

    # ------------------------------------------------------------------ drain
    def drain_load(self, cycle):
        """Counters load from the forwarded counters. A forward in the load cycle may
        or may not be counted, and a delivery at the load edge is already done."""
        expect(not self.drain_must and not self.drain_may, f"cycle {cycle}: drain load while one is open")
        for model in self.channels.values():
            for response in model.open_responses():
                if response.local:
                    continue
                if response.issue_cycle < cycle:
                    self.drain_must.add(response.serial)
                else:
                    self.drain_may.add(response.serial)
        self.drain_load_cycle = cycle
        self.drain_last_delivery = cycle

    def drain_check(self, cycle, busy):
        """Busy as sampled in `cycle` against the counted responses."""
        if self.drain_load_cycle is None:
            expect(not busy, f"cycle {cycle}: drain busy with no load since reset")
            return
        if cycle < self.drain_load_cycle + 1 + DRAIN_LOAD_LAG:
            return
        if not busy:
            expect(not self.drain_must,
                   f"cycle {cycle}: drain busy low with {len(self.drain_must)} responses forwarded before "
                   f"the load of cycle {self.drain_load_cycle} not yet delivered upstream")
        elif not self.drain_must and not self.drain_may:
            expect(cycle <= self.drain_last_delivery + DRAIN_CLEAR_LIMIT,
                   f"cycle {cycle}: drain busy still high, the last counted response was delivered "
                   f"at cycle {self.drain_last_delivery}")

    def drain_open(self):
        return bool(self.drain_must or self.drain_may)

    # ------------------------------------------------------------------ end
    def check_end(self):
        for channel, model in self.channels.items():
            left = model.open_responses()
            expect(not left, f"{len(left)} {channel} responses never delivered, first {left[0].name}" if left else "")
            expect(not model.undrained, f"{len(model.undrained)} terminated writes never drained")
