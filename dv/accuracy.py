#!/usr/bin/env python3
# Decoder accuracy at 1% block error

import argparse
import math
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent / "model"))

from tkmodel.ca_scl import ca_scl_decode  # noqa: E402
from tkmodel.construction import construct  # noqa: E402
from tkmodel.encoder import bpsk_llrs, build_dci  # noqa: E402
from tkmodel.rrec import rate_recover, rate_recover_float  # noqa: E402
from tkmodel.scl import MODE_BLIND, MODE_KNOWN, scl_decode_batch  # noqa: E402

PAYLOAD = 40
LIST_LOG = 3
RNTI = 0x4B1D
NOISE_RNTIS = [0x4B1D, 0x0001, 0xFFFE, 0x1234, 0x8000, 0x7FFF, 0xA5A5, 0x0F0F]
TARGET_BLER = 0.01
LOSS_LIMIT = 0.25
RMS_STEPS = 4.0
LLR_MAX = 31
BATCH = 1000
DECODERS = ("fixed", "float", "ca-scl")

# Es/N0 grid per aggregation level, in dB
GRIDS = {1: np.arange(-3.0, 3.01, 0.5), 4: np.arange(-10.0, -3.99, 0.5),
         16: np.arange(-16.0, -9.99, 0.5)}


def run_point(al, snr, blocks, seed):
    """Block errors of the fixed-point model, its twin and the CA-SCL reference."""
    rng = np.random.default_rng(seed)
    E = 108 * al
    errors = dict.fromkeys(DECODERS, 0)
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
        soft = rate_recover_float(np.array(soft_llrs), code)
        results = {
            "fixed": scl_decode_batch(rate_recover(np.array(fixed_llrs), code), code, LIST_LOG,
                                      MODE_KNOWN, 1, [RNTI], fixed=True),
            "float": scl_decode_batch(soft, code, LIST_LOG, MODE_KNOWN, 1, [RNTI], fixed=False),
            "ca-scl": ca_scl_decode(soft, code, LIST_LOG, 1, [RNTI]),
        }
        for name, result in results.items():
            wrong = ~result.found | (result.bits != messages).any(axis=1)
            errors[name] += int(wrong.sum())
        done += count
    return errors


def false_detections(al, rnti_mask, blocks, seed):
    """Blocks of noise alone on which the fixed-point model reports a detection."""
    rng = np.random.default_rng(seed)
    code = construct(max(PAYLOAD, 12) + 24, 108 * al)
    hits = 0
    done = 0
    while done < blocks:
        count = min(BATCH, blocks - done)
        llrs = np.clip(np.rint(RMS_STEPS * rng.standard_normal((count, code.E))),
                       -LLR_MAX, LLR_MAX).astype(np.int64)
        result = scl_decode_batch(rate_recover(llrs, code), code, LIST_LOG, MODE_BLIND,
                                  rnti_mask, NOISE_RNTIS, fixed=True)
        hits += int(result.found.sum())
        done += count
    return hits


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


def figure(value):
    return "-" if value is None else f"{value:.2f}"


def block_errors(args, blocks):
    """Block error curves and the 1% crossings; returns (sane, failed)."""
    print(f"A={PAYLOAD} L={1 << LIST_LOG} {blocks} blocks per point, "
          f"received RMS at {RMS_STEPS:g} LLR steps")
    summary = []
    sane = True
    for al in args.al:
        code = construct(max(PAYLOAD, 12) + 24, 108 * al)
        grid = GRIDS[al][1::3] if args.smoke else GRIDS[al]
        print(f"AL {al}: E={code.E} N={code.N} {code.rm}")
        print(f"  {'Es/N0 dB':>9} {'fixed BLER':>11} {'float BLER':>11} {'CA-SCL BLER':>12}")
        curves = {name: [] for name in DECODERS}
        for point, snr in enumerate(grid):
            start = time.time()
            errors = run_point(al, float(snr), blocks, seed=1000 * al + point)
            for name in curves:
                curves[name].append(errors[name] / blocks)
            print(f"  {snr:>9.2f} {curves['fixed'][-1]:>11.4f} {curves['float'][-1]:>11.4f} "
                  f"{curves['ca-scl'][-1]:>12.4f}   ({time.time() - start:.1f} s)", flush=True)

        # Error rates must fall with SNR
        for name, curve in curves.items():
            if curve[0] < curve[-1] or curve[0] == 0:
                print(f"  {name} curve does not fall over the grid")
                sane = False
        summary.append((al, *(crossing(list(grid), curves[name]) for name in DECODERS)))

    print()
    print("Es/N0 at 1% block error, in dB")
    print(f"{'AL':>3} {'fixed':>7} {'float':>7} {'CA-SCL':>7} {'fixed loss':>11} "
          f"{'CRC-bit rule loss':>18}")
    failed = False
    for al, fixed_at, float_at, ca_at in summary:
        loss = None if fixed_at is None or float_at is None else fixed_at - float_at
        rule = None if float_at is None or ca_at is None else float_at - ca_at
        note = ""
        if loss is None or rule is None:
            note = "  (1% not bracketed)"
            failed = failed or not args.smoke
        elif loss > LOSS_LIMIT:
            note = f"  above {LOSS_LIMIT} dB"
            failed = failed or not args.smoke
        print(f"{al:>3} {figure(fixed_at):>7} {figure(float_at):>7} {figure(ca_at):>7} "
              f"{figure(loss):>11} {figure(rule):>18}{note}")
    return sane, failed


def main():
    parser = argparse.ArgumentParser(description="Decoder accuracy at 1% block error")
    parser.add_argument("--blocks", type=int, default=5000)
    parser.add_argument("--noise-blocks", type=int, default=None,
                        help="noise-only blocks per false-detection point (default --blocks)")
    parser.add_argument("--smoke", action="store_true")
    parser.add_argument("--noise-only", action="store_true",
                        help="measure false detections only")
    parser.add_argument("--al", type=int, nargs="+", default=[1, 4, 16])
    args = parser.parse_args()
    blocks = 200 if args.smoke else args.blocks
    noise_blocks = blocks if args.noise_blocks is None else args.noise_blocks

    sane, failed = True, False
    if not args.noise_only:
        sane, failed = block_errors(args, blocks)

    # False detections on noise alone
    print()
    print(f"False detections of the fixed-point model on noise alone, L={1 << LIST_LOG}, blind")
    print(f"{'AL':>3} {'RNTIs':>6} {'blocks':>8} {'detections':>11} {'rate':>9}")
    for al in args.al:
        for point, mask in enumerate((0x01, 0xFF)):
            hits = false_detections(al, mask, noise_blocks, seed=7000 + 10 * al + point)
            print(f"{al:>3} {bin(mask).count('1'):>6} {noise_blocks:>8} {hits:>11} "
                  f"{hits / noise_blocks:>9.2e}", flush=True)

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
