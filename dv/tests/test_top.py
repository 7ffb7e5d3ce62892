"""tk_top registers and blind search"""

import random

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiResp, AxiStreamFrame

from tk_env import (ACTIVE, CCE_BEATS, CTRL, DECODE_COUNT, DETECT_COUNT, ID, ID_VALUE,
                    IRQ_DETECTION, IRQ_ENABLE, IRQ_INPUT_ERROR, IRQ_LATE, IRQ_LIST_DONE,
                    IRQ_REJECT, IRQ_STATUS, LANES, LATE_COUNT, MASK32, MODE_OFF, RECORD_COUNT,
                    SIZES_OFF, STATUS_REG, THRESHOLD_OFF, DEADLINE_OFF, WINDOW_OFF, Candidate,
                    Expected, Settings, TopEnv, cand_offset, carrier_base, expand, expect_list,
                    input_error_count, make_block, overrun_count, place_dci, plan_span,
                    reject_count,
                    rejection, rnti_offset, saturate, small_slot)
from tkmodel.records import STATUS

# Register map model
CARRIER_MASKS = {MODE_OFF: 0x77, WINDOW_OFF: 0x1F, DEADLINE_OFF: MASK32, THRESHOLD_OFF: 0xFFFF,
                 SIZES_OFF: MASK32}
CARRIER_MASKS.update({rnti_offset(r): 0x1FFFF for r in range(8)})
CARRIER_MASKS.update({cand_offset(i): 0x80FFF3FF for i in range(48)})
IRQ_MASK = 0x3F
COUNTERS = [RECORD_COUNT, DETECT_COUNT, LATE_COUNT, DECODE_COUNT] + [
    counter(c) for counter in (overrun_count, input_error_count, reject_count) for c in range(4)]
WINDOWS = [base | count << 2 for base in range(4) for count in range(5) if base + count <= 4]
RESET_LOW = ("llr_tready", "res_tvalid", "res_tlast", "irq", "s_axil_awready", "s_axil_wready",
             "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid")
RESET_KNOWN = ("res_tdata", "s_axil_rdata", "s_axil_rresp", "s_axil_bresp")
SYNC_CYCLES = 2


def settings_offset(address):
    """Offset of a shadow settings register, or None."""
    if not 0x1000 <= address < 0x2000:
        return None
    offset = (address - 0x1000) % 0x400
    return offset if offset in CARRIER_MASKS else None


def active_offset(address):
    if not 0x1000 <= address < 0x2000:
        return None
    offset = (address - 0x1000) % 0x400 - ACTIVE
    return offset if offset in CARRIER_MASKS else None


def window_fits(value):
    base, count = value & 3, value >> 2 & 7
    return count <= 4 and base + count <= 4


def settings_addresses(carriers=range(4)):
    return [carrier_base(c) + offset for c in carriers for offset in sorted(CARRIER_MASKS)]


def quarters(window):
    base, count = window & 3, window >> 2 & 7
    return set(range(base, base + count))


def overlap_refused(shadow, active, address, value):
    """True when a MODE or WINDOW value leaves its carrier's shadow enabled on a quarter
    of another carrier enabled in the shadow or the active copy ({address: value} maps
    keyed by shadow address)."""
    carrier = (address - 0x1000) // 0x400
    own = {offset: shadow.get(carrier_base(carrier) + offset, 0)
           for offset in (MODE_OFF, WINDOW_OFF)}
    own[settings_offset(address)] = value
    if not own[MODE_OFF] & 1:
        return False
    mine = quarters(own[WINDOW_OFF])
    for other in range(4):
        if other == carrier:
            continue
        base = carrier_base(other)
        for copy in (shadow, active):
            if copy.get(base + MODE_OFF, 0) & 1 and mine & quarters(copy.get(base + WINDOW_OFF, 0)):
                return True
    return False


def settings_response(shadow, active, address, word):
    """Response of a shadow settings write while no commit is pending."""
    offset = settings_offset(address)
    if offset == WINDOW_OFF and not window_fits(word):
        return AxiResp.SLVERR
    if offset in (MODE_OFF, WINDOW_OFF) and overlap_refused(
            shadow, active, address, word & CARRIER_MASKS[offset]):
        return AxiResp.SLVERR
    return AxiResp.OKAY


class Copies:
    """Shadow and active settings as written and committed, keyed by shadow address."""

    def __init__(self):
        self.shadow = {address: 0 for address in settings_addresses()}
        self.active = dict(self.shadow)

    def write(self, address, word):
        resp = settings_response(self.shadow, self.active, address, word)
        if resp == AxiResp.OKAY:
            self.shadow[address] = word & CARRIER_MASKS[settings_offset(address)]
        return resp

    def commit(self, carriers):
        for address, value in self.shadow.items():
            if (address - 0x1000) // 0x400 in carriers:
                self.active[address] = value

    def windows(self, carriers=range(4)):
        """MODE and WINDOW of both copies of the carriers, read addresses to values."""
        want = {}
        for c in carriers:
            for offset in (MODE_OFF, WINDOW_OFF):
                address = carrier_base(c) + offset
                want[address] = self.shadow[address]
                want[address + ACTIVE] = self.active[address]
        return want


async def write_setting(env, copies, address, word, what):
    """Write a shadow register and check the response against the copies."""
    want = copies.write(address, word)
    resp = await env.write(address, word)
    env.check(resp == want, f"{what}: write of {word:#x} to 0x{address:04x}: {resp}, want {want}")
    return want


