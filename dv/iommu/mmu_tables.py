# ============================================================================
# mmu_tables.py : table memory, contexts and page table builder
# ============================================================================

from bisect import bisect_right
from dataclasses import dataclass, replace

# ============================================================================
# Formats
# ============================================================================

PA_BITS = 48
PA_MASK = (1 << PA_BITS) - 1
IOVA_MASK = (1 << 64) - 1
PAGE_SHIFT = 12
PAGE_BYTES = 1 << PAGE_SHIFT
LINE_BYTES = 64
WORDS_PER_LINE = LINE_BYTES // 8
ENTRIES_PER_TABLE = 512
INDEX_BITS = 9
CONTEXT_BYTES = 64

RESP_OKAY = 0
RESP_EXOKAY = 1
RESP_SLVERR = 2
RESP_DECERR = 3

# Page sizes, as held in the IOTLB
SIZE_4K = 0
SIZE_2M = 1
SIZE_1G = 2
SIZE_SHIFT = {SIZE_4K: 12, SIZE_2M: 21, SIZE_1G: 30}
SIZE_BYTES = {size: 1 << shift for size, shift in SIZE_SHIFT.items()}
LEAF_LEVEL = {SIZE_4K: 3, SIZE_2M: 2, SIZE_1G: 1}
LEVEL_SIZE = {level: size for size, level in LEAF_LEVEL.items()}

# Absolute levels: level 0 indexes bits 47:39 and level 3 bits 20:12
LEVEL_SHIFT = {0: 39, 1: 30, 2: 21, 3: 12}
LAST_LEVEL = 3

# Stage modes
MODE_OFF = 0
MODE_3LEVEL = 1
MODE_4LEVEL = 2
MODE_RESERVED = 3
MODE_START_LEVEL = {MODE_3LEVEL: 1, MODE_4LEVEL: 0}
MODE_INPUT_BITS = {MODE_3LEVEL: 39, MODE_4LEVEL: 48}
LEVELS_MODE = {3: MODE_3LEVEL, 4: MODE_4LEVEL}

# PTE fields
PTE_V = 1 << 0
PTE_R = 1 << 1
PTE_W = 1 << 2
PTE_U = 1 << 3
PTE_A = 1 << 4
PTE_D = 1 << 5
PTE_FLAGS = {"v": PTE_V, "r": PTE_R, "w": PTE_W, "u": PTE_U, "a": PTE_A, "d": PTE_D}
PTE_PPN_SHIFT = 12
PTE_PPN_BITS = 36
PTE_PPN_MASK = ((1 << PTE_PPN_BITS) - 1) << PTE_PPN_SHIFT
PTE_RESERVED_MASK = (0x3F << 6) | (0xFFFF << 48)

# Context fields
CTX_V = 1 << 0
CTX_S1_MODE_SHIFT = 1
CTX_S2_MODE_SHIFT = 3
CTX_FSUP = 1 << 5
CTX_VMID_SHIFT = 16
CTX_WORD0_FIELDS = 0x3F | (0xFFFF << CTX_VMID_SHIFT)
CTX_ROOT_FIELD = PTE_PPN_MASK
CTX_RESERVED = (
    IOVA_MASK & ~CTX_WORD0_FIELDS,
    IOVA_MASK & ~CTX_ROOT_FIELD,
    IOVA_MASK & ~CTX_ROOT_FIELD,
) + (IOVA_MASK,) * 5


def level_index(address, level):
    return (address >> LEVEL_SHIFT[level]) & (ENTRIES_PER_TABLE - 1)


def line_of(address):
    return address & ~(LINE_BYTES - 1)


# ============================================================================
# PTE and context encoding
# ============================================================================

