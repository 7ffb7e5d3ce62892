# Block builder and channel

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

from .construction import construct
from .tables import crc24c, int_to_bits

LLR_MAX = 31
A_MIN_DCI = 12


def message_own(payload_bits, rnti, bcast=False):
    payload = [int(b) for b in payload_bits]
    if bcast:
        padded = payload
        parity = crc24c(padded)
    else:
        padded = payload + [0] * max(0, A_MIN_DCI - len(payload))
        parity = crc24c(padded, ones_prefix=True) ^ (rnti & 0xFFFF)
    return padded + int_to_bits(parity, 24)


def message_py3gpp(payload_bits, rnti, bcast=False):
    payload = np.array([int(b) for b in payload_bits], dtype=int)
    if bcast:
        return [int(b) for b in nrCRCEncode(payload, "24C")[:, 0]]
    padded = np.concatenate([payload, np.zeros(max(0, A_MIN_DCI - len(payload)), dtype=int)])
    block = np.concatenate([np.ones(24, dtype=int), padded])
    coded = nrCRCEncode(block, "24C", rnti & 0xFFFF)[:, 0]
    return [int(b) for b in coded[24:]]


def polar_transform(u):
    x = np.array(u, dtype=np.int64) & 1
    N = x.shape[-1]
    half = 1
    while half < N:
        view = x.reshape(x.shape[:-1] + (N // (2 * half), 2, half))
        view[..., 0, :] ^= view[..., 1, :]
        half *= 2
    return x


def encode_own(c_bits, codeset):
    u = np.zeros(codeset.N, dtype=np.int64)
    c = np.asarray(c_bits, dtype=np.int64)
    u[codeset.info_positions] = c[codeset.marks]
    d = polar_transform(u)
    y = d[codeset.J]
    N, E = codeset.N, codeset.E
    if codeset.rm == "repeat":
        return y[np.arange(E) % N]
    if codeset.rm == "puncture":
        return y[np.arange(E) + N - E]
    return y[:E]


def encode_py3gpp(c_bits, codeset):
    if codeset.E < codeset.N:
        raise ValueError("py3gpp rate matching covers repetition only")
    c = np.asarray(c_bits, dtype=int)
    d = nrPolarEncode(c, codeset.E, nmax=codeset.n, iil=not codeset.bcast)
    return np.asarray(nrRateMatchPolar(d, codeset.K, codeset.E), dtype=np.int64)


def build_dci(payload_bits, rnti, E, bcast=False, own=False):
    A = len(payload_bits)
    K = A + 24 if bcast else max(A, A_MIN_DCI) + 24
    codeset = construct(K, E, bcast)
    if own or codeset.E < codeset.N:
        c = message_own(payload_bits, rnti, bcast)
        e = encode_own(c, codeset)
    else:
        c = message_py3gpp(payload_bits, rnti, bcast)
        e = encode_py3gpp(c, codeset)
    return np.array(c, dtype=np.int64), np.asarray(e, dtype=np.int64)


def build_dci_own(payload_bits, rnti, E, bcast=False):
    return build_dci(payload_bits, rnti, E, bcast, own=True)


def bpsk_llrs(e_bits, snr_db, rng, scale=2.0, soft=False):
    """BPSK over AWGN at Es/N0 = snr_db.

    The channel LLR 2y/sigma^2 is multiplied by scale and rounded, so one
    quantization step is 1/scale of a natural LLR, then saturated to
    [-31, 31]. Positive favours bit 0. With soft=True the unquantized natural
    LLRs are returned as well.
    """
    e = np.asarray(e_bits)
    sigma2 = 1.0 / (2.0 * 10.0 ** (snr_db / 10.0))
    y = 1.0 - 2.0 * e + rng.normal(0.0, np.sqrt(sigma2), e.shape)
    natural = 2.0 * y / sigma2
    quantized = np.clip(np.rint(scale * natural), -LLR_MAX, LLR_MAX).astype(np.int64)
    if soft:
        return quantized, natural
    return quantized
