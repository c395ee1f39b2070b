#!/usr/bin/env python3
# =============================================================================
# check_round_trip.py : FFT round-trip frames against the model error bound
# =============================================================================

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)
from check_model import GAMMA, error_bounds, popcount, twiddle_stages  # noqa: E402
from check_fft_numpy import read_frames  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump", help="round-trip frame dump written by tb_fft")
    args = parser.parse_args()

    frames = read_frames(args.dump)
    failures = 0
    if not frames or len(frames) % 2:
        print(f"FAIL {len(frames)} frames, expected forward and inverse pairs")
        return 1

    # pairs: forward, then inverse of its output
    for fwd, inv in zip(frames[0::2], frames[1::2]):
        n = len(fwd["input"])
        log2_n = n.bit_length() - 1
        label = f"frames {fwd['id']} and {inv['id']}"
        if fwd["inverse"] or not inv["inverse"] or not np.array_equal(inv["input"], fwd["output"]):
            print(f"FAIL {label}: not a forward and inverse pair")
            failures += 1
            continue
        if fwd["overflow"] or inv["overflow"]:
            print(f"FAIL {label}: overflow")
            failures += 1
        exponent = popcount(fwd["sched"]) + popcount(inv["sched"])
        error = np.abs(inv["output"] - fwd["input"] * n / 2.0 ** exponent)
        _, rms_fwd = error_bounds(log2_n, fwd["sched"])
        _, rms_inv = error_bounds(log2_n, inv["sched"])
        bound = (GAMMA ** len(twiddle_stages(log2_n)) * rms_fwd * np.sqrt(n)
                 / 2.0 ** popcount(inv["sched"]) + rms_inv)
        rms_error = np.sqrt(np.mean(error ** 2))
        status = "PASS" if rms_error <= bound else "FAIL"
        failures += status == "FAIL"
        print(f"{status} {label}: S={log2_n} exponent {exponent}, "
              f"rms error {rms_error:.3f} <= bound {bound:.3f} output LSB")

    print(f"{len(frames) // 2} round trips, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
