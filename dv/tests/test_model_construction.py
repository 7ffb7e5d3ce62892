# Reference model: code construction

import dataclasses
import pathlib
import sys

import numpy as np
import pytest
from py3gpp import helper

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from tkmodel.construction import SET_WORDS, construct, interleaver  # noqa: E402
from tkmodel.encoder import encode_own  # noqa: E402
from tkmodel.scl import crc_order_violations  # noqa: E402
from tkmodel.timing import op_cycles  # noqa: E402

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


def crc_positions(code):
    # Leaves that carry CRC bits, from py3gpp's interleaver
    if code.bcast:
        pattern = list(range(code.K))
    else:
        pattern = [int(v) for v in helper.polar_precode_interleave(code.K)]
    return {p for k, p in enumerate(code.info_positions) if pattern[k] >= code.K - 24}


def direct_class(code, stage, j, crc):
    size = 1 << stage
    leaves = range(j * size, (j + 1) * size)
    info = [i for i in leaves if not code.frozen[i]]
    kinds = {i in crc for i in info}
    if stage == code.n:
        return "split", False
    if not info:
        return "rate0", False
    if size > 32 or len(kinds) == 2:
        return "split", False
    all_crc = kinds == {True}
    if info == [leaves[-1]]:
        return "rep", all_crc
    if len(info) == size:
        return "rate1", all_crc
    if size >= 4 and info == list(leaves[1:]) and not all_crc:
        return "spc", False
    return "split", False


def sample_codes():
    codes = []
    for K in (25, 30, 36, 41, 56, 64, 80, 100, 130, 164):
        for E in AL_E + [K + 3, 2 * K + 1]:
            for bcast in (False, True):
                if E >= K and (bcast or K >= 36):
                    codes.append(construct(K, E, bcast))
    return codes


def test_node_classes():
    seen = set()
    for code in sample_codes():
        crc = crc_positions(code)
        assert set(np.nonzero(code.crc_leaf)[0]) == crc
        for stage in range(1, code.n + 1):
            for j in range(code.N >> stage):
                want = direct_class(code, stage, j, crc)
                assert code.kinds[stage, j] == want, (code.K, code.E, stage, j)
                seen.add(want)
                if want[0] == "split" and stage <= 5:
                    info = [i for i in range(j << stage, (j + 1) << stage) if not code.frozen[i]]
                    if {i in crc for i in info} == {True, False}:
                        seen.add(("mixed", stage <= 1))

    # Every case the core walk distinguishes appears in the sample
    for case in [("rep", True), ("rep", False), ("rate1", True), ("rate1", False),
                 ("spc", False), ("rate0", False), ("mixed", True), ("mixed", False)]:
        assert case in seen, case
    print(f"{len(seen)} node cases seen")


def direct_walk(code, stage, first, L):
    kind, crc = code.kind(stage, first)
    if stage == 0:
        return [("LEAF_FROZEN" if kind == "frozen" else "LEAF_INFO", 0, crc)]
    if kind != "split":
        return [(kind.upper(), stage, crc)]
    half = 1 << (stage - 1)
    ops = [("F", stage, False)] + direct_walk(code, stage - 1, first, L)
    ops += [("G", stage, False)] + direct_walk(code, stage - 1, first + half, L)
    if stage < code.n:
        ops.append(("COMBINE", stage, False))
    return ops


def table_cycles(op, stage, L, crc):
    # Cycle-cost table of the interface specification, spelt out
    S = 1 << stage
    if op in ("F", "G"):
        return 1 if stage <= 6 else {7: 2, 8: 4, 9: 8}[stage]
    if op in ("COMBINE", "LEAF_FROZEN"):
        return 1
    if op == "LEAF_INFO":
        return 4
    if op == "RATE0":
        return max(1, 2 ** (stage - 5)) + 1
    if op == "REP":
        return 5
    if op == "RATE1":
        return 3 + 4 * (0 if crc else min(L - 1, S))
    return 3 + 4 * min(L, S)


def test_cycles_follow_the_cost_table():
    for code in sample_codes():
        for list_log in range(4):
            L = 1 << list_log
            ops = direct_walk(code, code.n, 0, L)
            assert [(o.op, o.stage, o.crc) for o in code.ops()] == ops
            want = 4 + sum(table_cycles(op, stage, L, crc) for op, stage, crc in ops)
            assert code.cycles(list_log) == want == 4 + sum(
                op_cycles(op, stage, L, crc) for op, stage, crc in ops)
        assert code.predicted == code.cycles(3)
        assert code.cycles(0) <= code.cycles(1) <= code.cycles(2) <= code.cycles(3)


def test_largest_code_fits_the_attempt_budget():
    for E in (432, 864, 1728):
        code = construct(164, E)
        assert code.N == 512
        print(f"E={E}: C = {[code.cycles(list_log) for list_log in range(4)]}")
        assert code.cycles(3) + 4 <= 1200


@pytest.mark.parametrize("E,cycles", [(432, 956), (864, 969), (1728, 969)])
def test_specification_figures(E, cycles):
    # Worked figures of the specification's cycle-cost section
    assert construct(164, E).cycles(3) == cycles


def bit(words, first, index):
    return words[first + index // 64] >> (index % 64) & 1


def test_set_image_layout():
    for code in sample_codes():
        image = code.set_image()
        assert len(image) == SET_WORDS == 62 and all(0 <= w < 1 << 64 for w in image)

        # Header
        head = image[0]
        assert head & 0x7FF == code.E
        assert head >> 11 & 0xFF == code.K - 24
        assert head >> 19 & 0xFF == code.K
        assert head >> 27 & 0xF == code.n
        assert head >> 31 & 0x3 == {"repeat": 0, "puncture": 1, "shorten": 2}[code.rm]
        assert head >> 33 & 1 == int(code.bcast)
        assert head >> 34 & 0x3FFF == code.cycles(3)
        assert head >> 48 == 0

        # Frozen map, marks and CRC map
        crc = crc_positions(code)
        for position in range(512):
            assert bit(image, 1, position) == (1 if position >= code.N else int(code.frozen[position]))
            assert bit(image, 30, position) == int(position in crc)
        for k in range(168):
            mark = image[9 + k // 8] >> (8 * (k % 8)) & 0xFF
            assert mark == (code.marks[k] if k < code.K else 0)

        # Rate-0 map and fast classes by stage offset
        rate0, classes = set(), {}
        for stage in range(1, code.n):
            offset = {1: 0, 2: 256, 3: 384, 4: 448, 5: 480, 6: 496, 7: 504, 8: 508}[stage]
            for j in range(code.N >> stage):
                kind = direct_class(code, stage, j, crc)[0]
                if kind == "rate0":
                    rate0.add(offset + j)
                if stage <= 5:
                    classes[offset + j] = {"rate1": 1, "rep": 2, "spc": 3}.get(kind, 0)
        for field in range(512):
            assert bit(image, 38, field) == int(field in rate0), (code.K, code.E, field)
            value = image[46 + field // 32] >> (2 * (field % 32)) & 3
            assert value == classes.get(field, 0), (code.K, code.E, field)
    bcast = construct(56, 864, bcast=True)
    assert bcast.marks == list(range(56))


def test_set_image_spot():
    # Stage-1 node 0 at field 0, stage-5 node 15 at field 495
    code = construct(164, 864)
    image = code.set_image()
    last = code.kinds[4, 31]
    assert last == ("rate1", True)
    assert image[46 + (448 + 31) // 32] >> (2 * ((448 + 31) % 32)) & 3 == 1
    assert image[38] & 1 == int(code.frozen[0] and code.frozen[1])
    assert image[30:38] != [0] * 8
