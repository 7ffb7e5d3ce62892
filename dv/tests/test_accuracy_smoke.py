# Accuracy script and CA-SCL reference

import pathlib
import subprocess
import sys

import numpy as np
import pytest
from py3gpp.nrPolarDecode import nrPolarDecode

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from tkmodel.ca_scl import ListDecoder, ca_scl_decode, syndromes  # noqa: E402
from tkmodel.construction import construct  # noqa: E402
from tkmodel.encoder import bpsk_llrs, build_dci, encode_own  # noqa: E402
from tkmodel.rrec import rate_recover_float  # noqa: E402

RNTIS = [0x1234, 0xFFFF, 0x0001, 0xBEEF, 0x8000, 0x00FF, 0x5A5A, 0xC3C3]

# (payload bits, E, broadcast) over N = 32 to 512 and every rate-matching mode
CASES = [(12, 48, False), (40, 108, False), (20, 216, False), (40, 140, False),
         (100, 432, False), (40, 1728, False), (6, 60, True), (32, 864, True)]


def channel(e_bits, code, rng=None, snr=None):
    if snr is None:
        return rate_recover_float(np.where(np.asarray(e_bits) == 0, 4.0, -4.0), code)
    _, natural = bpsk_llrs(e_bits, snr, rng, soft=True)
    return rate_recover_float(natural, code)


@pytest.mark.parametrize("A,E,bcast", CASES)
@pytest.mark.parametrize("list_log", [0, 3])
def test_ca_scl_detects_clean_blocks(A, E, bcast, list_log):
    rng = np.random.default_rng(A + E + list_log)
    blocks, messages, channels = 6, [], []
    code = None
    for b in range(blocks):
        c, e = build_dci(rng.integers(0, 2, A), RNTIS[b], E, bcast)
        code = construct(len(c), E, bcast)
        messages.append(c)
        channels.append(channel(e, code))
    masks = [1 << b for b in range(blocks)]
    result = ca_scl_decode(np.array(channels), code, list_log, masks, RNTIS)
    assert result.found.all(), (code.N, code.rm)
    assert (result.bits == np.array(messages)).all()
    assert (result.rnti_index == (0 if bcast else np.arange(blocks))).all()
    assert (result.metric == 0).all()
    print(f"N={code.N} {code.rm} L={1 << list_log}: {blocks} clean blocks detected")


@pytest.mark.parametrize("A,E,bcast", CASES)
def test_ca_scl_rejects_bad_crc(A, E, bcast):
    rng = np.random.default_rng(2 * A + E)
    channels = []
    code = None
    for b in range(8):
        c, _ = build_dci(rng.integers(0, 2, A), RNTIS[0], E, bcast)
        code = construct(len(c), E, bcast)

        # Flip one CRC bit and encode the message as it stands
        c[len(c) - 24 + b * 3] ^= 1
        assert syndromes(c, code) not in ([0] if bcast else RNTIS)
        channels.append(channel(encode_own(c, code), code))
    result = ca_scl_decode(np.array(channels), code, 3, 0xFF, RNTIS)
    assert not result.found.any(), f"N={code.N}: a corrupted CRC passed"
    print(f"N={code.N} {code.rm}: 8 corrupted blocks not detected")


def test_ca_scl_respects_rnti_mask():
    rng = np.random.default_rng(5)
    c, e = build_dci(rng.integers(0, 2, 40), RNTIS[3], 432)
    code = construct(len(c), 432)
    ch = np.array([channel(e, code)] * 3)
    result = ca_scl_decode(ch, code, 3, [0x08, 0xF7, 0xFF], RNTIS)
    assert list(result.found) == [True, False, True]
    assert list(result.rnti_index) == [3, 0, 3]


@pytest.mark.parametrize("snr", [-8.0, -12.0])
def test_single_path_matches_py3gpp(snr):
    # One path is plain SC decoding, so every decision must match py3gpp's decoder
    rng = np.random.default_rng(17)
    wrong = 0
    for _ in range(12):
        c, e = build_dci(rng.integers(0, 2, 40), RNTIS[0], 864)
        code = construct(len(c), 864)
        assert code.N == 512 and code.rm == "repeat"
        ch = channel(e, code, rng, snr)
        reference = nrPolarDecode(ch, code.K, code.E, 1, nmax=9, iil=True)
        _, bits = ListDecoder(ch[None], code, 0).run()
        assert (bits[0, 0] == reference).all()
        wrong += int((reference != c).any())
    print(f"SNR {snr}: 12 blocks agree, {wrong} of them decoded wrongly")
    assert snr > -10 or wrong > 0


def test_ca_scl_noisy_blocks():
    # Most blocks at a moderate SNR decode to the sent message
    rng = np.random.default_rng(9)
    code, messages, channels = None, [], []
    for _ in range(200):
        c, e = build_dci(rng.integers(0, 2, 40), RNTIS[0], 108)
        code = construct(len(c), 108)
        messages.append(c)
        channels.append(channel(e, code, rng, snr=2.0))
    result = ca_scl_decode(np.array(channels), code, 3, 1, RNTIS)
    right = result.found & (result.bits == np.array(messages)).all(axis=1)
    wrong = result.found & ~right
    print(f"200 blocks at 2 dB: {int(right.sum())} right, {int(wrong.sum())} wrong")
    assert right.sum() >= 190 and wrong.sum() == 0


def test_accuracy_smoke():
    # Run a few hundred blocks per point so the script keeps working
    result = subprocess.run([sys.executable, str(ROOT / "dv" / "accuracy.py"), "--smoke"],
                            capture_output=True, text=True, timeout=600)
    print(result.stdout)
    assert result.returncode == 0, result.stdout + result.stderr


def test_timing_study():
    # Check the fast-node study still meets the attempt budget
    result = subprocess.run([sys.executable, str(ROOT / "dv" / "timing_study.py")],
                            capture_output=True, text=True, timeout=120)
    print(result.stdout)
    assert result.returncode == 0, result.stdout + result.stderr
