# ============================================================================
# tb_iommu_translate.py : translation modes, page sizes, attributes and registers
# ============================================================================

import cocotb

import mmu_model as mm
from iommu_env import MmuEnv
from layout import PAGE, PROT_PRIV, Layout, access, check_access, require
from memory import (BURST_FIXED, BURST_INCR, BURST_WRAP, RESP_DECERR, RESP_OKAY, RESP_SLVERR, MemoryConfig,
                    TableConfig)
from mmu_tables import SIZE_1G, SIZE_2M, SIZE_4K

LIMIT = 64
FAST_MEMORY = MemoryConfig(read_latency=(10, 30), write_latency=(10, 30))
FAST_TABLES = TableConfig(latency=(8, 24))

# Stage levels of every device: off, 3-level, 4-level at each stage
MODES = [(s1, s2) for s1 in (None, 3, 4) for s2 in (None, 3, 4)]


async def start(dut, offset=0, **kwargs):
    kwargs.setdefault("memory", FAST_MEMORY)
    kwargs.setdefault("table", FAST_TABLES)
    env = MmuEnv(dut, seed=cocotb.RANDOM_SEED + offset, **kwargs)
    await env.start(limit=LIMIT)
    return env, Layout(env)


# ============================================================================
# Modes and sizes
# ============================================================================

@cocotb.test()
async def test_translate_modes(dut):
    env, layout = await start(dut)
    rng = env.rng
    pages = []
    for device, (s1_levels, s2_levels) in enumerate(MODES, start=1):
        layout.device(device, s1_levels=s1_levels, s2_levels=s2_levels)
        for index in range(3):
            iova = 0x40_0000_0000 // 64 * index + 0x1000_0000 + device * 0x10_0000 + index * PAGE
            layout.map(device, iova)
            pages.append((device, iova))

    # Each page cold, one at a time, then all of them at once from many IDs
    for device, iova in pages:
        await check_access(env, False, device, iova + rng.randrange(0, PAGE, 64))
        await check_access(env, True, device, iova + rng.randrange(0, PAGE, 64))
    pendings = []
    for round_index in range(4):
        for device, iova in rng.sample(pages, len(pages)):
            offset = rng.randrange(0, PAGE - 256, 64)
            axi_id = rng.randrange(16)
            if rng.random() < 0.5:
                pendings.append(env.read(iova + offset, rng.randrange(4), axi_id=axi_id, device=device))
            else:
                pendings.append(env.write(iova + offset, rng.randrange(4), axi_id=axi_id, device=device,
                                          relaxed=rng.random() < 0.3))
    for pending in pendings:
        await pending.wait()
        require(pending.resp == RESP_OKAY, f"access to a mapped page answered {pending.resp}")
    await env.finish()


@cocotb.test()
async def test_translate_master(dut):
    env, layout = await start(dut, upstream="master")
    layout.device(1, s1_levels=4, s2_levels=4)
    layout.device(2, s1_levels=3)
    base = 0x0000_0300_0000_0000 >> 4
    for device in (1, 2):
        for index in range(4):
            layout.map(device, base + index * PAGE)

    # Data written through one device reads back through the same translation
    for device in (1, 2):
        for index in range(4):
            iova = base + index * PAGE + 64 * index
            data = env.rng.randbytes(64 * (index + 1))
            resp = await env.write_master(iova, data, axi_id=device, device=device)
            require(resp == RESP_OKAY, f"AxiMaster write dev {device} 0x{iova:x} answered {resp}")
            resp, back = await env.read_master(iova, len(data), axi_id=device + 4, device=device)
            require(resp == RESP_OKAY and back == data, f"AxiMaster read dev {device} 0x{iova:x} differs")

    # An unmapped page answers SLVERR through the master too
    resp, _ = await env.read_master(base + 0x10 * PAGE, 64, axi_id=9, device=1)
    require(resp == RESP_SLVERR, f"read of an unmapped page answered {resp}")
    await env.finish()


@cocotb.test()
async def test_page_sizes(dut):
    env, layout = await start(dut)
    rng = env.rng
    sizes = (SIZE_4K, SIZE_2M, SIZE_1G)
    device = 1
    checks = []
    for s1_size in sizes:
        for s2_size in sizes:
            layout.device(device, s1_levels=4, s2_levels=4)
            stage1, stage2 = layout.devices[device]
            iova = 0x80_0000_0000 + (s1_size * 3 + s2_size) * 0x1_0000_0000
            big = max(s1_size, s2_size)
            span = {SIZE_4K: PAGE, SIZE_2M: 1 << 21, SIZE_1G: 1 << 30}

            # Stage 2 must cover the whole stage-1 page, so it is mapped in steps of its own size
            ipa = layout.ipa(big)
            stage1.map(iova, ipa, s1_size)
            pa = layout.pa(big)
            step = span[s2_size]
            covered = span[s1_size]
            for offset in range(0, max(covered, step), step)[:8]:
                stage2.map(ipa + offset, pa + offset, s2_size)
            for _ in range(3):
                offset = rng.randrange(0, min(span[s1_size], 8 * step), 64)
                checks.append((device, iova + offset))
            device += 1

    for device, iova in checks:
        await check_access(env, False, device, iova)
        await check_access(env, True, device, iova, prot=PROT_PRIV)
    await env.finish()


