# Reference model: code construction

import dataclasses
import pathlib
import sys

import numpy as np
import pytest
from py3gpp import helper

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from tkmodel.construction import construct, interleaver  # noqa: E402
from tkmodel.encoder import encode_own  # noqa: E402
from tkmodel.scl import crc_order_violations  # noqa: E402
from tkmodel.timing import decode_cycles, walk_cycles  # noqa: E402

AL_E = [108 * al for al in (1, 2, 4, 8, 16)]


@pytest.mark.parametrize("K,E,N,rm", [
    (164, 864, 512, "repeat"),
    (164, 1728, 512, "repeat"),
    (164, 432, 512, "puncture"),
    (36, 108, 128, "puncture"),
    (64, 108, 128, "shorten"),
    (36, 216, 256, "puncture"),
    (40, 140, 128, "repeat"),
    (60, 288, 256, "repeat"),
    (162, 288, 512, "shorten"),
    (25, 32, 32, "repeat"),
    (25, 60, 64, "puncture"),
    (36, 48, 64, "shorten"),
    (64, 1728, 512, "repeat"),
])
def test_code_length_spots(K, E, N, rm):
    code = construct(K, E)
    assert (code.N, code.rm) == (N, rm)


def test_repetition_sets_match_py3gpp():
    checked = 0
    for K in range(25, 165, 3):
        for E in AL_E + [K + 1, 2 * K + 5, 9 * K]:
            if E < K or E > 1728:
                continue
            code = construct(K, E)
            if code.rm != "repeat":
                continue
            _, info = helper.generate_5g_ranking(K, code.N)
            assert code.info_positions == [int(v) for v in info], (K, E)
            assert int((~code.frozen).sum()) == K
            checked += 1
    print(f"{checked} repetition sets checked")
    assert checked > 50


def test_puncture_and_shorten_blocked_positions():
    for K in range(36, 165, 4):
        for E in AL_E:
            if E < K:
                continue
            code = construct(K, E)
            info = set(code.info_positions)
            N = code.N
            if code.rm == "puncture":
                assert not info & set(int(v) for v in code.J[:N - E])
                low = -(-(3 * N - 2 * E) // 4) if 4 * E >= 3 * N else -(-(9 * N - 4 * E) // 16)
                assert min(info) >= low
            elif code.rm == "shorten":
                assert not info & set(int(v) for v in code.J[E:])
            assert len(info) == K


def test_shortened_bits_are_zero():
    rng = np.random.default_rng(11)
    seen = 0
    for K in range(36, 165, 5):
        for E in AL_E:
            code = construct(K, E) if E >= K else None
            if code is None or code.rm != "shorten":
                continue
            for _ in range(3):
                c = rng.integers(0, 2, K)
                full = encode_own(c, dataclasses.replace(code, E=code.N, rm="repeat"))
                assert not full[E:].any(), (K, E)
            seen += 1
    assert seen > 5


def test_interleaver_matches_table():
    for K in range(25, 165):
        assert interleaver(K) == [int(v) for v in helper.polar_precode_interleave(K)]
        assert interleaver(K, bcast=True) == list(range(K))
        assert construct(K, 1728).marks == interleaver(K)


def test_crc_bits_follow_their_payload_bits():
    for K in range(25, 165):
        code = construct(K, 1728)
        assert crc_order_violations(code) == [], K


def test_predicted_cycles():
    for K in (36, 64, 100, 164):
        for E in AL_E:
            if E < K:
                continue
            code = construct(K, E)
            assert code.predicted == walk_cycles(code.frozen) == decode_cycles(code.n, K)
    assert decode_cycles(9, 164) == 2410
    for K in range(25, 165):
        assert decode_cycles(9, K) == 2082 + 2 * K


def test_set_image_layout():
    code = construct(57, 216)
    image = code.set_image()
    assert len(image) == 30 and all(0 <= w < 1 << 64 for w in image)
    head = image[0]
    assert head & 0x7FF == 216
    assert head >> 11 & 0xFF == 33
    assert head >> 19 & 0xFF == 57
    assert head >> 27 & 0xF == code.n
    assert head >> 31 & 0x3 == {"repeat": 0, "puncture": 1, "shorten": 2}[code.rm]
    assert head >> 33 & 1 == 0
    assert head >> 34 & 0x3FFF == code.predicted
    assert head >> 48 == 0
    for position in range(512):
        bit = image[1 + position // 64] >> (position % 64) & 1
        assert bit == (1 if position >= code.N else int(code.frozen[position]))
    for k in range(168):
        mark = image[9 + k // 8] >> (8 * (k % 8)) & 0xFF
        assert mark == (code.marks[k] if k < code.K else 0)
    bcast = construct(56, 864, bcast=True)
    assert bcast.set_image()[0] >> 33 & 1 == 1
    assert bcast.marks == list(range(56))
