"""tk_top decoding corner cases"""

import dataclasses
import random

import numpy as np

import cocotb

from tk_env import (CCE_BEATS, CCE_LLRS, MODE_BCAST, MODE_BLIND, PLAN_LEAD, QUARTER_CCES,
                    Candidate, Planner, Settings, TopEnv, expand, expect_list, message_length,
                    place_dci, saturate)
from tkmodel.construction import construct
from tkmodel.encoder import bpsk_llrs, build_dci, encode_own
from tkmodel.records import STATUS_NAME, Record
from tkmodel.rrec import rate_recover
from tkmodel.scl import scl_decode
from tkmodel.timing import FAST_STAGE_MAX

FAST_OPS = ("RATE0", "REP", "RATE1", "SPC")


def noise(rng, cces, scale=20):
    return {c: np.array([rng.randint(-scale, scale) for _ in range(CCE_LLRS)]) for c in cces}


def channel_llrs(rng, noise_rng, e_bits, snr_db=None, scale=2.0, clip=31):
    """Full-scale LLRs of a codeword, or BPSK over AWGN limited to clip."""
    if snr_db is None:
        return 31 * (1 - 2 * np.asarray(e_bits))
    _, natural = bpsk_llrs(e_bits, snr_db, noise_rng, scale, soft=True)
    return np.clip(np.rint(scale * natural), -clip, min(clip, 127)).astype(int)


def payload_bits(rng, size):
    return [rng.getrandbits(1) for _ in range(size)]


def model_outcome(code, llrs, list_log, mode, mask, rntis):
    """Model result of one attempt and the walk operation after which no path was live."""
    ch = rate_recover(saturate(llrs), code)
    dead = []

    def trace(op, stage, first, info, live, metric):
        if not dead and not live.any():
            dead.append((op, stage, first))
    result = scl_decode(ch, code, list_log, mode, mask, rntis, trace=trace)
    return result, (dead[0] if dead else None)


def shape(frozen):
    """Fast class that a frozen pattern alone would give, or None."""
    info = ~frozen
    if info[-1] and not info[:-1].any():
        return "REP"
    if info.all():
        return "RATE1"
    if len(frozen) >= 4 and frozen[0] and info[1:].all():
        return "SPC"
    return None


def crc_nodes(code):
    """All-CRC fast nodes of the walk, and nodes split only because they mix CRC and payload."""
    ops = code.ops()
    fast = [o for o in ops if o.op in ("REP", "RATE1") and o.crc]
    mixed = []
    for o in ops:
        if o.op != "F" or o.stage > FAST_STAGE_MAX:
            continue
        span = slice(o.leaf, o.leaf + (1 << o.stage))
        info = ~code.frozen[span]
        crc = code.crc_leaf[span] & info
        if shape(code.frozen[span]) and crc.any() and (info & ~crc).any():
            mixed.append(o)
    return fast, mixed


def crc_bits_of(code, first, size):
    """CRC bit indices j carried by the leaves of a node."""
    bits = []
    for leaf in range(first, first + size):
        k = int(code.info_order[leaf])
        if k >= 0 and code.marks[k] >= code.a_prime:
            bits.append(code.marks[k] - code.a_prime)
    return bits


async def run_carriers(env, lists, label):
    """Plan deadlines one behind the other, then send and check every list."""
    planner = Planner()
    offset = 100
    entries = []
    for carrier, settings, region in lists:
        settings.deadline = planner.admit(offset + CCE_BEATS * len(region) + PLAN_LEAD, settings,
                                          slack=150)
        entries.append((carrier, settings, region, (), offset))
        offset += CCE_BEATS * len(region) + 40
    expected = await env.run_lists(entries, label)
    return expected


