# ============================================================================
# refmodel.py : transaction-level model of bridge ordering
# ============================================================================

from collections import deque

LINE_BYTES = 64
FULL_MASK = (1 << LINE_BYTES) - 1

BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2

RESP_OKAY = 0
RESP_SLVERR = 2

WRAP_LENGTHS = (2, 4, 8, 16)

_BYTE_MASK_CACHE = {}


def mask_bits(mask):
    """Expand a 64-bit byte mask to a 512-bit bit mask."""
    bits = _BYTE_MASK_CACHE.get(mask)
    if bits is None:
        bits = int.from_bytes(
            bytes(0xFF if (mask >> i) & 1 else 0 for i in range(LINE_BYTES)), "little")
        if len(_BYTE_MASK_CACHE) < 4096:
            _BYTE_MASK_CACHE[mask] = bits
    return bits


def lane_mask(lo, hi):
    return ((1 << (hi - lo + 1)) - 1) << lo


def beat_addresses(addr, length, size, burst):
    """Byte address of every beat of an AXI burst."""
    count = length + 1
    nbytes = 1 << size
    aligned = addr & ~(nbytes - 1)
    if burst == BURST_FIXED:
        return [addr] * count
    if burst == BURST_WRAP:
        span = nbytes * count
        lower = addr & ~(span - 1)
        return [lower + ((addr - lower) + k * nbytes) % span for k in range(count)]
    return [addr] + [aligned + k * nbytes for k in range(1, count)]


def beat_lanes(beat_addr, size):
    """Active byte lanes (lo, hi) of one beat."""
    nbytes = 1 << size
    lo = beat_addr % LINE_BYTES
    hi = (beat_addr & ~(nbytes - 1)) % LINE_BYTES + nbytes - 1
    return lo, hi


def burst_rejected(addr, length, size, burst):
    if burst not in (BURST_INCR, BURST_WRAP):
        return True
    return burst == BURST_WRAP and ((length + 1) not in WRAP_LENGTHS or addr % (1 << size))


# ============================================================================
# Records
# ============================================================================

class Line:
    __slots__ = ("order", "txn", "addr", "mask", "data", "closed", "committed",
                 "history_pos", "commit_cycle", "comp_cycle")

    def __init__(self, order, txn, addr):
        self.order = order
        self.txn = txn
        self.addr = addr
        self.mask = 0
        self.data = 0
        self.closed = False
        self.committed = False
        self.history_pos = None
        self.commit_cycle = None
        self.comp_cycle = None

    @property
    def empty(self):
        return self.mask == 0 or self.txn.rejected

    def __repr__(self):
        return (f"line#{self.order}(addr=0x{self.addr:x} txn#{self.txn.index} "
                f"{'strict' if self.txn.strict else 'relaxed'} mask=0x{self.mask:016x})")


class WriteTxn:
    def __init__(self, index, awid, addr, length, size, burst, lock, user, strict, seq, cycle):
        self.index = index
        self.awid = awid
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.lock = lock
        self.user = user
        self.strict = strict
        self.seq = seq
        self.cycle = cycle
        self.rejected = burst_rejected(addr, length, size, burst)
        self.beats = beat_addresses(addr, length, size, burst)
        self.beats_seen = 0
        self.lines = []
        self.complete = False
        self.bresp = None

    def __repr__(self):
        kind = "strict" if self.strict else "relaxed"
        return (f"write#{self.index}(id={self.awid} addr=0x{self.addr:x} len={self.length} "
                f"size={self.size} burst={self.burst} {kind})")


class ReadTxn:
    def __init__(self, index, arid, addr, length, size, burst, stamp, cycle):
        self.index = index
        self.arid = arid
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.stamp = stamp
        self.cycle = cycle
        self.rejected = burst_rejected(addr, length, size, burst)
        self.beats = beat_addresses(addr, length, size, burst)
        self.beats_seen = 0
        self.values = []

    def __repr__(self):
        return (f"read#{self.index}(id={self.arid} addr=0x{self.addr:x} len={self.length} "
                f"size={self.size} burst={self.burst} stamp={self.stamp})")


# ============================================================================
# Containment
# ============================================================================

class Window:
    __slots__ = ("first", "opener", "last", "reads_before", "cycle")

    def __init__(self, first, opener, cycle=None):
        self.first = first
        self.opener = opener
        self.last = None
        self.reads_before = None
        self.cycle = cycle

    def __repr__(self):
        last = "open" if self.last is None else self.last
        return f"window({self.first}..{last})"


