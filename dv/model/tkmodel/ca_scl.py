# CRC-aided list decoding in floating point

from dataclasses import dataclass

import numpy as np

from .tables import CRC_LEN, CRC_ONES, CRC_POW

UNMASKED_BITS = 8


@dataclass
class CaResult:
    found: np.ndarray
    rnti_index: np.ndarray
    metric: np.ndarray
    bits: np.ndarray


def crc_columns(codeset):
    """Syndrome contribution of each message bit set to 1."""
    a_prime = codeset.a_prime
    columns = [CRC_POW[CRC_LEN + a_prime - 1 - m] for m in range(a_prime)]
    columns += [1 << (CRC_LEN - 1 - j) for j in range(CRC_LEN)]
    return np.array(columns, np.int64)


def syndromes(bits, codeset):
    """Syndrome of every message in bits (..., K); 0 or the RNTI when the CRC holds."""
    start = 0 if codeset.bcast else CRC_ONES[codeset.a_prime]
    terms = np.where(bits.astype(bool), crc_columns(codeset), 0)
    return np.bitwise_xor.reduce(terms, axis=-1) ^ start


class ListDecoder:
    """Plain SCL over blocks along axis 0; every information bit splits the paths."""

    def __init__(self, ch, codeset, list_log):
        ch = np.asarray(ch, np.float64)
        self.codeset = codeset
        self.n = codeset.n
        self.L = 1 << list_log
        self.B = ch.shape[0]
        B, L = self.B, self.L
        self.root = np.broadcast_to(ch[:, None, :], (B, L, codeset.N))
        self.alpha = [np.zeros((B, L, 1 << s)) for s in range(self.n)]
        self.beta_left = [None] + [np.zeros((B, L, 1 << (s - 1)), np.int8)
                                   for s in range(1, self.n + 1)]
        self.metric = np.full((B, L), np.inf)
        self.metric[:, 0] = 0.0
        self.bits = np.zeros((B, L, codeset.K), np.int8)
        self.rows = np.arange(B)[:, None]
        self.info_index = 0

    def node_alpha(self, stage):
        return self.root if stage == self.n else self.alpha[stage]

    def walk(self, stage, first):
        if stage == 0:
            return self.leaf(first)
        half = 1 << (stage - 1)

        # Left child, min-sum
        parent = self.node_alpha(stage)
        a, b = parent[..., :half], parent[..., half:]
        self.alpha[stage - 1][:] = np.copysign(np.minimum(np.abs(a), np.abs(b)), a * b)
        self.beta_left[stage][:] = self.walk(stage - 1, first)

        # Right child
        parent = self.node_alpha(stage)
        a, b = parent[..., :half], parent[..., half:]
        self.alpha[stage - 1][:] = b + np.where(self.beta_left[stage] == 1, -a, a)
        right = self.walk(stage - 1, first + half)

        # Combine
        return np.concatenate([self.beta_left[stage] ^ right, right], axis=-1)

    def leaf(self, index):
        alpha = self.alpha[0][..., 0]
        B, L = self.B, self.L
        if self.codeset.frozen[index]:
            self.metric = self.metric + np.where(alpha < 0, -alpha, 0.0)
            return np.zeros((B, L, 1), np.int8)

        # Split every path, keep the best L
        cost0 = self.metric + np.where(alpha < 0, -alpha, 0.0)
        cost1 = self.metric + np.where(alpha >= 0, alpha, 0.0)
        cost = np.stack([cost0, cost1], axis=-1).reshape(B, 2 * L)
        order = np.argsort(cost, axis=1, kind="stable")[:, :L]
        parent = order // 2
        bit = (order % 2).astype(np.int8)
        self.metric = cost[self.rows, order]
        self.permute(parent)
        self.bits[..., self.codeset.marks[self.info_index]] = bit
        self.info_index += 1
        return bit[..., None]

    def permute(self, parent):
        rows = self.rows
        for s in range(self.n):
            self.alpha[s] = self.alpha[s][rows, parent]
        for s in range(1, self.n + 1):
            self.beta_left[s] = self.beta_left[s][rows, parent]
        self.bits = self.bits[rows, parent]

    def run(self):
        self.walk(self.n, 0)
        assert self.info_index == self.codeset.K
        return self.metric, self.bits


def ca_scl_decode(ch, codeset, list_log, rnti_masks, rntis):
    """Decode rate-recovered LLRs (blocks, N) and pick the best path that passes the CRC.

    rnti_masks gives each block's enabled RNTIs (ignored for broadcast sets). The
    winner is the live path of smallest metric whose syndrome is 0 (broadcast) or
    an enabled RNTI in its last 16 bits with its first 8 bits clear.
    """
    ch = np.asarray(ch)
    B = ch.shape[0]
    metric, bits = ListDecoder(ch, codeset, list_log).run()
    syndrome = syndromes(bits, codeset)
    live = np.isfinite(metric)

    # Lowest enabled RNTI that the syndrome matches
    rntis = [int(r) & 0xFFFF for r in rntis]
    masks = np.broadcast_to(np.asarray(rnti_masks, np.int64), (B,))[:, None]
    match = np.full(syndrome.shape, -1, np.int64)
    if codeset.bcast:
        match[syndrome == 0] = 0
    else:
        for r in reversed(range(len(rntis))):
            hit = (syndrome == rntis[r]) & (masks >> r & 1 == 1)
            match[hit] = r
    passing = live & (match >= 0)

    key = np.where(passing, metric, np.inf)
    slot = np.argmin(key, axis=1)
    rows = np.arange(B)
    found = passing.any(axis=1)
    return CaResult(found=found,
                    rnti_index=np.where(found, match[rows, slot], 0),
                    metric=np.where(found, metric[rows, slot], 0.0),
                    bits=np.where(found[:, None], bits[rows, slot], 0).astype(np.int64))