def seen_records(env, expected):
    start = len(env.records) - len(expected)
    return [Record.unpack(s.beats) for s in env.records[start:]]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def pruned_midway(dut):
    """Every path pruned by the distributed CRC midway: same NOT_FOUND with early termination on and off."""
    env = TopEnv(dut, symbol_cycles=60, seed=401)
    rng = random.Random(401)
    noise_rng = np.random.default_rng(401)
    await env.reset()
    env.timebase.start()
    rntis = rng.sample(range(1, 1 << 16), 8)
    size = 40

    # Flip one distributed CRC bit of a clean block, on AL 2 and AL 1
    region = noise(rng, range(QUARTER_CCES))
    candidates = []
    for first, al_code, j in ((0, 1, 2), (2, 0, 0)):
        E = CCE_LLRS << al_code
        code = construct(message_length(size), E)
        for attempt in range(16):
            message, _ = build_dci(payload_bits(rng, size), rntis[0], E)
            message = message.copy()
            message[code.a_prime + j] ^= 1
            llrs = channel_llrs(rng, noise_rng, encode_own(message, code))
            result, dead = model_outcome(code, llrs, 3, MODE_BLIND, 0xFF, rntis)
            last = max(code.info_positions)
            if not result.found and dead is not None and dead[0] in FAST_OPS + ("LEAF_INFO",) \
                    and dead[2] + (1 << dead[1]) <= last:
                break
        else:
            raise AssertionError(f"E={E}: no block whose paths all die before the last leaf")
        dut._log.info("E=%d N=%d: CRC bit %d flipped, every path pruned at %s stage %d leaf %d "
                      "of %d", E, code.N, j, dead[0], dead[1], dead[2], last)
        place_dci(region, first, llrs)
        candidates.append(Candidate(first, al_code, 0b0001))

    # A clean block in the same list
    _, e_bits = build_dci(payload_bits(rng, size), rntis[3], CCE_LLRS * 2)
    place_dci(region, 4, channel_llrs(rng, noise_rng, e_bits))
    candidates.append(Candidate(4, 1, 0b0001))

    lists = []
    for carrier, early_term in ((0, 0), (1, 1)):
        settings = Settings(deadline=0, sizes=[size, 0, 0, 0], rntis=rntis,
                            candidates=list(candidates), early_term=early_term, base=carrier)
        lists.append((carrier, settings, dict(region)))
    records = expect_list(lists[0][1], {c: saturate(v) for c, v in region.items()}, 0, 0, "check")
    assert [STATUS_NAME[r.status] for r in records] == ["NOT_FOUND", "NOT_FOUND", "DETECTED"], \
        [STATUS_NAME[r.status] for r in records]

    expected = await run_carriers(env, lists, "pruned midway")
    seen = seen_records(env, expected)
    off, on = seen[:3], seen[3:]
    for j, (a, b) in enumerate(zip(off, on)):
        same = dataclasses.replace(b, carrier=a.carrier)
        env.check(same == a, f"record {j}: early termination changes it: {a} / {b}")
    env.assert_clean()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def wide_repetition(dut):
    """AL 16 with E over three times N, blind at N = 512 and broadcast at N = 256."""
    env = TopEnv(dut, symbol_cycles=60, seed=402)
    rng = random.Random(402)
    noise_rng = np.random.default_rng(402)
    await env.reset()
    env.timebase.start()
    rntis = rng.sample(range(1, 1 << 16), 8)
    E = CCE_LLRS * 16

    # Blind: K = 164 and K = 36, a noisy block with raw lanes past the saturation
    blind = Settings(deadline=0, sizes=[140, 12, 0, 0], rntis=rntis, base=0,
                     candidates=[Candidate(0, 4, 0b0011), Candidate(16, 4, 0b0010)])
    region0 = noise(rng, range(QUARTER_CCES))
    _, e_bits = build_dci(payload_bits(rng, 140), rntis[2], E)
    place_dci(region0, 0, channel_llrs(rng, noise_rng, e_bits, snr_db=-11.0, scale=6.0,
                                       clip=127))
    _, e_bits = build_dci(payload_bits(rng, 12), rntis[5], E)
    place_dci(region0, 16, channel_llrs(rng, noise_rng, e_bits, snr_db=-13.0, scale=6.0,
                                        clip=127))

    # Broadcast: K = 32, so the accumulator saturates on a full-scale block with flips
    bcast = Settings(deadline=0, sizes=[8, 0, 0, 0], rntis=rntis, base=1, mode=MODE_BCAST,
                     candidates=[Candidate(0, 4, 0b0001)])
    region1 = noise(rng, range(QUARTER_CCES))
    _, e_bits = build_dci(payload_bits(rng, 8), 0, E, bcast=True)
    llrs = channel_llrs(rng, noise_rng, e_bits)
    flips = np.array([rng.random() < 0.2 for _ in range(E)])
    place_dci(region1, 0, np.where(flips, -llrs, llrs))

    for settings in (blind, bcast):
        for att in expand(settings):
            code = construct(message_length(att.size, settings.mode == MODE_BCAST), E,
                             settings.mode == MODE_BCAST)
            assert code.rm == "repeat" and code.E > 3 * code.N, (code.N, code.E)
            dut._log.info("A=%d: N=%d E=%d, %.2f copies", att.size, code.N, code.E,
                          code.E / code.N)
    await run_carriers(env, [(0, blind, region0), (1, bcast, region1)], "wide repetition")
    env.assert_clean()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def rate_matching_boundary(dut):
    """K and E on both sides of the boundary between puncturing and shortening."""
    env = TopEnv(dut, symbol_cycles=60, seed=403)
    rng = random.Random(403)
    noise_rng = np.random.default_rng(403)
    await env.reset()
    env.timebase.start()
    rntis = rng.sample(range(1, 1 << 16), 8)
    sizes = [23, 24, 70, 71]

    # Each side of 16 K = 7 E at E = 108 (K 47 and 48) and E = 216 (K 94 and 95)
    for size, al_code, mode in ((23, 0, "puncture"), (24, 0, "shorten"), (70, 1, "puncture"),
                                (71, 1, "shorten"), (70, 0, "shorten"), (24, 1, "puncture")):
        code = construct(message_length(size), CCE_LLRS << al_code)
        assert code.rm == mode and code.E < code.N, (size, code.E, code.rm)

    # (first CCE, AL code, size mask, block size, SNR)
    layout = [(0, 0, 0b0011, 23, 2.0), (1, 0, 0b0011, 24, None), (2, 1, 0b1100, 70, -1.0),
              (4, 1, 0b1100, 71, None), (6, 0, 0b0100, 70, None), (8, 1, 0b0011, 24, -2.0)]
    region = noise(rng, range(QUARTER_CCES))
    candidates = []
    for first, al_code, mask, size, snr in layout:
        _, e_bits = build_dci(payload_bits(rng, size), rntis[first % 8], CCE_LLRS << al_code)
        place_dci(region, first, channel_llrs(rng, noise_rng, e_bits, snr))
        candidates.append(Candidate(first, al_code, mask))
    settings = Settings(deadline=0, sizes=sizes, rntis=rntis, candidates=candidates, base=2,
                        early_term=1)
    await run_carriers(env, [(2, settings, region)], "rate-matching boundary")
    env.assert_clean()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def crc_fast_nodes(dut):
    """Fast nodes that hold only CRC bits, and nodes split because they mix CRC and payload."""
    env = TopEnv(dut, symbol_cycles=60, seed=404)
    rng = random.Random(404)
    noise_rng = np.random.default_rng(404)
    await env.reset()
    env.timebase.start()
    rntis = rng.sample(range(1, 1 << 16), 8)
    sizes = [136, 43, 0, 0]

    # Pick the node whose masked CRC bit an RNTI with one bit changed will fail
    plans = []
    for size_index, al_code in ((0, 2), (1, 0)):
        code = construct(message_length(sizes[size_index]), CCE_LLRS << al_code)
        fast, mixed = crc_nodes(code)
        kinds = sorted({o.op for o in fast})
        dut._log.info("K=%d E=%d N=%d: all-CRC %s, mixed nodes split at %s", code.K, code.E,
                      code.N, [(o.op, o.stage, o.leaf) for o in fast],
                      [(o.stage, o.leaf) for o in mixed])
        assert mixed, f"K={code.K} E={code.E}: no node split for mixing CRC and payload"
        target = next(o for o in fast if o.op == "RATE1" and o.stage >= 2
                      and max(crc_bits_of(code, o.leaf, 1 << o.stage)) >= 8)
        plans.append((size_index, al_code, code, target, kinds))
    assert {"REP", "RATE1"} <= set(plans[0][4]), "no all-CRC REP node kept fast at K=160"

    # Clean, mismatched and noisy blocks on each set
    region = noise(rng, range(QUARTER_CCES))
    candidates = []
    first = 0
    for number, (size_index, al_code, code, target, _) in enumerate(plans):
        al = 1 << al_code
        j = max(crc_bits_of(code, target.leaf, 1 << target.stage))
        rntis[1 + number] = rntis[0] ^ 1 << (23 - j)
        for mask, snr in ((0x01, None), (0x02 << number, None), (0x01, 2.0 - 3 * al_code)):
            _, e_bits = build_dci(payload_bits(rng, sizes[size_index]), rntis[0], CCE_LLRS * al)
            llrs = channel_llrs(rng, noise_rng, e_bits, snr)
            place_dci(region, first, llrs)
            candidates.append(Candidate(first, al_code, 1 << size_index, mask))
            if mask != 0x01:
                result, dead = model_outcome(code, llrs, 3, MODE_BLIND, mask, rntis)
                assert not result.found and dead == ("RATE1", target.stage, target.leaf), (
                    f"K={code.K}: RNTI with CRC bit {j} changed ends with {dead}")
                dut._log.info("K=%d: RNTI %#06x fails CRC bit %d in the Rate-1 node at leaf %d",
                              code.K, rntis[1 + number], j, target.leaf)
            first += al
    settings = Settings(deadline=0, sizes=sizes, rntis=rntis, candidates=candidates, base=3,
                        early_term=1)
    await run_carriers(env, [(3, settings, region)], "CRC fast nodes")
    env.assert_clean()
