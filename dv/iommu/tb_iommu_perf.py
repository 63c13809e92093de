# ============================================================================
# tb_iommu_perf.py : performance targets of the IOMMU
# ============================================================================

import os
from pathlib import Path

import cocotb

import mmu_model as mm
from iommu_env import MmuEnv
from layout import PAGE, PROT_DEFAULT, Layout, access, expect, require
from memory import RESP_OKAY, MemoryConfig, TableConfig
from mmu_tables import SIZE_2M, SIZE_4K

LIMIT = 64
LINES = 20_480
BURST_LINES = 64
BURSTS = LINES // BURST_LINES
IDS = 16

# Targets of the IOMMU Interface Specification, section 13
HIT_TARGET = 1.8
HIT_ADDRESS_CYCLES = 4
HIT_RESPONSE_CYCLES = 2
WRITE_TARGET = 0.90
READ_TARGET = 0.85
COLD_READS = 25
COLD_READ_CYCLES = 8

TABLE_LATENCY = 100
MEMORY_LATENCY = 100


def report(name, lines):
    folder = Path(os.environ.get("AGL_RESULTS_DIR", ".")) / "perf"
    folder.mkdir(parents=True, exist_ok=True)
    text = "".join(f"{name}: {line}\n" for line in lines)
    (folder / f"{name}.txt").write_text(text)
    return text


async def start(dut, check=True):
    env = MmuEnv(dut, seed=cocotb.RANDOM_SEED, max_cycles=400_000, check=check,
                 memory=MemoryConfig(read_latency=(MEMORY_LATENCY, MEMORY_LATENCY),
                                     write_latency=(MEMORY_LATENCY, MEMORY_LATENCY)),
                 table=TableConfig(latency=(TABLE_LATENCY, TABLE_LATENCY)))
    await env.start(limit=LIMIT)
    return env, Layout(env)


# ============================================================================
# IOTLB hits
# ============================================================================

def edges(up_log, down_log, first_up, first_down):
    """Edge counts from each upstream handshake to its downstream one, in channel order."""
    return [down[0] - up[0] for up, down in zip(up_log[first_up:], down_log[first_down:])]


