# ============================================================================
# mmu_model.py : transaction-level reference model of the IOMMU
# ============================================================================

from bisect import bisect_left, bisect_right
from collections import namedtuple

from mmu_tables import (
    CONTEXT_BYTES, LEVEL_SHIFT, LEVEL_SIZE, LAST_LEVEL, MODE_INPUT_BITS, MODE_OFF,
    MODE_START_LEVEL, PA_BITS, PA_MASK, PAGE_BYTES, RESP_OKAY,
    SIZE_1G, SIZE_BYTES, SIZE_SHIFT, Context, Pte, level_index)

INFINITY = float("inf")
WORD_MASK = 0xFFFF_FFFF
PATH_LIMIT = 4096

# ============================================================================
# Codes
# ============================================================================

CAUSE_DEVICE_RANGE = 1
CAUSE_CONTEXT = 2
CAUSE_WALK_ERROR = 3
CAUSE_TRANSLATION = 4
CAUSE_PERMISSION = 5
CAUSE_ACCESS = 6
CAUSE_ADDRESS_SIZE = 7
CAUSE_CROSS_4K = 8
CAUSE_DISABLED = 9
CAUSE_NAMES = {
    CAUSE_DEVICE_RANGE: "DEVICE_RANGE", CAUSE_CONTEXT: "CONTEXT", CAUSE_WALK_ERROR: "WALK_ERROR",
    CAUSE_TRANSLATION: "TRANSLATION", CAUSE_PERMISSION: "PERMISSION", CAUSE_ACCESS: "ACCESS",
    CAUSE_ADDRESS_SIZE: "ADDRESS_SIZE", CAUSE_CROSS_4K: "CROSS_4K", CAUSE_DISABLED: "DISABLED",
}

STAGE_NONE = 0
STAGE_1 = 1
STAGE_2 = 2

INV_ALL = 1
INV_VMID = 2
INV_DEVICE = 3
INV_DEVICE_IOVA = 4
INV_VMID_IPA = 5
INV_SYNC = 6
INV_COMMANDS = (INV_ALL, INV_VMID, INV_DEVICE, INV_DEVICE_IOVA, INV_VMID_IPA, INV_SYNC)

BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2

# Registers
REG_ID = 0x000
REG_CTRL = 0x004
REG_DCT_BASE_LO = 0x008
REG_DCT_BASE_HI = 0x00C
REG_DCT_LIMIT = 0x010
REG_FLT_STATUS = 0x020
REG_FLT_POP = 0x024
REG_FLT_REC0 = 0x028
REG_FLT_REC1 = 0x02C
REG_FLT_IOVA_LO = 0x030
REG_FLT_IOVA_HI = 0x034
REG_FLT_IPA_LO = 0x038
REG_FLT_IPA_HI = 0x03C
REG_INV_CMD = 0x040
REG_INV_DEVICE = 0x044
REG_INV_VMID = 0x048
REG_INV_ADDR_LO = 0x04C
REG_INV_ADDR_HI = 0x050
REG_INV_STATUS = 0x054
REG_CONT_STATUS = 0x060
REG_CONT_CLEAR = 0x064
REG_CONT_CLEAR_ALL = 0x068
REG_CONT_DEVICE0 = 0x080
REG_EVT_LOOKUPS = 0x0A0
REG_EVT_MISSES = 0x0A4
REG_EVT_WALK_READS = 0x0A8
REG_EVT_FAULTS = 0x0AC
REG_EVT_CONTAINED = 0x0B0
RECORD_REGISTERS = (REG_FLT_REC0, REG_FLT_REC1, REG_FLT_IOVA_LO, REG_FLT_IOVA_HI,
                    REG_FLT_IPA_LO, REG_FLT_IPA_HI)

ID_VALUE = 0x494F_4D01
CTRL_ENABLE = 1 << 0
CTRL_BYPASS = 1 << 1
CTRL_FAULT_IRQ_EN = 1 << 2
CTRL_INV_IRQ_EN = 1 << 3
FLT_OVERFLOW = 1 << 8
INV_BUSY = 1 << 0
INV_DONE = 1 << 1
CONT_ALL = 1 << 8
CONT_DEVICE_VALID = 1 << 31

# Writable bits of each read-write register
RW_MASKS = {
    REG_CTRL: 0xF,
    REG_DCT_BASE_LO: 0xFFFF_F000,
    REG_DCT_BASE_HI: 0xFFFF,
    REG_DCT_LIMIT: 0x1_FFFF,
    REG_INV_DEVICE: 0xFFFF,
    REG_INV_VMID: 0xFFFF,
    REG_INV_ADDR_LO: 0xFFFF_F000,
    REG_INV_ADDR_HI: WORD_MASK,
}
WRITE_ONLY = (REG_FLT_POP, REG_INV_CMD, REG_CONT_CLEAR, REG_CONT_CLEAR_ALL)
COUNTERS = (REG_EVT_LOOKUPS, REG_EVT_MISSES, REG_EVT_WALK_READS, REG_EVT_FAULTS, REG_EVT_CONTAINED)


class ModelError(Exception):
    """The model was driven in a way it cannot follow."""


class CheckError(AssertionError):
    """The design did something the specification does not allow."""


# ============================================================================
# Outcomes and records
# ============================================================================

FORWARD = "forward"
FAULT = "fault"
CONTAINED = "contained"

Fault = namedtuple("Fault", "cause stage level ipa")
Outcome = namedtuple("Outcome", "action pa fault suppressed")
FaultRecord = namedtuple("FaultRecord", "cause stage level write priv axi_id device iova ipa")


def forwarded(pa):
    return Outcome(FORWARD, pa, None, False)


def faulted(cause, stage=STAGE_NONE, level=0, ipa=0, suppressed=False):
    return Outcome(FAULT, None, Fault(cause, stage, level, ipa if stage == STAGE_2 else 0), suppressed)


CONTAINED_OUTCOME = Outcome(CONTAINED, None, None, False)


def describe(outcome):
    if outcome.action == FORWARD:
        return f"forward to 0x{outcome.pa:x}"
    if outcome.action == CONTAINED:
        return "contained"
    fault = outcome.fault
    text = (f"fault {CAUSE_NAMES[fault.cause]} stage {fault.stage} level {fault.level} "
            f"ipa 0x{fault.ipa:x}")
    return text + (" suppressed" if outcome.suppressed else "")