@dataclass(frozen=True)
class Pte:
    v: int = 1
    r: int = 0
    w: int = 0
    u: int = 0
    a: int = 0
    d: int = 0
    ppn: int = 0
    reserved: int = 0

    def encode(self):
        value = (self.ppn << PTE_PPN_SHIFT) & PTE_PPN_MASK
        for name, bit in PTE_FLAGS.items():
            if getattr(self, name):
                value |= bit
        return value | (self.reserved & PTE_RESERVED_MASK)

    @classmethod
    def decode(cls, value):
        flags = {name: int(bool(value & bit)) for name, bit in PTE_FLAGS.items()}
        return cls(ppn=(value & PTE_PPN_MASK) >> PTE_PPN_SHIFT,
                   reserved=value & PTE_RESERVED_MASK, **flags)

    @property
    def pointer(self):
        return not self.r and not self.w

    @property
    def address(self):
        return self.ppn << PTE_PPN_SHIFT


def pte_value(ppn=0, v=1, r=0, w=0, u=0, a=0, d=0, reserved=0):
    return Pte(v=v, r=r, w=w, u=u, a=a, d=d, ppn=ppn, reserved=reserved).encode()


@dataclass(frozen=True)
class Context:
    v: int = 1
    s1_mode: int = MODE_OFF
    s2_mode: int = MODE_OFF
    fsup: int = 0
    vmid: int = 0
    s1_root: int = 0
    s2_root: int = 0
    reserved: tuple = (0,) * WORDS_PER_LINE

    def encode(self):
        """Eight little-endian 64-bit words."""
        words = [0] * WORDS_PER_LINE
        words[0] = ((self.v & 1) | (self.s1_mode & 3) << CTX_S1_MODE_SHIFT
                    | (self.s2_mode & 3) << CTX_S2_MODE_SHIFT
                    | (CTX_FSUP if self.fsup else 0)
                    | (self.vmid & 0xFFFF) << CTX_VMID_SHIFT)
        words[1] = self.s1_root & CTX_ROOT_FIELD
        words[2] = self.s2_root & CTX_ROOT_FIELD
        return [word | (extra & mask) for word, extra, mask in zip(words, self.reserved, CTX_RESERVED)]

    @classmethod
    def decode(cls, words):
        word0 = words[0]
        return cls(v=word0 & 1,
                   s1_mode=(word0 >> CTX_S1_MODE_SHIFT) & 3,
                   s2_mode=(word0 >> CTX_S2_MODE_SHIFT) & 3,
                   fsup=int(bool(word0 & CTX_FSUP)),
                   vmid=(word0 >> CTX_VMID_SHIFT) & 0xFFFF,
                   s1_root=words[1] & CTX_ROOT_FIELD,
                   s2_root=words[2] & CTX_ROOT_FIELD,
                   reserved=tuple(word & mask for word, mask in zip(words, CTX_RESERVED)))

    @property
    def malformed(self):
        return (any(self.reserved) or self.s1_mode == MODE_RESERVED
                or self.s2_mode == MODE_RESERVED)


# ============================================================================
# Table memory
# ============================================================================

