#!/usr/bin/env python3
# =============================================================================
# check_fft_numpy.py : FFT testbench frames against NumPy
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
from check_model import error_bounds, reference_fft  # noqa: E402


def read_frames(path):
    frames = []
    with open(path) as handle:
        lines = handle.read().splitlines()
    row = 0
    while row < len(lines):
        words = lines[row].split()
        row += 1
        if not words or words[0] != "frame":
            continue
        frame_id, inverse, sched, exp_in, exp_out, overflow = (int(w) for w in words[1:7])
        body = []
        while row < len(lines) and not lines[row].startswith("frame"):
            body.append([int(w) for w in lines[row].split()])
            row += 1
        body = np.array(body)
        frames.append({
            "id": frame_id,
            "inverse": bool(inverse),
            "sched": sched,
            "exp_in": exp_in,
            "exp_out": exp_out,
            "overflow": bool(overflow),
            "input": body[:, 0] + 1j * body[:, 1],
            "output": body[:, 2] + 1j * body[:, 3],
        })
    return frames


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump", help="frame dump written by tb_fft")
    args = parser.parse_args()

    frames = read_frames(args.dump)
    failures = 0
    checked = {False: 0, True: 0}
    for frame in frames:
        n = len(frame["input"])
        log2_n = n.bit_length() - 1
        if n != 1 << log2_n:
            print(f"FAIL frame {frame['id']}: {n} elements is no power of two")
            failures += 1
            continue
        if frame["overflow"]:
            print(f"SKIP frame {frame['id']}: saturated, outside the bound")
            continue

        reference = reference_fft(frame["input"], frame["inverse"], frame["sched"])
        error = np.abs(frame["output"] - reference)
        worst, rms = error_bounds(log2_n, frame["sched"])
        rms_error = np.sqrt(np.mean(error ** 2))
        good = error.max() <= worst and rms_error <= rms
        failures += not good
        checked[frame["inverse"]] += 1
        print(f"{'PASS' if good else 'FAIL'} frame {frame['id']} N={n} "
              f"{'inverse' if frame['inverse'] else 'forward'} sched=0x{frame['sched']:x}: "
              f"max error {error.max():.2f} <= {worst:.2f}, rms {rms_error:.3f} <= {rms:.3f}")

    if checked[False] == 0 or checked[True] == 0:
        print(f"FAIL need forward and inverse frames, got {checked[False]} and {checked[True]}")
        failures += 1
    print(f"{'FAILED' if failures else 'PASSED'} with {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