def record_registers(record):
    """FLT_REC0 .. FLT_IPA_HI as software reads them for one record."""
    ipa = record.ipa & PA_MASK
    return {
        REG_FLT_REC0: (record.cause | record.stage << 4 | record.level << 6 | record.write << 8
                       | record.priv << 9 | record.axi_id << 16),
        REG_FLT_REC1: record.device,
        REG_FLT_IOVA_LO: record.iova & WORD_MASK,
        REG_FLT_IOVA_HI: record.iova >> 32 & WORD_MASK,
        REG_FLT_IPA_LO: ipa & WORD_MASK,
        REG_FLT_IPA_HI: ipa >> 32 & 0xFFFF,
    }


def record_from_registers(words):
    """FaultRecord from a dict of the six record register values."""
    rec0 = words[REG_FLT_REC0]
    return FaultRecord(
        cause=rec0 & 0xF, stage=rec0 >> 4 & 3, level=rec0 >> 6 & 3, write=rec0 >> 8 & 1,
        priv=rec0 >> 9 & 1, axi_id=rec0 >> 16 & 0xFF, device=words[REG_FLT_REC1] & 0xFFFF,
        iova=words[REG_FLT_IOVA_HI] << 32 | words[REG_FLT_IOVA_LO],
        ipa=(words[REG_FLT_IPA_HI] & 0xFFFF) << 32 | words[REG_FLT_IPA_LO])


def crosses_4k(addr, length, size, burst):
    if burst != BURST_INCR:
        return False
    last = (addr & ~((1 << size) - 1)) + (length + 1) * (1 << size) - 1
    return (addr >> 12) != (last >> 12)


# ============================================================================
# Transactions
# ============================================================================

QUEUED = "queued"
LEFT_FORWARDED = "forwarded"
LEFT_TERMINATED = "terminated"


class Txn:
    """One accepted AW or AR and what has been seen of it."""

    def __init__(self, serial, write, index, axi_id, addr, length, size, burst, lock, cache,
                 prot, qos, region, device, relaxed, cycle, stamp):
        self.serial = serial
        self.write = write
        self.index = index
        self.axi_id = axi_id
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.lock = lock
        self.cache = cache
        self.prot = prot
        self.qos = qos
        self.region = region
        self.device = device
        self.relaxed = int(bool(relaxed)) if write else 0
        self.cycle = cycle
        self.stamp = stamp
        self.state = QUEUED
        self.leave_cycle = None
        self.leave_stamp = None
        self.outcome = None
        self.beats = []
        self.down_beats = 0
        self.down_responses = []
        self.up_beats = 0
        self.responded = False
        self.response_cycle = None
        self.term_exact = True

    @property
    def priv(self):
        return self.prot & 1

    @property
    def strict(self):
        return self.write and not self.relaxed

    @property
    def channel(self):
        return "AW" if self.write else "AR"

    def older_than(self, other):
        """Acceptance order across the two queues: an AW in the same cycle counts as older."""
        if self.write == other.write:
            return self.index < other.index
        if self.cycle != other.cycle:
            return self.cycle < other.cycle
        return self.write

    def __repr__(self):
        kind = ("strict " if self.strict else "relaxed ") if self.write else ""
        return (f"{kind}{self.channel}#{self.index}(id={self.axi_id} dev={self.device} "
                f"addr=0x{self.addr:x} len={self.length} cycle={self.cycle})")


# ============================================================================
# Cache candidates
# ============================================================================
# Every entry a cache may hold is kept as a candidate with the earliest stamp
# at which it could have been filled and the invalidation that removed it.

Candidate = namedtuple("Candidate", "kind device vmid grain base value born killed")

CTX = "ctx"
S1WC = "s1"
S2TLB = "s2"
IOTLB = "tlb"


def candidate_covers(candidate, address):
    if candidate.kind in (IOTLB, S2TLB):
        shift = SIZE_SHIFT[candidate.grain]
    elif candidate.kind == S1WC:
        shift = LEVEL_SHIFT[candidate.grain]
    else:
        return True
    return (address >> shift) == (candidate.base >> shift)


class Command:
    def __init__(self, number, kind, device, vmid, addr, cycle, stamp):
        self.number = number
        self.kind = kind
        self.device = device
        self.vmid = vmid
        self.addr = addr & PA_MASK & ~(PAGE_BYTES - 1)
        self.cycle = cycle
        self.stamp = stamp
        self.completed_cycle = None
        self.completed_stamp = None

    def matches(self, candidate):
        kind = self.kind
        if kind == INV_ALL:
            return True
        if kind == INV_VMID:
            return candidate.kind != CTX and candidate.vmid == self.vmid
        if kind == INV_DEVICE:
            return candidate.kind in (CTX, IOTLB, S1WC) and candidate.device == self.device
        if kind == INV_DEVICE_IOVA:
            return (candidate.kind in (IOTLB, S1WC) and candidate.device == self.device
                    and candidate_covers(candidate, self.addr))
        if kind == INV_VMID_IPA:
            if candidate.kind in (IOTLB, S1WC):
                return candidate.vmid == self.vmid
            return (candidate.kind == S2TLB and candidate.vmid == self.vmid
                    and candidate_covers(candidate, self.addr))
        return False

    def __repr__(self):
        return f"command#{self.number}(kind={self.kind} cycle={self.cycle})"


# ============================================================================
# Walk paths
# ============================================================================

Access = namedtuple("Access", "write priv table")
TABLE_ACCESS = Access(False, True, True)
Stage2Result = namedtuple("Stage2Result", "pa size r w")


