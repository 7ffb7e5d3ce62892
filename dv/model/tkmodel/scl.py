# Successive-cancellation list decoding

from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np

from .tables import CRC_LEN, CRC_ONES, CRC_POW

LLR_MAX = 127
PM_MAX = 4095
PM_HALF = 2048
REL_MAX = 65535
CRC_UNMASKED = 8
MODE_BLIND, MODE_KNOWN, MODE_BCAST = 0, 1, 2
DEAD_INT = 1 << 30


@dataclass
class Result:
    found: bool
    rnti_index: int
    metric: int
    bits: list
    cycles: int
    slot: int = 0
    path_metric: int = 0
    norm_count: int = 0
    live: list = field(default_factory=list)


@dataclass
class BatchResult:
    found: np.ndarray
    rnti_index: np.ndarray
    metric: np.ndarray
    bits: np.ndarray
    cycles: int


def crc_column(codeset, m):
    return CRC_POW[CRC_LEN + codeset.a_prime - 1 - m]


@lru_cache(maxsize=None)
def _order_violations(K, a_prime, marks):
    position = {m: k for k, m in enumerate(marks)}
    bad = []
    for j in range(CRC_LEN):
        q = CRC_LEN - 1 - j
        for m in range(a_prime):
            if CRC_POW[CRC_LEN + a_prime - 1 - m] >> q & 1 and position[m] > position[a_prime + j]:
                bad.append((j, m))
    return tuple(bad)


def crc_order_violations(codeset):
    """(CRC bit, payload bit) pairs where the CRC bit is decided first."""
    return list(_order_violations(codeset.K, codeset.a_prime, tuple(codeset.marks)))


def rnti_split(rntis, q):
    # RNTIs with bit q set, and with it clear
    ones = 0
    for r, value in enumerate(rntis):
        if value >> q & 1:
            ones |= 1 << r
    zeros = ((1 << len(rntis)) - 1) & ~ones
    return ones, zeros


def lowest_bit(value):
    return (value & -value).bit_length() - 1