@cocotb.test()
async def test_hit_throughput(dut):
    # The model's checker is too slow for 20,000 transactions, so every downstream address is
    # checked below against the model's translation of its page instead
    env, layout = await start(dut, check=False)
    rng = env.rng
    layout.device(1, s1_levels=4)
    pages = [0x4000_0000 + index * PAGE for index in range(32)]
    expected_pa = {}
    for page in pages:
        layout.map(1, page)
        outcome, _ = expect(env, 1, page)
        require(outcome.action == mm.FORWARD, f"setup: page 0x{page:x} does not translate")
        expected_pa[page] = outcome.pa
    for page in pages:
        require(await access(env, False, 1, page) == RESP_OKAY, "warming read faulted")

    # Hit latency, one transaction at a time
    board = env.board
    address_edges = []
    response_edges = []
    for index in range(16):
        for write in (False, True):
            up_log = board.aw_log if write else board.ar_log
            down_log = board.down_log["aw" if write else "ar"]
            resp_up = board.up_log["b" if write else "r"]
            resp_down = board.down_log["b" if write else "r"]
            marks = (len(up_log), len(down_log), len(resp_up), len(resp_down))
            require(await access(env, write, 1, pages[index] + 64 * index, axi_id=index) == RESP_OKAY,
                    "hit faulted")
            address_edges += edges(up_log, down_log, marks[0], marks[1])
            response_edges += edges(resp_down, resp_up, marks[3], marks[2])

    # The downstream valid is high after edge N at the latest, so its handshake comes by edge N + 1
    worst_address = max(address_edges) - 1
    worst_response = max(response_edges) - 1

    # Throughput: single-line reads and writes, half each, on 16 IDs
    first = len(board.ar_log), len(board.aw_log), len(board.down_log["ar"]), len(board.down_log["aw"])
    pendings = []
    issued = []
    for index in range(LINES):
        page = rng.choice(pages)
        offset = rng.randrange(0, PAGE, 64)
        write = index % 2 == 1
        axi_id = rng.randrange(IDS)
        if write:
            pendings.append(env.write(page + offset, axi_id=axi_id, device=1))
        else:
            pendings.append(env.read(page + offset, axi_id=axi_id, device=1))
        issued.append((write, page, offset, axi_id))
    for pending in pendings:
        await pending.wait()
    end_cycle = max(pending.done_cycle for pending in pendings)
    first_handshake = min(board.ar_log[first[0]][0], board.aw_log[first[1]][0])
    window = end_cycle - first_handshake + 1
    figure = LINES / window

    # Every forwarded address from the model's translation, in channel order
    reads = [item for item in issued if not item[0]]
    writes = [item for item in issued if item[0]]
    for kind, items, down in (("read", reads, board.down_log["ar"][first[2]:]),
                              ("write", writes, board.down_log["aw"][first[3]:])):
        require(len(down) == len(items), f"{len(down)} of {len(items)} {kind}s forwarded")
        for (_, page, offset, axi_id), (cycle, fields) in zip(items, down):
            require(fields["addr"] == expected_pa[page] + offset and fields["id"] == axi_id,
                    f"{kind} of 0x{page + offset:x} ID {axi_id} forwarded to 0x{fields['addr']:x} ID {fields['id']}")
    require(all(pending.resp == RESP_OKAY for pending in pendings), "a hit answered an error")
    await env.finish()

    text = report("test_hit_throughput", [
        f"{figure:.3f} lines per cycle, target {HIT_TARGET:.2f}, {'PASS' if figure >= HIT_TARGET else 'FAIL'}",
        f"{LINES} single-line reads and writes on {IDS} IDs in {window} cycles from the first address handshake",
        f"hit latency {worst_address} cycles to downstream AW/AR valid (target {HIT_ADDRESS_CYCLES}), "
        f"{worst_response} cycles to upstream B/R valid (target {HIT_RESPONSE_CYCLES}), "
        f"{'PASS' if worst_address <= HIT_ADDRESS_CYCLES and worst_response <= HIT_RESPONSE_CYCLES else 'FAIL'}"])
    env.log.info(text)
    require(figure >= HIT_TARGET and worst_address <= HIT_ADDRESS_CYCLES and worst_response <= HIT_RESPONSE_CYCLES,
            text)


# ============================================================================
# Nested bursts with warm walk caches
# ============================================================================

def nested_pages(env, layout, count):
    """One nested device with 4 KiB stage-1 and 2 MiB stage-2 pages, IOVA pages in one 2 MiB region."""
    builder = env.builder
    stage2 = builder.stage2(4)
    stage1 = builder.stage1(4, stage2=stage2)
    builder.device(1, stage1=stage1, stage2=stage2, vmid=1)
    iova_base = 0x10_0000_0000
    ipa_base = layout.ipa(SIZE_2M)
    pa_base = layout.pa(SIZE_2M)
    stage2.map(ipa_base, pa_base, SIZE_2M)
    for index in range(count + 1):
        stage1.map(iova_base + index * PAGE, ipa_base + index * PAGE, SIZE_4K)
    return iova_base


