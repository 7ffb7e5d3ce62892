# Reference model: list decoder

import pathlib
import sys

import numpy as np
import pytest
from py3gpp.nrPolarDecode import nrPolarDecode

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from tkmodel.construction import construct  # noqa: E402
from tkmodel.encoder import bpsk_llrs, build_dci  # noqa: E402
from tkmodel.rrec import rate_recover  # noqa: E402
from tkmodel.scl import (MODE_BCAST, MODE_BLIND, MODE_KNOWN, PM_MAX, Walker,  # noqa: E402
                         node_transform, scl_decode, scl_decode_batch, scl_decode_float)
from tkmodel.tables import crc24c  # noqa: E402

RNTIS = [0x1234, 0xFFFF, 0x0001, 0xBEEF, 0x8000, 0x00FF, 0x5A5A, 0xC3C3]

# (payload bits, E, broadcast) covering N = 32 to 512 and every rate-matching mode
CASES = [
    (1, 32, True),
    (6, 60, True),
    (12, 48, False),
    (12, 108, False),
    (40, 108, False),
    (20, 216, False),
    (60, 216, False),
    (40, 140, False),
    (100, 432, False),
    (140, 864, False),
    (40, 1728, False),
    (32, 864, True),
]


def noiseless(payload, rnti, E, bcast):
    c, e = build_dci(payload, rnti, E, bcast)
    code = construct(len(c), E, bcast)
    return c, code, rate_recover(np.where(e == 0, 31, -31), code)


def mode_of(code):
    return MODE_BCAST if code.bcast else MODE_BLIND


@pytest.mark.parametrize("A,E,bcast", CASES)
@pytest.mark.parametrize("list_log", [0, 1, 2, 3])
def test_noiseless_decodes(A, E, bcast, list_log):
    rng = np.random.default_rng(A * 7 + E + list_log)
    payload = rng.integers(0, 2, A)
    index = int(rng.integers(0, 8))
    c, code, ch = noiseless(payload, RNTIS[index], E, bcast)
    modes = [(MODE_BCAST, 0)] if bcast else [(MODE_BLIND, 0xFF), (MODE_KNOWN, 1 << index)]
    for mode, mask in modes:
        result = scl_decode(ch, code, list_log, mode, mask, RNTIS)
        assert result.found, (code.N, code.rm, mode)
        assert result.bits == [int(b) for b in c]
        assert result.rnti_index == (0 if bcast else index)
        assert result.metric == 0
        assert result.cycles == code.cycles(list_log)
    print(f"N={code.N} {code.rm} L={1 << list_log}: decoded in {result.cycles} cycles")


@pytest.mark.parametrize("A,E", [(40, 108), (40, 1728), (100, 432)])
def test_wrong_rnti_not_found(A, E):
    rng = np.random.default_rng(A + E)
    payload = rng.integers(0, 2, A)
    c, code, ch = noiseless(payload, RNTIS[3], E, False)
    for mask in (0xFF & ~(1 << 3), 1 << 5, 0):
        result = scl_decode(ch, code, 0, MODE_BLIND, mask, RNTIS)
        assert not result.found and result.bits == [0] * code.K and result.metric == 0

    # Another RNTI needs payload flips, since CRC bits never split
    for list_log in (1, 2, 3):
        result = scl_decode(ch, code, list_log, MODE_BLIND, 0xFF & ~(1 << 3), RNTIS)
        if result.found:
            assert result.rnti_index != 3 and result.metric >= 31
    others = [r for r in RNTIS if r != RNTIS[3]] + [0x7777]
    assert not scl_decode(ch, code, 0, MODE_BLIND, 0xFF, others).found
    assert scl_decode(ch, code, 3, MODE_BLIND, 0xFF, RNTIS).rnti_index == 3


def test_lowest_matching_rnti_wins():
    rng = np.random.default_rng(9)
    payload = rng.integers(0, 2, 30)
    c, code, ch = noiseless(payload, 0xBEEF, 216, False)
    rntis = [0x1111, 0xBEEF, 0x2222, 0xBEEF, 0, 0, 0, 0]
    assert scl_decode(ch, code, 2, MODE_BLIND, 0b1010, rntis).rnti_index == 1
    assert scl_decode(ch, code, 2, MODE_BLIND, 0b1000, rntis).rnti_index == 3


