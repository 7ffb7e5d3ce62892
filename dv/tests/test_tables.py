"""Checks rtl/pkg/tk_tables_pkg.sv entry by entry against py3gpp.

Plain pytest, no simulator. Expected values come from py3gpp 0.6.0
(TS 38.212 Tables 5.3.1.1-1, 5.3.1.2-1, 5.4.1.1-1 and nrCRCEncode).
"""

import pathlib
import re

import numpy as np
import pytest
from py3gpp import helper
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

ROOT = pathlib.Path(__file__).resolve().parents[2]
PKG = ROOT / "rtl" / "pkg" / "tk_tables_pkg.sv"

DECL = re.compile(
    r"localparam\s+logic\s*\[(\d+):0\]\s*(\w+)\s*\[(\d+)\]\s*=\s*'\{(.*?)\};", re.S)
ITEM = re.compile(r"^(\d+)'([dh])\s*([0-9a-fA-F_]+)$")


def parse_pkg(path=PKG):
    """{name: (width, [values])}; any entry that does not parse fails."""
    text = path.read_text(encoding="ascii")
    body = re.sub(r"//[^\n]*", "", text)
    tables = {}
    for m in DECL.finditer(body):
        width, name, size = int(m.group(1)) + 1, m.group(2), int(m.group(3))
        values = []
        for raw in m.group(4).split(","):
            item = ITEM.match(raw.strip())
            assert item, f"{name}: cannot parse entry {raw.strip()!r}"
            assert int(item.group(1)) == width, f"{name}: entry width {raw.strip()!r}"
            values.append(int(item.group(3).replace("_", ""),
                              16 if item.group(2) == "h" else 10))
        assert len(values) == size, f"{name}: {len(values)} entries, declared {size}"
        assert all(0 <= v < (1 << width) for v in values), f"{name}: value out of range"
        tables[name] = (width, values)
    return tables


@pytest.fixture(scope="module")
def tables():
    return parse_pkg()


def test_generated_header():
    head = "\n".join(PKG.read_text(encoding="ascii").splitlines()[:3])
    assert "gen_tables.py" in head and "do not edit" in head


def test_all_tables_present(tables):
    assert set(tables) == {"TK_RELIABILITY", "TK_IL_PATTERN", "TK_SUBBLOCK_PATTERN",
                           "TK_CRC24C_POW", "TK_CRC24C_ONES"}
    assert tables["TK_RELIABILITY"][0] == 10
    assert tables["TK_IL_PATTERN"][0] == 8
    assert tables["TK_SUBBLOCK_PATTERN"][0] == 5
    assert tables["TK_CRC24C_POW"][0] == 24 and len(tables["TK_CRC24C_POW"][1]) == 212
    assert tables["TK_CRC24C_ONES"][0] == 24 and len(tables["TK_CRC24C_ONES"][1]) == 141


def test_reliability(tables):
    ref = [int(v) for v in helper.frozen_pos_table]
    assert len(ref) == 1024
    assert tables["TK_RELIABILITY"][1] == ref
    assert sorted(ref) == list(range(1024))


def test_reliability_gives_py3gpp_info_sets(tables):
    """The N most reliable of the sub-sequence < N are py3gpp's info positions."""
    rel = tables["TK_RELIABILITY"][1]
    for n in (32, 64, 128, 256, 512):
        q_n = [q for q in rel if q < n]
        for k in (12, 24, 40, 64, 100, 164):
            if k > n:
                continue
            _, info = helper.generate_5g_ranking(k, n)
            assert sorted(q_n[n - k:]) == list(info), (n, k)


def test_il_pattern(tables):
    ref = [int(v) for v in helper.polar_precode_interleave(164)]
    assert len(ref) == 164
    assert tables["TK_IL_PATTERN"][1] == ref
    # py3gpp's interleaver for smaller K is the pattern with entries < 164-K dropped
    pat = tables["TK_IL_PATTERN"][1]
    for k in (36, 64, 100, 140):
        want = [p - (164 - k) for p in pat if p >= 164 - k]
        assert want == [int(v) for v in helper.polar_precode_interleave(k)]


def test_subblock_pattern(tables):
    pat = tables["TK_SUBBLOCK_PATTERN"][1]
    assert sorted(pat) == list(range(32))
    # nrRateMatchPolar with E = N is the sub-block interleaver alone
    for n in (32, 64, 128, 256, 512):
        idx = np.arange(n)
        ref = nrRateMatchPolar(idx, 0, n)
        blk = n // 32
        want = [pat[i // blk] * blk + i % blk for i in range(n)]
        assert list(ref) == want, n


def crc_bits_to_int(bits):
    v = 0
    for b in bits:
        v = (v << 1) | int(b)
    return v


def crc_from_tables(tables, msg, ones):
    pow_t = tables["TK_CRC24C_POW"][1]
    a = len(msg)
    v = tables["TK_CRC24C_ONES"][1][a] if ones else 0
    for i, b in enumerate(msg):
        if b:
            v ^= pow_t[24 + a - 1 - i]
    return v


def py3gpp_crc(msg, ones, mask=0):
    blk = np.concatenate([np.ones(24, int), msg]) if ones else np.asarray(msg, int)
    out = nrCRCEncode(blk.astype(int), "24C", mask).ravel()
    return crc_bits_to_int(out[-24:])


def test_crc_pow_single_bits(tables):
    """x^k mod g is the CRC of a message whose only one is k-24 bits from the end."""
    pow_t = tables["TK_CRC24C_POW"][1]
    for k in range(24):
        assert pow_t[k] == 1 << k
    for k in range(24, 212):
        msg = np.zeros(k - 24 + 1, int)
        msg[0] = 1
        assert pow_t[k] == py3gpp_crc(msg, ones=False), k


def test_crc_ones_empty_message(tables):
    for a in range(141):
        msg = np.zeros(a, int)
        assert tables["TK_CRC24C_ONES"][1][a] == py3gpp_crc(msg, ones=True), a


@pytest.mark.parametrize("masked", [False, True])
def test_crc_random_messages(tables, masked):
    rng = np.random.default_rng(20240511 + masked)
    for a in list(range(1, 141)) + list(rng.integers(1, 141, size=200)):
        a = int(a)
        msg = rng.integers(0, 2, size=a)
        mask = int(rng.integers(0, 1 << 16)) if masked else 0
        want_ones = py3gpp_crc(msg, ones=True, mask=mask)
        want_zero = py3gpp_crc(msg, ones=False, mask=mask)
        assert crc_from_tables(tables, msg, True) ^ mask == want_ones, (a, mask)
        assert crc_from_tables(tables, msg, False) ^ mask == want_zero, (a, mask)


def test_table_file_is_current():
    """The committed file is what the generator writes now."""
    import importlib.util
    spec = importlib.util.spec_from_file_location("gen_tables", ROOT / "rtl" / "pkg" / "gen_tables.py")
    gen = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(gen)
    assert gen.render() == PKG.read_text(encoding="ascii")