class Containment:
    """Windows of strict sequence numbers opened by failed writes.

    Every window since reset is kept. A clear closes the open window at the
    strict sequence of the cycle its APB write completes, counting an AW
    accepted in that cycle, and a clear with no window open changes nothing.
    A strict write fails when its number lies in any window. A read fails when
    some window starts at or below its stamp and is still open, or was closed
    by a clear no earlier than the read's acceptance.

    A clear sees the windows as they were at the start of its cycle, so a
    window opened in the cycle of the clear stays open. Both cycles are
    optional and count only when given.
    """

    def __init__(self):
        self.windows = []
        self.cleared_at = None

    def open(self, first, opener, cycle=None):
        """Window from strict number `first`, opened by write `opener` (AXI order)."""
        window = Window(first, opener, cycle)
        self.windows.append(window)
        return window

    def clear(self, last, reads_before, cycle=None):
        """Close the open window at strict number `last`, with `reads_before` ARs accepted so far."""
        closed = []
        for window in self.windows:
            if window.last is None and (cycle is None or window.cycle != cycle):
                window.last = last
                window.reads_before = reads_before
                closed.append(window)
        if closed:
            self.cleared_at = last
        return closed

    def registers(self):
        """STATUS.CONTAIN_OPEN, CONTAIN_FIRST and CONTAIN_LAST, before masking to the field width."""
        latest = self.windows[-1] if self.windows else None
        is_open = int(latest is not None and latest.last is None)
        first = latest.first if latest else 0
        return is_open, first, self.cleared_at or 0

    def open_windows(self):
        return [window for window in self.windows if window.last is None]

    def holds_write(self, txn):
        """A strict write younger than the opener and numbered inside a window fails.

        Lines of the opener's own write behind its failing line are not counted, so an
        opener of more than one line is left to the caller.
        """
        if not txn.strict:
            return None
        for window in self.windows:
            if txn.index > window.opener and txn.seq >= window.first and (
                    window.last is None or txn.seq <= window.last):
                return window
        return None

    def holds_read(self, txn):
        """A read fails by the first window that starts at or below its stamp and was
        still open when the read was accepted."""
        for window in self.windows:
            if txn.stamp >= window.first and (
                    window.reads_before is None or txn.index < window.reads_before):
                return window
        return None


# ============================================================================
# Model
# ============================================================================

