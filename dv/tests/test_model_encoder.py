# Reference model: block builder and rate recovery

import pathlib
import sys

import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from tkmodel.construction import construct  # noqa: E402
from tkmodel.encoder import (bpsk_llrs, build_dci, build_dci_own, message_own,  # noqa: E402
                             message_py3gpp)
from tkmodel.rrec import rate_recover  # noqa: E402

AL_E = [108 * al for al in (1, 2, 4, 8, 16)]


def test_messages_agree():
    rng = np.random.default_rng(1)
    for A in range(1, 141):
        payload = rng.integers(0, 2, A)
        rnti = int(rng.integers(0, 1 << 16))
        assert message_own(payload, rnti) == message_py3gpp(payload, rnti), A
        assert message_own(payload, 0, True) == message_py3gpp(payload, 0, True), A


def test_py3gpp_and_own_encoders_agree():
    rng = np.random.default_rng(2)
    compared = 0
    for A in list(range(1, 141, 4)) + [140]:
        for E in AL_E:
            K = max(A, 12) + 24
            if K > E or construct(K, E).rm != "repeat":
                continue
            payload = rng.integers(0, 2, A)
            rnti = int(rng.integers(0, 1 << 16))
            c_lib, e_lib = build_dci(payload, rnti, E)
            c_own, e_own = build_dci_own(payload, rnti, E)
            assert np.array_equal(c_lib, c_own) and np.array_equal(e_lib, e_own), (A, E)
            compared += 1
    print(f"{compared} blocks compared")
    assert compared > 50


def test_crc_of_built_blocks():
    rng = np.random.default_rng(3)
    for A in (1, 11, 12, 13, 40, 99, 140):
        for E in (108, 432, 1728):
            if max(A, 12) + 24 > E:
                continue
            payload = rng.integers(0, 2, A)
            rnti = int(rng.integers(0, 1 << 16))
            c, e = build_dci(payload, rnti, E)
            A_prime = max(A, 12)
            assert len(c) == A_prime + 24 and len(e) == E
            assert list(c[:A]) == list(payload) and not c[A:A_prime].any()
            block = np.concatenate([np.ones(24, int), c[:A_prime]])
            parity = nrCRCEncode(block, "24C", rnti)[-24:, 0]
            assert list(c[A_prime:]) == list(parity)
            unmasked = nrCRCEncode(block, "24C")[-24:, 0]
            assert list(c[A_prime:A_prime + 8]) == list(unmasked[:8])


def test_broadcast_has_no_prefix():
    rng = np.random.default_rng(4)
    payload = rng.integers(0, 2, 32)
    c, e = build_dci(payload, 0x4321, 864, bcast=True)
    assert len(c) == 56
    assert list(c[32:]) == list(nrCRCEncode(payload, "24C")[-24:, 0])
    assert list(c) != message_own(payload, 0)[:56]


def test_bpsk_llrs():
    rng = np.random.default_rng(5)
    bits = rng.integers(0, 2, 1000)
    clean = bpsk_llrs(bits, 30.0, rng, scale=2.0)
    assert clean.min() >= -31 and clean.max() <= 31
    assert np.array_equal(clean, np.where(bits == 0, 31, -31))
    noisy, natural = bpsk_llrs(bits, 0.0, rng, scale=2.0, soft=True)
    assert np.array_equal(noisy, np.clip(np.rint(2.0 * natural), -31, 31))
    assert 0.05 < np.mean((noisy < 0) != (bits == 1)) < 0.15


def test_rate_recovery_saturates_each_addition():
    code = construct(25, 1728, bcast=True)
    assert (code.N, code.rm) == (256, "repeat")
    llrs = np.zeros(1728, int)
    entry = 3
    for k, value in zip(range(entry, 1728, 256), (31, 31, 31, 31, 31, -31)):
        llrs[k] = value
    out = rate_recover(llrs, code)
    assert out[code.J[entry]] == 96
    assert np.count_nonzero(out) == 1


@pytest.mark.parametrize("K,E,rm", [(36, 108, "puncture"), (64, 108, "shorten"),
                                    (164, 864, "repeat")])
def test_rate_recovery_modes(K, E, rm):
    code = construct(K, E)
    assert code.rm == rm
    rng = np.random.default_rng(6)
    llrs = rng.integers(-31, 32, E)
    out = rate_recover(llrs, code)
    N = code.N
    acc = np.zeros(N, int)
    for k, value in enumerate(llrs):
        entry = (k + N - E) % N if rm == "puncture" else k % N
        acc[entry] = max(-127, min(127, acc[entry] + value))
    if rm == "shorten":
        acc[E:] = 127
    for m in range(N):
        assert out[code.J[m]] == acc[m]
    if rm == "puncture":
        assert not out[code.J[:N - E]].any()
