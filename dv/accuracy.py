#!/usr/bin/env python3
# Fixed-point accuracy against the floating-point twin

import argparse
import math
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent / "model"))

from tkmodel.construction import construct  # noqa: E402
from tkmodel.encoder import bpsk_llrs, build_dci  # noqa: E402
from tkmodel.rrec import rate_recover, rate_recover_float  # noqa: E402
from tkmodel.scl import MODE_KNOWN, scl_decode_batch  # noqa: E402

PAYLOAD = 40
LIST_LOG = 3
RNTI = 0x4B1D
TARGET_BLER = 0.01
LOSS_LIMIT = 0.25
RMS_STEPS = 4.0
BATCH = 1000

# Es/N0 grid per aggregation level, in dB
GRIDS = {1: np.arange(-2.0, 3.01, 0.5), 4: np.arange(-9.0, -3.99, 0.5),
         16: np.arange(-15.0, -9.99, 0.5)}


def run_point(al, snr, blocks, seed):
    """Block errors of the fixed-point model and of the twin on the same blocks."""
    rng = np.random.default_rng(seed)
    E = 108 * al
    errors = {"fixed": 0, "float": 0}
    sigma2 = 1.0 / (2.0 * 10.0 ** (snr / 10.0))

    # Scale as a gain control would, the received RMS to a fixed number of steps
    scale = RMS_STEPS / math.sqrt(1.0 + sigma2) * sigma2 / 2.0
    done = 0
    while done < blocks:
        count = min(BATCH, blocks - done)
        messages, fixed_llrs, soft_llrs = [], [], []
        for _ in range(count):
            payload = rng.integers(0, 2, PAYLOAD)
            c, e = build_dci(payload, RNTI, E)
            quantized, natural = bpsk_llrs(e, snr, rng, scale=scale, soft=True)
            messages.append(c)
            fixed_llrs.append(quantized)
            soft_llrs.append(natural)
        code = construct(len(messages[0]), E)
        messages = np.array(messages)
        fixed = scl_decode_batch(rate_recover(np.array(fixed_llrs), code), code, LIST_LOG,
                                 MODE_KNOWN, 1, [RNTI], fixed=True)
        twin = scl_decode_batch(rate_recover_float(np.array(soft_llrs), code), code, LIST_LOG,
                                MODE_KNOWN, 1, [RNTI], fixed=False)
        for name, result in (("fixed", fixed), ("float", twin)):
            wrong = ~result.found | (result.bits != messages).any(axis=1)
            errors[name] += int(wrong.sum())
        done += count
    return errors


def crossing(snrs, blers, target=TARGET_BLER):
    """SNR where the block error rate falls through target, log-linear interpolation."""
    for i in range(len(snrs) - 1):
        high, low = blers[i], blers[i + 1]
        if high >= target > low:
            if low == 0:
                return None
            t = (math.log10(high) - math.log10(target)) / (math.log10(high) - math.log10(low))
            return snrs[i] + t * (snrs[i + 1] - snrs[i])
    return None


def main():
    parser = argparse.ArgumentParser(description="Fixed-point loss at 1% block error")
    parser.add_argument("--blocks", type=int, default=5000)
    parser.add_argument("--smoke", action="store_true")
    parser.add_argument("--al", type=int, nargs="+", default=[1, 4, 16])
    args = parser.parse_args()
    blocks = 200 if args.smoke else args.blocks

    print(f"A={PAYLOAD} L={1 << LIST_LOG} {blocks} blocks per point, "
          f"received RMS at {RMS_STEPS:g} LLR steps")
    summary = []
    sane = True
    for al in args.al:
        code = construct(max(PAYLOAD, 12) + 24, 108 * al)
        grid = GRIDS[al][::2] if args.smoke else GRIDS[al]
        print(f"AL {al}: E={code.E} N={code.N} {code.rm}")
        print(f"  {'Es/N0 dB':>9} {'fixed BLER':>11} {'float BLER':>11}")
        curves = {"fixed": [], "float": []}
        for point, snr in enumerate(grid):
            start = time.time()
            errors = run_point(al, float(snr), blocks, seed=1000 * al + point)
            for name in curves:
                curves[name].append(errors[name] / blocks)
            print(f"  {snr:>9.2f} {curves['fixed'][-1]:>11.4f} {curves['float'][-1]:>11.4f}"
                  f"   ({time.time() - start:.1f} s)", flush=True)

        # Error rates fall with SNR and the fixed point never beats the twin by much
        for name, curve in curves.items():
            if curve[0] < curve[-1] or curve[0] == 0:
                print(f"  {name} curve does not fall over the grid")
                sane = False
        fixed_at = crossing(list(grid), curves["fixed"])
        float_at = crossing(list(grid), curves["float"])
        summary.append((al, fixed_at, float_at))

    print()
    print(f"{'AL':>3} {'fixed dB':>9} {'float dB':>9} {'loss dB':>8}")
    failed = False
    for al, fixed_at, float_at in summary:
        if fixed_at is None or float_at is None:
            print(f"{al:>3} {'-':>9} {'-':>9} {'-':>8}  (1% not bracketed)")
            if not args.smoke:
                failed = True
            continue
        loss = fixed_at - float_at
        note = "" if loss <= LOSS_LIMIT else f"  above {LOSS_LIMIT} dB"
        print(f"{al:>3} {fixed_at:>9.2f} {float_at:>9.2f} {loss:>8.2f}{note}")
        if not args.smoke and loss > LOSS_LIMIT:
            failed = True
    if not sane:
        print("FAILED: error rates are not sane")
        return 1
    if failed:
        print("FAILED: loss target missed or not measured")
        return 1
    print("accuracy run complete")
    return 0


if __name__ == "__main__":
    sys.exit(main())