class _Path:
    """One run of the walk, following a fixed list of choices."""

    def __init__(self, model, txn, prefix, last_stamp, final, cached=True):
        self.model = model
        self.txn = txn
        self.prefix = prefix
        self.taken = []
        self.counts = []
        self.t_min = txn.stamp
        self.t_max = last_stamp
        self.final = final
        self.cached = cached
        self.tags = {(None, self.epoch(txn.stamp)): txn.stamp}
        self.groups = {}
        self.fills = []
        self.reads = []
        self.excluded = None

    def choose(self, options):
        if not options:
            raise ModelError("walk with no option left")
        position = len(self.taken)
        pick = self.prefix[position] if position < len(self.prefix) else 0
        self.taken.append(pick)
        self.counts.append(len(options))
        return options[pick]

    def next_prefix(self):
        position = len(self.taken) - 1
        while position >= 0 and self.taken[position] + 1 >= self.counts[position]:
            position -= 1
        if position < 0:
            return None
        return self.taken[:position] + [self.taken[position] + 1]

    def read(self, address):
        # A line content seen again later is offered once, at its earliest
        # stamp, because that choice allows every later read the others allow
        states = []
        seen = set()
        for state in self.model.memory.line_states(address, self.t_min, self.t_max):
            content = (state[1], tuple(state[2]))
            if content not in seen:
                seen.add(content)
                states.append(state)
        stamp, resp, words = self.choose(states)
        self.t_min = max(self.t_min, stamp)
        self._tag([(killed, max(born, stamp)) for (killed, _), born in self.tags.items()])
        self.reads.append(address & ~63)
        return resp, words

    def hits(self, kind, owner, predicate):
        if not self.cached:
            return [None]
        bucket = self.model.candidates.get(kind, {}).get(owner, {})
        groups = {}
        for candidate in bucket.values():
            if predicate(candidate) and self.usable(candidate):
                groups.setdefault(candidate._replace(born=0, killed=None), []).append(candidate)

        # Entries that differ only in when they were filled and removed walk
        # alike, so each such group is one choice that carries all their tags
        hits = [None]
        for members in groups.values():
            self.groups[members[0]] = members
            hits.append(members[0])
        return hits

    def usable(self, candidate):
        """An entry removed by a command is usable only by a transaction accepted
        at or before the command's INV_CMD edge, and not once it completed."""
        if candidate.born > self.t_max:
            return False
        if candidate.killed is None:
            return True
        command = self.model.commands[candidate.killed]
        if self.txn.cycle > command.cycle or command is self.excluded:
            return False
        return not (self.final and command.completed_cycle is not None)

    def epoch(self, stamp):
        return bisect_right(self.model.commands, stamp, key=lambda command: command.stamp)

    def _tag(self, pairs):
        """Keep the earliest stamp of each removing command and epoch. Two stamps
        with no command between them give the same entry, so only the earlier
        one matters."""
        tags = {}
        for killed, born in pairs:
            key = (killed, self.epoch(born))
            if born < tags.get(key, INFINITY):
                tags[key] = born
        self.tags = tags

    def use(self, candidate):
        """Take on the tags of every entry of the group."""
        pairs = []
        for (killed, _), born in self.tags.items():
            for member in self.groups.get(candidate, [candidate]):
                if member.killed is None:
                    combined = killed
                else:
                    combined = member.killed if killed is None else min(killed, member.killed)
                pairs.append((combined, max(born, member.born)))
        self._tag(pairs)

    def fill(self, kind, device, vmid, grain, base, value):
        if self.cached:
            for (killed, _), born in self.tags.items():
                self.fills.append(Candidate(kind, device, vmid, grain, base, value, born, killed))


def _walk_error(resp):
    return resp != RESP_OKAY


def check_pte(pte, level, stage, access):
    """Fault cause of one PTE in the specification's check order, or None."""
    if not pte.v or pte.reserved or (pte.w and not pte.r):
        return CAUSE_TRANSLATION
    if pte.pointer:
        return CAUSE_TRANSLATION if level == LAST_LEVEL else None
    if level == 0:
        return CAUSE_TRANSLATION
    if (level == 1 and pte.ppn & 0x3FFFF) or (level == 2 and pte.ppn & 0x1FF):
        return CAUSE_TRANSLATION
    if not pte.a:
        return CAUSE_ACCESS
    if not pte.r and not access.write:
        return CAUSE_PERMISSION
    if access.write and not pte.w:
        return CAUSE_PERMISSION
    if stage == STAGE_1 and not access.priv and not pte.u:
        return CAUSE_PERMISSION
    if access.write and not pte.d:
        return CAUSE_ACCESS
    return None


def _permits(r, w, u, access, check_u):
    if access.write:
        if not w:
            return False
    elif not r:
        return False
    return not (check_u and not access.priv and not u)


# ============================================================================
# Containment table
# ============================================================================

class _ContainEvent:
    __slots__ = ("writer", "low", "cycle", "device", "maybe", "fallback", "ended", "last_end",
                 "fallback_ended", "fallback_last_end")

    def __init__(self, writer, low, cycle):
        self.writer = writer
        self.low = low
        self.cycle = cycle
        self.device = writer.device
        self.maybe = False
        self.fallback = False
        self.ended = INFINITY
        self.last_end = INFINITY
        self.fallback_ended = INFINITY
        self.fallback_last_end = INFINITY


# ============================================================================
# Model
# ============================================================================