def random_blocks(rng, A, E, bcast, count, kind):
    """Channels of one code: noisy blocks, noise only, or saturated noise."""
    channels, masks = [], []
    for _ in range(count):
        payload = rng.integers(0, 2, A)
        index = int(rng.integers(0, 8))
        c, e = build_dci(payload, RNTIS[index], E, bcast)
        code = construct(len(c), E, bcast)
        if kind == "noise":
            llrs = rng.integers(-31, 32, E)
        elif kind == "saturated":
            llrs = rng.choice([-31, 31], E)
        else:
            llrs = bpsk_llrs(e, kind, rng)
        channels.append(rate_recover(llrs, code))
        masks.append(0 if bcast else int(rng.integers(0, 256)) | 1 << index)
    return code, np.array(channels), masks


@pytest.mark.parametrize("A,E,bcast,kind", [
    (40, 108, False, 1.0), (40, 432, False, -5.0), (100, 432, False, -1.0),
    (12, 216, False, -4.0), (32, 864, True, -7.0), (140, 864, False, -2.0),
    (140, 288, False, 3.0), (1, 32, True, 0.0), (60, 1728, False, "noise"),
    (100, 216, False, "saturated"), (20, 64, True, "noise"),
])
def test_batch_matches_single(A, E, bcast, kind):
    rng = np.random.default_rng(int(A + E))
    blocks = 12
    code, channels, masks = random_blocks(rng, A, E, bcast, blocks, kind)
    mode = mode_of(code)
    for list_log in range(4):
        batch = scl_decode_batch(channels, code, list_log, mode, masks, RNTIS)
        found = 0
        for b in range(blocks):
            single = scl_decode(channels[b], code, list_log, mode, masks[b], RNTIS)
            assert single.found == batch.found[b]
            assert single.metric == batch.metric[b]
            assert single.rnti_index == batch.rnti_index[b]
            assert single.bits == list(batch.bits[b])
            found += single.found
        print(f"A={A} E={E} {kind} L={1 << list_log}: {found}/{blocks} found, batch agrees")


def test_selection_rules_agree():
    rng = np.random.default_rng(12)
    code = construct(40, 216)
    for list_log in (1, 2, 3):
        L = 1 << list_log
        blocks = 400
        walker = Walker(np.zeros((blocks, code.N), int), code, list_log, MODE_BLIND,
                        np.full(blocks, 0xFF), RNTIS, fixed=True, vector=True)
        walker.live = rng.random((blocks, L)) < 0.6
        walker.metric = rng.integers(0, 6, (blocks, L))
        cost0 = walker.metric + rng.integers(0, 4, (blocks, L))
        cost1 = walker.metric + rng.integers(0, 4, (blocks, L))
        vector = walker.select_vector(cost0, cost1)
        loop = walker.select_loop(cost0, cost1)
        live = vector[2]
        assert np.array_equal(vector[2], loop[2])
        for got, want in zip(vector, loop):
            assert np.array_equal(np.where(live, got, 0), np.where(live, want, 0))


def test_selection_tie_and_slots():
    # Ties go to the lower candidate, second survivors fill free slots in order
    code = construct(40, 216)
    walker = Walker(np.zeros((1, code.N), int), code, 2, MODE_BLIND, [0xFF], RNTIS,
                    fixed=True, vector=False)
    walker.live = np.array([[True, True, False, True]])
    walker.metric = np.array([[0, 5, 0, 1]])
    parent, bits, live, metric = walker.select_loop(np.array([[3, 5, 0, 1]]),
                                                    np.array([[0, 9, 0, 3]]))
    assert live.tolist() == [[True] * 4]
    assert parent.tolist() == [[0, 0, 3, 3]] and bits.tolist() == [[0, 1, 1, 0]]
    assert metric.tolist() == [[3, 0, 3, 1]]
    parent, bits, live, metric = walker.select_loop(np.full((1, 4), 2), np.full((1, 4), 2))
    assert live.tolist() == [[True] * 4]
    assert parent.tolist() == [[0, 1, 0, 1]] and bits.tolist() == [[0, 0, 1, 1]]
    walker.vector = True
    assert [v.tolist() for v in walker.select_vector(np.full((1, 4), 2), np.full((1, 4), 2))] == \
        [[[0, 1, 0, 1]], [[0, 0, 1, 1]], [[True] * 4], [[2] * 4]]


def test_float_twin_noiseless():
    rng = np.random.default_rng(13)
    for A, E, bcast in CASES:
        payload = rng.integers(0, 2, A)
        c, code, ch = noiseless(payload, RNTIS[2], E, bcast)
        mode = mode_of(code)
        result = scl_decode_float(ch[None, :].astype(float), code, 3, mode, [0xFF], RNTIS)
        assert result.found[0] and list(result.bits[0]) == [int(b) for b in c]


