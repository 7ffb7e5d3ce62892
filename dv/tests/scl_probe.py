# List decoder probe

from dataclasses import dataclass, field

import numpy as np

from tkmodel.scl import PM_MAX, Walker, _check_mode

KINDS = {"leaf": "payload leaf", "rep": "REP", "rate1": "Rate-1 step", "spc": "SPC step"}


@dataclass
class Selection:
    """One selection among more than L candidates.

    Each candidate is (index, parent metric, cost, saturated sum, unsaturated sum).
    """
    kind: str
    stage: int
    first: int
    step: int
    candidates: list
    kept: list
    kept_raw: list

    @property
    def differs(self):
        return self.kept != self.kept_raw

    def pair(self):
        """A candidate kept on a saturated tie that an unsaturated compare would drop,
        and the one that it would keep instead."""
        gained = sorted(set(self.kept) - set(self.kept_raw))
        lost = sorted(set(self.kept_raw) - set(self.kept))
        return self.candidates_by_index(gained[0]), self.candidates_by_index(lost[0])

    def candidates_by_index(self, index):
        return next(c for c in self.candidates if c[0] == index)


@dataclass
class Probe:
    selections: list = field(default_factory=list)
    live: list = field(default_factory=list)
    metric: list = field(default_factory=list)

    def saturated_ties(self):
        return [s for s in self.selections if s.differs]

    def kinds_reached(self):
        return sorted({s.kind for s in self.saturated_ties()})


class ProbeWalker(Walker):
    """The model's walker, logging every selection with the unsaturated candidate sums.

    At the node kinds named in raw_compare the survivors are picked on the
    unsaturated sums instead, which is the rule that the saturated compare
    must differ from.
    """

    def __init__(self, *args, raw_compare=(), **kwargs):
        super().__init__(*args, **kwargs)
        self.raw_compare = set(raw_compare)
        self.probe = Probe()
        self.sums = {}
        self.where = None
        self.step = 0

    # Keep each saturated sum's unsaturated value by the array's identity
    def add_metric(self, metric, cost):
        total = metric + cost
        result = np.minimum(total, PM_MAX)
        self.sums[id(result)] = (result, total, cost)
        return result

    def raw_of(self, cost):
        if cost is self.metric:
            return cost, np.zeros_like(cost)
        _, total, added = self.sums[id(cost)]
        return total, added

    # Name the node of every selection
    def leaf(self, index, kind):
        self.where, self.step = ("leaf", 0, index), 0
        return super().leaf(index, kind)

    def node_rep(self, stage, first, crc):
        self.where, self.step = ("rep", stage, first), 0
        return super().node_rep(stage, first, crc)

    def node_rate1(self, stage, first, crc):
        self.where, self.step = ("rate1", stage, first), 0
        return super().node_rate1(stage, first, crc)

    def node_spc(self, stage, first, crc):
        self.where, self.step = ("spc", stage, first), 1
        return super().node_spc(stage, first, crc)

    def split(self, cost0, cost1, state=()):
        raw0, added0 = self.raw_of(cost0)
        raw1, added1 = self.raw_of(cost1)
        self.sums.clear()
        self.raw_keys = (raw0, raw1)
        self.record(cost0, cost1, raw0, raw1, added0, added1)
        result = super().split(cost0, cost1, state)
        self.step += 1
        return result

    def record(self, cost0, cost1, raw0, raw1, added0, added1):
        candidates = []
        for slot in range(self.L):
            if self.live[0, slot]:
                for bit, cost, raw, added in ((0, cost0, raw0, added0), (1, cost1, raw1, added1)):
                    candidates.append((2 * slot + bit, int(self.metric[0, slot]),
                                       int(added[0, slot]), int(cost[0, slot]),
                                       int(raw[0, slot])))
        if len(candidates) <= self.L:
            return
        kept = sorted(c[0] for c in sorted(candidates, key=lambda c: (c[3], c[0]))[:self.L])
        kept_raw = sorted(c[0] for c in sorted(candidates, key=lambda c: (c[4], c[0]))[:self.L])
        kind, stage, first = self.where
        self.probe.selections.append(Selection(KINDS[kind], stage, first, self.step,
                                               candidates, kept, kept_raw))

    def select_loop(self, cost0, cost1):
        if KINDS[self.where[0]] not in self.raw_compare:
            return super().select_loop(cost0, cost1)

        # Order on the unsaturated sums, keep the saturated ones as metrics
        raw0, raw1 = self.raw_keys
        order = np.stack([raw0, raw1], axis=-1).reshape(self.B, 2 * self.L)
        rank = np.zeros_like(order)
        for b in range(self.B):
            live = [i for i in range(2 * self.L) if self.live[b, i // 2]]
            for position, index in enumerate(sorted(live, key=lambda i: (order[b, i], i))):
                rank[b, index] = position
        spread = 1 << 20
        key0 = np.where(self.live, rank[:, 0::2] * spread, 0)
        key1 = np.where(self.live, rank[:, 1::2] * spread, 0)
        parent, bits, live, _ = super().select_loop(key0, key1)
        metric = np.where(bits == 1, cost1[self.rows, parent], cost0[self.rows, parent])
        metric = np.where(live, metric, self.metric)
        return parent, bits, live, metric

    def run(self):
        outcome = super().run()
        self.probe.live = [bool(v) for v in self.live[0]]
        self.probe.metric = [int(v) for v in self.metric[0]]
        return outcome


def probe_decode(ch, codeset, list_log, mode, rnti_mask, rntis, raw_compare=()):
    """Decode one block as scl_decode does; return its outcome and the probe."""
    _check_mode(mode, codeset)
    walker = ProbeWalker(np.asarray(ch)[None, :], codeset, list_log, mode, [rnti_mask], rntis,
                         fixed=True, vector=False, raw_compare=raw_compare)
    found, rnti_index, metric, bits, slot, path_metric = walker.run()
    outcome = dict(found=bool(found[0]), rnti_index=int(rnti_index[0]), metric=int(metric[0]),
                   bits=[int(b) for b in bits[0]], slot=int(slot[0]),
                   path_metric=int(path_metric[0]), norm_count=int(walker.norm_count[0]))
    return outcome, walker.probe
