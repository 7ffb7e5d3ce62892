# Rate recovery

import numpy as np

ACC_MAX = 127


def rate_recover(llrs, codeset):
    N, E = codeset.N, codeset.E
    llrs = np.asarray(llrs, dtype=np.int64)
    if llrs.shape[-1] != E:
        raise ValueError(f"{llrs.shape[-1]} LLRs for E={E}")
    offset = N - E if codeset.rm == "puncture" else 0

    # Saturate after every addition, in arrival order
    acc = np.zeros(llrs.shape[:-1] + (N,), dtype=np.int64)
    for k in range(E):
        entry = (k + offset) % N
        acc[..., entry] = np.clip(acc[..., entry] + llrs[..., k], -ACC_MAX, ACC_MAX)
    if codeset.rm == "shorten":
        acc[..., E:] = ACC_MAX

    # Entry m is codeword bit J(m)
    out = np.zeros_like(acc)
    out[..., codeset.J] = acc
    return out


def rate_recover_float(llrs, codeset, known=1e6):
    N, E = codeset.N, codeset.E
    llrs = np.asarray(llrs, dtype=np.float64)
    offset = N - E if codeset.rm == "puncture" else 0
    acc = np.zeros(llrs.shape[:-1] + (N,))
    for k in range(E):
        acc[..., (k + offset) % N] += llrs[..., k]
    if codeset.rm == "shorten":
        acc[..., E:] = known
    out = np.zeros_like(acc)
    out[..., codeset.J] = acc
    return out
