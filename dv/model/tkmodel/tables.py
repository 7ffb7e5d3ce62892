# Standard tables and CRC helpers

import numpy as np
from py3gpp import helper
from py3gpp.nrRateMatchPolar import subblock_interleaving

RELIABILITY = [int(v) for v in helper.frozen_pos_table]
IL_PATTERN = [int(v) for v in helper.polar_precode_interleave(164)]
SUBBLOCK_PATTERN = [int(v) for v in subblock_interleaving(np.arange(32))]

CRC_LEN = 24
CRC24C_POLY = sum(1 << t for t in (24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0))
K_IL_MAX = 164


def xpow_mod(k):
    value = 1
    for _ in range(k):
        value <<= 1
        if value >> CRC_LEN & 1:
            value ^= CRC24C_POLY
    return value


# Powers and ones prefix
CRC_POW = [xpow_mod(k) for k in range(2 * K_IL_MAX)]
CRC_ONES = [0] * (K_IL_MAX + 1)
for _a in range(K_IL_MAX + 1):
    for _m in range(CRC_LEN):
        CRC_ONES[_a] ^= CRC_POW[CRC_LEN + _a + _m]


def crc24c(bits, ones_prefix=False):
    # Parity as an integer, bit 23 = first parity bit
    a = len(bits)
    value = CRC_ONES[a] if ones_prefix else 0
    for m, bit in enumerate(bits):
        if bit:
            value ^= CRC_POW[CRC_LEN + a - 1 - m]
    return value


def int_to_bits(value, width):
    return [(value >> (width - 1 - i)) & 1 for i in range(width)]