def test_float_twin_walks_node_by_node():
    code = construct(164, 864)
    walker = Walker(np.zeros((1, code.N)), code, 3, MODE_BLIND, [0xFF], RNTIS,
                    fixed=False, vector=True)
    ops = []
    walker.trace = lambda op, *rest: ops.append(op)
    walker.run()
    assert set(ops) == {"LEAF_FROZEN", "LEAF_INFO"} and len(ops) == code.N

    # No saturation anywhere: large LLRs keep their sums
    ch = np.full((1, code.N), 1000.0)
    result = scl_decode_float(ch, code, 0, MODE_BLIND, [0xFF], RNTIS)
    assert not result.found[0]


def crc_passes(c, a_prime, rnti):
    parity = crc24c([int(b) for b in c[:a_prime]], ones_prefix=True) ^ rnti
    value = 0
    for b in c[a_prime:]:
        value = value << 1 | int(b)
    return value == parity


@pytest.mark.parametrize("snr", [None, 0.0, -2.0])
def test_single_path_matches_py3gpp(snr):
    # Node by node at L = 1 is plain SC decoding, with hard CRC decisions
    rng = np.random.default_rng(14)
    A, E, rnti = 40, 864, RNTIS[0]
    agree = 0
    for trial in range(6):
        payload = rng.integers(0, 2, A)
        c, e = build_dci(payload, rnti, E)
        code = construct(len(c), E)
        assert code.N == 512 and code.rm == "repeat"
        llrs = np.where(e == 0, 2, -2) if snr is None else bpsk_llrs(e, snr, rng, scale=0.5)
        ch = rate_recover(llrs, code)
        reference = nrPolarDecode(ch.astype(float), code.K, E, 1, nmax=9, iil=True)
        result = scl_decode(ch, code, 0, MODE_KNOWN, 1, RNTIS, fast=False)
        passes = crc_passes(reference, code.a_prime, rnti)
        assert result.found == passes
        if passes:
            assert result.bits == [int(b) for b in reference]
        fast = scl_decode(ch, code, 0, MODE_KNOWN, 1, RNTIS)
        if snr is None:
            assert fast.found and fast.bits == result.bits
        agree += passes
    print(f"SNR {snr}: {agree}/6 blocks decoded by both")


# Single nodes on a broadcast code, whose first information bits are payload bits
def node_walker(alpha, list_log=3, live=None, metric=None, vector=True):
    code = construct(56, 864, bcast=True)
    alpha = np.asarray(alpha)
    B, L, size = alpha.shape
    assert L == 1 << list_log
    walker = Walker(np.zeros((B, code.N), int), code, list_log, MODE_BCAST, np.zeros(B, int),
                    RNTIS, fixed=True, vector=vector)
    stage = size.bit_length() - 1
    walker.alpha[stage][:] = alpha
    if live is not None:
        walker.live = np.asarray(live, bool)
    if metric is not None:
        walker.metric = np.asarray(metric, np.int64)
    return walker, stage


def sc_leaf_sum(alpha, u):
    """Leaf penalties of plain SC for given leaf decisions, and the node's beta."""
    if len(alpha) == 1:
        a = alpha[0]
        return (abs(a) if (a < 0) != bool(u[0]) else 0), [u[0]]
    half = len(alpha) // 2
    left = [np.sign(a) * np.sign(b) * min(abs(a), abs(b)) for a, b in zip(alpha[:half], alpha[half:])]
    cost_left, beta_left = sc_leaf_sum(left, u[:half])
    right = [max(-127, min(127, (b - a) if x else (b + a)))
             for a, b, x in zip(alpha[:half], alpha[half:], beta_left)]
    cost_right, beta_right = sc_leaf_sum(right, u[half:])
    return cost_left + cost_right, [x ^ y for x, y in zip(beta_left, beta_right)] + beta_right


@pytest.mark.parametrize("size", [2, 4, 8, 16, 32, 64])
def test_rate0_penalty_is_the_leaf_sum(size):
    # Small LLRs, so that no sum inside the node saturates
    rng = np.random.default_rng(size)
    for _ in range(40):
        alpha = rng.integers(-3 if size <= 32 else -1, 4 if size <= 32 else 2, size)
        walker, stage = node_walker(alpha[None, None, :].repeat(8, 1))
        walker.metric[0, 0] = 100
        beta = walker.node_rate0(stage, 0, False)
        want, _ = sc_leaf_sum(list(alpha), [0] * size)
        assert walker.metric[0, 0] == 100 + want and not beta.any()


def test_rate0_saturates():
    walker, stage = node_walker(np.full((1, 8, 128), -127))
    walker.metric[0, 0] = 10
    walker.node_rate0(stage, 0, False)
    assert walker.metric[0, 0] == PM_MAX - 2048 and walker.norm_count[0] == 1