def draw_settings(rng, order, earlier, copies):
    """A word per register, in write order, whose field value is new and differs from every
    other register's; MODE and WINDOW words that the block would refuse are drawn again."""
    words, used = {}, set()
    shadow = dict(copies.shadow)
    for address in order:
        offset = settings_offset(address)
        mask = CARRIER_MASKS[offset]
        while True:
            word = rng.getrandbits(32)
            if offset == WINDOW_OFF:
                word = word & ~0x1F | rng.choice(WINDOWS)
            value = word & mask
            if value not in used and value != earlier.get(address, -1) & mask and \
                    settings_response(shadow, copies.active, address, word) == AxiResp.OKAY:
                break
        used.add(value)
        shadow[address] = value
        words[address] = word
    return words


async def read_many(env, addresses):
    """Read addresses with every read queued at once; return {address: (value, resp)}."""
    tasks = [(address, cocotb.start_soon(env.read(address))) for address in addresses]
    return {address: await task for address, task in tasks}


async def expect_registers(env, want, what):
    """Read every address of want and compare with its value, OKAY expected."""
    got = await read_many(env, list(want))
    bad = [(address, value, resp) for address, (value, resp) in got.items()
           if resp != AxiResp.OKAY or value != want[address]]
    for address, value, resp in bad[:8]:
        env.error(f"{what}: 0x{address:04x} reads {value:#010x} {resp}, "
                  f"want {want[address]:#010x}")
    if len(bad) > 8:
        env.error(f"{what}: {len(bad)} registers differ in all")
    env.log.info("%s: %d registers read, %d differ", what, len(want), len(bad))


async def watch_reset(env, what):
    """Check the outputs at every edge while rst_n is low and in the synchronizer cycles."""
    dut = env.dut
    held = released = 0
    while released < SYNC_CYCLES:
        await RisingEdge(dut.clk)

        # Skip the edge at time 0, before rst_n has reached the flops
        if get_sim_time("step") == 0:
            continue
        if int(dut.rst_n.value):
            phase = f"synchronizer cycle {released}"
            released += 1
        else:
            phase = "rst_n low"
            held += 1
        for name in RESET_LOW:
            value = getattr(dut, name).value
            if not value.is_resolvable or int(value):
                env.error(f"{what}: {name} is {value} in {phase}")
        for name in RESET_KNOWN:
            value = getattr(dut, name).value
            if not value.is_resolvable:
                env.error(f"{what}: {name} is {value} in {phase}")
    return held


async def check_reset_outputs(env):
    """Every output during and right after rst_n."""
    dut = env.dut
    watcher = cocotb.start_soon(watch_reset(env, "first reset"))
    await ClockCycles(dut.clk, 2)
    await env.reset()
    held = await watcher
    env.check(held >= 8, f"outputs checked on {held} edges of rst_n low")
    await ClockCycles(dut.clk, 4)
    ready = [c for c, level in env.tready_log if level == 1]
    env.check(ready and ready[0] == SYNC_CYCLES,
              f"llr_tready first high on cycle {ready[0] if ready else None}, "
              f"want {SYNC_CYCLES}")


async def reset_while_busy(env):
    """Assert rst_n with irq high and a write response waiting: both drop at once."""
    dut = env.dut
    env.axil.write_if.b_channel.pause = True

    # Start the write without a task that waits for it, because the reset drops its response
    env.axil.init_write(IRQ_ENABLE, IRQ_MASK.to_bytes(4, "little"))
    for _ in range(20):
        await RisingEdge(dut.clk)
        if env.bit(dut.s_axil_bvalid) and env.bit(dut.irq):
            break
    env.check(env.bit(dut.s_axil_bvalid) and env.bit(dut.irq),
              "no waiting write response with irq high before the reset")
    await Timer(1, "ns")
    dut.rst_n.value = 0
    await Timer(2, "ns")
    for name in RESET_LOW:
        value = getattr(dut, name).value
        env.check(value.is_resolvable and not int(value),
                  f"{name} is {value} right after rst_n fell, before any clock edge")
    watcher = cocotb.start_soon(watch_reset(env, "reset while busy"))
    await ClockCycles(dut.clk, 6)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    held = await watcher
    env.check(held >= 5, f"outputs checked on {held} edges of rst_n low")
    env.axil.write_if.b_channel.pause = False