class MmuModel:
    """Expected outcome of every transaction, register and containment state."""

    def __init__(self, memory, fault_depth=16, contain_entries=8):
        self.memory = memory
        self.fault_depth = fault_depth
        self.contain_entries = contain_entries
        self.writes = []
        self.reads = []
        self.candidates = {}
        self.commands = []
        self.regs = {offset: 0 for offset in RW_MASKS}
        self.ctrl_history = [(-1, 0)]
        self.dct_history = [[0, 0, 0, False]]
        self.clears = []
        self.records_pushed = 0
        self.records_possible_max = 0
        self.pops = 0
        self.overflow_seen = False
        self.overflow_cleared_at = -1
        self.done = False
        self.inv_pending = None
        self._refresh_stamp = {}
        self.on_complete = None
        self.in_flight = {}
        self.ambiguous = {}
        self._fault_cache = {}
        self._contain_cache = None
        self._contain_open = set()
        self._contain_version = 0
        self.oldest_queued = {True: 0, False: 0}

    # ------------------------------------------------------------------ acceptance
    def accept_aw(self, cycle, axi_id, addr, length=0, size=6, burst=BURST_INCR, lock=0, cache=0,
                  prot=0, qos=0, region=0, device=0, relaxed=0):
        txn = Txn(len(self.writes) + len(self.reads), True, len(self.writes), axi_id, addr, length,
                  size, burst, lock, cache, prot, qos, region, device, relaxed, cycle,
                  self.memory.tick())
        self.writes.append(txn)
        self.in_flight[txn.serial] = txn
        self._generate(txn)
        return txn

    def accept_ar(self, cycle, axi_id, addr, length=0, size=6, burst=BURST_INCR, lock=0, cache=0,
                  prot=0, qos=0, region=0, device=0):
        txn = Txn(len(self.writes) + len(self.reads), False, len(self.reads), axi_id, addr, length,
                  size, burst, lock, cache, prot, qos, region, device, 0, cycle, self.memory.tick())
        self.reads.append(txn)
        self.in_flight[txn.serial] = txn
        self._generate(txn)
        return txn

    def ctrl_at(self, cycle):
        value = 0
        for write_cycle, written in self.ctrl_history:
            if write_cycle <= cycle:
                value = written
        return value

    # ------------------------------------------------------------------ translation
    def outcomes(self, txn, final=False):
        """Every outcome the specification allows for `txn` as things stand now."""
        contained = self.containment(txn)
        if contained is True:
            return frozenset({CONTAINED_OUTCOME})
        results = set(self._translations(txn, final))
        if contained is None:
            results.add(CONTAINED_OUTCOME)
        return frozenset(results)

    def record(self, txn, outcome):
        """Fault record that `outcome` pushes, or None."""
        if outcome.action != FAULT or outcome.suppressed:
            return None
        fault = outcome.fault
        return FaultRecord(fault.cause, fault.stage, fault.level, int(txn.write), txn.priv,
                           txn.axi_id, txn.device, txn.addr, fault.ipa & PA_MASK)

    def translate_uncached(self, device, iova, write=False, priv=True, length=0, size=6,
                           burst=BURST_INCR):
        """Outcome and walk-port line addresses of a cold walk on today's tables."""
        probe = Txn(-1, write, -1, 0, iova, length, size, burst, 0, 0, int(priv), 0, 0, device,
                    0, INFINITY, self.memory.stamp)
        path = _Path(self, probe, [], self.memory.stamp, True, cached=False)
        return self._translate_path(path), path.reads

    def _translations(self, txn, final):
        if crosses_4k(txn.addr, txn.length, txn.size, txn.burst):
            return {faulted(CAUSE_CROSS_4K)}
        ctrl = self.ctrl_at(txn.cycle)
        if not ctrl & CTRL_ENABLE:
            if not ctrl & CTRL_BYPASS:
                return {faulted(CAUSE_DISABLED)}
            if txn.addr >> PA_BITS:
                return {faulted(CAUSE_ADDRESS_SIZE)}
            return {forwarded(txn.addr)}
        self._refresh_in_flight(exclude=txn)
        last = txn.leave_stamp if txn.leave_stamp is not None else self.memory.stamp
        return self._enumerate(txn, last, final)

    def _generate(self, txn):
        """Walks a transaction may have done so far, kept as cache candidates."""
        if txn.state == QUEUED:
            self._refresh_stamp[txn.serial] = self.memory.stamp
        if crosses_4k(txn.addr, txn.length, txn.size, txn.burst):
            return
        ctrl = self.ctrl_at(txn.cycle)
        if ctrl & CTRL_ENABLE:
            last = txn.leave_stamp if txn.leave_stamp is not None else self.memory.stamp
            self._enumerate(txn, last, False)

    def _refresh_in_flight(self, exclude):
        for txn in list(self.in_flight.values()):
            if txn is not exclude and self._refresh_stamp.get(txn.serial) != self.memory.stamp:
                self._generate(txn)

    def _enumerate(self, txn, last, final):
        results = set()
        fills = []
        prefix = []
        for _ in range(PATH_LIMIT):
            path = _Path(self, txn, prefix, last, final)
            results.add(self._translate_path(path))
            fills.extend(path.fills)
            prefix = path.next_prefix()
            if prefix is None:
                for candidate in fills:
                    self._add_candidate(candidate)
                return results
        raise ModelError(f"{txn}: more than {PATH_LIMIT} walk paths")

    def _dct_options(self, txn, path):
        """DCT_BASE and DCT_LIMIT values a walk may use. A replaced value stays
        usable until an ALL command issued after the change completes."""
        history = self.dct_history
        if not path.cached:
            return [history[-1]]
        options = []
        for position, entry in enumerate(history):
            stamp = entry[0]
            if stamp > path.t_max:
                break
            end = INFINITY
            if position + 1 < len(history):
                replaced = history[position + 1][0]
                end = INFINITY
                for command in self.commands:
                    if command.kind == INV_ALL and command.stamp > replaced:
                        end = INFINITY if command.completed_stamp is None else command.completed_stamp
                        break
            if end >= txn.stamp and entry not in options:
                options.append(entry)
        return options

    def _translate_path(self, path):
        txn = path.txn
        iova = txn.addr
        device = txn.device
        access = Access(txn.write, bool(txn.priv), False)

        # IOTLB
        if not iova >> PA_BITS:
            hit = path.choose(path.hits(IOTLB, device, lambda c: c.device == device and candidate_covers(c, iova)
                                        and _permits(*c.value[1:], access, True)))
            if hit is not None:
                path.use(hit)
                return forwarded(hit.value[0] | (iova & (SIZE_BYTES[hit.grain] - 1)))

        # Context
        dct = path.choose(self._dct_options(txn, path))
        dct_base, dct_limit = dct[1], min(dct[2], 1 << 16)
        if device >= dct_limit:
            return faulted(CAUSE_DEVICE_RANGE)
        hit = path.choose(path.hits(CTX, device, lambda c: c.device == device))
        if hit is None:
            resp, words = path.read((dct_base + device * CONTEXT_BYTES) & PA_MASK)
            if _walk_error(resp):
                return faulted(CAUSE_WALK_ERROR)
            context = Context.decode(words)
            if not context.v or context.malformed:
                return faulted(CAUSE_CONTEXT)
            path.fill(CTX, device, context.vmid, 0, 0, context)
        else:
            path.use(hit)
            context = hit.value
        suppress = bool(context.fsup)
        vmid = context.vmid

        # Stage 1
        s1_size = SIZE_1G
        s1_perm = (1, 1, 1)
        if context.s1_mode != MODE_OFF:
            start = MODE_START_LEVEL[context.s1_mode]
            if iova >> MODE_INPUT_BITS[context.s1_mode]:
                return faulted(CAUSE_ADDRESS_SIZE, STAGE_1, start, 0, suppress)
            hit = path.choose(path.hits(S1WC, device, lambda c: c.device == device and c.grain >= start
                                        and candidate_covers(c, iova)))
            if hit is not None:
                path.use(hit)
                level = hit.grain + 1
                table = hit.value
                table_is_pa = True
            else:
                level = start
                table = context.s1_root
                table_is_pa = context.s2_mode == MODE_OFF
            pending = None
            while True:
                entry = table + level_index(iova, level) * 8
                if table_is_pa:
                    entry_pa = entry
                else:
                    result = self._stage2(path, context, entry, TABLE_ACCESS, suppress)
                    if isinstance(result, Outcome):
                        return result
                    entry_pa = result.pa
                if pending is not None:
                    path.fill(S1WC, device, vmid, pending, iova & ~((1 << LEVEL_SHIFT[pending]) - 1),
                              entry_pa & ~(PAGE_BYTES - 1))
                resp, words = path.read(entry_pa)
                if _walk_error(resp):
                    return faulted(CAUSE_WALK_ERROR, STAGE_1, level, 0, suppress)
                pte = Pte.decode(words[(entry_pa >> 3) & 7])
                cause = check_pte(pte, level, STAGE_1, access)
                if cause is not None:
                    return faulted(cause, STAGE_1, level, 0, suppress)
                if pte.pointer:
                    pending = level
                    table = pte.address
                    table_is_pa = context.s2_mode == MODE_OFF
                    level += 1
                    continue
                s1_size = LEVEL_SIZE[level]
                ipa = pte.address | (iova & (SIZE_BYTES[s1_size] - 1))
                s1_perm = (pte.r, pte.w & pte.d, pte.u)
                break
        else:
            ipa = iova

        # Stage 2
        if context.s2_mode != MODE_OFF:
            if ipa >> MODE_INPUT_BITS[context.s2_mode]:
                return faulted(CAUSE_ADDRESS_SIZE, STAGE_2, MODE_START_LEVEL[context.s2_mode], ipa, suppress)
            result = self._stage2(path, context, ipa, access, suppress)
            if isinstance(result, Outcome):
                return result
            pa = result.pa
            s2_size = result.size
            s2_perm = (result.r, result.w)
        else:
            if ipa >> PA_BITS:
                return faulted(CAUSE_ADDRESS_SIZE, STAGE_NONE, 0, 0, suppress)
            pa = ipa
            s2_size = SIZE_1G
            s2_perm = (1, 1)

        # IOTLB fill
        size = min(s1_size, s2_size)
        mask = SIZE_BYTES[size] - 1
        value = (pa & ~mask, s1_perm[0] & s2_perm[0], s1_perm[1] & s2_perm[1], s1_perm[2])
        path.fill(IOTLB, device, vmid, size, iova & ~mask, value)
        return forwarded(pa)

    def _stage2(self, path, context, ipa, access, suppress):
        mode = context.s2_mode
        start = MODE_START_LEVEL[mode]
        vmid = context.vmid
        if ipa >> MODE_INPUT_BITS[mode]:
            return faulted(CAUSE_ADDRESS_SIZE, STAGE_2, start, ipa, suppress)
        hit = path.choose(path.hits(S2TLB, vmid, lambda c: c.vmid == vmid and candidate_covers(c, ipa)
                                    and _permits(c.value[1], c.value[2], 1, access, False)))
        if hit is not None:
            path.use(hit)
            return Stage2Result(hit.value[0] | (ipa & (SIZE_BYTES[hit.grain] - 1)), hit.grain,
                                hit.value[1], hit.value[2])
        table = context.s2_root
        level = start
        while True:
            entry = table + level_index(ipa, level) * 8
            resp, words = path.read(entry)
            if _walk_error(resp):
                return faulted(CAUSE_WALK_ERROR, STAGE_2, level, ipa, suppress)
            pte = Pte.decode(words[(entry >> 3) & 7])
            cause = check_pte(pte, level, STAGE_2, access)
            leaf_ok = (not pte.pointer and pte.a and cause in (None, CAUSE_PERMISSION, CAUSE_ACCESS))
            if leaf_ok:
                size = LEVEL_SIZE[level]
                path.fill(S2TLB, 0, vmid, size, ipa & ~(SIZE_BYTES[size] - 1),
                          (pte.address, pte.r, pte.w & pte.d))
            if cause is not None:
                return faulted(cause, STAGE_2, level, ipa, suppress)
            if pte.pointer:
                table = pte.address
                level += 1
                continue
            size = LEVEL_SIZE[level]
            return Stage2Result(pte.address | (ipa & (SIZE_BYTES[size] - 1)), size, pte.r, pte.w & pte.d)

    def _add_candidate(self, candidate):
        killed = candidate.killed
        for command in self.commands:
            if command.stamp > candidate.born and command.matches(candidate):
                if killed is None or command.number < killed:
                    killed = command.number
                break
        candidate = candidate._replace(killed=killed)
        owner = candidate.vmid if candidate.kind == S2TLB else candidate.device
        bucket = self.candidates.setdefault(candidate.kind, {}).setdefault(owner, {})
        key = candidate._replace(born=0)
        present = bucket.get(key)
        if present is None or candidate.born < present.born:
            bucket[key] = candidate

    def cache_candidates(self, kind):
        """Entries the cache of `kind` ("ctx", "s1", "s2", "tlb") may hold."""
        return [candidate for bucket in self.candidates.get(kind, {}).values()
                for candidate in bucket.values()]

    # ------------------------------------------------------------------ leaving the queues
    def resolve(self, txn, action, cycle, pa=None, exact=True):
        """Settle how `txn` left its queue, check it is allowed, and return the outcome.

        `exact` is False where the termination edge was not seen and `cycle` is
        only a bound. A termination with more than one allowed outcome keeps a
        frozenset of them, which a fault record read later narrows."""
        if txn.state != QUEUED:
            raise CheckError(f"{txn} left its queue twice")
        txn.leave_cycle = cycle
        txn.leave_stamp = self.memory.stamp
        allowed = self.outcomes(txn, final=True)
        listed = "; ".join(sorted(describe(outcome) for outcome in allowed))
        if action == FORWARD:
            matching = [outcome for outcome in allowed if outcome.action == FORWARD and outcome.pa == pa]
            if not matching:
                txn.leave_cycle = txn.leave_stamp = None
                raise CheckError(f"{txn} forwarded to 0x{pa:x} at cycle {cycle}, allowed: {listed}")
            txn.state = LEFT_FORWARDED
            txn.outcome = matching[0]
        else:
            terminations = frozenset(outcome for outcome in allowed if outcome.action != FORWARD)
            if not terminations:
                txn.leave_cycle = txn.leave_stamp = None
                raise CheckError(f"{txn} terminated at cycle {cycle}, allowed: {listed}")
            txn.state = LEFT_TERMINATED
            txn.term_exact = exact
            txn.outcome = terminations
            if len(terminations) == 1:
                self.settle(txn, next(iter(terminations)))
            else:
                self.ambiguous[txn.serial] = txn
                self._contain_version += 1
                self._check_forwarded_reads(txn)
        del self.in_flight[txn.serial]
        self._generate(txn)
        return txn.outcome

    def settle(self, txn, outcome):
        """Fix which of several allowed terminations happened."""
        if txn.outcome == outcome:
            return
        if outcome not in self.allowed_terminations(txn):
            raise CheckError(f"{txn} settled as {describe(outcome)}, which was not allowed")
        txn.outcome = outcome
        self.ambiguous.pop(txn.serial, None)
        if outcome.action == FAULT and not outcome.suppressed:
            self.records_pushed += 1
        if txn.write:
            self._contain_version += 1
            self._check_forwarded_reads(txn)

    def _check_forwarded_reads(self, writer):
        """No read forwarded earlier may be one that `writer`, now known to have
        faulted, contains."""
        if FAULT not in {outcome.action for outcome in self.allowed_terminations(writer)}:
            return
        event = next((event for event in self.contain_events() if event.writer is writer), None)
        if event is None:
            return
        first = bisect_left(self.reads, writer.cycle, key=lambda read: read.cycle)
        for read in self.reads[first:]:
            if read.state != LEFT_FORWARDED or not writer.older_than(read):
                continue
            if event.fallback is False and read.device != writer.device:
                continue
            if self.containment(read) is True:
                raise CheckError(f"{read} was forwarded at cycle {read.leave_cycle}, but {writer} "
                                 f"faulted and contains it")

    def allowed_terminations(self, txn):
        if isinstance(txn.outcome, frozenset):
            return txn.outcome
        return frozenset({txn.outcome})

    def oldest_waiting(self, write):
        """Index of the oldest transaction of a channel still in its queue."""
        queue = self.writes if write else self.reads
        index = self.oldest_queued[write]
        while index < len(queue) and queue[index].state != QUEUED:
            index += 1
        self.oldest_queued[write] = index
        return index

    def outcomes_without(self, txn, command):
        """Outcomes of a forwarded `txn` had it not used entries that `command` removed."""
        if not self.ctrl_at(txn.cycle) & CTRL_ENABLE or crosses_4k(txn.addr, txn.length, txn.size, txn.burst):
            return self._translations(txn, True)
        results = set()
        prefix = []
        while prefix is not None:
            path = _Path(self, txn, prefix, txn.leave_stamp, True)
            path.excluded = command
            results.add(self._translate_path(path))
            prefix = path.next_prefix()
        return results

    # ------------------------------------------------------------------ containment
    def _may_fault(self, txn):
        key = (self.memory.stamp, len(self.commands))
        cached = self._fault_cache.get(txn.serial)
        if cached is None or cached[0] != key:
            faults = any(outcome.action == FAULT for outcome in self._translations(txn, False))
            cached = (key, faults)
            self._fault_cache[txn.serial] = cached
        return cached[1]

    def contain_events(self):
        """Replay of the containment table, one event for each write terminated
        by a fault or possibly so."""
        if self._contain_cache is not None and self._contain_cache[0] == self._contain_version:
            return self._contain_cache[1]
        events = []
        live = []
        for writer in self.writes:
            if writer.state != LEFT_TERMINATED:
                continue
            actions = {outcome.action for outcome in self.allowed_terminations(writer)}
            if FAULT not in actions:
                continue

            # A clear can fall on either side of an unseen termination, because
            # the termination lies anywhere between acceptance and the edge
            # that revealed it.
            low = writer.leave_cycle if writer.term_exact else writer.cycle
            event = _ContainEvent(writer, low, writer.leave_cycle)
            event.maybe = actions != {FAULT}

            # Table as this termination may find it
            live = [older for older in live if not self._clear_between(older.cycle, low, older.device)]
            certain = set()
            possible = set()
            for older in live:
                possible.add(older.device)
                if (not older.maybe and older.fallback is False
                        and not self._clear_between(older.low, event.cycle, older.device)):
                    certain.add(older.device)
            if event.device in certain or len(possible - {event.device}) < self.contain_entries:
                event.fallback = False
            elif event.device not in possible and len(certain) >= self.contain_entries:
                event.fallback = True
            else:
                event.fallback = None

            # Clears that may end it
            event.fallback_ended = self._first_clear(event.low, None)
            event.fallback_last_end = self._first_clear(event.cycle, None)
            if event.fallback is True:
                event.ended, event.last_end = event.fallback_ended, event.fallback_last_end
            else:
                event.ended = self._first_clear(event.low, event.device)
                event.last_end = self._first_clear(event.cycle,
                                                   event.device if event.fallback is False else None)
            events.append(event)
            if event.fallback is not True:
                live.append(event)
        self._contain_cache = (self._contain_version, events)
        self._contain_open = {event.device for event in live
                              if self._first_clear(event.cycle, event.device) == INFINITY}
        return events

    def _first_clear(self, after, device):
        """First clear after `after` that ends a containment of `device`
        (None: only CONT_CLEAR_ALL counts)."""
        clears = self.clears
        for index in range(bisect_right(clears, after, key=lambda clear: clear[0]), len(clears)):
            cycle, cleared = clears[index]
            if cleared is None or cleared == device:
                return cycle
        return INFINITY

    def _clear_between(self, start, end, device):
        """A clear after `start` and at or before `end` that removes `device`'s
        entry (None: only CONT_CLEAR_ALL counts)."""
        return self._first_clear(start, device) <= end

    def contain_table(self, cycle):
        """(entry devices by index, fallback) as CONT_STATUS shows them after `cycle`."""
        entries = [None] * self.contain_entries
        fallback = False
        timeline = [(event.cycle, 1, event.device) for event in self.contain_events() if event.cycle <= cycle]
        timeline += [(clear_cycle, 0, device) for clear_cycle, device in self.clears if clear_cycle <= cycle]
        timeline.sort(key=lambda item: (item[0], item[1]))
        for _, kind, device in timeline:
            if kind == 0:
                for index, present in enumerate(entries):
                    if device is None or present == device:
                        entries[index] = None
                if device is None:
                    fallback = False
            elif device not in entries:
                if None in entries:
                    entries[entries.index(None)] = device
                else:
                    fallback = True
        return entries, fallback

    def containment(self, txn):
        """True if `txn` is contained, False if free, None if either is allowed."""
        result = False
        events = self.contain_events()
        for event in events:
            writer = event.writer
            if writer is txn or not writer.older_than(txn):
                continue
            if event.device == txn.device:
                first, last = event.ended, event.last_end
            elif event.fallback is False:
                continue
            else:
                first, last = event.fallback_ended, event.fallback_last_end
            if txn.cycle >= last:
                continue

            # A faulting write, relaxed ones included, holds every younger read
            # until its termination, so no younger read escapes it
            if event.maybe or txn.cycle >= first or (event.device != txn.device and event.fallback is None):
                result = None
            else:
                return True

        # Older writes still queued that may yet be terminated by a fault
        if result is False:
            table_devices = self._contain_open
            waiting = []
            for writer in self.writes[self.oldest_waiting(True):]:
                if not writer.older_than(txn) or writer is txn:
                    break
                if writer.state == QUEUED and self._may_fault(writer):
                    waiting.append(writer)
            devices = table_devices | {writer.device for writer in waiting}
            fallback_possible = len(devices) > self.contain_entries
            if any(writer.device == txn.device or fallback_possible for writer in waiting):
                result = None
        return result

    # ------------------------------------------------------------------ registers
    def apb_write(self, cycle, addr, data, strb=0xF, pslverr=None):
        """Apply one APB write; return the set of allowed PSLVERR values.

        With `pslverr` given, check it and apply the write as the design answered."""
        addr &= 0xFFF
        allowed = self._write_error(addr, data)
        if pslverr is not None:
            if bool(pslverr) not in allowed:
                raise CheckError(f"APB write 0x{addr:03x}=0x{data:x} PSLVERR {int(pslverr)}, "
                                 f"allowed {sorted(int(value) for value in allowed)}")
            error = bool(pslverr)
        elif len(allowed) == 1:
            error = next(iter(allowed))
        else:
            raise ModelError("PSLVERR of this write depends on timing, pass the observed value")
        if error:
            return allowed
        if addr == REG_INV_CMD and self.inv_pending is not None:
            self.invalidation_completed(cycle)
        byte_mask = sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)
        if addr in RW_MASKS:
            mask = RW_MASKS[addr] & byte_mask
            self.regs[addr] = (self.regs[addr] & ~mask) | (data & mask)
            if addr == REG_CTRL:
                self.ctrl_history.append((cycle, self.regs[REG_CTRL]))
            elif addr in (REG_DCT_BASE_LO, REG_DCT_BASE_HI, REG_DCT_LIMIT):
                self.dct_history.append([self.memory.tick(), self.dct_base, self.regs[REG_DCT_LIMIT], False])
        elif addr == REG_FLT_STATUS:
            if data & byte_mask & FLT_OVERFLOW:
                self.overflow_seen = False
                self.overflow_cleared_at = cycle
        elif addr == REG_INV_STATUS:
            if data & byte_mask & INV_DONE:
                self.done = False
        elif addr == REG_FLT_POP:
            self.pops += 1
        elif addr == REG_INV_CMD:
            self._issue(cycle, data & 7)
        elif addr == REG_CONT_CLEAR:
            self.clears.append((cycle, data & 0xFFFF))
            self._contain_version += 1
        elif addr == REG_CONT_CLEAR_ALL:
            self.clears.append((cycle, None))
            self._contain_version += 1
        return allowed

    def _write_error(self, addr, data):
        if addr in RW_MASKS or addr in (REG_FLT_STATUS, REG_INV_STATUS, REG_FLT_POP,
                                        REG_CONT_CLEAR, REG_CONT_CLEAR_ALL):
            return frozenset({False})
        if addr == REG_INV_CMD:
            if data & 7 not in INV_COMMANDS:
                return frozenset({True})
            if self.inv_pending is not None:
                return frozenset({False, True})
            return frozenset({False})
        return frozenset({True})

    @property
    def dct_base(self):
        return ((self.regs[REG_DCT_BASE_HI] & 0xFFFF) << 32) | self.regs[REG_DCT_BASE_LO]

    def apb_read(self, cycle, addr, prdata=None, pslverr=None):
        """Expected read as (allowed values or None for any, allowed PSLVERR); checks
        the observed values when given."""
        addr &= 0xFFF
        values, error = self._read_expect(cycle, addr)
        if pslverr is not None and bool(pslverr) != error:
            raise CheckError(f"APB read 0x{addr:03x} PSLVERR {int(pslverr)}, expected {int(error)}")
        if prdata is not None:
            if values is not None and prdata not in values:
                shown = ", ".join(f"0x{value:x}" for value in sorted(values)[:8])
                raise CheckError(f"APB read 0x{addr:03x} = 0x{prdata:x}, allowed {shown}")
            if addr == REG_INV_STATUS and self.inv_pending is not None and not prdata & INV_BUSY:
                self.invalidation_completed(cycle)
            if addr == REG_FLT_STATUS and prdata & FLT_OVERFLOW:
                self.overflow_seen = True
        return values, error

    def _read_expect(self, cycle, addr):
        if addr == REG_ID:
            return {ID_VALUE}, False
        if addr in RW_MASKS:
            return {self.regs[addr]}, False
        if addr in WRITE_ONLY:
            return {0}, False
        if addr == REG_FLT_STATUS:
            low, high = self.fault_count_range()
            overflow = {0, FLT_OVERFLOW} if self.overflow_possible() else {0}
            if self.overflow_seen:
                overflow = {FLT_OVERFLOW}
            return {count | flag for count in range(low, high + 1) for flag in overflow}, False
        if addr in RECORD_REGISTERS:
            return None, False
        if addr == REG_INV_STATUS:
            if self.inv_pending is not None:
                return {INV_BUSY | (INV_DONE if self.done else 0), INV_DONE}, False
            return {INV_DONE if self.done else 0}, False
        if addr == REG_CONT_STATUS or REG_CONT_DEVICE0 <= addr < REG_CONT_DEVICE0 + 4 * self.contain_entries:
            return self._contain_register(cycle, addr), False
        if REG_CONT_DEVICE0 <= addr < REG_CONT_DEVICE0 + 32:
            return {0}, False
        if addr in COUNTERS:
            return self._counter_values(cycle, addr), False
        return {0}, True

    def _contain_register(self, cycle, addr):
        pending = any(txn.state == QUEUED and any(outcome.action == FAULT for outcome in self.outcomes(txn))
                      for txn in self.writes)
        entries, fallback = self.contain_table(cycle)
        if addr == REG_CONT_STATUS:
            value = sum(1 << index for index, device in enumerate(entries) if device is not None)
            value |= CONT_ALL if fallback else 0
        else:
            device = entries[(addr - REG_CONT_DEVICE0) // 4]
            value = 0 if device is None else device | CONT_DEVICE_VALID
        if pending:
            return None
        return {value}

    def _counter_values(self, cycle, addr):
        if addr in (REG_EVT_MISSES, REG_EVT_WALK_READS):
            return None
        low, high = self.counter_range(addr, cycle)
        if high - low > 4096:
            return None
        return {value & WORD_MASK for value in range(low, high + 1)}

    def counter_range(self, addr, cycle):
        """(lowest, highest) value an exact event counter may show after `cycle`."""
        everything = [txn for txn in self.writes + self.reads if txn.cycle <= cycle]
        if addr == REG_EVT_LOOKUPS:
            counted = [txn for txn in everything if self.ctrl_at(txn.cycle) & CTRL_ENABLE
                       and not crosses_4k(txn.addr, txn.length, txn.size, txn.burst)]
            return sum(txn.state != QUEUED for txn in counted), len(counted)
        action = FAULT if addr == REG_EVT_FAULTS else CONTAINED
        low = high = 0
        for txn in everything:
            if txn.state == QUEUED:
                high += 1
                continue
            actions = {outcome.action for outcome in self.allowed_terminations(txn)} \
                if txn.state == LEFT_TERMINATED else {FORWARD}
            if actions == {action}:
                low += 1
            if action in actions:
                high += 1
        return low, high

    def _may_record(self, txn):
        if txn.state == QUEUED:
            outcomes = self.outcomes(txn)
        elif isinstance(txn.outcome, frozenset):
            outcomes = txn.outcome
        else:
            return False
        return any(self.record(txn, outcome) for outcome in outcomes)

    def _records_open(self):
        waiting = list(self.in_flight.values()) + list(self.ambiguous.values())
        return sum(1 for txn in waiting if self._may_record(txn))

    def fault_count_range(self):
        """(lowest, highest) FLT_STATUS.COUNT, assuming every pop found a record."""
        extra = self._records_open()
        overflow = self.overflow_possible(extra)
        low = 0 if overflow else max(0, self.records_pushed - self.pops)
        high = min(self.fault_depth, max(0, self.records_pushed + extra - self.pops))
        return low, max(low, high)

    def overflow_possible(self, extra=None):
        if extra is None:
            extra = self._records_open()
        self.records_possible_max = max(self.records_possible_max,
                                        self.records_pushed + extra - self.pops)
        return self.overflow_seen or self.records_possible_max > self.fault_depth

    def irq_allowed(self, cycle):
        """Values irq_o may show after `cycle`."""
        ctrl = self.ctrl_at(cycle)
        fault_side = {0}
        if ctrl & CTRL_FAULT_IRQ_EN:
            low, high = self.fault_count_range()
            fault_side = set()
            if low > 0 or self.overflow_seen:
                fault_side.add(1)
            else:
                fault_side.add(0)
                if high > 0 or self.overflow_possible():
                    fault_side.add(1)
        inv_side = {0}
        if ctrl & CTRL_INV_IRQ_EN:
            inv_side = {1} if self.done else ({0, 1} if self.inv_pending is not None else {0})
        return {a | b for a in fault_side for b in inv_side}

    # ------------------------------------------------------------------ invalidation
    def _issue(self, cycle, kind):
        address = (self.regs[REG_INV_ADDR_HI] << 32) | self.regs[REG_INV_ADDR_LO]
        command = Command(len(self.commands), kind, self.regs[REG_INV_DEVICE], self.regs[REG_INV_VMID],
                          address, cycle, self.memory.tick())
        self.commands.append(command)
        self.inv_pending = command
        for owners in self.candidates.values():
            for bucket in owners.values():
                for key, candidate in list(bucket.items()):
                    if (candidate.killed is None and candidate.born < command.stamp
                            and command.matches(candidate)):
                        del bucket[key]
                        killed = candidate._replace(killed=command.number)
                        bucket[killed._replace(born=0)] = killed
        return command

    def invalidation_completed(self, cycle):
        """Mark the running command complete, as seen at `cycle`; return it."""
        command = self.inv_pending
        if command is None:
            raise ModelError("no invalidation command is running")
        command.completed_cycle = cycle
        command.completed_stamp = self.memory.tick()
        self.inv_pending = None
        self.done = True
        if self.on_complete is not None:
            self.on_complete(command, cycle)
        return command