@pytest.mark.parametrize("size", [2, 4, 8, 16, 32])
def test_rep_penalties_are_the_leaf_sums(size):
    rng = np.random.default_rng(100 + size)
    for _ in range(40):
        alpha = rng.integers(-3, 4, size)
        walker, stage = node_walker(alpha[None, None, :].repeat(2, 1), list_log=1,
                                    live=[[True, False]], metric=[[7, 0]])
        beta = walker.node_rep(stage, 0, False)
        cost0, _ = sc_leaf_sum(list(alpha), [0] * size)
        cost1, _ = sc_leaf_sum(list(alpha), [0] * (size - 1) + [1])
        assert walker.live.all()
        assert walker.metric[0].tolist() == [7 + cost0, 7 + cost1]
        assert beta[0, 0].tolist() == [0] * size and beta[0, 1].tolist() == [1] * size
        assert walker.bits[0, :, 0].tolist() == [0, 1]


def test_rep_crc_takes_the_cheaper_bit():
    code = construct(164, 864)
    rng = np.random.default_rng(5)
    crc_info = [k for k in range(code.K) if code.marks[k] >= code.a_prime]
    for tie in (False, True):
        alpha = rng.integers(-3, 4, (1, 8, 4))
        if tie:
            alpha[0, 0] = [2, -2, 1, -1]
        walker = Walker(np.zeros((1, code.N), int), code, 3, MODE_BLIND, [0xFF], [0] * 8,
                        fixed=True, vector=True)
        walker.alpha[2][:] = alpha
        walker.info_index = crc_info[0]
        walker.node_rep(2, 0, True)
        p0 = int(np.where(alpha[0, 0] < 0, -alpha[0, 0], 0).sum())
        p1 = int(np.where(alpha[0, 0] >= 0, alpha[0, 0], 0).sum())
        assert walker.metric[0, 0] == min(p0, p1)
        assert walker.bits[0, 0, code.marks[crc_info[0]]] == int(p1 < p0)
        assert walker.live.sum() <= 1


@pytest.mark.parametrize("vector", [True, False])
def test_rate1_paths_pay_their_flips(vector):
    rng = np.random.default_rng(21)
    for size, list_log in ((2, 3), (4, 2), (8, 3), (16, 3), (32, 3), (32, 0)):
        alpha = rng.integers(-127, 128, (3, 1, size)).repeat(1 << list_log, 1)
        live = np.zeros((3, 1 << list_log), bool)
        live[:, 0] = True
        walker, stage = node_walker(alpha, list_log, live=live, vector=vector)
        x = walker.node_rate1(stage, 0, False)
        hard = (alpha < 0).astype(int)
        cost = np.where(x != hard, np.abs(alpha), 0).sum(axis=-1)
        assert np.array_equal(np.where(walker.live, walker.metric, 0), np.where(walker.live, cost, 0))
        steps = min((1 << list_log) - 1, size)
        assert walker.live.sum(axis=1).tolist() == [min(1 << list_log, 1 << steps)] * 3
        assert np.array_equal(x[:, 0], hard[:, 0])
        u = node_transform(x)
        assert np.array_equal(walker.bits[..., :size], u)


def test_rate1_ties_take_the_lower_position():
    walker, stage = node_walker([[[5, -5, 5, 5], [0, 0, 0, 0]]], list_log=1,
                                live=[[True, False]])
    x = walker.node_rate1(stage, 0, False)
    assert x[0].tolist() == [[0, 1, 0, 0], [1, 1, 0, 0]]
    assert walker.metric[0].tolist() == [0, 5]


@pytest.mark.parametrize("vector", [True, False])
def test_spc_keeps_even_parity(vector):
    rng = np.random.default_rng(31)
    for size, list_log in ((4, 3), (8, 3), (16, 2), (32, 3), (32, 0), (4, 1)):
        alpha = rng.integers(-60, 61, (4, 1, size)).repeat(1 << list_log, 1)
        live = np.zeros((4, 1 << list_log), bool)
        live[:, 0] = True
        walker, stage = node_walker(alpha, list_log, live=live, vector=vector)
        x = walker.node_spc(stage, 0, False)
        hard = (alpha < 0).astype(int)
        cost = np.where(x != hard, np.abs(alpha), 0).sum(axis=-1)
        assert not (x.sum(axis=-1) % 2)[walker.live].any()
        assert np.array_equal(np.where(walker.live, walker.metric, 0), np.where(walker.live, cost, 0))

        # The best path pays the parity repair only
        parity = hard[:, 0].sum(axis=-1) % 2
        best = np.where(walker.live, walker.metric, 1 << 20).min(axis=1)
        assert best.tolist() == (parity * np.abs(alpha[:, 0]).min(axis=-1)).tolist()
        steps = min(1 << list_log, size)
        assert walker.live.sum(axis=1).tolist() == [min(1 << list_log, 1 << (steps - 1))] * 4
        u = node_transform(x)
        assert not u[..., 0][walker.live].any()
        assert np.array_equal(walker.bits[..., :size - 1], u[..., 1:])