@cocotb.test()
async def test_attributes_pass_through(dut):
    env, layout = await start(dut)
    rng = env.rng
    layout.device(3, s1_levels=4)
    page = 0x5555_0000
    for index in range(8):
        layout.map(3, page + index * PAGE)
    pendings = []
    for _ in range(120):
        size = rng.choice((0, 1, 2, 3, 4, 5, 6))
        burst = rng.choice((BURST_INCR, BURST_WRAP, BURST_FIXED))
        if burst == BURST_WRAP:
            length = rng.choice((1, 3, 7, 15))
        elif burst == BURST_FIXED:
            length = rng.randrange(4)
        else:
            length = rng.randrange(8)
        nbytes = 1 << size
        span = (length + 1) * nbytes
        first_byte = rng.randrange(0, PAGE - span, nbytes)
        if burst == BURST_INCR and rng.random() < 0.3:
            first_byte += rng.randrange(nbytes)
        addr = page + rng.randrange(8) * PAGE + first_byte
        fields = dict(size=size, burst=burst, lock=rng.randrange(2), cache=rng.randrange(16),
                      prot=rng.randrange(8), qos=rng.randrange(16), region=rng.randrange(16))
        axi_id = rng.randrange(256)
        if rng.random() < 0.5:
            pendings.append(env.read(addr, length, axi_id=axi_id, device=3, **fields))
        else:
            pendings.append(env.write(addr, length, axi_id=axi_id, device=3, relaxed=rng.randrange(2), **fields))
    for pending in pendings:
        await pending.wait()
        require(pending.resp == RESP_OKAY, f"access answered {pending.resp}")
    await env.finish()


@cocotb.test()
async def test_downstream_errors_pass(dut):
    errors = {}
    memory = MemoryConfig(read_latency=(10, 30), write_latency=(10, 30), errors=errors)
    env, layout = await start(dut, memory=memory)
    layout.device(1, s2_levels=4)
    page = 0x1100_0000
    targets = [layout.map(1, page + index * PAGE) for index in range(3)]
    errors[targets[1]] = RESP_SLVERR
    errors[targets[2] + 64] = RESP_DECERR
    for index, expected in ((0, RESP_OKAY), (1, RESP_SLVERR), (2, RESP_DECERR)):
        for write in (False, True):
            resp = await access(env, write, 1, page + index * PAGE, axi_id=index, length=1)
            require(resp == expected, f"downstream response {expected} came back as {resp}")
    require(await env.regs.drain_records() == [], "a downstream error left a fault record")
    await env.finish()


# ============================================================================
# Registers
# ============================================================================

READ_WRITE = {"CTRL": 0xF, "DCT_BASE_LO": 0xFFFF_F000, "DCT_BASE_HI": 0xFFFF, "DCT_LIMIT": 0x1_FFFF,
              "INV_DEVICE": 0xFFFF, "INV_VMID": 0xFFFF, "INV_ADDR_LO": 0xFFFF_F000, "INV_ADDR_HI": 0xFFFF_FFFF}
READ_ONLY = ("ID", "FLT_REC0", "FLT_REC1", "FLT_IOVA_LO", "FLT_IOVA_HI", "FLT_IPA_LO", "FLT_IPA_HI",
             "CONT_STATUS", "CONT_DEVICE0", "EVT_LOOKUPS", "EVT_MISSES", "EVT_WALK_READS", "EVT_FAULTS",
             "EVT_CONTAINED")


@cocotb.test()
async def test_registers(dut):
    env = MmuEnv(dut, seed=cocotb.RANDOM_SEED, memory=FAST_MEMORY, table=FAST_TABLES)
    await env.start(enable=False)
    regs = env.regs

    # Reset values and the identification word; the monitor checks every value against the model
    require(await regs.read("ID") == mm.ID_VALUE, "ID value")
    for name in list(READ_WRITE) + list(READ_ONLY) + ["FLT_STATUS", "INV_STATUS", "FLT_POP", "INV_CMD",
                                                     "CONT_CLEAR", "CONT_CLEAR_ALL"]:
        await regs.read(name)

    # Read-write fields, with byte strobes
    for name, mask in READ_WRITE.items():
        await regs.write(name, 0xFFFF_FFFF)
        require(await regs.read(name) == mask, f"{name} keeps bits outside its fields")
        await regs.write(name, 0x1234_5678, strb=0b0101)
        expected = (mask & 0xFF00_FF00) | (0x1234_5678 & mask & 0x00FF_00FF)
        require(await regs.read(name) == expected, f"{name} byte strobes")
        await regs.write(name, 0)

    # Writes to read-only and unmapped offsets, and reads of unmapped offsets
    for name in READ_ONLY:
        await regs.write(name, 0xFFFF_FFFF, error=True)
    for offset in (0x014, 0x018, 0x058, 0x05C, 0x06C, 0x0B4, 0x100, 0x7FC, 0xFFC):
        await regs.write(offset, 0xFFFF_FFFF, error=True)
        require(await regs.read(offset, error=True) == 0, f"unmapped offset 0x{offset:03x} read nonzero")
    require(await regs.read("ID") == mm.ID_VALUE, "ID changed by a write")
    require(await regs.read("CTRL") == 0, "CTRL changed by writes elsewhere")
    await env.finish()
