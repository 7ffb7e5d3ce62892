# Successive-cancellation list decoding

from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np

from .construction import FAST_KINDS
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


def node_transform(x):
    # u = x G along the last axis, G being its own inverse
    u = np.array(x, dtype=np.int8, copy=True)
    size = u.shape[-1]
    half = 1
    while half < size:
        view = u.reshape(u.shape[:-1] + (size // (2 * half), 2, half))
        view[..., 0, :] ^= view[..., 1, :]
        half *= 2
    return u


class Walker:
    """Depth-first walk shared by every flavour of the decoder.

    vector selects the numpy selection, ordering and CRC over blocks, or the
    per-block loops that spell the rules out. fast takes Rate-0, REP, Rate-1
    and SPC nodes whole; it defaults to the fixed-point setting, so the
    floating-point twin walks node by node.
    """

    def __init__(self, ch, codeset, list_log, mode, rnti_masks, rntis, fixed, vector,
                 trace=None, fast=None):
        self.codeset = codeset
        self.n = codeset.n
        self.L = 1 << list_log
        self.mode = mode
        self.bcast = mode == MODE_BCAST
        self.fixed = fixed
        self.vector = vector
        self.fast = fixed if fast is None else fast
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
        kind, crc = self.codeset.kind(stage, first)
        if stage == 0:
            return self.leaf(first, kind)
        if self.fast and kind in FAST_KINDS:
            return getattr(self, "node_" + kind)(stage, first, crc)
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

    def add_metric(self, metric, cost):
        total = metric + cost
        return np.minimum(total, PM_MAX) if self.fixed else total

    def emit(self, op, stage, first, info):
        if self.trace is not None:
            self.trace(op, stage, first, info, self.live.copy(), self.metric.copy())

    # Leaves
    def leaf(self, index, kind):
        alpha = self.alpha[0][..., 0]
        info = None
        if kind == "frozen":
            self.metric = self.add_metric(self.metric, self.penalty(alpha, 0))
            bit = np.zeros((self.B, self.L), np.int8)
        elif kind == "crc":
            info = self.next_info(1)
            bit = (alpha < 0).astype(np.int8)
            self.bits[..., self.codeset.marks[info]] = bit
            self.prune(self.check(info, bit, erase=alpha == 0))
        else:
            info = self.next_info(1)
            cost0 = self.add_metric(self.metric, self.penalty(alpha, 0))
            cost1 = self.add_metric(self.metric, self.penalty(alpha, 1))
            bit = self.split(cost0, cost1)
            self.bits[..., self.codeset.marks[info]] = bit
            self.check(info, bit)
        self.normalize()
        self.emit("LEAF_FROZEN" if kind == "frozen" else "LEAF_INFO", 0, index, info)
        return bit[..., None].astype(np.int8)

    def next_info(self, count):
        info = self.info_index
        self.info_index += count
        return info

    def split(self, cost0, cost1, state=()):
        """Select among both candidates of every live path; returns the bit taken."""
        select = self.select_vector if self.vector else self.select_loop
        parent, bit, live, metric = select(cost0, cost1)
        self.permute(parent)
        moved = [array[self.rows, parent] for array in state]
        self.metric = metric
        self.live = live
        return (bit, moved) if state else bit

    def prune(self, fail):
        self.live &= ~fail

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

    # Fast nodes
    def operands(self, stage):
        """Hard decisions, P0, P1, magnitudes and reliability order of every path."""
        alpha = self.alpha[stage]
        if self.vector:
            hard = (alpha < 0).astype(np.int8)
            magnitude = np.abs(alpha)
            p0 = np.minimum(np.where(hard == 1, magnitude, 0).sum(axis=-1), PM_MAX)
            p1 = np.minimum(np.where(hard == 0, magnitude, 0).sum(axis=-1), PM_MAX)
            order = np.argsort(magnitude, axis=-1, kind="stable")
            return hard, p0, p1, magnitude, order
        B, L, size = alpha.shape
        hard = np.zeros((B, L, size), np.int8)
        magnitude = np.zeros((B, L, size), np.int64)
        p0 = np.zeros((B, L), np.int64)
        p1 = np.zeros((B, L), np.int64)
        order = np.zeros((B, L, size), np.int64)
        for b in range(B):
            for slot in range(L):
                values = [int(v) for v in alpha[b, slot]]
                for i, value in enumerate(values):
                    hard[b, slot, i] = value < 0
                    magnitude[b, slot, i] = abs(value)
                p0[b, slot] = min(sum(-v for v in values if v < 0), PM_MAX)
                p1[b, slot] = min(sum(v for v in values if v >= 0), PM_MAX)
                order[b, slot] = sorted(range(size), key=lambda i: (abs(values[i]), i))
        return hard, p0, p1, magnitude, order

    def node_rate0(self, stage, first, crc):
        _, p0, _, _, _ = self.operands(stage)
        self.metric = self.add_metric(self.metric, p0)
        self.normalize()
        self.emit("RATE0", stage, first, None)
        return np.zeros((self.B, self.L, 1 << stage), np.int8)

    def node_rep(self, stage, first, crc):
        _, p0, p1, _, _ = self.operands(stage)
        info = self.next_info(1)
        if crc:
            bit = (p1 < p0).astype(np.int8)
            self.metric = self.add_metric(self.metric, np.minimum(p0, p1))
            self.bits[..., self.codeset.marks[info]] = bit
            self.prune(self.check(info, bit))
        else:
            bit = self.split(self.add_metric(self.metric, p0), self.add_metric(self.metric, p1))
            self.bits[..., self.codeset.marks[info]] = bit
            self.check(info, bit)
        self.normalize()
        self.emit("REP", stage, first, info)
        return np.repeat(bit[..., None], 1 << stage, axis=-1).astype(np.int8)

    def node_rate1(self, stage, first, crc):
        hard, _, _, magnitude, order = self.operands(stage)
        size = 1 << stage
        x = hard.copy()
        steps = 0 if crc else min(self.L - 1, size)
        for t in range(steps):
            position = order[..., t]
            cost = np.take_along_axis(magnitude, position[..., None], -1)[..., 0]
            take, (x, magnitude, order) = self.split(
                self.metric, self.add_metric(self.metric, cost), (x, magnitude, order))
            position = order[..., t]
            flip = np.take_along_axis(x, position[..., None], -1) ^ take[..., None]
            np.put_along_axis(x, position[..., None], flip, -1)
            self.normalize()
            self.emit("RATE1", stage, first, t)
        info = self.next_info(size)
        self.finish_node(x, info, range(size), check_crc=crc)
        self.emit("RATE1", stage, first, info)
        return x

    def node_spc(self, stage, first, crc):
        hard, _, _, magnitude, order = self.operands(stage)
        size = 1 << stage
        x = hard.copy()
        parity = np.bitwise_xor.reduce(hard, axis=-1)

        # Step 0 repairs the parity on the least reliable bit
        least = order[..., :1]
        least_mag = np.take_along_axis(magnitude, least, -1)[..., 0]
        self.metric = self.add_metric(self.metric, parity * least_mag)
        np.put_along_axis(x, least, np.take_along_axis(x, least, -1) ^ parity[..., None], -1)
        self.normalize()
        self.emit("SPC", stage, first, 0)

        for t in range(1, min(self.L, size)):
            least = order[..., :1]
            least_mag = np.take_along_axis(magnitude, least, -1)[..., 0]
            position = order[..., t : t + 1]
            step_mag = np.take_along_axis(magnitude, position, -1)[..., 0]
            same = (np.take_along_axis(x, least, -1) == np.take_along_axis(hard, least, -1))[..., 0]
            cost = np.where(same, step_mag + least_mag, step_mag - least_mag)
            take, (x, hard, magnitude, order) = self.split(
                self.metric, self.add_metric(self.metric, cost), (x, hard, magnitude, order))
            for column in (order[..., :1], order[..., t : t + 1]):
                np.put_along_axis(x, column, np.take_along_axis(x, column, -1) ^ take[..., None], -1)
            self.normalize()
            self.emit("SPC", stage, first, t)
        info = self.next_info(size - 1)
        self.finish_node(x, info, range(1, size), check_crc=False)
        self.emit("SPC", stage, first, info)
        return x

    def finish_node(self, x, info, leaves, check_crc):
        """Fold a node's information bits in leaf order, then prune and normalize."""
        u = node_transform(x)
        fail = np.zeros_like(self.live)
        for offset, leaf in enumerate(leaves):
            bit = u[..., leaf]
            self.bits[..., self.codeset.marks[info + offset]] = bit
            fail |= self.check(info + offset, bit, verdict=check_crc)
        self.prune(fail)
        self.normalize()

    # Path selection, written out per block
    def select_loop(self, cost0, cost1):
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
                candidates.append((cost0[b, slot], 2 * slot))
                candidates.append((cost1[b, slot], 2 * slot + 1))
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

    def check_loop(self, info, bit, erase, verdict):
        m = self.codeset.marks[info]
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
                if not verdict or (erase is not None and erase[b, slot]):
                    continue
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
    def select_vector(self, cost0, cost1):
        B, L = self.B, self.L
        rows = self.rows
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

    def check_vector(self, info, bit, erase, verdict):
        m = self.codeset.marks[info]
        a_prime = self.codeset.a_prime
        value = bit.astype(np.int64)
        if m < a_prime:
            self.syndrome ^= value * CRC_POW[CRC_LEN + a_prime - 1 - m]
            return np.zeros_like(self.live)
        j = m - a_prime
        q = CRC_LEN - 1 - j
        self.syndrome ^= value << q
        if not verdict:
            return np.zeros_like(self.live)
        checked = self.live if erase is None else self.live & ~erase
        s_bit = (self.syndrome >> q) & 1
        if j < CRC_UNMASKED or self.bcast:
            return checked & (s_bit == 1)
        ones, zeros = rnti_split(self.rntis, q)
        self.mask = np.where(checked, self.mask & np.where(s_bit == 1, ones, zeros), self.mask)
        return checked & (self.mask == 0)

    def check(self, info, bit, erase=None, verdict=True):
        """Fold one decided information bit into the CRC state; returns the failed paths."""
        if self.vector:
            return self.check_vector(info, bit, erase, verdict)
        return self.check_loop(info, bit, erase, verdict)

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


def _check_mode(mode, codeset):
    if (mode == MODE_BCAST) != codeset.bcast:
        raise ValueError("broadcast mode and code set disagree")
    _check_order(codeset)


def scl_decode(ch, codeset, list_log, mode, rnti_mask, rntis, trace=None, fast=True):
    """Bit-exact decode of one block of rate-recovered LLRs (codeword order)."""
    _check_mode(mode, codeset)
    walker = Walker(np.asarray(ch)[None, :], codeset, list_log, mode, [rnti_mask], rntis,
                    fixed=True, vector=False, trace=trace, fast=fast)
    found, rnti_index, metric, bits, slot, path_metric = walker.run()
    return Result(found=bool(found[0]), rnti_index=int(rnti_index[0]), metric=int(metric[0]),
                  bits=[int(b) for b in bits[0]], cycles=codeset.cycles(list_log),
                  slot=int(slot[0]), path_metric=int(path_metric[0]) if found[0] else 0,
                  norm_count=int(walker.norm_count[0]),
                  live=[bool(v) for v in walker.live[0]])


def scl_decode_batch(ch, codeset, list_log, mode, rnti_masks, rntis, fixed=True):
    """Vectorized decode of blocks along axis 0, fixed point or floating point."""
    _check_mode(mode, codeset)
    ch = np.asarray(ch)
    if np.ndim(rnti_masks) == 0:
        rnti_masks = np.full(ch.shape[0], rnti_masks)
    walker = Walker(ch, codeset, list_log, mode, rnti_masks, rntis, fixed=fixed, vector=True)
    found, rnti_index, metric, bits, _, _ = walker.run()
    return BatchResult(found=found, rnti_index=rnti_index, metric=metric, bits=bits,
                       cycles=codeset.cycles(list_log))


def scl_decode_float(ch, codeset, list_log, mode, rnti_masks, rntis):
    return scl_decode_batch(ch, codeset, list_log, mode, rnti_masks, rntis, fixed=False)
