# Code construction

from dataclasses import dataclass, field
from functools import cached_property

import numpy as np

from .tables import IL_PATTERN, K_IL_MAX, RELIABILITY, SUBBLOCK_PATTERN
from .timing import FAST_STAGE_MAX, OVERHEAD, op_cycles

N_MAX_LOG = 9
N_MIN_LOG = 5
RM_CODES = {"repeat": 0, "puncture": 1, "shorten": 2}
SET_WORDS = 62
MAP_WORDS = 8
WORD_HEADER, WORD_FROZEN, WORD_MARKS, WORD_CRC, WORD_RATE0, WORD_CLASS = 0, 1, 9, 30, 38, 46
CLASS_CODES = {"none": 0, "rate1": 1, "rep": 2, "spc": 3}
FAST_KINDS = ("rate0", "rep", "rate1", "spc")
FAST_OPS = {"rate0": "RATE0", "rep": "REP", "rate1": "RATE1", "spc": "SPC"}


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


def map_offset(stage):
    # Field of node 0 of a stage in the Rate-0 map and the class fields
    return 512 - (1 << (10 - stage))


@dataclass(frozen=True)
class Op:
    op: str
    stage: int
    leaf: int
    info: int = 0
    crc: bool = False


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
    J: np.ndarray
    _cycles: dict = field(default_factory=dict, init=False, repr=False, compare=False)

    @cached_property
    def info_order(self):
        # Decoding order of every leaf, -1 when frozen
        order = np.full(self.N, -1, dtype=np.int64)
        order[self.info_positions] = np.arange(self.K)
        return order

    @cached_property
    def crc_leaf(self):
        crc = np.zeros(self.N, dtype=bool)
        for k, position in enumerate(self.info_positions):
            crc[position] = self.marks[k] >= self.a_prime
        return crc

    @cached_property
    def kinds(self):
        """Class and CRC flag of every node, keyed (stage, node index)."""
        table = {}
        for stage in range(self.n + 1):
            size = 1 << stage
            for j in range(self.N >> stage):
                table[stage, j] = self._classify(stage, j * size)
        return table

    def _classify(self, stage, first):
        size = 1 << stage
        frozen = self.frozen[first:first + size]
        crc = self.crc_leaf[first:first + size]
        if stage == 0:
            if frozen[0]:
                return "frozen", False
            return ("crc", True) if crc[0] else ("payload", False)
        if stage == self.n:
            return "split", False
        info = ~frozen
        if not info.any():
            return "rate0", False
        if stage > FAST_STAGE_MAX:
            return "split", False
        crc_count = int(crc.sum())
        info_count = int(info.sum())
        if 0 < crc_count < info_count:
            return "split", False
        all_crc = crc_count == info_count
        if info_count == 1 and info[-1]:
            return "rep", all_crc
        if info_count == size:
            return "rate1", all_crc
        if size >= 4 and info_count == size - 1 and frozen[0] and not all_crc:
            return "spc", False
        return "split", False

    def kind(self, stage, first):
        return self.kinds[stage, first >> stage]

    def ops(self, fast=True):
        """Operations of the walk in issue order."""
        out = []
        self._walk_ops(self.n, 0, fast, out)
        return out

    def _walk_ops(self, stage, first, fast, out):
        kind, crc = self.kind(stage, first)
        info = int(np.searchsorted(self.info_positions, first))
        if stage == 0:
            op = "LEAF_FROZEN" if kind == "frozen" else "LEAF_INFO"
            out.append(Op(op, 0, first, info, crc))
            return
        if fast and kind in FAST_KINDS:
            out.append(Op(FAST_OPS[kind], stage, first, info, crc))
            return
        half = 1 << (stage - 1)
        out.append(Op("F", stage, first, info))
        self._walk_ops(stage - 1, first, fast, out)
        out.append(Op("G", stage, first, info))
        self._walk_ops(stage - 1, first + half, fast, out)
        if stage < self.n:
            out.append(Op("COMBINE", stage, first, info))

    def cycles(self, list_log=3):
        """Decode length C at L = 2^list_log."""
        if list_log not in self._cycles:
            L = 1 << list_log
            self._cycles[list_log] = OVERHEAD + sum(
                op_cycles(o.op, o.stage, L, o.crc) for o in self.ops())
        return self._cycles[list_log]

    @property
    def predicted(self):
        return self.cycles(3)

    def header(self):
        word = self.E & 0x7FF
        word |= (self.a_prime & 0xFF) << 11
        word |= (self.K & 0xFF) << 19
        word |= (self.n & 0xF) << 27
        word |= RM_CODES[self.rm] << 31
        word |= int(self.bcast) << 33
        word |= (self.predicted & 0x3FFF) << 34
        return word

    def frozen_map(self):
        value = 0
        for position in range(512):
            if position >= self.N or self.frozen[position]:
                value |= 1 << position
        return value

    def crc_map(self):
        value = 0
        for position in np.nonzero(self.crc_leaf)[0]:
            value |= 1 << int(position)
        return value

    def rate0_map(self):
        value = 0
        for stage in range(1, self.n):
            for j in range(self.N >> stage):
                if self.kinds[stage, j][0] == "rate0":
                    value |= 1 << (map_offset(stage) + j)
        return value

    def class_map(self):
        value = 0
        for stage in range(1, min(FAST_STAGE_MAX, self.n - 1) + 1):
            for j in range(self.N >> stage):
                kind = self.kinds[stage, j][0]
                code = CLASS_CODES.get(kind, 0)
                value |= code << (2 * (map_offset(stage) + j))
        return value

    def set_image(self):
        words = [self.header()]
        words += split_words(self.frozen_map(), MAP_WORDS)

        # Marks in decoding order
        for w in range(WORD_CRC - WORD_MARKS):
            value = 0
            for i in range(8):
                k = 8 * w + i
                if k < self.K:
                    value |= self.marks[k] << (8 * i)
            words.append(value)

        words += split_words(self.crc_map(), MAP_WORDS)
        words += split_words(self.rate0_map(), MAP_WORDS)
        words += split_words(self.class_map(), SET_WORDS - WORD_CLASS)
        assert len(words) == SET_WORDS
        return words


def split_words(value, count):
    return [(value >> (64 * w)) & ((1 << 64) - 1) for w in range(count)]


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
                   frozen=frozen, info_positions=info, marks=interleaver(K, bcast), J=J)