class TableMemory:
    """Sparse memory of 64-bit words that remembers every value it held.

    Each write takes a new stamp from one counter, which the model also uses
    to place its own events, so a walk can be replayed against the tables as
    they stood at any point of a transaction's life.
    """

    def __init__(self):
        self.stamp = 0
        self._words = {}
        self._errors = {}

    def tick(self):
        self.stamp += 1
        return self.stamp

    # Writes
    def write64(self, address, value):
        if address & 7:
            raise ValueError(f"unaligned PTE address 0x{address:x}")
        self._words.setdefault(address & PA_MASK, [(0, 0)]).append((self.tick(), value & IOVA_MASK))

    def write_line(self, address, words):
        for offset, word in enumerate(words):
            self.write64(line_of(address) + 8 * offset, word)

    def set_error(self, address, resp=RESP_SLVERR):
        """Answer walk reads of the line holding `address` with `resp` from now on."""
        self._errors.setdefault(line_of(address) & PA_MASK, [(0, RESP_OKAY)]).append((self.tick(), resp))

    def clear_error(self, address):
        self.set_error(address, RESP_OKAY)

    # Reads, now or at a past stamp
    def read64(self, address, stamp=None):
        history = self._words.get(address & PA_MASK & ~7)
        if history is None:
            return 0
        if stamp is None:
            return history[-1][1]
        return history[bisect_right(history, (stamp, IOVA_MASK + 1)) - 1][1]

    def error(self, address, stamp=None):
        history = self._errors.get(line_of(address) & PA_MASK)
        if history is None:
            return RESP_OKAY
        if stamp is None:
            return history[-1][1]
        return history[bisect_right(history, (stamp, 4)) - 1][1]

    def line_words(self, address, stamp=None):
        base = line_of(address)
        return tuple(self.read64(base + 8 * offset, stamp) for offset in range(WORDS_PER_LINE))

    def walk_read(self, address):
        """(RRESP, RDATA) of one walk-port read as served now."""
        words = self.line_words(address)
        data = 0
        for offset, word in enumerate(words):
            data |= word << (64 * offset)
        return self.error(address), data

    def line_states(self, address, first, last):
        """Every (stamp, resp, words) the line held between stamps first and last."""
        base = line_of(address) & PA_MASK
        changes = set()
        for offset in range(WORDS_PER_LINE):
            for stamp, _ in self._words.get(base + 8 * offset, ()):
                if first < stamp <= last:
                    changes.add(stamp)
        for stamp, _ in self._errors.get(base, ()):
            if first < stamp <= last:
                changes.add(stamp)
        states = []
        for stamp in [first] + sorted(changes):
            state = (self.error(base, stamp), self.line_words(base, stamp))
            if not states or states[-1][1:] != state:
                states.append((stamp,) + state)
        return states


# ============================================================================
# Builder
# ============================================================================

class PageTable:
    """One stage's table tree. Stage-1 tables of a nested device sit at IPAs
    that the builder maps through the device's stage-2 table."""

    def __init__(self, builder, stage, levels, stage2=None):
        if levels not in LEVELS_MODE:
            raise ValueError("a table has 3 or 4 levels")
        if stage2 is not None and stage != 1:
            raise ValueError("only stage-1 tables sit behind a stage-2 table")
        self.builder = builder
        self.stage = stage
        self.levels = levels
        self.mode = LEVELS_MODE[levels]
        self.start_level = MODE_START_LEVEL[self.mode]
        self.stage2 = stage2
        self._table_pa = {}
        self.root = self._new_table()

    def _new_table(self):
        pa = self.builder.alloc_table_page()
        if self.stage2 is None:
            address = pa
        else:
            address = self.builder.alloc_table_ipa()
            self.stage2.map(address, pa, SIZE_4K, r=1, w=0, u=0, a=1, d=0)
        self._table_pa[address] = pa
        return address

    def table_pa(self, address):
        """PA of a table of this tree, given its address as its entries hold it."""
        return self._table_pa[address]

    # Entry access
    def entry_address(self, va, level):
        """Address of the PTE at `level` for `va` (an IPA for a nested stage 1)."""
        table = self.root
        for walk_level in range(self.start_level, level):
            pte = Pte.decode(self._read(table, va, walk_level))
            if not pte.v or not pte.pointer:
                raise KeyError(f"no table at level {level} for 0x{va:x}")
            table = pte.address
        return table + level_index(va, level) * 8

    def entry_pa(self, va, level):
        address = self.entry_address(va, level)
        return self.table_pa(address & ~(PAGE_BYTES - 1)) + (address & (PAGE_BYTES - 1))

    def tables(self, va):
        """(level, table address, table PA) of every table on the path of `va`."""
        path = []
        level = self.start_level
        table = self.root
        while True:
            path.append((level, table, self.table_pa(table)))
            pte = Pte.decode(self._read(table, va, level))
            if not pte.v or not pte.pointer or level == LAST_LEVEL or pte.address not in self._table_pa:
                return path
            table = pte.address
            level += 1

    def read_pte(self, va, level):
        return Pte.decode(self.builder.memory.read64(self.entry_pa(va, level)))

    def write_pte(self, va, level, value):
        self.builder.memory.write64(self.entry_pa(va, level), value)

    def set_pte(self, va, level, **fields):
        """Change fields of an existing PTE in place (v r w u a d ppn reserved)."""
        pte = self.read_pte(va, level)
        values = {name: getattr(pte, name) for name in ("v", "r", "w", "u", "a", "d", "ppn", "reserved")}
        values.update(fields)
        self.write_pte(va, level, Pte(**values).encode())

    def _read(self, table, va, level):
        return self.builder.memory.read64(self.table_pa(table) + level_index(va, level) * 8)

    def _write(self, table, va, level, value):
        self.builder.memory.write64(self.table_pa(table) + level_index(va, level) * 8, value)

    # Mapping
    def map(self, va, out, size=SIZE_4K, r=1, w=1, u=1, a=1, d=1, v=1, reserved=0, aligned=True):
        """Map the page of `va` to `out`, making pointer tables on the way."""
        leaf_level = LEAF_LEVEL[size]
        if leaf_level < self.start_level:
            raise ValueError(f"a {self.levels}-level table has no level {leaf_level}")
        if aligned and out & (SIZE_BYTES[size] - 1) & ~(PAGE_BYTES - 1):
            raise ValueError(f"output 0x{out:x} not aligned to the page size")
        table = self.root
        for level in range(self.start_level, leaf_level):
            pte = Pte.decode(self._read(table, va, level))
            if pte.v and pte.pointer and pte.address in self._table_pa:
                table = pte.address
                continue
            if pte.v and not pte.pointer:
                raise ValueError(f"0x{va:x} already has a leaf at level {level}")
            next_table = self._new_table()
            self._write(table, va, level, pte_value(next_table >> PAGE_SHIFT))
            table = next_table
        value = pte_value(out >> PAGE_SHIFT, v=v, r=r, w=w, u=u, a=a, d=d, reserved=reserved)
        self._write(table, va, leaf_level, value)
        return self.entry_pa(va, leaf_level)

    def unmap(self, va, level=LAST_LEVEL):
        self.write_pte(va, level, 0)


