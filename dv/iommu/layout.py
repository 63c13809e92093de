# ============================================================================
# layout.py : devices, tables and expected outcomes for the tests
# ============================================================================

import mmu_model as mm
from memory import RESP_OKAY, RESP_SLVERR
from mmu_tables import PA_MASK, SIZE_4K, SIZE_BYTES

PAGE = 0x1000
LINE = 64

# Data pages, far from the tables (the walk port is a separate memory anyway)
PA_BASE = 0x0000_2000_0000
IPA_BASE = 0x0000_0800_0000

PROT_PRIV = 0b001
PROT_USER = 0b000
PROT_DEFAULT = 0b010


class Layout:
    """Hands out output pages and builds the devices a test needs."""

    def __init__(self, env, pa_base=PA_BASE, ipa_base=IPA_BASE):
        self.env = env
        self.builder = env.builder
        self.next_pa = pa_base
        self.next_ipa = ipa_base
        self.devices = {}

    def pa(self, size=SIZE_4K):
        span = SIZE_BYTES[size]
        self.next_pa = (self.next_pa + span - 1) & ~(span - 1)
        address = self.next_pa
        self.next_pa += span
        return address

    def ipa(self, size=SIZE_4K):
        span = SIZE_BYTES[size]
        self.next_ipa = (self.next_ipa + span - 1) & ~(span - 1)
        address = self.next_ipa
        self.next_ipa += span
        return address

    # Devices
    def device(self, device, s1_levels=None, s2_levels=None, vmid=None, fsup=0, s2=None):
        """Write a good context with the given stages; returns (stage-1 table, stage-2 table)."""
        builder = self.builder
        stage2 = s2 if s2 is not None else (builder.stage2(s2_levels) if s2_levels else None)
        stage1 = builder.stage1(s1_levels, stage2=stage2) if s1_levels else None
        vmid = device if vmid is None else vmid
        builder.device(device, stage1=stage1, stage2=stage2, vmid=vmid, fsup=fsup)
        self.devices[device] = (stage1, stage2)
        return stage1, stage2

    def map(self, device, iova, s1_size=SIZE_4K, s2_size=SIZE_4K, s1=None, s2=None, pa=None):
        """Map the page of `iova` through every stage of `device`; returns the final page PA.

        `s1` and `s2` are dicts of PTE fields for the leaves (r w u a d v reserved).
        """
        stage1, stage2 = self.devices[device]
        s1 = {**dict(r=1, w=1, u=1, a=1, d=1), **(s1 or {})}
        s2 = {**dict(r=1, w=1, u=1, a=1, d=1), **(s2 or {})}
        if stage1 is not None:
            if stage2 is not None:
                ipa = self.ipa(max(s1_size, s2_size))
                stage1.map(iova, ipa, s1_size, **s1)
                target = pa if pa is not None else self.pa(s2_size)
                stage2.map(ipa, target, s2_size, **s2)
                return target
            target = pa if pa is not None else self.pa(s1_size)
            stage1.map(iova, target, s1_size, **s1)
            return target
        if stage2 is not None:
            target = pa if pa is not None else self.pa(s2_size)
            stage2.map(iova, target, s2_size, **s2)
            return target
        return iova


# ============================================================================
# Expectations from the model
# ============================================================================

def expect(env, device, iova, write=False, prot=PROT_DEFAULT, length=0, size=6, burst=1):
    """Outcome of a cold walk on the tables as they stand, and its walk-port reads."""
    return env.model.translate_uncached(device, iova, write=write, priv=bool(prot & 1), length=length,
                                        size=size, burst=burst)


def response_of(outcome):
    return RESP_OKAY if outcome.action == mm.FORWARD else RESP_SLVERR


def record_of(outcome, device, iova, write, prot, axi_id):
    """Fault record the model predicts for `outcome`, or None."""
    if outcome.action != mm.FAULT or outcome.suppressed:
        return None
    fault = outcome.fault
    return mm.FaultRecord(fault.cause, fault.stage, fault.level, int(write), prot & 1, axi_id, device,
                          iova, fault.ipa & PA_MASK)


def require(condition, message):
    if not condition:
        raise AssertionError(message)


def require_cause(outcome, cause, stage=None, level=None):
    """The test set up what it meant to: the model predicts this fault."""
    require(outcome.action == mm.FAULT, f"setup: model predicts {mm.describe(outcome)}, "
            f"the test wants {mm.CAUSE_NAMES[cause]}")
    fault = outcome.fault
    require(fault.cause == cause, f"setup: model predicts {mm.describe(outcome)}, "
            f"the test wants {mm.CAUSE_NAMES[cause]}")
    if stage is not None:
        require(fault.stage == stage, f"setup: model predicts {mm.describe(outcome)}, the test wants stage {stage}")
    if level is not None:
        require(fault.level == level, f"setup: model predicts {mm.describe(outcome)}, the test wants level {level}")


async def access(env, write, device, iova, axi_id=0, length=0, prot=PROT_DEFAULT, size=6, burst=1,
                 relaxed=0):
    """Issue one transaction and wait for its response; returns the response code."""
    if write:
        pending = env.write(iova, length, axi_id=axi_id, device=device, relaxed=relaxed, prot=prot, size=size,
                            burst=burst)
    else:
        pending = env.read(iova, length, axi_id=axi_id, device=device, prot=prot, size=size, burst=burst)
    await pending.wait()
    return pending.resp


async def check_access(env, write, device, iova, axi_id=0, prot=PROT_DEFAULT, length=0, relaxed=0,
                       want=None, clear=True):
    """One access checked against the model's cold-walk prediction, with its fault record.

    `want` is (cause, stage, level) when the test means to provoke a fault.
    A faulted write contains its device, so the containment is cleared after it.
    Returns the predicted outcome.
    """
    outcome, _ = expect(env, device, iova, write, prot, length)
    if want is not None:
        require_cause(outcome, *want)
    resp = await access(env, write, device, iova, axi_id, length, prot, relaxed=relaxed)
    expected = response_of(outcome)
    require(resp == expected, f"{'write' if write else 'read'} dev {device} iova 0x{iova:x}: response {resp}, "
            f"model predicts {mm.describe(outcome)}")
    record = record_of(outcome, device, iova, write, prot, axi_id)
    records = await env.regs.drain_records()
    require(records == ([record] if record else []),
            f"dev {device} iova 0x{iova:x}: fault records {records}, model predicts {record}")
    if write and outcome.action == mm.FAULT and clear:
        await env.regs.clear_containment(device)
    return outcome