async def raise_counters(env, rng, copies):
    """Input errors and NO_SLOT rejections that leave a different count per carrier."""
    dut = env.dut

    # Disable every carrier, one quarter each
    for c in range(4):
        await write_setting(env, copies, carrier_base(c) + MODE_OFF, 3 << 4, "disable")
        await write_setting(env, copies, carrier_base(c) + WINDOW_OFF, c | 1 << 2, "disable")
    await env.write_ok(CTRL, 0xF0)
    copies.commit(range(4))
    ctrl = await env.read_ok(CTRL)
    env.check(ctrl == 0, f"CTRL {ctrl:#x} after a commit before the first slot start")

    # Send c + 1 whole CCEs to each disabled carrier, one frame for all
    data, users = bytearray(), []
    for c in range(4):
        for cce in range(c + 1):
            data += bytes(rng.getrandbits(8) for _ in range(CCE_BEATS * LANES))
            users += [c << 7 | cce] * (CCE_BEATS * LANES)
    await env.llr.send(AxiStreamFrame(bytes(data), tuser=users))
    await env.llr.wait()
    await ClockCycles(dut.clk, 8)
    env.check(not env.records, "a record left after beats of disabled carriers")

    # Enable every carrier, then c + 1 triggers on carrier c, each rejected for NO_SLOT
    for c in range(4):
        await write_setting(env, copies, carrier_base(c) + MODE_OFF, 1 | 3 << 4, "enable")
    await env.write_ok(CTRL, 0xF0)
    copies.commit(range(4))
    for c in range(4):
        for n in range(c + 1):
            start = len(env.records)
            trigger = await env.write_region(c, env.noise_region([n]))
            await env.wait_records(start + 1, 300, f"NO_SLOT rejection of carrier {c}")
            label = f"carrier {c} rejection {n}"
            env.compare(env.records[start:], [Expected(rejection(c, "NO_SLOT", 0, 3), None,
                                                       label)])
            presented = env.records[start].presented
            env.check(presented >= trigger + 16,
                      f"{label}: presented on cycle {presented}, trigger on {trigger}")

    counts = {address: 0 for address in COUNTERS}
    for c in range(4):
        counts[input_error_count(c)] = CCE_BEATS * (c + 1)
        counts[reject_count(c)] = c + 1
    counts[RECORD_COUNT] = 10
    await expect_registers(env, counts, "counters after input errors and rejections")
    irq = await env.read_ok(IRQ_STATUS)
    env.check(irq & (IRQ_INPUT_ERROR | IRQ_REJECT) == IRQ_INPUT_ERROR | IRQ_REJECT,
              f"IRQ_STATUS {irq:#x} lacks INPUT_ERROR or REJECT")
    return counts, irq