def test_spc_cost_difference_before_saturation():
    # Path 0 saturates at step 0, then its flip of r_1 back over r_0 costs 110 - 100
    alpha = np.array([[[-100, 110, 120, 127], [1, 2, 3, 4], [0] * 4, [0] * 4]])
    walker, stage = node_walker(alpha, list_log=2, live=[[True, True, False, False]],
                                metric=[[4000, 0, 0, 0]])
    steps = []
    walker.trace = lambda op, stage, first, info, live, metric: steps.append((live, metric))
    walker.node_spc(stage, 0, False)
    assert steps[0][1][0, :2].tolist() == [PM_MAX, 0]
    live, metric = steps[1]
    assert live.tolist() == [[True] * 4]
    assert metric.tolist() == [[PM_MAX, 0, PM_MAX, 3]]


def crc_walker(masked):
    code = construct(100, 432)
    k = next(k for k in range(code.K) if (code.marks[k] - code.a_prime >= 8) == masked
             and code.marks[k] >= code.a_prime)
    walker = Walker(np.zeros((1, code.N), int), code, 1, MODE_BLIND, [0xFF], RNTIS,
                    fixed=True, vector=False)
    walker.info_index = k
    walker.live[:] = True
    walker.syndrome[:] = 0
    return walker, code, k


@pytest.mark.parametrize("masked", [False, True])
def test_crc_leaf_erasure_and_check(masked):
    walker, code, k = crc_walker(masked)
    q = 23 - (code.marks[k] - code.a_prime)
    walker.syndrome[0, 1] = 1 << q
    walker.metric[:] = [[3, 4]]
    walker.alpha[0][0, :, 0] = [0, 0]
    bit = walker.leaf(code.info_positions[k], "crc")
    assert bit[0, :, 0].tolist() == [0, 0] and walker.live.all()
    assert walker.mask[0].tolist() == [0xFF, 0xFF] and walker.metric[0].tolist() == [3, 4]

    # A non-zero LLR is a hard decision with no penalty, and is checked
    walker.info_index = k
    walker.syndrome[0] = [0, 1 << q]
    walker.alpha[0][0, :, 0] = [-9, 9]
    bit = walker.leaf(code.info_positions[k], "crc")
    assert bit[0, :, 0].tolist() == [1, 0] and walker.metric[0].tolist() == [3, 4]
    ones = sum(1 << r for r, value in enumerate(RNTIS) if value >> q & 1)
    if masked:
        assert walker.mask[0].tolist() == [ones, ones] and walker.live[0].tolist() == [True] * 2
    else:
        assert walker.live[0].tolist() == [False, False]


def test_crc_bits_never_split():
    rng = np.random.default_rng(41)
    for A, E in ((140, 864), (40, 108), (100, 432)):
        code, channels, masks = random_blocks(rng, A, E, False, 3, "noise")
        for b in range(3):
            events = []
            trace = lambda op, stage, first, info, live, metric: events.append(
                (op, stage, first, int(live.sum())))
            result = scl_decode(channels[b], code, 3, MODE_BLIND, masks[b], RNTIS, trace=trace)
            before = 1
            pruned_midway = False
            for op, stage, first, live in events:
                crc = code.kind(stage, first)[1]
                if op in ("LEAF_INFO", "REP", "RATE1") and crc:
                    assert live <= before
                if live == 0 and not pruned_midway:
                    pruned_midway = True
                    assert not result.found
                before = live
            print(f"A={A} E={E}: {'pruned midway' if pruned_midway else 'found' if result.found else 'failed at the end'}")


def test_normalization():
    rng = np.random.default_rng(51)
    code, channels, masks = random_blocks(rng, 140, 864, False, 6, "saturated")
    for b in range(6):
        result = scl_decode(channels[b], code, 3, MODE_BLIND, 0xFF, RNTIS, fast=True)
        if result.found:
            assert result.metric == min(result.path_metric + 2048 * result.norm_count, 65535)
    counts = [scl_decode(ch, code, 3, MODE_BLIND, 0xFF, RNTIS).norm_count for ch in channels]
    assert max(counts) > 0, counts
