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
from tkmodel.scl import (MODE_BCAST, MODE_BLIND, MODE_KNOWN, Walker, scl_decode,  # noqa: E402
                         scl_decode_batch, scl_decode_float)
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
        assert result.cycles == code.predicted
    print(f"N={code.N} {code.rm} L={1 << list_log}: decoded")


@pytest.mark.parametrize("A,E", [(40, 108), (40, 1728), (100, 432)])
def test_wrong_rnti_not_found(A, E):
    rng = np.random.default_rng(A + E)
    payload = rng.integers(0, 2, A)
    c, code, ch = noiseless(payload, RNTIS[3], E, False)
    for mask in (0xFF & ~(1 << 3), 1 << 5, 0):
        result = scl_decode(ch, code, 0, MODE_BLIND, mask, RNTIS)
        assert not result.found and result.bits == [0] * code.K and result.metric == 0

    # A list can reach another RNTI by flipping late CRC bits, never for free
    for list_log in (1, 2, 3):
        result = scl_decode(ch, code, list_log, MODE_BLIND, 0xFF & ~(1 << 3), RNTIS)
        if result.found:
            assert result.rnti_index != 3 and result.metric >= 127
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


@pytest.mark.parametrize("A,E,snr", [(40, 108, 1.0), (40, 432, -5.0), (100, 432, -1.0),
                                     (12, 216, -4.0), (32, 864, -7.0)])
def test_batch_matches_single(A, E, snr):
    rng = np.random.default_rng(int(A + E))
    bcast = A == 32
    blocks, masks, channels = 24, [], []
    for b in range(blocks):
        payload = rng.integers(0, 2, A)
        index = int(rng.integers(0, 8))
        c, e = build_dci(payload, RNTIS[index], E, bcast)
        code = construct(len(c), E, bcast)
        channels.append(rate_recover(bpsk_llrs(e, snr, rng), code))
        masks.append(0 if bcast else int(rng.integers(0, 256)) | 1 << index)
    mode = MODE_BCAST if bcast else MODE_BLIND
    for list_log in (1, 3):
        batch = scl_decode_batch(np.array(channels), code, list_log, mode, masks, RNTIS)
        found = 0
        for b in range(blocks):
            single = scl_decode(channels[b], code, list_log, mode, masks[b], RNTIS)
            assert single.found == batch.found[b]
            assert single.metric == batch.metric[b]
            assert single.rnti_index == batch.rnti_index[b]
            assert single.bits == list(batch.bits[b])
            found += single.found
        print(f"A={A} E={E} L={1 << list_log}: {found}/{blocks} found, batch agrees")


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
        alpha = rng.integers(-3, 4, (blocks, L))
        vector = walker.select_vector(alpha)
        loop = walker.select_loop(alpha)
        live = vector[2]
        assert np.array_equal(vector[2], loop[2])
        for got, want in zip(vector, loop):
            assert np.array_equal(np.where(live, got, 0), np.where(live, want, 0))


def test_float_twin_noiseless():
    rng = np.random.default_rng(13)
    for A, E, bcast in CASES:
        payload = rng.integers(0, 2, A)
        c, code, ch = noiseless(payload, RNTIS[2], E, bcast)
        mode = MODE_BCAST if bcast else MODE_BLIND
        result = scl_decode_float(ch[None, :].astype(float), code, 3, mode, [0xFF], RNTIS)
        assert result.found[0] and list(result.bits[0]) == [int(b) for b in c]


def crc_passes(c, a_prime, rnti):
    parity = crc24c([int(b) for b in c[:a_prime]], ones_prefix=True) ^ rnti
    value = 0
    for b in c[a_prime:]:
        value = value << 1 | int(b)
    return value == parity


@pytest.mark.parametrize("snr", [None, 0.0, -2.0])
def test_single_path_matches_py3gpp(snr):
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
        result = scl_decode(ch, code, 0, MODE_KNOWN, 1, RNTIS)
        passes = crc_passes(reference, code.a_prime, rnti)
        assert result.found == passes
        if passes:
            assert result.bits == [int(b) for b in reference]
        agree += passes
    print(f"SNR {snr}: {agree}/6 blocks decoded by both")
