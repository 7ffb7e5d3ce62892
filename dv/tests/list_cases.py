# List decoder cases

import random
from dataclasses import dataclass

import numpy as np

from scl_probe import probe_decode
from tkmodel.construction import construct
from tkmodel.encoder import build_dci, message_own, polar_transform
from tkmodel.rrec import rate_recover
from tkmodel.scl import PM_MAX

LLR_SAT = 31
ACC_MAX = 127
MODE_BLIND = 0
RNTIS = [0x1234, 0xFFFF, 0x0001, 0xBEEF, 0x8000, 0x00FF, 0x5A5A, 0xC3C3]
RNTI_INDEX = 2


def message_length(size):
    return max(size, 12) + 24


def two_codewords(seed, size, e, weights, rnti):
    """E LLRs of two blocks for one RNTI whose payloads differ in one or two bits.

    Each block is weighted and the sum saturated at the lane limit, so the
    decoder sees both codewords where they agree and the heavier one where
    they differ.
    """
    rng = random.Random(seed)
    first = [rng.getrandbits(1) for _ in range(size)]
    second = list(first)
    for i in rng.sample(range(size), rng.randint(1, 2)):
        second[i] ^= 1
    _, bits_first = build_dci(first, rnti, e)
    _, bits_second = build_dci(second, rnti, e)
    llrs = weights[0] * (1 - 2 * bits_first) + weights[1] * (1 - 2 * bits_second)
    return first, second, np.clip(llrs, -LLR_SAT, LLR_SAT)


@dataclass
class WinnerCase:
    """Two blocks that both pass every CRC check to the end of the walk."""
    label: str
    list_log: int
    equal: bool
    seed: int
    size: int
    e: int
    weights: tuple

    def llrs(self):
        return two_codewords(self.seed, self.size, self.e, self.weights, RNTIS[RNTI_INDEX])

    def check(self):
        """Decode with the probe and check that the case is reached; return a summary."""
        first, second, llrs = self.llrs()
        code = construct(message_length(self.size), self.e)
        outcome, probe = probe_decode(rate_recover(llrs, code), code, self.list_log,
                                      MODE_BLIND, 0xFF, RNTIS)
        live = [slot for slot, on in enumerate(probe.live) if on]
        metrics = [probe.metric[slot] for slot in live]
        where = f"{self.label}: live slots {live}, metrics {metrics}, winner slot {outcome['slot']}"
        assert outcome["found"] and len(live) >= 2, f"{where}, fewer than two survivors"
        assert outcome["slot"] != max(live), f"{where}, winner on the highest live slot"
        ties = metrics.count(min(metrics)) > 1
        assert ties == self.equal, f"{where}, tie on the smallest metric is {ties}"
        assert outcome["slot"] == live[metrics.index(min(metrics))], f"{where}, wrong winner"
        payload = outcome["bits"][:self.size]
        assert payload in (first, second), f"{where}, winner is neither block"
        return where + f", block {1 if payload == first else 2} wins"


WINNER_CASES = [
    WinnerCase("winner L=8 different metrics", 3, False, 21, 20, 216, (14, 15)),
    WinnerCase("winner L=8 equal metrics", 3, True, 2, 40, 216, (17, 17)),
    WinnerCase("winner L=4 different metrics", 2, False, 155, 12, 108, (17, 20)),
    WinnerCase("winner L=4 equal metrics", 2, True, 1, 20, 216, (16, 16)),
]


def burst_channel(seed, size, e):
    """Rate-recovered LLRs of a block at full scale with one to three bursts against it.

    Most of a burst's LLRs are turned against the codeword at one magnitude, so
    the paths that follow the burst run up to the metric limit while others
    stay low and hold off the normalization.
    """
    rng = random.Random(seed)
    code = construct(message_length(size), e)
    payload = [rng.getrandbits(1) for _ in range(size)]
    message = np.asarray(message_own(payload, RNTIS[RNTI_INDEX]))
    u = np.zeros(code.N, dtype=np.int64)
    u[code.info_positions] = message[code.marks]
    channel = ACC_MAX * (1 - 2 * polar_transform(u))
    for _ in range(rng.randint(1, 3)):
        length = rng.choice([4, 8, 16, 32, 64])
        start = rng.randrange(0, code.N - length + 1)
        magnitude = rng.randint(20, 127)
        for i in range(start, start + length):
            if rng.random() < 0.7:
                channel[i] = -np.sign(channel[i]) * magnitude
    return code, payload, channel


@dataclass
class SaturatedCase:
    """A selection in which two candidates tie at the metric limit across the cut."""
    label: str
    kind: str
    list_log: int
    seed: int
    size: int
    e: int

    def channel(self):
        return burst_channel(self.seed, self.size, self.e)

    def check(self):
        """Decode with the probe and check that the tie is reached; return a summary."""
        code, _, channel = self.channel()
        outcome, probe = probe_decode(channel, code, self.list_log, MODE_BLIND, 0xFF, RNTIS)
        ties = [s for s in probe.selections if s.differs and s.kind == self.kind]
        assert ties, f"{self.label}: no saturated tie at a {self.kind}"
        tie = ties[0]
        kept, dropped = tie.pair()
        index, parent, cost, total, raw = kept
        assert total == dropped[3] == PM_MAX and raw > PM_MAX and index < dropped[0], (
            f"{self.label}: candidates {kept} and {dropped} are not a saturated tie")
        assert index in tie.kept and dropped[0] not in tie.kept

        # Pick on the unsaturated sums at these selections to see if the record moves
        other_outcome, _ = probe_decode(channel, code, self.list_log, MODE_BLIND, 0xFF, RNTIS,
                                        raw_compare=[self.kind])
        same = visible(outcome) == visible(other_outcome)
        return (f"{self.label}: {self.kind} at stage {tie.stage} leaf {tie.first} step "
                f"{tie.step}, candidate {index} ({parent} + {cost}) ties with candidate "
                f"{dropped[0]} ({dropped[1]} + {dropped[2]}) at {PM_MAX} and survives, "
                f"{len(ties)} such selections, found={int(outcome['found'])} "
                f"metric={outcome['metric']}, an unsaturated compare gives "
                f"{'the same record' if same else 'another record'}")


def visible(outcome):
    if not outcome["found"]:
        return (False,)
    return (True, outcome["rnti_index"], outcome["metric"], tuple(outcome["bits"]))


SATURATED_CASES = [
    SaturatedCase("saturated REP L=4", "REP", 2, 395452012, 94, 512),
    SaturatedCase("saturated REP L=8", "REP", 3, 1914825365, 86, 512),
    SaturatedCase("saturated Rate-1 L=4", "Rate-1 step", 2, 982526257, 94, 512),
    SaturatedCase("saturated Rate-1 L=8", "Rate-1 step", 3, 1248084892, 82, 512),
    SaturatedCase("saturated Rate-1 L=8 not found", "Rate-1 step", 3, 1363005862, 82, 388),
    SaturatedCase("saturated SPC L=4", "SPC step", 2, 2529745433, 100, 864),
    SaturatedCase("saturated SPC L=8", "SPC step", 3, 2529745433, 100, 864),
]