class Walker:
    """Depth-first walk shared by every flavour of the decoder."""

    def __init__(self, ch, codeset, list_log, mode, rnti_masks, rntis, fixed, vector, trace=None):
        self.codeset = codeset
        self.n = codeset.n
        self.L = 1 << list_log
        self.mode = mode
        self.bcast = mode == MODE_BCAST
        self.fixed = fixed
        self.vector = vector
        self.trace = trace
        self.rntis = [int(r) & 0xFFFF for r in rntis] + [0] * (8 - len(rntis))
        ch = np.asarray(ch)
        self.B = ch.shape[0]
        dtype = np.int64 if fixed else np.float64
        self.dtype = dtype
        B, L, K = self.B, self.L, codeset.K

        self.root = ch.astype(dtype)[:, None, :]
        self.alpha = [np.zeros((B, L, 1 << s), dtype) for s in range(self.n)]
        self.beta_left = [None] + [np.zeros((B, L, 1 << (s - 1)), np.int8)
                                   for s in range(1, self.n + 1)]
        self.metric = np.zeros((B, L), dtype)
        self.live = np.zeros((B, L), bool)
        self.live[:, 0] = True
        self.bits = np.zeros((B, L, K), np.int8)
        start = 0 if self.bcast else CRC_ONES[codeset.a_prime]
        self.syndrome = np.full((B, L), start, np.int64)
        self.mask = np.zeros((B, L), np.int64)
        self.mask[:] = np.asarray(rnti_masks, np.int64).reshape(B, 1) & 0xFF
        self.norm_count = np.zeros(B, np.int64)
        self.info_index = 0
        self.frozen = codeset.frozen
        self.marks = codeset.marks
        self.rows = np.arange(B)[:, None]

    # Node kernels
    def f(self, a, b):
        magnitude = np.minimum(np.abs(a), np.abs(b))
        return np.where((a < 0) ^ (b < 0), -magnitude, magnitude)

    def g(self, a, b, beta):
        value = np.where(beta == 1, b - a, b + a)
        if self.fixed:
            value = np.clip(value, -LLR_MAX, LLR_MAX)
        return value

    def node_alpha(self, stage):
        return self.root if stage == self.n else self.alpha[stage]

    def walk(self, stage, first):
        if stage == 0:
            return self.leaf(first)
        half = 1 << (stage - 1)
        parent = self.node_alpha(stage)

        # Left child
        self.alpha[stage - 1][:] = self.f(parent[..., :half], parent[..., half:])
        self.beta_left[stage][:] = self.walk(stage - 1, first)

        # Right child
        parent = self.node_alpha(stage)
        self.alpha[stage - 1][:] = self.g(parent[..., :half], parent[..., half:],
                                          self.beta_left[stage])
        right = self.walk(stage - 1, first + half)

        # Combine
        return np.concatenate([self.beta_left[stage] ^ right, right], axis=-1)

    def penalty(self, alpha, bit):
        disagree = (alpha >= 0) if bit else (alpha < 0)
        return np.where(disagree, np.abs(alpha), 0).astype(self.dtype)

    def add_metric(self, metric, penalty):
        total = metric + penalty
        return np.minimum(total, PM_MAX) if self.fixed else total

    def leaf(self, index):
        alpha = self.alpha[0][..., 0]
        if self.frozen[index]:
            self.metric = self.add_metric(self.metric, self.penalty(alpha, 0))
            bit = np.zeros((self.B, self.L), np.int8)
            info = None
        else:
            info = self.info_index
            self.info_index += 1
            if self.vector:
                parent, bit, live, metric = self.select_vector(alpha)
            else:
                parent, bit, live, metric = self.select_loop(alpha)
            self.permute(parent)
            self.metric = metric
            self.live = live
            self.bits[..., self.marks[info]] = bit
            fail = self.crc_vector(info, bit) if self.vector else self.crc_loop(info, bit)
            self.live &= ~fail
        self.normalize()
        if self.trace is not None:
            self.trace(index, info, self.live.copy(), self.metric.copy(), bit.copy())
        return bit[..., None].astype(np.int8)

    def normalize(self):
        if not self.fixed:
            return
        any_live = self.live.any(axis=1)
        high = np.where(self.live, self.metric >= PM_HALF, True).all(axis=1)
        shift = any_live & high
        self.metric = np.where(shift[:, None] & self.live, self.metric - PM_HALF, self.metric)
        self.norm_count += shift

    def permute(self, parent):
        rows = self.rows
        for s in range(self.n):
            self.alpha[s] = self.alpha[s][rows, parent]
        for s in range(1, self.n + 1):
            self.beta_left[s] = self.beta_left[s][rows, parent]
        self.bits = self.bits[rows, parent]
        self.syndrome = self.syndrome[rows, parent]
        self.mask = self.mask[rows, parent]

    # Path selection, written out per block
    def select_loop(self, alpha):
        B, L = self.B, self.L
        parent = np.zeros((B, L), np.int64)
        bits = np.zeros((B, L), np.int8)
        live = np.zeros((B, L), bool)
        metric = self.metric.copy()
        for b in range(B):
            candidates = []
            for slot in range(L):
                if not self.live[b, slot]:
                    continue
                for bit in (0, 1):
                    cost = self.add_metric(self.metric[b, slot],
                                           self.penalty(alpha[b, slot], bit))
                    candidates.append((cost, 2 * slot + bit))
            if len(candidates) > L:
                candidates = sorted(candidates)[:L]
            surviving = {index: cost for cost, index in candidates}

            # Slots whose parent keeps a candidate
            free = []
            second = []
            for slot in range(L):
                kept = [bit for bit in (0, 1) if 2 * slot + bit in surviving]
                if kept:
                    parent[b, slot] = slot
                    bits[b, slot] = kept[0]
                    metric[b, slot] = surviving[2 * slot + kept[0]]
                    live[b, slot] = True
                    if len(kept) == 2:
                        second.append(slot)
                else:
                    free.append(slot)

            # Second survivors into free slots
            for slot, source in zip(free, second):
                parent[b, slot] = source
                bits[b, slot] = 1
                metric[b, slot] = surviving[2 * source + 1]
                live[b, slot] = True
            for slot in free[len(second):]:
                parent[b, slot] = slot
        return parent, bits, live, metric

    def crc_loop(self, info, bit):
        m = self.marks[info]
        a_prime = self.codeset.a_prime
        fail = np.zeros((self.B, self.L), bool)
        for b in range(self.B):
            for slot in range(self.L):
                if not self.live[b, slot]:
                    continue
                value = int(bit[b, slot])
                if m < a_prime:
                    if value:
                        self.syndrome[b, slot] ^= CRC_POW[CRC_LEN + a_prime - 1 - m]
                    continue
                j = m - a_prime
                q = CRC_LEN - 1 - j
                self.syndrome[b, slot] ^= value << q
                s_bit = int(self.syndrome[b, slot]) >> q & 1
                if j < CRC_UNMASKED or self.bcast:
                    fail[b, slot] = s_bit == 1
                    continue
                keep = 0
                for r in range(8):
                    if self.rntis[r] >> q & 1 == s_bit:
                        keep |= 1 << r
                self.mask[b, slot] &= keep
                fail[b, slot] = self.mask[b, slot] == 0
        return fail

    # Path selection, vectorized over blocks
    def select_vector(self, alpha):
        B, L = self.B, self.L
        rows = self.rows
        cost0 = self.add_metric(self.metric, self.penalty(alpha, 0))
        cost1 = self.add_metric(self.metric, self.penalty(alpha, 1))
        cost = np.stack([cost0, cost1], axis=-1).reshape(B, 2 * L)
        alive = np.repeat(self.live, 2, axis=1)
        dead = DEAD_INT if self.fixed else np.inf
        key = np.where(alive, cost, dead)
        order = np.argsort(key, axis=1, kind="stable")
        rank = np.empty_like(order)
        rank[rows, order] = np.arange(2 * L)[None, :]
        surviving = alive & (rank < L)
        keep0 = surviving[:, 0::2]
        keep1 = surviving[:, 1::2]
        kept = keep0 | keep1
        both = keep0 & keep1

        slots = np.broadcast_to(np.arange(L), (B, L))
        parent = slots.copy()
        bits = np.where(keep0, 0, 1).astype(np.int8)
        metric = np.where(keep0, cost0, cost1)
        live = kept.copy()

        # Pair free slots with second survivors, both ascending
        free_order = np.argsort(kept, axis=1, kind="stable")
        second_order = np.argsort(~both, axis=1, kind="stable")
        pairs = both.sum(axis=1)
        for r in range(L):
            use = r < pairs
            if not use.any():
                break
            block = np.nonzero(use)[0]
            slot = free_order[block, r]
            source = second_order[block, r]
            parent[block, slot] = source
            bits[block, slot] = 1
            metric[block, slot] = cost1[block, source]
            live[block, slot] = True
        return parent, bits, live, metric

    def crc_vector(self, info, bit):
        m = self.marks[info]
        a_prime = self.codeset.a_prime
        value = bit.astype(np.int64)
        if m < a_prime:
            self.syndrome ^= value * CRC_POW[CRC_LEN + a_prime - 1 - m]
            return np.zeros_like(self.live)
        j = m - a_prime
        q = CRC_LEN - 1 - j
        self.syndrome ^= value << q
        s_bit = (self.syndrome >> q) & 1
        if j < CRC_UNMASKED or self.bcast:
            return self.live & (s_bit == 1)
        ones, zeros = rnti_split(self.rntis, q)
        self.mask &= np.where(s_bit == 1, ones, zeros)
        return self.live & (self.mask == 0)

    def run(self):
        self.walk(self.n, 0)
        assert self.info_index == self.codeset.K
        dead = DEAD_INT if self.fixed else np.inf
        key = np.where(self.live, self.metric, dead)
        slot = np.argmin(key, axis=1)
        found = self.live.any(axis=1)
        rows = np.arange(self.B)
        path_metric = self.metric[rows, slot]
        if self.fixed:
            reliability = np.minimum(path_metric + PM_HALF * self.norm_count, REL_MAX)
            reliability = np.where(found, reliability, 0).astype(np.int64)
        else:
            reliability = np.where(found, path_metric, 0.0)
        mask = self.mask[rows, slot]
        rnti_index = np.where(found & ~np.bool_(self.bcast), (mask & -mask), 0)
        rnti_index = np.array([int(v).bit_length() - 1 if v else 0 for v in rnti_index])
        bits = np.where(found[:, None], self.bits[rows, slot], 0).astype(np.int64)
        return found, rnti_index, reliability, bits, slot, path_metric