class RefModel:
    """Accepted AXI traffic in, legal fabric outcomes out."""

    def __init__(self, relaxed_en=True, merge_en=True):
        self.relaxed_en = relaxed_en
        self.merge_en = merge_en
        self.writes = []
        self.reads = []
        self.lines = []
        self.strict_txns = []
        self.open_line = None
        self.w_queue = deque()
        self.pending_by_addr = {}
        self.strict_lines_by_addr = {}
        self.oldest = 0
        self.b_pending = {}
        self.r_pending = {}
        self.commits = 0
        self.errors = []

    # Acceptance
    def accept_aw(self, awid, addr, length, size, burst, lock, user, cycle):
        strict = not (self.relaxed_en and (user & 1))
        seq = None
        if strict:
            seq = len(self.strict_txns) + 1
        txn = WriteTxn(len(self.writes), awid, addr, length, size, burst, lock, user,
                       strict, seq, cycle)
        self.writes.append(txn)
        if strict:
            self.strict_txns.append(txn)
        self.w_queue.append(txn)
        self.b_pending.setdefault(awid, deque()).append(txn)
        return txn

    def accept_w(self, data, strb, last, cycle):
        if not self.w_queue:
            return self._error(f"cycle {cycle}: W beat with no accepted AW")
        txn = self.w_queue[0]
        beat = txn.beats_seen
        if beat >= len(txn.beats):
            return self._error(f"cycle {cycle}: {txn} got more W beats than AWLEN")
        expect_last = beat == len(txn.beats) - 1
        if bool(last) != expect_last:
            self._error(f"cycle {cycle}: {txn} beat {beat} WLAST={last}, expected {int(expect_last)}")
        txn.beats_seen += 1

        if txn.rejected:
            # One all-zero-mask line stands for the whole burst
            if beat == 0:
                line = self._new_line(txn, txn.addr // LINE_BYTES)
                line.closed = True
        else:
            beat_addr = txn.beats[beat]
            lo, hi = beat_lanes(beat_addr, txn.size)
            if strb & ~lane_mask(lo, hi):
                self._error(f"cycle {cycle}: {txn} beat {beat} strobes 0x{strb:x} outside lanes {lo}..{hi}")
            line_addr = beat_addr // LINE_BYTES
            line = self.open_line
            if line is None or line.txn is not txn or line.addr != line_addr:
                self._close_open()
                line = self._new_line(txn, line_addr)
                self.open_line = line
            bits = mask_bits(strb)
            line.data = (line.data & ~bits) | (data & bits)
            line.mask |= strb

        if expect_last:
            self._close_open()
            txn.complete = True
            self.w_queue.popleft()

    def accept_ar(self, arid, addr, length, size, burst, cycle):
        txn = ReadTxn(len(self.reads), arid, addr, length, size, burst,
                      len(self.strict_txns), cycle)
        self.reads.append(txn)
        self.r_pending.setdefault(arid, deque()).append(txn)
        return txn

    def _new_line(self, txn, line_addr):
        line = Line(len(self.lines), txn, line_addr)
        self.lines.append(line)
        txn.lines.append(line)
        return line

    def _close_open(self):
        line = self.open_line
        if line is None:
            return
        line.closed = True
        self.open_line = None
        if not line.empty:
            self.pending_by_addr.setdefault(line.addr, deque()).append(line)
            if line.txn.strict:
                self.strict_lines_by_addr.setdefault(line.addr, []).append(line)

    # Fabric outcomes
    def on_commit(self, addr, mask, data, pre_image, history_pos, cycle):
        """Match one COMMIT seen at the home to the line it must be."""
        queue = self.pending_by_addr.get(addr)
        if not queue:
            return self._error(f"cycle {cycle}: COMMIT to line 0x{addr:x} with no accepted write waiting")
        line = queue[0]
        if not line.closed:
            return self._error(f"cycle {cycle}: COMMIT of {line} before its last beat was accepted")

        self._advance_oldest()
        if line.txn.strict and self.lines[self.oldest] is not line:
            older = self.lines[self.oldest]
            self._error(f"cycle {cycle}: strict {line} committed ahead of older {older}")

        expected_mask = line.mask
        bits = mask_bits(expected_mask)
        if self.merge_en:
            if mask != FULL_MASK:
                self._error(f"cycle {cycle}: {line} COMMIT mask 0x{mask:016x}, merge builds commit full lines")
            elif (data & ~bits) != (pre_image & ~bits):
                self._error(f"cycle {cycle}: {line} merged bytes differ from the home copy")
        elif mask != expected_mask:
            self._error(f"cycle {cycle}: {line} COMMIT mask 0x{mask:016x}, expected 0x{expected_mask:016x}")
        if (data & bits) != (line.data & bits):
            diff = [i for i in range(LINE_BYTES)
                    if (expected_mask >> i) & 1
                    and ((data >> 8 * i) & 0xFF) != ((line.data >> 8 * i) & 0xFF)]
            self._error(f"cycle {cycle}: {line} COMMIT data differs at bytes {diff[:8]}")

        queue.popleft()
        line.committed = True
        line.history_pos = history_pos
        line.commit_cycle = cycle
        self.commits += 1
        return line

    def requester(self, addr):
        queue = self.pending_by_addr.get(addr)
        return queue[0] if queue else None

    def on_comp(self, line, cycle):
        line.comp_cycle = cycle

    def excused(self, line):
        """A line that may end without a commit; the plain model has none."""
        return False

    def _advance_oldest(self):
        lines = self.lines
        while self.oldest < len(lines) and (lines[self.oldest].committed or lines[self.oldest].empty
                                            or self.excused(lines[self.oldest])):
            self.oldest += 1

    # AXI responses
    def on_b(self, bid, bresp, cycle):
        queue = self.b_pending.get(bid)
        if not queue:
            return self._error(f"cycle {cycle}: B with ID {bid} and no write outstanding")
        txn = queue.popleft()
        txn.bresp = bresp
        if not txn.complete:
            self._error(f"cycle {cycle}: B for {txn} before its last W beat")
        expected = RESP_SLVERR if txn.rejected else RESP_OKAY
        if bresp != expected:
            self._error(f"cycle {cycle}: B for {txn} is {bresp}, expected {expected}")
        for line in txn.lines:
            if line.empty:
                continue
            if line.comp_cycle is None or line.comp_cycle >= cycle:
                self._error(f"cycle {cycle}: B for {txn} before the COMP of {line}")
                break
        return txn

    def _take_r_beat(self, rid, rlast, cycle):
        """Read and beat number of an R beat of this ID, with RLAST checked."""
        queue = self.r_pending.get(rid)
        if not queue:
            self._error(f"cycle {cycle}: R beat with ID {rid} and no read outstanding")
        txn = queue[0]
        beat = txn.beats_seen
        txn.beats_seen += 1
        last = beat == len(txn.beats) - 1
        if bool(rlast) != last:
            self._error(f"cycle {cycle}: {txn} beat {beat} RLAST={rlast}, expected {int(last)}")
        if last:
            queue.popleft()
        return txn, beat, last

    def on_r(self, rid, rdata, rresp, rlast, cycle, history):
        txn, beat, last = self._take_r_beat(rid, rlast, cycle)
        if txn.rejected:
            if rresp != RESP_SLVERR or rdata != 0:
                self._error(f"cycle {cycle}: rejected {txn} beat {beat} RRESP={rresp}, "
                            f"expected SLVERR with zero data")
            return txn
        if rresp != RESP_OKAY:
            return self._error(f"cycle {cycle}: {txn} beat {beat} RRESP={rresp}, expected OKAY")

        # RDATA carries the whole line holding the beat
        beat_addr = txn.beats[beat]
        line_addr = beat_addr // LINE_BYTES
        got = rdata
        txn.values.append(got)

        # Oldest acceptable version of the line
        if txn.stamp and not self.strict_txns[txn.stamp - 1].complete:
            return self._error(f"cycle {cycle}: {txn} returned before the data of older strict "
                               f"{self.strict_txns[txn.stamp - 1]} was accepted")
        floor = 0
        for line in self.strict_lines_by_addr.get(line_addr, ()):
            if line.txn.seq > txn.stamp:
                break
            if not line.committed:
                return self._error(f"cycle {cycle}: {txn} returned line 0x{line_addr:x} before "
                                   f"older strict {line} committed")
            floor = max(floor, line.history_pos)

        versions = history.versions(line_addr)
        for pos in range(len(versions) - 1, floor - 1, -1):
            if versions[pos] == got:
                return txn
        self._error(f"cycle {cycle}: {txn} beat {beat} line 0x{line_addr:x} data matches no "
                    f"version at or after {floor} of {len(versions)}")
        return txn

    # End of test
    def check_drained(self):
        for line in self.lines:
            if line.empty or self.excused(line):
                continue
            if not line.committed:
                self._error(f"end: {line} never committed")
            elif line.comp_cycle is None:
                self._error(f"end: {line} never completed")
        for queue in self.b_pending.values():
            for txn in queue:
                self._error(f"end: {txn} never got B")
        for queue in self.r_pending.values():
            for txn in queue:
                self._error(f"end: {txn} got {txn.beats_seen} of {len(txn.beats)} R beats")
        for txn in self.w_queue:
            self._error(f"end: {txn} got {txn.beats_seen} of {len(txn.beats)} W beats")

    def final_check(self, history):
        self.check_drained()

        # Final memory image, folded from the stimulus
        for addr in history.addresses():
            image = history.initial(addr)
            for kind, payload in history.events(addr):
                if kind == "phantom":
                    image = payload
                else:
                    bits = mask_bits(payload.mask)
                    image = (image & ~bits) | (payload.data & bits)
            if image != history.memory(addr):
                self._error(f"end: memory line 0x{addr:x} differs from the model image")
        return self.errors

    def _error(self, msg):
        self.errors.append(msg)
        raise AssertionError(msg)


# ============================================================================
# Containment with unseen retirement cycles
# ============================================================================

class FailingLine:
    __slots__ = ("line", "first", "low", "high")

    def __init__(self, line, first, low):
        self.line = line
        self.first = first
        self.low = low
        self.high = None


class WorldView:
    """Windows of one world, and whether each clear closed one."""
    __slots__ = ("windows", "closed", "open")

    def __init__(self):
        self.windows = []
        self.closed = []
        self.open = None


class ContainmentWorlds:
    """Containment windows when the cycle in which a failed line retires is not seen.

    A failed line opens its window in the cycle it retires as the head, which no
    port shows. Failed lines retire in line order, and each lies between the
    clears that its failure and a later strict commit bound. A world places
    every failed line between two clears. Every placement that the observed
    bounds allow is kept, and an observation drops the worlds it contradicts.
    A clear that takes effect in the cycle a window opens finds it not yet open.
    """

    def __init__(self):
        self.clears = []
        self.failing = []
        self.worlds = [()]
        self.views = {}

    # Events
    def slots_through(self, cycle):
        return sum(1 for clear in self.clears if clear[0] <= cycle)

    def fail(self, line, first, cycle):
        """Line `line` fails on its own; its window would start at `first`."""
        record = FailingLine(line, first, self.slots_through(cycle))
        index = len(self.failing)
        while index and self.failing[index - 1].line.order > line.order:
            index -= 1
        self.failing.insert(index, record)
        top = len(self.clears)
        worlds = []
        for world in self.worlds:
            low = max(record.low, world[index - 1] if index else 0)
            high = min(top, world[index]) if index < len(world) else top
            worlds += [world[:index] + (slot,) + world[index:] for slot in range(low, high + 1)]
        self._replace(worlds)

    def clear(self, cycle, last, reads_before):
        """A clear takes effect at strict sequence `last` after `reads_before` ARs."""
        top = len(self.clears)
        self.clears.append((cycle, last, reads_before))
        worlds = []
        for world in self.worlds:
            worlds.append(world)
            # Lines still free to retire after this clear move past it, youngest first
            moved = list(world)
            for index in range(len(world) - 1, -1, -1):
                if world[index] != top or self.failing[index].high is not None:
                    break
                moved[index] = top + 1
                worlds.append(tuple(moved))
        self._replace(worlds)

    def retired_before(self, order, cycle):
        """Every failed line older than line `order` retired before `cycle`."""
        bound = sum(1 for clear in self.clears if clear[0] < cycle)
        changed = False
        for index, record in enumerate(self.failing):
            if record.line.order >= order:
                break
            if record.high is None or record.high > bound:
                record.high = bound
                changed = True
        if changed:
            self.keep(lambda world, view: all(
                record.high is None or world[index] <= record.high
                for index, record in enumerate(self.failing)))

    # Worlds
    def _replace(self, worlds):
        # Worlds with the same windows and the same lines free to move past the next clear
        # have the same future, so one of them is kept
        self.views = {}
        top = len(self.clears)
        kept = {}
        for world in worlds:
            view = self.view(world)
            key = (tuple((window.first, window.last, window.reads_before, window.opener.order)
                         for window in view.windows),
                   tuple(view.closed),
                   tuple(slot if slot >= top - 1 else -1 for slot in world))
            kept.setdefault(key, world)
        self.worlds = list(kept.values())

    def view(self, world):
        view = self.views.get(world)
        if view is not None:
            return view
        view = WorldView()
        index = 0
        for slot in range(len(self.clears) + 1):
            while index < len(self.failing) and world[index] == slot:
                record = self.failing[index]
                index += 1
                line = record.line
                if view.open is not None:
                    continue
                if line.txn.strict and any(window.first <= line.txn.seq <= window.last
                                           for window in view.windows):
                    continue
                view.open = Window(record.first, line)
                view.windows.append(view.open)
            if slot < len(self.clears):
                _, last, reads_before = self.clears[slot]
                view.closed.append(view.open is not None)
                if view.open is not None:
                    view.open.last = last
                    view.open.reads_before = reads_before
                    view.open = None
        self.views[world] = view
        return view

    def keep(self, accept):
        """Keep the worlds for which accept(world, view) holds; False when none is left."""
        kept = [world for world in self.worlds if accept(world, self.view(world))]
        if not kept:
            return False
        if len(kept) != len(self.worlds):
            self.worlds = kept
        return True

    def views_all(self):
        return [self.view(world) for world in self.worlds]

    # Outcomes in one world
    @staticmethod
    def holds_line(view, line):
        txn = line.txn
        if not txn.strict:
            return False
        for window in view.windows:
            opener = window.opener
            if opener.txn is txn and opener.order > line.order:
                continue
            if window.first <= txn.seq and (window.last is None or txn.seq <= window.last):
                return True
        return False

    @staticmethod
    def holds_read(view, txn):
        return any(window.first <= txn.stamp and (window.last is None or txn.index < window.reads_before)
                   for window in view.windows)
