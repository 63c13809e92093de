# ============================================================================
# rob_model.py : reference model of the read reorder buffer
# ============================================================================

from collections import deque
from dataclasses import dataclass

from unit_common import expect

RESP_OKAY = 0
RESP_SLVERR = 2


@dataclass
class ReadLine:
    trk: int
    rid: int
    beats: int
    first: bool
    last: bool
    data: int = 0
    error: bool = False
    zero: bool = False
    append_cycle: int = -1
    arrive_cycle: int = -1
    sent: int = 0
    done_cycle: int = -1
    read_cycle: int = -1


class RobModel:
    """R beats expected per ID, in append order, and tracker release."""

    def __init__(self):
        self.lists = {}
        self.live = {}
        self.beats = []
        self.lines = []

    def append(self, cycle, line):
        expect(line.trk not in self.live, f"cycle {cycle}: tracker {line.trk} appended while still held")
        line.append_cycle = cycle
        self.live[line.trk] = line
        self.lists.setdefault(line.rid, deque()).append(line)
        self.lines.append(line)

    def beat(self, cycle, rid, data, resp, last):
        queue = self.lists.get(rid)
        expect(queue, f"cycle {cycle}: R beat on ID {rid:#x} with no read outstanding")
        line = queue[0]
        expect(line.arrive_cycle >= 0 and line.arrive_cycle < cycle,
               f"cycle {cycle}: R beat of tracker {line.trk} before its data arrived")
        expected_data = 0 if line.zero else line.data
        expected_resp = RESP_SLVERR if line.error else RESP_OKAY
        line.sent += 1
        final = line.sent == line.beats
        expect(resp == expected_resp, f"cycle {cycle}: ID {rid:#x} tracker {line.trk} RRESP {resp}, "
               f"expected {expected_resp}")
        expect(data == expected_data, f"cycle {cycle}: ID {rid:#x} tracker {line.trk} beat {line.sent} "
               f"RDATA differs from the line")
        expect(last == (final and line.last), f"cycle {cycle}: ID {rid:#x} tracker {line.trk} beat "
               f"{line.sent}/{line.beats} RLAST {last}, expected {int(final and line.last)}")
        self.beats.append((cycle, rid, line.trk))
        if final:
            queue.popleft()

    def done(self, cycle, trk):
        expect(trk in self.live, f"cycle {cycle}: done for tracker {trk}, which holds no line")
        line = self.live[trk]
        # The R generator may release a tracker once its line sits in the R flops
        expect(line.arrive_cycle >= 0, f"cycle {cycle}: tracker {trk} released before its data arrived")
        expect(line.zero or line.read_cycle >= line.arrive_cycle,
               f"cycle {cycle}: tracker {trk} released before its line was read from the buffer")
        line.done_cycle = cycle
        del self.live[trk]

    def read(self, cycle, trk):
        if trk in self.live:
            self.live[trk].read_cycle = cycle

    def check_end(self):
        left = {rid: len(queue) for rid, queue in self.lists.items() if queue}
        expect(not left, f"lines never returned on R: {left}")
        expect(not self.live, f"trackers never released: {sorted(self.live)}")
