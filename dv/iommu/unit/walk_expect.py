# ============================================================================
# walk_expect.py : expected walk reads with the walk caches warm
# ============================================================================

from dataclasses import dataclass, field

from mmu_model import (
    CAUSE_ACCESS,
    CAUSE_ADDRESS_SIZE,
    CAUSE_CONTEXT,
    CAUSE_DEVICE_RANGE,
    CAUSE_PERMISSION,
    CAUSE_WALK_ERROR,
    INV_ALL,
    INV_DEVICE,
    INV_DEVICE_IOVA,
    INV_VMID,
    INV_VMID_IPA,
    STAGE_1,
    STAGE_2,
    STAGE_NONE,
    check_pte,
)
from mmu_tables import (
    CONTEXT_BYTES,
    LEVEL_SHIFT,
    LEVEL_SIZE,
    MODE_INPUT_BITS,
    MODE_OFF,
    MODE_START_LEVEL,
    PA_BITS,
    PA_MASK,
    PAGE_BYTES,
    RESP_OKAY,
    SIZE_1G,
    SIZE_BYTES,
    SIZE_SHIFT,
    Context,
    Pte,
    level_index,
)

# Access kinds as the walker sees them
TABLE_READ = (False, True, True)


@dataclass
class WalkResult:
    """What one walk of the walker must produce."""
    ok: bool
    pa: int = 0
    size: int = SIZE_1G
    perm: tuple = (1, 1, 1)
    vmid: int = 0
    cause: int = 0
    stage: int = STAGE_NONE
    level: int = 0
    ipa: int = 0
    ipa_final: bool = False
    suppress: bool = False
    reads: list = field(default_factory=list)
    fills: list = field(default_factory=list)


class _Fault(Exception):
    def __init__(self, cause, stage=STAGE_NONE, level=0, ipa=0, final=False):
        super().__init__(cause)
        self.cause = cause
        self.stage = stage
        self.level = level
        self.ipa = ipa if stage == STAGE_2 else 0
        self.final = final and stage == STAGE_2


class WalkCaches:
    """Context cache, stage-1 walk cache and stage-2 TLB as the specification
    fills and invalidates them. Capacities are those of the build; a fill of a
    new entry into a full cache makes later expectations inexact, because
    replacement is not specified."""

    def __init__(self, ctx_entries, s1_entries, s2_entries):
        self.capacity = {"ctx": ctx_entries, "s1": s1_entries, "s2": s2_entries}
        self.entries = {"ctx": {}, "s1": {}, "s2": {}}
        self.exact = True

    def copy(self):
        other = WalkCaches(*self.capacity.values())
        other.entries = {kind: dict(entries) for kind, entries in self.entries.items()}
        other.exact = self.exact
        return other

    def fill(self, kind, key, value):
        entries = self.entries[kind]
        if key not in entries and len(entries) >= self.capacity[kind]:
            self.exact = False
            return
        entries[key] = value

    def apply(self, fills):
        for kind, key, value in fills:
            self.fill(kind, key, value)

    def count(self, kind):
        return len(self.entries[kind])

    def invalidate(self, kind, device=0, vmid=0, addr=0):
        """Remove every entry the command matches."""
        addr &= PA_MASK & ~(PAGE_BYTES - 1)
        ctx, s1, s2 = self.entries["ctx"], self.entries["s1"], self.entries["s2"]
        if kind == INV_ALL:
            ctx.clear()
            s1.clear()
            s2.clear()
        elif kind == INV_VMID:
            self._drop(s1, lambda key, value: value[1] == vmid)
            self._drop(s2, lambda key, value: key[0] == vmid)
        elif kind == INV_DEVICE:
            ctx.pop(device, None)
            self._drop(s1, lambda key, value: key[0] == device)
        elif kind == INV_DEVICE_IOVA:
            self._drop(s1, lambda key, value: key[0] == device and addr >> LEVEL_SHIFT[key[1]] == key[2])
        elif kind == INV_VMID_IPA:
            self._drop(s1, lambda key, value: value[1] == vmid)
            self._drop(s2, lambda key, value: key[0] == vmid and addr >> SIZE_SHIFT[key[1]] == key[2])

    @staticmethod
    def _drop(entries, predicate):
        for key in [key for key, value in entries.items() if predicate(key, value)]:
            del entries[key]


def _permits(r, w, u, write, priv, check_u):
    if write and not w:
        return False
    if not write and not r:
        return False
    return not (check_u and not priv and not u)