class TableBuilder:
    """Allocates tables and writes contexts into one table memory."""

    def __init__(self, memory, dct_base=0x0000_7F00_0000, table_base=0x0000_7000_0000,
                 table_ipa_base=0x0040_0000_0000):
        if dct_base & (PAGE_BYTES - 1):
            raise ValueError("DCT_BASE is 4 KiB aligned")
        self.memory = memory
        self.dct_base = dct_base
        self._next_pa = table_base
        self._next_ipa = table_ipa_base

    def alloc_table_page(self):
        pa = self._next_pa
        self._next_pa += PAGE_BYTES
        return pa

    def alloc_table_ipa(self):
        ipa = self._next_ipa
        self._next_ipa += PAGE_BYTES
        return ipa

    def stage2(self, levels=4):
        return PageTable(self, 2, levels)

    def stage1(self, levels=4, stage2=None):
        return PageTable(self, 1, levels, stage2)

    def context_address(self, device, dct_base=None):
        return (self.dct_base if dct_base is None else dct_base) + device * CONTEXT_BYTES

    def write_context(self, device, context, dct_base=None):
        self.memory.write_line(self.context_address(device, dct_base), context.encode())

    def read_context(self, device, dct_base=None):
        return Context.decode(self.memory.line_words(self.context_address(device, dct_base)))

    def device(self, device, stage1=None, stage2=None, vmid=0, fsup=0, **fields):
        """Write a good context for `device` that uses the given tables."""
        context = Context(
            v=1,
            s1_mode=stage1.mode if stage1 else MODE_OFF,
            s2_mode=stage2.mode if stage2 else MODE_OFF,
            fsup=fsup,
            vmid=vmid,
            s1_root=stage1.root if stage1 else 0,
            s2_root=stage2.root if stage2 else 0)
        if fields:
            context = replace(context, **fields)
        self.write_context(device, context)
        return context