def _check_order(codeset):
    bad = crc_order_violations(codeset)
    assert not bad, f"K={codeset.K}: CRC bits decided before payload bits {bad[:4]}"


def scl_decode(ch, codeset, list_log, mode, rnti_mask, rntis, trace=None):
    """Bit-exact decode of one block of rate-recovered LLRs (codeword order)."""
    if (mode == MODE_BCAST) != codeset.bcast:
        raise ValueError("broadcast mode and code set disagree")
    _check_order(codeset)
    walker = Walker(np.asarray(ch)[None, :], codeset, list_log, mode, [rnti_mask], rntis,
                    fixed=True, vector=False, trace=trace)
    found, rnti_index, metric, bits, slot, path_metric = walker.run()
    return Result(found=bool(found[0]), rnti_index=int(rnti_index[0]), metric=int(metric[0]),
                  bits=[int(b) for b in bits[0]], cycles=codeset.predicted, slot=int(slot[0]),
                  path_metric=int(path_metric[0]) if found[0] else 0,
                  norm_count=int(walker.norm_count[0]),
                  live=[bool(v) for v in walker.live[0]])


def scl_decode_batch(ch, codeset, list_log, mode, rnti_masks, rntis, fixed=True):
    """Vectorized decode of blocks along axis 0, fixed point or floating point."""
    if (mode == MODE_BCAST) != codeset.bcast:
        raise ValueError("broadcast mode and code set disagree")
    _check_order(codeset)
    ch = np.asarray(ch)
    if np.ndim(rnti_masks) == 0:
        rnti_masks = np.full(ch.shape[0], rnti_masks)
    walker = Walker(ch, codeset, list_log, mode, rnti_masks, rntis, fixed=fixed, vector=True)
    found, rnti_index, metric, bits, _, _ = walker.run()
    return BatchResult(found=found, rnti_index=rnti_index, metric=metric, bits=bits,
                       cycles=codeset.predicted)


def scl_decode_float(ch, codeset, list_log, mode, rnti_masks, rntis):
    return scl_decode_batch(ch, codeset, list_log, mode, rnti_masks, rntis, fixed=False)
