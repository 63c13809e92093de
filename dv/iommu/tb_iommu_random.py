# ============================================================================
# tb_iommu_random.py : random traffic, tables and commands on fixed seeds
# ============================================================================

import cocotb

import mmu_model as mm
from iommu_env import MmuEnv
from layout import PAGE, PROT_PRIV, Layout
from memory import BURST_FIXED, BURST_INCR, BURST_WRAP, MemoryConfig, TableConfig
from mmu_tables import SIZE_1G, SIZE_2M, SIZE_4K

LIMIT = 48
SIZE_SPAN = {SIZE_4K: PAGE, SIZE_2M: 1 << 21, SIZE_1G: 1 << 30}


class Mix:
    """Random devices over both stages' modes, their pages, and traffic over them."""

    def __init__(self, env, devices):
        self.env = env
        self.rng = env.rng
        self.layout = Layout(env)
        self.pages = []
        self.unmapped = []
        self.devices = []
        rng = self.rng
        shared = {}
        for device in range(1, devices + 1):
            s1_levels = rng.choice((None, 3, 4, 4))
            s2_levels = rng.choice((None, 3, 4))
            vmid = rng.randrange(3)
            stage2 = None
            if s2_levels and rng.random() < 0.5 and (vmid, s2_levels) in shared:
                stage2 = shared[(vmid, s2_levels)]
            stage1, stage2 = self.layout.device(device, s1_levels=s1_levels, s2_levels=s2_levels if stage2 is None else None,
                                                vmid=vmid, fsup=int(rng.random() < 0.15), s2=stage2)
            if stage2 is not None:
                shared.setdefault((vmid, s2_levels), stage2)
            self.devices.append(device)
            for index in range(rng.randrange(2, 6)):
                iova = 0x1000_0000 * device + index * 0x40_0000 + rng.randrange(0, 0x40) * PAGE
                s1_size = rng.choice((SIZE_4K, SIZE_4K, SIZE_2M)) if stage1 is not None else SIZE_4K
                s2_size = rng.choice((SIZE_4K, SIZE_2M)) if stage2 is not None else SIZE_4K
                iova &= ~(SIZE_SPAN[s1_size] - 1)
                roll = rng.random()
                fields = {}
                if roll < 0.08:
                    fields = {"s1" if stage1 else "s2": dict(w=0, d=0)}
                elif roll < 0.14:
                    fields = {"s1" if stage1 else "s2": dict(d=0)}
                elif roll < 0.18:
                    fields = {"s1" if stage1 else "s2": dict(a=0)}
                elif roll < 0.22 and stage1 is not None:
                    fields = {"s1": dict(u=0)}
                if stage1 is None and stage2 is None:
                    self.pages.append((device, iova, PAGE))
                    continue
                if stage1 is not None and stage2 is not None and s1_size > s2_size:
                    # Stage 2 must cover the part of the stage-1 page that the traffic uses
                    ipa = self.layout.ipa(s1_size)
                    stage1.map(iova, ipa, s1_size)
                    pa = self.layout.pa(s1_size)
                    for offset in range(0, 4 * PAGE, SIZE_SPAN[s2_size]):
                        stage2.map(ipa + offset, pa + offset, s2_size, **fields.get("s2", {}))
                    self.pages.append((device, iova, 4 * PAGE))
                    continue
                self.layout.map(device, iova, s1_size=s1_size, s2_size=s2_size, **fields)
                self.pages.append((device, iova, min(SIZE_SPAN[s1_size], 4 * PAGE)))
            self.unmapped.append((device, 0x1000_0000 * device + 0x3F00_0000, PAGE))

    def burst(self, span):
        """(offset, AxLEN, AxSIZE, burst) of one legal request inside `span` bytes."""
        rng = self.rng
        size = rng.choice((6, 6, 6, 5, 3, 2, 0))
        nbytes = 1 << size
        roll = rng.random()
        if roll < 0.1:
            beats = rng.choice((2, 4, 8, 16))
            window = beats * nbytes
            base = rng.randrange(0, min(span, PAGE) // window) * window
            return base + rng.randrange(beats) * nbytes, beats - 1, size, BURST_WRAP
        if roll < 0.14:
            return rng.randrange(0, PAGE, nbytes), rng.randrange(4), size, BURST_FIXED
        beats = rng.choice((1, 1, 1, 2, 4, 8, 16, 64))
        page_start = rng.randrange(0, span, PAGE) if span > PAGE else 0
        start = rng.randrange(0, PAGE, nbytes)
        if roll < 0.17:
            # Crosses the 4 KiB boundary on purpose
            start = PAGE - nbytes
            beats = max(beats, 2)
        else:
            while start + beats * nbytes > PAGE:
                beats = max(1, beats // 2)
                start = rng.randrange(0, PAGE - beats * nbytes + 1, nbytes)
        return page_start + start, beats - 1, size, BURST_INCR

    def one(self, axi_ids):
        env = self.env
        rng = self.rng
        device, iova, span = rng.choice(self.unmapped) if rng.random() < 0.06 else rng.choice(self.pages)
        offset, length, size, burst = self.burst(span)
        prot = rng.choice((PROT_PRIV, 0b010, 0b011, 0b000))
        fields = dict(size=size, burst=burst, prot=prot, cache=rng.randrange(16), qos=rng.randrange(16))
        axi_id = rng.randrange(axi_ids)
        if rng.random() < 0.5:
            return env.write(iova + offset, length, axi_id=axi_id, device=device, relaxed=rng.random() < 0.3,
                             **fields)
        return env.read(iova + offset, length, axi_id=axi_id, device=device, **fields)

    def change_leaf(self):
        """Point one page somewhere new; returns the command that makes it visible."""
        rng = self.rng
        device, iova, _ = rng.choice(self.pages)
        stage1, stage2 = self.layout.devices[device]
        if stage1 is None and stage2 is None:
            return None
        table = stage1 if stage1 is not None else stage2
        for level in (3, 2, 1):
            try:
                pte = table.read_pte(iova, level)
            except KeyError:
                continue
            if pte.v and not pte.pointer:
                break
        else:
            return None
        span = SIZE_SPAN[{3: SIZE_4K, 2: SIZE_2M, 1: SIZE_1G}[level]]
        if table is stage1 and stage2 is not None:
            target = self.layout.ipa({3: SIZE_4K, 2: SIZE_2M, 1: SIZE_1G}[level])
            for offset in range(0, min(span, 4 * PAGE), PAGE):
                stage2.map(target + offset, self.layout.pa(), SIZE_4K)
        else:
            target = self.layout.pa({3: SIZE_4K, 2: SIZE_2M, 1: SIZE_1G}[level])
        table.set_pte(iova, level, ppn=target >> 12, w=rng.randrange(2) if rng.random() < 0.2 else pte.w,
                      d=pte.d if pte.w else 0)
        vmid = self.env.builder.read_context(device).vmid
        if table is stage1:
            return rng.choice(((mm.INV_DEVICE_IOVA, device, vmid, iova), (mm.INV_DEVICE, device, 0, 0),
                               (mm.INV_ALL, 0, 0, 0)))
        return rng.choice(((mm.INV_VMID_IPA, 0, vmid, iova), (mm.INV_VMID, 0, vmid, 0), (mm.INV_ALL, 0, 0, 0)))


async def run_mix(dut, transactions, devices, tables_only=False):
    rng_seed = cocotb.RANDOM_SEED
    busy = {name: 0.0 for name in ("aw", "w", "b", "ar", "r")}
    env = MmuEnv(dut, seed=rng_seed, max_cycles=400_000,
                 memory=MemoryConfig(read_latency=(5, 60), write_latency=(5, 60), busy=busy),
                 table=TableConfig(latency=(3, 50)))
    rng = env.rng
    for name in busy:
        busy[name] = rng.choice((0.0, 0.1, 0.3, 0.5))
    env.mem_cfg.interleave = rng.random() < 0.5
    env.table_cfg.arready_busy = rng.choice((0.0, 0.2, 0.5))
    env.table_cfg.r_busy = rng.choice((0.0, 0.2, 0.5))
    await env.start(limit=LIMIT)
    env.backpressure(b_busy=rng.choice((0.0, 0.2, 0.5)), r_busy=rng.choice((0.0, 0.2, 0.5)))
    mix = Mix(env, devices)
    axi_ids = rng.choice((2, 4, 8, 16))
    pendings = []
    issued = 0
    while issued < transactions:
        burst = rng.randrange(1, 12)
        for _ in range(burst):
            pendings.append(mix.one(axi_ids))
            issued += 1
        await env.wait_cycles(rng.randrange(0, 12))

        # Commands, table changes, clears and record reads between bursts of traffic
        roll = rng.random()
        if roll < 0.08:
            command = mix.change_leaf()
            if command is not None and not (tables_only and rng.random() < 0.5):
                kind, device, vmid, addr = command
                await env.regs.invalidate(kind, device=device, vmid=vmid, addr=addr)
        elif roll < 0.12:
            await env.regs.invalidate(rng.choice((mm.INV_SYNC, mm.INV_ALL)))
        elif roll < 0.2:
            await env.regs.clear_containment(rng.choice((None, rng.choice(mix.devices))))
        elif roll < 0.26:
            await env.regs.drain_records()
        elif roll < 0.27:
            for name in ("EVT_LOOKUPS", "EVT_FAULTS", "EVT_CONTAINED", "CONT_STATUS", "FLT_STATUS"):
                await env.regs.read(name)
    for pending in pendings:
        await pending.wait()
    await env.regs.clear_containment()
    await env.finish(limit=60_000)
    env.log.info("outcomes %s", env.board.summary())


@cocotb.test()
async def test_random_mix(dut):
    await run_mix(dut, transactions=500, devices=10)


@cocotb.test()
async def test_random_tables_under_traffic(dut):
    await run_mix(dut, transactions=400, devices=6, tables_only=True)
