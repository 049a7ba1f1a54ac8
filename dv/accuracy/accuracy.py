#!/usr/bin/env python3
"""Accuracy of the fixed-point decoder against floating-point log-MAP."""

import argparse
import json
import math
import multiprocessing
import pathlib
import sys
import time

import numpy as np

import model_lib
import turbo_float

HALF_ITERS = 16
WINDOWS = (64, 32)
OVERLAP = False
QUANT_SCALE = 4.0
LLR_LIMIT = 127
TARGET_FER = 0.1
MAX_GAP_DB = 0.3
BATCH = 100

CASES = {
    "k6144_r1_3": {"k": 6144, "e": 3 * 6144 + 12, "seed": 61440,
                   "grid": [round(0.1 + 0.1 * i, 2) for i in range(10)]},
    "k1024_r0_9": {"k": 1024, "e": 1138, "seed": 10240,
                   "grid": [round(3.6 + 0.2 * i, 2) for i in range(10)]},
}

LIBRARY = None


def case_geometry(case):
    k = case["k"]
    rows = -(-(k + 4) // 32)
    return {"k0": 2 * rows, "ncb": 3 * 32 * rows}


def run_point(job):
    """Frame errors of both decoders at one SNR, on the same channel blocks."""
    name, point, snr_db, blocks, half_iters, windows = job
    case = CASES[name]
    k, e = case["k"], case["e"]
    geometry = case_geometry(case)
    model = model_lib.Model(LIBRARY)
    rng = np.random.default_rng(case["seed"] + point)
    rate = k / e
    sigma2 = 1.0 / (2.0 * rate * 10 ** (snr_db / 10.0))
    picks = turbo_float.selection(k, e, geometry["k0"], geometry["ncb"])
    errors_float = 0
    errors_model = {window: 0 for window in windows}
    clipped = 0
    started = time.time()

    for first in range(0, blocks, BATCH):
        count = min(BATCH, blocks - first)
        bits = rng.integers(0, 2, size=(count, k))
        coded = turbo_float.encode(bits).reshape(count, -1)[:, picks]
        received = (1 - 2 * coded) + math.sqrt(sigma2) * rng.standard_normal((count, e))
        llr = 2.0 * received / sigma2

        # Floating-point decoder on unquantised LLRs
        hard = turbo_float.decode(turbo_float.dematch(llr, picks, k), half_iters)
        errors_float += int(np.any(hard != bits, axis=1).sum())

        # Fixed-point model on 8-bit LLRs
        scaled = np.rint(QUANT_SCALE * llr)
        clipped += int((np.abs(scaled) > LLR_LIMIT).sum())
        quantised = np.clip(scaled, -LLR_LIMIT, LLR_LIMIT).astype(np.int8)
        for window in windows:
            for row in range(count):
                out = model.decode_job(quantised[row], k, e, geometry["k0"], geometry["ncb"],
                                       half_iters, window, OVERLAP)
                errors_model[window] += int(np.any(out != bits[row]))

    return {"case": name, "point": point, "snr_db": snr_db, "blocks": blocks,
            "errors_float": errors_float, "errors_model": errors_model,
            "clipped_fraction": clipped / (blocks * e), "seconds": time.time() - started}


def snr_at_target(snrs, fers, blocks):
    """Interpolate log10(FER) linearly between the points around the target."""
    floor = 0.5 / blocks
    for index in range(len(snrs) - 1):
        upper, lower = fers[index], fers[index + 1]
        if upper >= TARGET_FER > lower:
            a = math.log10(max(upper, floor))
            b = math.log10(max(lower, floor))
            t = (a - math.log10(TARGET_FER)) / (a - b)
            return snrs[index] + t * (snrs[index + 1] - snrs[index])
    return None


def main():
    global LIBRARY
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--blocks", type=int, default=1000, help="blocks per SNR point")
    parser.add_argument("--jobs", type=int, default=2, help="worker processes")
    parser.add_argument("--cases", nargs="+", default=list(CASES), choices=list(CASES))
    parser.add_argument("--half-iters", type=int, default=HALF_ITERS,
                        help="half-iterations of both decoders")
    parser.add_argument("--windows", type=int, nargs="+", default=list(WINDOWS),
                        help="model windows, the first one checked")
    parser.add_argument("--build", default=str(model_lib.ROOT / "build" / "accuracy"))
    args = parser.parse_args()
    windows = tuple(args.windows)

    build = pathlib.Path(args.build)
    LIBRARY = model_lib.build(build)

    print("settings:")
    print(f"  channel: BPSK over AWGN, Eb/N0 with rate K/E, LLR = 2y/sigma^2")
    print(f"  half-iterations {args.half_iters} for both decoders, no early stop")
    others = ", ".join(str(window) for window in windows[1:]) or "none"
    print(f"  fixed point: window {windows[0]} checked, {others} for information, "
          f"overlap {'on' if OVERLAP else 'off'}, "
          f"LLR x {QUANT_SCALE} rounded and clamped to +-{LLR_LIMIT}")
    print("  acquisition: 8 steps at window borders, min(2 floor(W/4), B) steps at lane borders")
    print("  floating point: exact log-MAP (log-sum-exp), whole block, no extrinsic scaling")
    print(f"  blocks per point {args.blocks}, target FER {TARGET_FER}, "
          f"largest gap {MAX_GAP_DB} dB")
    for name in args.cases:
        case = CASES[name]
        geometry = case_geometry(case)
        grid = ", ".join(f"{snr:.1f}" for snr in case["grid"])
        print(f"  {name}: K={case['k']} E={case['e']} k0={geometry['k0']} "
              f"Ncb={geometry['ncb']} seed {case['seed']}+point, Eb/N0 grid [{grid}] dB")
    sys.stdout.flush()

    jobs = [(name, point, snr, args.blocks, args.half_iters, windows) for name in args.cases
            for point, snr in enumerate(CASES[name]["grid"])]
    results = []
    with multiprocessing.Pool(args.jobs, initializer=_set_library, initargs=(LIBRARY,)) as pool:
        for result in pool.imap_unordered(run_point, jobs):
            results.append(result)
            model_fers = ", ".join(f"W={window} {errors / result['blocks']:.4f}"
                                   for window, errors in result["errors_model"].items())
            print(f"  {result['case']} Eb/N0 {result['snr_db']:.2f} dB: float FER "
                  f"{result['errors_float'] / result['blocks']:.4f}, model FER {model_fers}, "
                  f"{result['seconds']:.0f} s", flush=True)

    failed = False
    summary = {}
    print("results:")
    header = "".join(f" {'W=' + str(window) + ' FER':>10s}" for window in windows)
    print(f"  {'case':12s} {'Eb/N0':>6s} {'float FER':>10s}{header}")
    for name in args.cases:
        rows = sorted((r for r in results if r["case"] == name), key=lambda r: r["snr_db"])
        snrs = [r["snr_db"] for r in rows]
        fer_float = [r["errors_float"] / r["blocks"] for r in rows]
        for r in rows:
            cells = "".join(f" {r['errors_model'][window] / r['blocks']:10.4f}"
                            for window in windows)
            print(f"  {name:12s} {r['snr_db']:6.2f} {r['errors_float'] / r['blocks']:10.4f}{cells}")
        at_float = snr_at_target(snrs, fer_float, args.blocks)
        summary[name] = {"float_db": at_float}
        for window in windows:
            fer_model = [r["errors_model"][window] / r["blocks"] for r in rows]
            at_model = snr_at_target(snrs, fer_model, args.blocks)
            primary = window == windows[0]
            role = "checked" if primary else "for information"
            if at_float is None or at_model is None:
                print(f"  {name} W={window} ({role}): FER {TARGET_FER} is not bracketed "
                      f"by the grid" + (": FAIL" if primary else ""))
                failed |= primary
                summary[name][f"w{window}"] = None
                continue
            gap = at_model - at_float
            verdict = "PASS" if abs(gap) <= MAX_GAP_DB else "FAIL"
            if primary:
                failed |= verdict == "FAIL"
            print(f"  {name} W={window} ({role}): FER {TARGET_FER} at {at_float:.3f} dB (float) "
                  f"and {at_model:.3f} dB (model), gap {gap:+.3f} dB: {verdict}")
            summary[name][f"w{window}"] = {"model_db": at_model, "gap_db": gap}

    (build / "accuracy.json").write_text(json.dumps({"points": results, "summary": summary},
                                                    indent=1))
    print("ACCURACY FAILED" if failed else "ACCURACY PASSED")
    return 1 if failed else 0


def _set_library(library):
    global LIBRARY
    LIBRARY = library


if __name__ == "__main__":
    sys.exit(main())