class WalkPredictor:
    """One walk over the tables in memory, with the given caches. The caches
    passed in are changed as the walk fills them."""

    def __init__(self, memory):
        self.memory = memory

    def walk(self, caches, dct_base, dct_limit, device, iova, write, priv):
        result = WalkResult(ok=False)
        fills = []
        try:
            self._walk(caches, fills, result, dct_base, dct_limit, device, iova, write, priv)
        except _Fault as fault:
            result.ok = False
            result.cause = fault.cause
            result.stage = fault.stage
            result.level = fault.level
            result.ipa = fault.ipa & PA_MASK
            result.ipa_final = fault.final
        result.fills = fills
        if result.cause in (CAUSE_DEVICE_RANGE, CAUSE_CONTEXT) or (
                result.cause == CAUSE_WALK_ERROR and result.stage == STAGE_NONE):
            result.suppress = False
        return result

    # ------------------------------------------------------------------ steps
    def _read(self, result, address):
        resp, data = self.memory.walk_read(address & PA_MASK)
        result.reads.append(address & PA_MASK & ~63)
        return resp, data

    @staticmethod
    def _word(data, address):
        return (data >> (64 * ((address >> 3) & 7))) & ((1 << 64) - 1)

    def _fill(self, caches, fills, kind, key, value):
        caches.fill(kind, key, value)
        fills.append((kind, key, value))

    def _walk(self, caches, fills, result, dct_base, dct_limit, device, iova, write, priv):
        if device >= min(dct_limit, 1 << 16):
            raise _Fault(CAUSE_DEVICE_RANGE)

        # Context
        context = caches.entries["ctx"].get(device)
        if context is None:
            resp, data = self._read(result, (dct_base + device * CONTEXT_BYTES) & PA_MASK)
            if resp != RESP_OKAY:
                raise _Fault(CAUSE_WALK_ERROR)
            context = Context.decode([(data >> (64 * word)) & ((1 << 64) - 1) for word in range(8)])
            if not context.v or context.malformed:
                raise _Fault(CAUSE_CONTEXT)
            self._fill(caches, fills, "ctx", device, context)
        result.suppress = bool(context.fsup)
        result.vmid = context.vmid

        # Stage 1
        s1_size = SIZE_1G
        s1_perm = (1, 1, 1)
        if context.s1_mode != MODE_OFF:
            start = MODE_START_LEVEL[context.s1_mode]
            if iova >> MODE_INPUT_BITS[context.s1_mode]:
                raise _Fault(CAUSE_ADDRESS_SIZE, STAGE_1, start)
            hits = [(key[1], value) for key, value in caches.entries["s1"].items()
                    if key[0] == device and key[1] >= start and iova >> LEVEL_SHIFT[key[1]] == key[2]]
            if hits:
                level, (table, _) = max(hits, key=lambda hit: hit[0])
                level += 1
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
                    entry_pa = self._stage2(caches, fills, result, context, entry, TABLE_READ, False)[0]
                if pending is not None:
                    key = (device, pending, iova >> LEVEL_SHIFT[pending])
                    self._fill(caches, fills, "s1", key, (entry_pa & ~(PAGE_BYTES - 1), context.vmid))
                resp, data = self._read(result, entry_pa)
                if resp != RESP_OKAY:
                    raise _Fault(CAUSE_WALK_ERROR, STAGE_1, level)
                pte = Pte.decode(self._word(data, entry_pa))
                cause = check_pte(pte, level, STAGE_1, _Access(write, priv, False))
                if cause is not None:
                    raise _Fault(cause, STAGE_1, level)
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
            pa, s2_size, s2_r, s2_w = self._stage2(caches, fills, result, context, ipa, (write, priv, False), True)
            s2_perm = (s2_r, s2_w)
        else:
            if ipa >> PA_BITS:
                raise _Fault(CAUSE_ADDRESS_SIZE)
            pa = ipa
            s2_size = SIZE_1G
            s2_perm = (1, 1)

        result.ok = True
        result.pa = pa
        result.size = min(s1_size, s2_size)
        result.perm = (s1_perm[0] & s2_perm[0], s1_perm[1] & s2_perm[1], s1_perm[2])

    def _stage2(self, caches, fills, result, context, ipa, access, final):
        write, priv, _ = access
        mode = context.s2_mode
        start = MODE_START_LEVEL[mode]
        vmid = context.vmid
        if ipa >> MODE_INPUT_BITS[mode]:
            raise _Fault(CAUSE_ADDRESS_SIZE, STAGE_2, start, ipa, final)
        for (entry_vmid, size, base), (pa_page, r, w) in caches.entries["s2"].items():
            if entry_vmid == vmid and ipa >> SIZE_SHIFT[size] == base and _permits(r, w, 1, write, priv, False):
                return pa_page | (ipa & (SIZE_BYTES[size] - 1)), size, r, w
        table = context.s2_root
        level = start
        while True:
            entry = table + level_index(ipa, level) * 8
            resp, data = self._read(result, entry)
            if resp != RESP_OKAY:
                raise _Fault(CAUSE_WALK_ERROR, STAGE_2, level, ipa, final)
            pte = Pte.decode(self._word(data, entry))
            cause = check_pte(pte, level, STAGE_2, _Access(write, priv, not final))
            if not pte.pointer and pte.a and cause in (None, CAUSE_PERMISSION, CAUSE_ACCESS):
                size = LEVEL_SIZE[level]
                key = (vmid, size, ipa >> SIZE_SHIFT[size])
                self._fill(caches, fills, "s2", key, (pte.address, pte.r, pte.w & pte.d))
            if cause is not None:
                raise _Fault(cause, STAGE_2, level, ipa, final)
            if pte.pointer:
                table = pte.address
                level += 1
                continue
            size = LEVEL_SIZE[level]
            return pte.address | (ipa & (SIZE_BYTES[size] - 1)), size, pte.r, pte.w & pte.d


class _Access:
    """The access fields check_pte reads."""

    def __init__(self, write, priv, table):
        self.write = write
        self.priv = priv
        self.table = table


def same_fault(result, outcome):
    """True when a predicted fault equals the reference model's outcome."""
    fault = outcome.fault
    return (fault is not None and result.cause == fault.cause and result.stage == fault.stage
            and result.level == fault.level and result.ipa == (fault.ipa & PA_MASK)
            and result.suppress == outcome.suppressed)
