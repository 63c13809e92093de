# ============================================================================
# tb_iommu_thrash.py : full IOTLB under thrash, refills and commands
# ============================================================================

import cocotb

import mmu_model as mm
from iommu_env import MmuEnv
from layout import PAGE, PROT_DEFAULT, PROT_PRIV, PROT_USER, Layout
from memory import MemoryConfig, TableConfig
from mmu_tables import SIZE_1G, SIZE_2M, SIZE_4K, SIZE_BYTES

LIMIT = 16
IDS = 8

# Page kinds
RW = "rw"
READ_ONLY = "ro"
PRIV_ONLY = "priv"


class Thrash:
    """Devices whose pages outnumber the IOTLB entries several times over."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.layout = Layout(env)
        self.pages = []
        entries = env.params["TLB_ENTRIES"]
        per_device = max(8, (3 * entries) // 5)
        layout = self.layout

        # Stage 1 only, with one 2 MiB region of 4 KiB pages that is promoted and demoted
        self.region_table, _ = layout.device(1, s1_levels=4)
        self.region = 0x2000_0000
        self.region_pages = [self.region + index * PAGE for index in range(4)]
        for iova in self.region_pages:
            layout.map(1, iova)
            self.pages.append([1, iova, PAGE, RW])
        self.region_pointer = self.region_table.read_pte(self.region, 2)
        self._add_pages(1, 0x1000_0000, per_device, SIZE_4K)

        # Nested, 4 KiB stage-1 leaves over 2 MiB stage-2 leaves
        layout.device(2, s1_levels=4, s2_levels=4, vmid=5)
        self._add_pages(2, 0x1000_0000, per_device, SIZE_4K, s2_size=SIZE_2M)

        # Stage 2 only, 2 MiB leaves on a three-level table
        layout.device(3, s2_levels=3, vmid=6)
        self._add_pages(3, 0x4000_0000, max(4, per_device // 4), SIZE_2M, stage=2)

        # Three-level stage 1 with one 1 GiB leaf among 4 KiB pages, some for privileged use only
        layout.device(4, s1_levels=3)
        layout.map(4, 0x4000_0000, s1_size=SIZE_1G)
        self.pages.append([4, 0x4000_0000, 4 * PAGE, RW])
        self._add_pages(4, 0x1000_0000, per_device, SIZE_4K, kinds=(RW, RW, PRIV_ONLY))

        # The same IOVAs as device 1 on tables of its own, with read-only pages to upgrade
        layout.device(5, s1_levels=4)
        self._add_pages(5, 0x1000_0000, per_device, SIZE_4K, kinds=(RW, RW, READ_ONLY))

    def _add_pages(self, device, base, count, size, s2_size=SIZE_4K, stage=1, kinds=(RW,)):
        span = SIZE_BYTES[size]
        for index in range(count):
            iova = base + index * max(span, 8 * PAGE)
            kind = kinds[index % len(kinds)]
            fields = {}
            if kind == READ_ONLY:
                fields = dict(w=0, d=0)
            elif kind == PRIV_ONLY:
                fields = dict(u=0)
            if stage == 2:
                self.layout.map(device, iova, s2_size=size, s2=fields)
            else:
                self.layout.map(device, iova, s1_size=size, s2_size=s2_size, s1=fields)
            self.pages.append([device, iova, min(span, 4 * PAGE), kind])

    # ------------------------------------------------------------------ traffic
    def one(self, page):
        env = self.env
        rng = self.rng
        device, iova, span, kind = page
        length = rng.choice((0, 0, 0, 1, 3))
        address = (iova + rng.randrange(0, span, PAGE)
                   + rng.randrange(0, PAGE - 64 * length, 64))
        axi_id = rng.randrange(IDS)
        if kind == PRIV_ONLY:
            # Privileged reads keep the entry warm, so the unprivileged ones hit it and fail
            prot = rng.choice((PROT_PRIV, PROT_USER))
            return env.read(address, length, axi_id=axi_id, device=device, prot=prot)
        write = rng.random() < 0.5

        # A write to a read-only page contains its device, so only a few are sent
        if kind == READ_ONLY and rng.random() < 0.95:
            write = False
        if write:
            return env.write(address, length, axi_id=axi_id, device=device, relaxed=rng.random() < 0.3,
                             prot=PROT_DEFAULT)
        return env.read(address, length, axi_id=axi_id, device=device, prot=PROT_DEFAULT)

    # ------------------------------------------------------------------ table changes
    def remap(self):
        """Point one 4 KiB stage-1 page at a new PA; returns its command."""
        rng = self.rng
        candidates = [page for page in self.pages if page[0] in (1, 4, 5) and page[2] == PAGE
                      and page[1] not in self.region_pages]
        device, iova, _, _ = rng.choice(candidates)
        table, _ = self.layout.devices[device]
        table.set_pte(iova, 3, ppn=self.layout.pa() >> 12)
        return rng.choice(((mm.INV_DEVICE_IOVA, device, 0, iova), (mm.INV_DEVICE, device, 0, 0)))

    def remap_stage2(self):
        """Move one stage-2 leaf of device 3; returns its command."""
        page = self.rng.choice([page for page in self.pages if page[0] == 3])
        _, stage2 = self.layout.devices[3]
        stage2.set_pte(page[1], 2, ppn=self.layout.pa(SIZE_2M) >> 12)
        return self.rng.choice(((mm.INV_VMID_IPA, 0, 6, page[1]), (mm.INV_VMID, 0, 6, 0)))

    def upgrade(self):
        """Grant W and D on a read-only page without a command, as software may."""
        candidates = [page for page in self.pages if page[3] == READ_ONLY]
        if not candidates:
            return
        page = self.rng.choice(candidates)
        table, _ = self.layout.devices[page[0]]
        table.set_pte(page[1], 3, w=1, d=1)
        page[3] = RW

    def toggle_region(self):
        """Swap the 4 KiB pages of the region for one 2 MiB leaf, or back; returns DEVICE."""
        table = self.region_table
        pte = table.read_pte(self.region, 2)
        if pte.pointer:
            table.set_pte(self.region, 2, ppn=self.layout.pa(SIZE_2M) >> 12, r=1, w=1, u=1, a=1, d=1)
        else:
            old = self.region_pointer
            table.set_pte(self.region, 2, ppn=old.ppn, r=0, w=0, u=0, a=0, d=0)
        return mm.INV_DEVICE, 1, 0, 0


async def run_thrash(dut, transactions):
    busy = {"aw": 0.1, "w": 0.1, "b": 0.1, "ar": 0.1, "r": 0.2}
    env = MmuEnv(dut, seed=cocotb.RANDOM_SEED, max_cycles=600_000,
                 memory=MemoryConfig(read_latency=(2, 40), write_latency=(2, 40), busy=busy),
                 table=TableConfig(latency=(1, 12)))
    rng = env.rng
    await env.start(limit=LIMIT)
    env.backpressure(b_busy=0.1, r_busy=0.1)
    thrash = Thrash(env)
    pages = thrash.pages
    entries = env.params["TLB_ENTRIES"]
    env.log.info("%d pages over %d IOTLB entries", len(pages), entries)

    # A hot set that moves every phase, and a scan over every page beside it
    hot_size = max(2, (3 * entries) // 4)
    hot = rng.sample(pages, min(hot_size, len(pages)))
    phase_end = 4 * entries
    scan = 0
    pendings = []
    issued = 0
    while issued < transactions:
        if issued >= phase_end:
            hot = rng.sample(pages, min(hot_size, len(pages)))
            phase_end += 4 * entries
        for _ in range(rng.randrange(1, 16)):
            if rng.random() < 0.7:
                page = rng.choice(hot)
            else:
                page = pages[scan % len(pages)]
                scan += 1
            pendings.append(thrash.one(page))
            issued += 1
        await env.wait_cycles(rng.randrange(0, 6))

        # Table changes and commands while the traffic above is still in flight
        roll = rng.random()
        command = None
        if roll < 0.05:
            command = thrash.remap()
        elif roll < 0.07:
            command = thrash.remap_stage2()
        elif roll < 0.09:
            command = thrash.toggle_region()
        elif roll < 0.11:
            thrash.upgrade()
        elif roll < 0.14:
            command = (rng.choice((mm.INV_SYNC, mm.INV_ALL)), 0, 0, 0)
        elif roll < 0.20:
            await env.regs.drain_records()
        elif roll < 0.23:
            await env.regs.clear_containment()
        if command is not None:
            kind, device, vmid, addr = command
            await env.regs.invalidate(kind, device=device, vmid=vmid, addr=addr)

    for pending in pendings:
        await pending.wait()
    await env.regs.clear_containment()
    await env.drain(limit=60_000)

    # Replacement decides the misses, so they are only logged
    counts = {}
    for name in ("EVT_LOOKUPS", "EVT_MISSES", "EVT_WALK_READS"):
        counts[name] = await env.regs.read(name)
    env.log.info("counters %s", counts)
    await env.finish(limit=60_000)
    env.log.info("outcomes %s", env.board.summary())


@cocotb.test()
async def test_tlb_thrash(dut):
    await run_thrash(dut, transactions=1200)
