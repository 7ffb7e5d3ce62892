# Code construction

from dataclasses import dataclass

import numpy as np

from .tables import IL_PATTERN, K_IL_MAX, RELIABILITY, SUBBLOCK_PATTERN
from .timing import decode_cycles

N_MAX_LOG = 9
N_MIN_LOG = 5
RM_CODES = {"repeat": 0, "puncture": 1, "shorten": 2}
SET_WORDS = 30


def ceil_log2(value):
    return (value - 1).bit_length()


def code_log(K, E):
    c = ceil_log2(E)
    if 8 * E <= 9 * (1 << (c - 1)) and 16 * K < 9 * E:
        n1 = c - 1
    else:
        n1 = c
    n2 = ceil_log2(8 * K)
    return max(min(n1, n2, N_MAX_LOG), N_MIN_LOG)


def rate_matching(K, E, N):
    if E >= N:
        return "repeat"
    if 16 * K <= 7 * E:
        return "puncture"
    return "shorten"


def subblock_map(N):
    block = N // 32
    return np.array([SUBBLOCK_PATTERN[m // block] * block + m % block for m in range(N)])


def interleaver(K, bcast=False):
    if bcast:
        return list(range(K))
    offset = K_IL_MAX - K
    return [p - offset for p in IL_PATTERN if p >= offset]


@dataclass
class CodeSet:
    n: int
    N: int
    rm: str
    K: int
    E: int
    a_prime: int
    bcast: bool
    frozen: np.ndarray
    info_positions: list
    marks: list
    predicted: int
    J: np.ndarray

    def header(self):
        word = self.E & 0x7FF
        word |= (self.a_prime & 0xFF) << 11
        word |= (self.K & 0xFF) << 19
        word |= (self.n & 0xF) << 27
        word |= RM_CODES[self.rm] << 31
        word |= int(self.bcast) << 33
        word |= (self.predicted & 0x3FFF) << 34
        return word

    def set_image(self):
        words = [self.header()]

        # Frozen map, padded with ones above N
        for w in range(8):
            value = 0
            for b in range(64):
                position = 64 * w + b
                if position >= self.N or self.frozen[position]:
                    value |= 1 << b
            words.append(value)

        # Marks in decoding order
        for w in range(21):
            value = 0
            for i in range(8):
                k = 8 * w + i
                if k < self.K:
                    value |= self.marks[k] << (8 * i)
            words.append(value)
        assert len(words) == SET_WORDS
        return words


def construct(K, E, bcast=False):
    n = code_log(K, E)
    N = 1 << n
    rm = rate_matching(K, E, N)
    J = subblock_map(N)

    # Positions removed by rate matching
    blocked = np.zeros(N, dtype=bool)
    if rm == "puncture":
        blocked[J[:N - E]] = True
        if 4 * E >= 3 * N:
            last = -(-(3 * N - 2 * E) // 4)
        else:
            last = -(-(9 * N - 4 * E) // 16)
        blocked[:max(last, 0)] = True
    elif rm == "shorten":
        blocked[J[E:]] = True

    # Most reliable remaining positions
    order = [q for q in RELIABILITY if q < N and not blocked[q]]
    if len(order) < K:
        raise ValueError(f"K={K} E={E}: only {len(order)} positions left")
    info = sorted(order[len(order) - K:])
    frozen = np.ones(N, dtype=bool)
    frozen[info] = False

    return CodeSet(n=n, N=N, rm=rm, K=K, E=E, a_prime=K - 24, bcast=bcast,
                   frozen=frozen, info_positions=info, marks=interleaver(K, bcast),
                   predicted=decode_cycles(n, K), J=J)