async def burst_run(dut, name, write):
    # As in the hit test, the model's checker is too slow for 20,000 lines, so each downstream
    # address is checked against the model's translation of its page
    env, layout = await start(dut, check=False)
    iova_base = nested_pages(env, layout, BURSTS)
    expected_pa = {}
    for index in range(1, BURSTS + 1):
        outcome, _ = expect(env, 1, iova_base + index * PAGE, write)
        require(outcome.action == mm.FORWARD, "setup: a burst page does not translate")
        expected_pa[index] = outcome.pa

    # Page 0 warms the context, the stage-1 pointers and both stage-2 entries
    require(await access(env, False, 1, iova_base) == RESP_OKAY, "warming read faulted")
    board = env.board
    pendings = []
    for index in range(1, BURSTS + 1):
        iova = iova_base + index * PAGE
        if write:
            pendings.append(env.write(iova, BURST_LINES - 1, axi_id=0, device=1))
        else:
            pendings.append(env.read(iova, BURST_LINES - 1, axi_id=index % IDS, device=1))
    first_address = len(board.aw_log if write else board.ar_log)
    walk_reads = env.walk.reads
    counted = "dn_w" if write else "r"
    lines_before = env.counts[counted]
    first_down = len(board.down_log["aw" if write else "ar"])
    for pending in pendings:
        await pending.wait()
    require(all(pending.resp == RESP_OKAY for pending in pendings), "a burst answered an error")
    down = board.down_log["aw" if write else "ar"][first_down:]
    require(len(down) == BURSTS, f"{len(down)} of {BURSTS} bursts forwarded")
    for index, (cycle, fields) in enumerate(down, start=1):
        require(fields["addr"] == expected_pa[index] and fields["len"] == BURST_LINES - 1,
                f"burst {index} forwarded to 0x{fields['addr']:x} len {fields['len']}, "
                f"the model translates it to 0x{expected_pa[index]:x}")
    await env.finish()

    walks = env.walk.reads - walk_reads
    lines = env.counts[counted] - lines_before
    end_cycle = env.last[counted]
    if write:
        start_cycle = board.aw_log[first_address][0]
        target = WRITE_TARGET
        kind = "4 KiB write bursts on one ID"
    else:
        start_cycle = board.ar_log[first_address][0]
        target = READ_TARGET
        kind = f"4 KiB read bursts on {IDS} IDs"
    window = end_cycle - start_cycle + 1
    figure = lines / window
    text = report(name, [
        f"{figure:.3f} lines per cycle, target {target:.2f}, {'PASS' if figure >= target else 'FAIL'}",
        f"{lines} lines of {BURSTS} {kind} in {window} cycles from the first address handshake, "
        f"each burst to a new page, nested 4-level stages, {walks} walk reads ({walks / BURSTS:.2f} per burst)"])
    env.log.info(text)
    require(lines >= LINES, f"only {lines} lines moved")
    require(figure >= target, text)


@cocotb.test()
async def test_nested_write_bursts(dut):
    await burst_run(dut, "test_nested_write_bursts", write=True)


@cocotb.test()
async def test_nested_read_bursts(dut):
    await burst_run(dut, "test_nested_read_bursts", write=False)


# ============================================================================
# Cold nested walk
# ============================================================================

@cocotb.test()
async def test_cold_nested_walk(dut):
    env, layout = await start(dut)
    layout.device(1, s1_levels=4, s2_levels=4)
    iova = 0x1234_5678_9000 & ~(PAGE - 1)
    layout.map(1, iova)
    outcome, model_reads = expect(env, 1, iova, False, PROT_DEFAULT)
    require(outcome.action == mm.FORWARD, "setup: the page does not translate")

    board = env.board
    ar_mark = len(board.ar_log)
    log_mark = len(env.walk.log)
    served_mark = len(env.walk.served)
    require(await access(env, False, 1, iova) == RESP_OKAY, "cold walk faulted")
    up_cycle = board.ar_log[ar_mark][0]
    down_cycle = board.down_log["ar"][-1][0]
    issued = env.walk.log[log_mark:]
    served = env.walk.served[served_mark:]
    reads = len(issued)

    # The time the walker itself adds around each read, from the previous line (or the AR) to the next request
    gaps = []
    previous = up_cycle
    for (ar_cycle, _, _), (r_cycle, _, _) in zip(issued, served):
        gaps.append(ar_cycle - previous)
        previous = r_cycle
    gaps.append(down_cycle - previous)
    worst = max(gaps)
    total = down_cycle - up_cycle
    await env.finish()

    verdict = "PASS" if reads <= COLD_READS and worst <= COLD_READ_CYCLES else "FAIL"
    text = report("test_cold_nested_walk", [
        f"{reads} table reads (target at most {COLD_READS}, the model's cold walk makes {len(model_reads)}), "
        f"at most {worst} cycles added per read (target {COLD_READ_CYCLES}), {verdict}",
        f"upstream AR to downstream AR in {total} cycles with a {TABLE_LATENCY}-cycle table memory",
        f"cycles before each read and after the last: {' '.join(str(gap) for gap in gaps)}"])
    env.log.info(text)
    require(verdict == "PASS", text)