async def walk_registers(env, rng, counts, copies):
    """Distinct values in every settings register, read back from shadow and active copy."""
    dut = env.dut
    addresses = settings_addresses()
    carrier_of = {address: (address - 0x1000) // 0x400 for address in addresses}

    dut._log.info("every settings register, ascending")
    first = draw_settings(rng, addresses, {}, copies)
    for address in addresses:
        await write_setting(env, copies, address, first[address], "ascending")
    enable = rng.getrandbits(32)
    await env.write_ok(IRQ_ENABLE, enable)
    older = {address: word & CARRIER_MASKS[settings_offset(address)]
             for address, word in first.items()}
    await expect_registers(env, {**older, **counts, IRQ_ENABLE: enable & IRQ_MASK, ID: ID_VALUE},
                           "shadow copies after ascending writes")

    # Commit every carrier, read back after the next writes, which reach only the shadow
    await env.write_ok(CTRL, 0xF0)
    copies.commit(range(4))

    dut._log.info("every settings register, descending")
    second = draw_settings(rng, list(reversed(addresses)), first, copies)
    for address in reversed(addresses):
        await write_setting(env, copies, address, second[address], "descending")
    newer = {address: word & CARRIER_MASKS[settings_offset(address)]
             for address, word in second.items()}
    await expect_registers(env, {**newer, **{a + ACTIVE: v for a, v in older.items()},
                                 **counts, IRQ_ENABLE: enable & IRQ_MASK},
                           "shadow and active copies after descending writes")

    # Commit one carrier at a time and read it with the next one
    for c in range(4):
        await env.write_ok(CTRL, 1 << (4 + c))
        copies.commit([c])
        want = {address + ACTIVE: (newer if carrier_of[address] <= c else older)[address]
                for address in addresses if carrier_of[address] in (c, (c + 1) % 4)}
        await expect_registers(env, want, f"active copies after committing carrier {c}")
    ctrl = await env.read_ok(CTRL)
    env.check(ctrl == 0, f"CTRL {ctrl:#x} after the commits")
    return newer


def window_word(base, count):
    return base | count << 2


# Carrier, offset, word and whether the block takes it; "commit" steps name carriers
OVERLAP_STEPS = [
    *[(c, MODE_OFF, 0, True) for c in range(4)],
    ("commit", range(4)),
    (0, WINDOW_OFF, window_word(0, 2), True),
    (0, MODE_OFF, 1, True),
    (2, WINDOW_OFF, window_word(2, 1), True),
    (2, MODE_OFF, 1 | 2 << 4, True),
    (2, WINDOW_OFF, window_word(1, 1), False),
    (1, WINDOW_OFF, window_word(1, 2), True),
    (1, MODE_OFF, 1 | 1 << 6, False),
    (3, WINDOW_OFF, window_word(3, 1), True),
    (3, MODE_OFF, 1 | 1 << 4, True),
    (3, WINDOW_OFF, window_word(2, 2), False),
    (1, WINDOW_OFF, window_word(1, 0), True),
    (1, MODE_OFF, 1 | 3 << 4, True),
    (1, WINDOW_OFF, window_word(0, 1), False),
    (1, WINDOW_OFF, window_word(2, 0), True),
    ("commit", [0, 2]),
    (0, MODE_OFF, 3 << 4, True),
    (1, WINDOW_OFF, window_word(0, 1), False),
    (3, WINDOW_OFF, window_word(1, 3), False),
    ("commit", [0]),
    (1, WINDOW_OFF, window_word(0, 1), True),
    (3, WINDOW_OFF, window_word(1, 3), False),
    (3, WINDOW_OFF, window_word(2, 2), False),
    (2, MODE_OFF, 0, True),
    (3, WINDOW_OFF, window_word(2, 2), False),
    ("commit", [2]),
    (3, WINDOW_OFF, window_word(2, 2), True),
    (0, MODE_OFF, 1, False),
]


async def refuse_overlaps(env, copies):
    """WINDOW and MODE writes that would make enabled windows share a quarter, refused."""
    refused = 0
    for n, step in enumerate(OVERLAP_STEPS):
        if step[0] == "commit":
            bits = sum(1 << (4 + c) for c in step[1])
            await env.write_ok(CTRL, bits)
            copies.commit(step[1])
            ctrl = await env.read_ok(CTRL)
            env.check(ctrl == 0, f"overlap step {n}: CTRL {ctrl:#x} after commit {bits:#x}")
            continue
        carrier, offset, word, taken = step
        address = carrier_base(carrier) + offset
        what = f"overlap step {n}, carrier {carrier} {'MODE' if offset == MODE_OFF else 'WINDOW'}"
        want = AxiResp.OKAY if taken else AxiResp.SLVERR
        assert copies.write(address, word) == want, f"{what}: the step contradicts the rule"
        resp = await env.write(address, word)
        env.check(resp == want, f"{what} {word:#x}: {resp}, want {want}")
        refused += not taken
        await expect_registers(env, copies.windows(), what)
    env.log.info("%d overlapping writes refused", refused)


async def walk_global(env, rng, counts, irq_status):
    """IRQ_ENABLE, IRQ_STATUS and every counter written on their own."""
    dut = env.dut
    dut._log.info("IRQ_ENABLE and the interrupt line")
    for _ in range(6):
        enable = rng.getrandbits(32)
        await env.write_ok(IRQ_ENABLE, enable)
        await ClockCycles(dut.clk, 3)
        level = env.bit(dut.irq)
        env.check(level == int(bool(irq_status & enable & IRQ_MASK)),
                  f"irq {level} with IRQ_STATUS {irq_status:#x} and IRQ_ENABLE {enable:#x}")
        await expect_registers(env, {IRQ_ENABLE: enable & IRQ_MASK, IRQ_STATUS: irq_status,
                                     **counts}, f"after IRQ_ENABLE write {enable:#x}")

    dut._log.info("each counter cleared by its own write")
    for address in rng.sample(COUNTERS, len(COUNTERS)):
        await env.write_ok(address, rng.getrandbits(32) | 1)
        counts[address] = 0
        await expect_registers(env, {**counts, IRQ_STATUS: irq_status, IRQ_ENABLE: enable & IRQ_MASK},
                               f"after a write to counter 0x{address:04x}")

    dut._log.info("IRQ_STATUS bits cleared one at a time, the highest kept")
    await env.write_ok(IRQ_STATUS, 0)
    await env.write_ok(IRQ_STATUS, ~IRQ_MASK & MASK32)
    kept = irq_status.bit_length() - 1
    for bit in range(6):
        if irq_status >> bit & 1 and bit != kept:
            await env.write_ok(IRQ_STATUS, 1 << bit)
            irq_status &= ~(1 << bit)
        await expect_registers(env, {IRQ_STATUS: irq_status, IRQ_ENABLE: enable & IRQ_MASK,
                                     **counts}, f"after clearing IRQ_STATUS bit {bit}")
    await env.write_ok(IRQ_ENABLE, ~(1 << kept) & IRQ_MASK)
    await ClockCycles(dut.clk, 3)
    env.check(env.bit(dut.irq) == 0, f"irq high with IRQ_STATUS {irq_status:#x} masked")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def smoke(dut):
    """Reset outputs and values, unmapped and read-only accesses, every register."""
    env = TopEnv(dut)
    rng = random.Random(3)
    await check_reset_outputs(env)
    env.start_watchdog(60000, "smoke")

    dut._log.info("reset values")
    value, resp = await env.read(ID)
    env.check(resp == AxiResp.OKAY and value == ID_VALUE, f"ID {value:#x} {resp}")
    value, resp = await env.read(CTRL)
    env.check(resp == AxiResp.OKAY and value == 0, f"CTRL {value:#x} {resp}")
    for address in (STATUS_REG, IRQ_STATUS, RECORD_COUNT, DETECT_COUNT, DECODE_COUNT):
        value = await env.read_ok(address)
        env.check(value == 0, f"register 0x{address:04x} is {value:#x} after reset")

    dut._log.info("unmapped addresses")
    for address in (0x0030, 0x0080, 0x0FFC, 0x1014, 0x1400 * 4, 0xFFFC):
        value, resp = await env.read(address)
        env.check(resp == AxiResp.SLVERR and value == 0,
                  f"read of unmapped 0x{address:04x}: {value:#x} {resp}")
    resp = await env.write(0x0030, 0x12345678)
    env.check(resp == AxiResp.SLVERR, f"write to unmapped 0x0030: {resp}")

    dut._log.info("read-only registers")
    resp = await env.write(ID, 0)
    env.check(resp == AxiResp.SLVERR, f"write to ID: {resp}")
    env.check(await env.read_ok(ID) == ID_VALUE, "ID changed by a write")
    mode = carrier_base(1) + MODE_OFF
    resp = await env.write(mode + ACTIVE, 1)
    env.check(resp == AxiResp.SLVERR, f"write to the active MODE copy: {resp}")

    dut._log.info("field masks and window limits")
    copies = Copies()
    await write_setting(env, copies, mode, 0xFFFFFFFF, "MODE all ones")
    value = await env.read_ok(mode)
    env.check(value == 0x77, f"MODE reads {value:#x} after writing all ones, want 0x77")
    value = await env.read_ok(mode + ACTIVE)
    env.check(value == 0, f"active MODE {value:#x} without a commit")
    window = carrier_base(1) + WINDOW_OFF
    await write_setting(env, copies, window, 1 | 2 << 2, "WINDOW")
    for bad in (5 << 2, 3 | 2 << 2):
        await write_setting(env, copies, window, bad, "WINDOW past the fourth quarter")
    value = await env.read_ok(window)
    env.check(value == 1 | 2 << 2, f"WINDOW {value:#x} after refused writes")

    dut._log.info("counters of every carrier")
    counts, irq_status = await raise_counters(env, rng, copies)
    await walk_registers(env, rng, counts, copies)

    dut._log.info("overlapping windows of enabled carriers")
    await refuse_overlaps(env, copies)
    await walk_global(env, rng, counts, irq_status)

    dut._log.info("rst_n with irq high and a write response waiting")
    await reset_while_busy(env)
    env.assert_clean()


def slot_a(rng, noise, rntis, deadline_of):
    """Noiseless blocks at levels 16 and 8 (py3gpp) and 4, 2, 1 (model encoder)."""
    sizes = [39, 64, 20, 12]
    region = {c: np.array([rng.randint(-128, 127) for _ in range(108)]) for c in range(32)}
    sent = []
    blocks = [(0, 4, 0, 2), (16, 3, 1, 1), (24, 2, 2, 5), (28, 1, 3, 7), (30, 0, 2, 0)]
    for index, (cce, al_code, size_index, rnti) in enumerate(blocks):
        payload, llrs = make_block(rng, noise, sizes[size_index], rntis[rnti], 1 << al_code)
        place_dci(region, cce, llrs)
        sent.append((index, size_index, payload, rnti))
    candidates = [Candidate(0, 4, 0b0001), Candidate(16, 3, 0b0010, 0x0F),
                  Candidate(24, 2, 0b0101, 0xF0), Candidate(28, 1, 0b1000),
                  Candidate(30, 0, 0b0100), Candidate(31, 0, 0b0100),
                  Candidate(28, 1, 0b1000, 0x80), Candidate(31, 0, 0b0001, 0x00)]
    settings = Settings(deadline=0, sizes=sizes, rntis=rntis, candidates=candidates)
    settings.deadline = deadline_of(settings)
    return settings, region, sent


def slot_b(rng, noise, rntis, deadline_of):
    """Mildly noisy blocks whose lanes go past 31 before the block saturates them."""
    sizes = [140, 31, 60, 0]
    region = {c: np.array([rng.randint(-40, 40) for _ in range(108)]) for c in range(32)}
    sent = []
    blocks = [(0, 4, 0, 6), (16, 3, 1, 3), (24, 0, 2, 4), (28, 2, 1, 1)]
    for index, (cce, al_code, size_index, rnti) in enumerate(blocks):
        payload, llrs = make_block(rng, noise, sizes[size_index], rntis[rnti], 1 << al_code,
                                   snr_db=3.0, scale=4.0, clip=128)
        place_dci(region, cce, llrs)
        sent.append((index, size_index, payload, rnti))
    candidates = [Candidate(0, 4, 0b0001), Candidate(16, 3, 0b0010),
                  Candidate(24, 0, 0b0100), Candidate(28, 2, 0b0010)]
    settings = Settings(deadline=0, sizes=sizes, rntis=rntis, candidates=candidates)
    settings.deadline = deadline_of(settings)
    return settings, region, sent


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def blind_search(dut):
    """One carrier at L = 8: every record field, payload, cycle count and release cycle."""
    env = TopEnv(dut, symbol_cycles=100, seed=11)
    rng = random.Random(11)
    noise = np.random.default_rng(11)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(60000, "blind search")
    carrier = 2

    records = []
    for name, build in (("slot A", slot_a), ("slot B", slot_b)):
        rntis = rng.sample(range(1, 1 << 16), 8)
        settings, region, sent = build(rng, noise, rntis, env.deadline_for)

        # Screen every detection above the median metric of slot B
        if name == "slot B":
            trial = expect_list(settings, {c: saturate(v) for c, v in region.items()},
                                carrier, 0, name)
            metrics = sorted(r.metric for r in trial if r.status == STATUS["DETECTED"])
            settings.threshold = max(metrics[len(metrics) // 2] - 1, 0) if metrics else 0xFFFF
            dut._log.info("%s: metrics %s, threshold %d", name, metrics, settings.threshold)

        dut._log.info("%s: %d attempts, DEADLINE %d", name, len(expand(settings)),
                      settings.deadline)
        slot = await env.commit(carrier, settings)
        records += await env.decode_slot(carrier, settings, region, slot, name, sent)
        env.assert_clean()

    dut._log.info("counters and interrupt")
    detected = sum(r.status == STATUS["DETECTED"] for r in records)
    decoded = sum(r.predicted != 0 for r in records)
    for address, want, what in ((RECORD_COUNT, len(records), "RECORD_COUNT"),
                                (DETECT_COUNT, detected, "DETECT_COUNT"),
                                (DECODE_COUNT, decoded, "DECODE_COUNT")):
        value = await env.read_ok(address)
        env.check(value == want, f"{what} {value}, want {want}")
    irq_status = await env.read_ok(IRQ_STATUS)
    env.check(irq_status & (IRQ_LIST_DONE | IRQ_DETECTION) == IRQ_LIST_DONE | IRQ_DETECTION,
              f"IRQ_STATUS {irq_status:#x} lacks LIST_DONE or DETECTION")
    env.check(env.bit(dut.irq) == 0, "irq high with IRQ_ENABLE clear")
    await env.write_ok(IRQ_ENABLE, IRQ_LIST_DONE)
    await ClockCycles(dut.clk, 3)
    env.check(env.bit(dut.irq) == 1, "irq low with LIST_DONE pending and enabled")
    await env.write_ok(IRQ_STATUS, IRQ_LIST_DONE)
    await ClockCycles(dut.clk, 3)
    env.check(env.bit(dut.irq) == 0, "irq still high after LIST_DONE was cleared")
    env.assert_clean()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def backpressure(dut):
    """Random sink pauses: records late but complete and in order, LATE counted."""
    env = TopEnv(dut, symbol_cycles=150, seed=12)
    rng = random.Random(12)
    noise = np.random.default_rng(12)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(30000, "backpressure")
    carrier = 1

    settings, region, sent = small_slot(
        rng, noise, blocks=((0, 1, 1, 3), (4, 0, 0, 5), (6, 0, 2, 1), (8, 1, 0, 0)))
    settings.deadline = env.deadline_for(settings)
    slot = await env.commit(carrier, settings)
    records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, carrier,
                          slot.count, "list")
    deadline = slot.cycle + settings.deadline

    pauses = random.Random(12)

    def pause_pattern():
        while True:
            yield pauses.random() < 0.7

    env.sink.set_pause_generator(pause_pattern())
    start = len(env.records)
    trigger = await env.write_region(carrier, region)
    dut._log.info("trigger on cycle %d, D = %d, sink paused 70 %% of cycles", trigger, deadline)
    await env.wait_records(start + len(records), deadline - env.cycle + 400, "records")
    env.sink.set_pause_generator(None)
    env.sink.pause = False
    seen = env.records[start:]

    late = 0
    for j, got in enumerate(seen):
        release = deadline + 5 * j
        free = seen[j - 1].finished + 1 if j else release
        env.check(got.presented == max(release, free),
                  f"record {j} presented on cycle {got.presented}, release {release}, stream "
                  f"free on {free}")
        late += got.accepted > release
        dut._log.info("record %d: release %d, presented %d, first beat %d, last %d", j, release,
                      got.presented, got.accepted, got.finished)
    env.compare(seen, [Expected(r, None, f"record {j}") for j, r in enumerate(records)])
    assert late, "no record was late, so the test did not exercise the LATE path"

    value = await env.read_ok(LATE_COUNT)
    env.check(value == late, f"LATE_COUNT {value}, want {late}")
    status = await env.read_ok(STATUS_REG)
    env.check(status & 2, f"STATUS {status:#x} without LATE")
    irq = await env.read_ok(IRQ_STATUS)
    env.check(irq & IRQ_LATE, f"IRQ_STATUS {irq:#x} without LATE")
    await env.write_ok(IRQ_STATUS, IRQ_LATE)
    status = await env.read_ok(STATUS_REG)
    env.check(not status & 2, f"STATUS {status:#x}: LATE not cleared through IRQ_STATUS")
    env.assert_clean()


class AxilWatch:
    """Handshakes of every AXI4-Lite channel, with the slave's side of the rules checked."""

    def __init__(self, env):
        self.env = env
        self.ar, self.aw, self.w, self.r, self.b = [], [], [], [], []
        self.r_shown, self.b_shown = [], []
        self.read_behind = self.write_behind = 0
        self.task = cocotb.start_soon(self.run())

    def word(self, name):
        value = getattr(self.env.dut, f"s_axil_{name}").value
        if not value.is_resolvable:
            self.env.error(f"cycle {self.env.cycle}: s_axil_{name} is {value}")
            return 0
        return int(value)

    async def run(self):
        env, dut = self.env, self.env.dut
        held = {"r": None, "b": None}
        while True:
            await RisingEdge(dut.clk)
            cycle = env.cycle
            level = {name: self.word(name) for name in (
                "arvalid", "arready", "awvalid", "awready", "wvalid", "wready", "rvalid",
                "rready", "bvalid", "bready")}

            # Responses: held stable until taken, none without a request before this edge
            for channel, pending, shown, fields in (
                    ("r", len(self.ar) - len(self.r), self.r_shown, ("rdata", "rresp")),
                    ("b", min(len(self.aw), len(self.w)) - len(self.b), self.b_shown,
                     ("bresp",))):
                valid, ready = level[f"{channel}valid"], level[f"{channel}ready"]
                now = tuple(self.word(f) for f in fields) if valid else None
                if held[channel] is not None:
                    if not valid:
                        env.error(f"cycle {cycle}: {channel}valid dropped before {channel}ready")
                    elif now != held[channel]:
                        env.error(f"cycle {cycle}: {channel} response changed from "
                                  f"{held[channel]} to {now} while waiting")
                elif valid:
                    shown.append(cycle)
                    if pending <= 0:
                        env.error(f"cycle {cycle}: {channel}valid with no request pending")
                held[channel] = now if valid and not ready else None
                if valid and ready:
                    getattr(self, channel).append((cycle, *now))

            # Count requests presented while an earlier one is still open
            if level["arvalid"] and (len(self.ar) > len(self.r) or len(self.aw) > len(self.b)):
                self.read_behind += 1
            if (level["awvalid"] or level["wvalid"]) and (
                    max(len(self.aw), len(self.w)) > len(self.b) or len(self.ar) > len(self.r)):
                self.write_behind += 1

            if level["arvalid"] and level["arready"]:
                self.ar.append((cycle, self.word("araddr")))
            if level["awvalid"] and level["awready"]:
                self.aw.append((cycle, self.word("awaddr")))
            if level["wvalid"] and level["wready"]:
                self.w.append((cycle, self.word("wdata")))


class RegisterModel:
    """Values and responses of the registers that the concurrent accesses use."""

    def __init__(self, active):
        self.active = active
        self.refused_overlaps = 0

    def read(self, values, address):
        """(value, resp) of a read with the given register values."""
        if settings_offset(address) is not None or address == IRQ_ENABLE:
            return values[address], AxiResp.OKAY
        if active_offset(address) is not None:
            return self.active[address - ACTIVE], AxiResp.OKAY
        if address == ID:
            return ID_VALUE, AxiResp.OKAY
        if address in COUNTERS:
            return 0, AxiResp.OKAY
        return 0, AxiResp.SLVERR

    def write(self, values, address, word):
        """Apply a write to values; return its resp."""
        offset = settings_offset(address)
        if offset is not None:
            resp = settings_response(values, self.active, address, word)
            if resp == AxiResp.OKAY:
                values[address] = word & CARRIER_MASKS[offset]
            elif offset != WINDOW_OFF or window_fits(word):
                self.refused_overlaps += 1
            return resp
        if address == IRQ_ENABLE:
            values[address] = word & IRQ_MASK
            return AxiResp.OKAY
        if address in COUNTERS:
            return AxiResp.OKAY
        return AxiResp.SLVERR


def judge_accesses(env, watch, model, start_values):
    """Check every response against the model, each read against every write it may see.

    A write that completed with its response before a read was accepted must be seen, and one
    accepted in the read's own cycle or after its data was shown must not. Writes in between
    may go either way, in write order.
    """
    ok = env.check(len(watch.ar) == len(watch.r) and len(watch.aw) == len(watch.w) == len(watch.b),
                   f"{len(watch.ar)} reads and {len(watch.r)} read responses, {len(watch.aw)} "
                   f"write addresses, {len(watch.w)} write data and {len(watch.b)} responses")
    writes, values = [], dict(start_values)
    for (aw_cycle, address), (w_cycle, word), (b_cycle, resp) in zip(watch.aw, watch.w, watch.b):
        want = model.write(values, address, word)
        writes.append((max(aw_cycle, w_cycle), b_cycle, address, dict(values)))
        if resp != want:
            ok = env.check(False, f"write of {word:#x} to 0x{address:04x} accepted on cycle "
                                  f"{max(aw_cycle, w_cycle)}: {AxiResp(resp)}, want {want}")
        if b_cycle <= max(aw_cycle, w_cycle):
            ok = env.check(False, f"write response on cycle {b_cycle} for a write accepted "
                                  f"on cycle {max(aw_cycle, w_cycle)}")
    same_cycle = 0
    for (ar_cycle, address), (r_cycle, data, resp), shown in zip(watch.ar, watch.r, watch.r_shown):
        if shown <= ar_cycle:
            ok = env.check(False, f"read of 0x{address:04x} on cycle {ar_cycle} answered on "
                                  f"cycle {shown}")
        prefixes = [start_values]
        for accepted, done, target, after in writes:
            if accepted == ar_cycle and target == address:
                same_cycle += 1
            if done < ar_cycle:
                prefixes = [after]
            elif accepted < ar_cycle or ar_cycle < accepted < shown:
                prefixes.append(after)
            else:
                break
        allowed = {model.read(p, address) for p in prefixes}
        if (data, resp) not in allowed:
            ok = env.check(False, f"read of 0x{address:04x} accepted on cycle {ar_cycle}: "
                                  f"{data:#x} {AxiResp(resp)}, want one of "
                                  f"{sorted((hex(v), str(r)) for v, r in allowed)}")
    return ok, same_cycle


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def axil_outstanding(dut):
    """Reads and writes in flight together, with random pauses on every channel."""
    env = TopEnv(dut, seed=17)
    rng = random.Random(17)
    await env.reset()
    env.start_watchdog(40000, "outstanding accesses")

    # Known values in a pool of registers of two carriers, then committed
    pool = [carrier_base(c) + offset for c in (0, 3) for offset in (
        MODE_OFF, WINDOW_OFF, DEADLINE_OFF, THRESHOLD_OFF, SIZES_OFF, rnti_offset(0),
        rnti_offset(7), cand_offset(0), cand_offset(47))] + [carrier_base(1) + cand_offset(20)]
    start_values = {}
    for address in pool:
        offset = settings_offset(address)
        while True:
            word = rng.getrandbits(32)
            if offset == MODE_OFF:
                word |= 1
            elif offset == WINDOW_OFF:
                word = rng.choice([w for w in WINDOWS if w >> 2])
            if settings_response(start_values, {}, address, word) == AxiResp.OKAY:
                break
        await env.write_ok(address, word)
        start_values[address] = word & CARRIER_MASKS[offset]
    await env.write_ok(IRQ_ENABLE, 0x15)
    start_values[IRQ_ENABLE] = 0x15
    await env.write_ok(CTRL, 0xF0)
    active = {address: value for address, value in start_values.items() if address != IRQ_ENABLE}
    await expect_registers(env, {a + ACTIVE: v for a, v in active.items()}, "committed pool")
    model = RegisterModel(active)
    issued_values = dict(start_values)

    def draw_word(address):
        """A random word; MODE and WINDOW words overlap another enabled window on purpose
        about one time in four and are drawn so that they do not otherwise."""
        offset = settings_offset(address)
        word = rng.getrandbits(32)
        if offset in (MODE_OFF, WINDOW_OFF) and rng.random() < 0.8:
            overlap = rng.random() < 0.25
            for _ in range(64):
                if offset == WINDOW_OFF:
                    word = word & ~0x1F | rng.choice(WINDOWS)
                value = word & CARRIER_MASKS[offset]
                if overlap_refused(issued_values, active, address, value) == overlap:
                    break
                word = rng.getrandbits(32)
        if offset is not None and settings_response(issued_values, active, address,
                                                    word) == AxiResp.OKAY:
            issued_values[address] = word & CARRIER_MASKS[offset]
        return word
    targets = pool + [IRQ_ENABLE, ID, RECORD_COUNT, reject_count(2), 0x0030, 0x0FFC, 0x1014,
                      0x5000, carrier_base(0) + ACTIVE + DEADLINE_OFF,
                      carrier_base(3) + ACTIVE + cand_offset(47)]
    await ClockCycles(dut.clk, 4)
    watch = AxilWatch(env)

    async def access(address, word):
        if word is None:
            return await env.read(address)
        return await env.write(address, word)

    def pauses(share):
        while True:
            yield rng.random() < share

    dut._log.info("bursts of up to twelve accesses, every channel paused at random")
    for channel, share in ((env.axil.write_if.aw_channel, 0.3), (env.axil.write_if.w_channel, 0.3),
                           (env.axil.read_if.ar_channel, 0.3), (env.axil.write_if.b_channel, 0.4),
                           (env.axil.read_if.r_channel, 0.4)):
        channel.set_pause_generator(pauses(share))
    issued = 0
    for burst in range(40):
        tasks = []
        for _ in range(rng.randint(1, 12)):
            address = rng.choice(targets)
            word = draw_word(address) if rng.random() < 0.5 else None
            tasks.append(cocotb.start_soon(access(address, word)))
        for task in tasks:
            await task
        issued += len(tasks)
        await ClockCycles(dut.clk, rng.randint(0, 3))
    for channel in env.axil_channels() + (env.axil.write_if.b_channel, env.axil.read_if.r_channel):
        channel.clear_pause_generator()
        channel.pause = False

    dut._log.info("a read and a write of one register released in the same cycle")
    for n in range(8):
        address = pool[n]
        for channel in env.axil_channels():
            channel.pause = True
        word = draw_word(address)
        tasks = [cocotb.start_soon(access(address, word)), cocotb.start_soon(access(address, None))]
        await env.hold_axil_until(env.cycle + 4)
        for task in tasks:
            await task
        issued += 2
        await ClockCycles(dut.clk, 2)

    await ClockCycles(dut.clk, 4)
    watch.task.cancel()
    dut._log.info("%d accesses: %d reads, %d writes", issued, len(watch.ar), len(watch.aw))
    env.check(len(watch.ar) + len(watch.aw) == issued,
              f"{len(watch.ar)} reads and {len(watch.aw)} writes accepted, {issued} issued")
    env.check(watch.read_behind and watch.write_behind,
              f"reads presented behind an open access on {watch.read_behind} edges, writes on "
              f"{watch.write_behind}")
    ok, same_cycle = judge_accesses(env, watch, model, start_values)
    dut._log.info("reads presented behind an open access on %d edges, writes on %d, %d read "
                  "and write pairs of one register accepted in the same cycle",
                  watch.read_behind, watch.write_behind, same_cycle)
    env.check(same_cycle, "no read and write of one register were accepted in the same cycle")
    dut._log.info("%d MODE or WINDOW writes refused for overlapping windows",
                  model.refused_overlaps)
    env.check(model.refused_overlaps, "no write was refused for an overlapping window")
    env.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def bank_reuse(dut):
    """Four slots in a row on one carrier, so each bank is freed and written again."""
    env = TopEnv(dut, symbol_cycles=30, seed=19)
    rng = random.Random(19)
    noise = np.random.default_rng(19)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(40000, "bank reuse")
    carrier = 3
    rntis = rng.sample(range(1, 1 << 16), 8)
    blocks = ((2, 0, 2, 5),)

    settings, region, sent = small_slot(rng, noise, rntis=rntis, blocks=blocks)
    cces = sorted({c.first_cce + k for c in settings.candidates for k in range(1 << c.al_code)})
    settings.deadline = plan_span(settings, 100 + CCE_BEATS * len(cces)) + 250
    slot = await env.commit_stretched({carrier: settings}, settings.deadline // 14 + 20)
    records = []
    for n in range(4):
        if n:
            again, region, sent = small_slot(rng, noise, rntis=rntis, blocks=blocks)
            assert again.candidates == settings.candidates and again.rntis == settings.rntis
            slot = await env.wait_slot()

        # Send only the CCEs that the candidates read, fresh in every slot
        region = {cce: region[cce] for cce in cces}
        records += await env.decode_slot(carrier, settings, region, slot, f"slot {n}", sent)
        status = await env.read_ok(STATUS_REG)
        bank = status >> (8 + carrier) & 1
        env.check(bank == (n + 1) % 2, f"slot {n}: STATUS {status:#x}, write bank {bank}, "
                                       f"want {(n + 1) % 2}")
        env.check(not status >> (4 + carrier) & 1, f"slot {n}: STATUS {status:#x}, list in "
                                                   f"flight after its last record")
        env.assert_clean()

    counts = {address: 0 for address in COUNTERS}
    counts[RECORD_COUNT] = len(records)
    counts[DECODE_COUNT] = sum(r.predicted != 0 for r in records)
    counts[DETECT_COUNT] = sum(r.status == STATUS["DETECTED"] for r in records)
    await expect_registers(env, counts, "counters after four slots")
    env.assert_clean()
