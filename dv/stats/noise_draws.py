#!/usr/bin/env python3
# =============================================================================
# noise_draws.py : a dumped job on the model with fresh noise
# =============================================================================

import argparse
import os
import subprocess
import sys
import tempfile
from multiprocessing import Pool

import numpy as np

CHIPS        = 10230
CODE_WORDS   = 325
RATE_NOMINAL = 20.46e6 / 16.384e6
PERIOD_S     = 1.0e-3
ALONG_LIMIT  = 0.1

# =============================================================================
# Script written by the testbench with +SBK_MODEL_SCRIPT
# =============================================================================


def code_chips(words):
    """Primary and secondary chips as +1 or -1 from the CODE_DATA words."""
    bits = np.array([(word >> b) & 1 for word in words for b in range(32)])
    length = words[324] & 0x7F
    return 1 - 2 * bits[:CHIPS], 1 - 2 * bits[320 * 32:320 * 32 + length]


def read_script(path):
    job = {"commands": [], "samples": {}}
    with open(path) as handle:
        for line in handle:
            field = line.split()
            if not field:
                continue
            if field[0] == "#" and len(field) > 1:
                if field[1] == "truth":
                    job["truth"] = {"bin": int(field[3]), "phase": int(field[5]),
                                    "combination": int(field[7], 16), "tolerance": int(field[9])}
                elif field[1] == "signal":
                    job["signal"] = {field[i]: float(field[i + 1]) for i in range(2, len(field), 2)}
                elif field[1] == "nav":
                    job["nav"] = 1 - 2 * np.array([int(c) for c in field[2]])
                elif field[1] in ("data_code", "pilot_code"):
                    if len(field) != 2 + CODE_WORDS:
                        raise ValueError(f"{path}: {field[1]} holds {len(field) - 2} words")
                    job[field[1]] = code_chips([int(word, 16) for word in field[2:]])
                continue
            if field[0] == "#":
                continue
            if field[0] == "snap":
                job["samples"][int(field[1])] = int(field[2], 0)
                continue
            if field[0] == "init":
                job["log2_n"] = int(field[1])
            if field[0] != "results":
                job["commands"].append(line.strip())

    for key in ("truth", "signal", "nav", "data_code", "pilot_code", "log2_n"):
        if key not in job:
            raise ValueError(f"{path}: no {key} line, the job placed no signal")
    length = max(job["samples"]) + 1
    job["snapshot"] = np.array([job["samples"].get(i, 0) for i in range(length)], dtype=np.uint8)
    del job["samples"]
    return job

# =============================================================================
# Noise-free signal, as the testbench's signal class builds it
# =============================================================================


def clean_signal(job, gain=1.0):
    s = job["signal"]
    period_in = (1 << (job["log2_n"] - 1)) * RATE_NOMINAL
    index = s["base"] + np.arange(len(job["snapshot"]), dtype=np.float64)
    position = s["chip0"] + index * CHIPS / period_in * (1.0 + s["code_doppler"])
    period = np.floor(position / CHIPS)
    chip = np.clip(np.floor(position - period * CHIPS).astype(np.int64), 0, CHIPS - 1)
    tier = period.astype(np.int64) + int(s["tier"])

    data_primary, data_secondary = job["data_code"]
    pilot_primary, pilot_secondary = job["pilot_code"]
    nav = job["nav"]
    data = (data_primary[chip] * data_secondary[tier % len(data_secondary)]
            * nav[(tier // len(data_secondary)) % len(nav)] * (s["data"] != 0))
    pilot = pilot_primary[chip] * pilot_secondary[tier % len(pilot_secondary)] * (s["pilot"] != 0)

    phase = 2 * np.pi * (s["carrier_phase"] + s["doppler"] * PERIOD_S / period_in * index)
    value = gain * s["amplitude"] / np.sqrt(2.0) * (data + 1j * pilot) * np.exp(1j * phase)
    if s["cw_amplitude"] != 0.0:
        value += s["cw_amplitude"] * np.exp(2j * np.pi * s["cw_hz"] * PERIOD_S / period_in * index)
    return value


def to_codes(value):
    code_i = np.clip(np.floor((value.real + 15.0) / 2.0 + 0.5), 0, 15).astype(np.uint8)
    code_q = np.clip(np.floor((value.imag + 15.0) / 2.0 + 0.5), 0, 15).astype(np.uint8)
    return (code_q << 4) | code_i

# =============================================================================
# Model run and recovery check
# =============================================================================


def run_model(binary, job, snapshot):
    with tempfile.TemporaryDirectory() as folder:
        samples = os.path.join(folder, "snapshot.bin")
        snapshot.tofile(samples)
        lines = []
        for command in job["commands"]:
            if command.startswith("desc 0 "):
                lines.append(f"snap_file {samples}")
            lines.append(command)
        script = os.path.join(folder, "job.txt")
        with open(script, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        output = subprocess.run([binary, script], capture_output=True, text=True, check=True).stdout
    record = [None] * 32
    for line in output.splitlines():
        field = line.split()
        if field[0] == "record":
            record[int(field[1])] = int(field[2], 16)
    if None in record:
        raise RuntimeError("the model returned no full record")
    return record


def outcome(job, record):
    """'found', or the kind of miss of the strongest peak, with its cell."""
    truth = job["truth"]
    np_len = 1 << (job["log2_n"] - 1)
    phase = record[9] & (np_len - 1)
    bin_index = (record[9] >> 16) & 0xFF
    combination = record[10]
    distance = abs(phase - truth["phase"])
    distance = min(distance, np_len - distance)
    if (record[0] >> 20) & 0xF == 0:
        kind = "no peak"
    elif bin_index != truth["bin"]:
        kind = "bin"
    elif distance > truth["tolerance"]:
        kind = "phase"
    elif combination != truth["combination"]:
        kind = "combination"
    else:
        kind = "found"
    return kind, bin_index, phase, combination


def one_draw(task):
    binary, path, seed, gain = task
    job = read_script(path)
    rng = np.random.default_rng(seed)
    sigma = job["signal"]["sigma"]
    noise = sigma * (rng.standard_normal(len(job["snapshot"])) + 1j * rng.standard_normal(len(job["snapshot"])))
    return seed, outcome(job, run_model(binary, job, to_codes(clean_signal(job, gain) + noise)))

# =============================================================================
# Draws
# =============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("model")
    parser.add_argument("script")
    parser.add_argument("--draws", type=int, default=1000)
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cn0-shift", type=float, default=0.0)
    args = parser.parse_args()

    # the regenerated signal must be the one in the stored snapshot
    job = read_script(args.script)
    signal = clean_signal(job)
    stored = job["snapshot"].astype(np.int64)
    residual = (2.0 * (stored & 15) - 15.0) + 1j * (2.0 * (stored >> 4) - 15.0) - signal
    along = np.real(np.vdot(signal, residual)) / np.real(np.vdot(signal, signal))
    print(f"{args.script}: {len(stored)} samples, truth {job['truth']}")
    print(f"stored snapshot less the regenerated signal: deviation {np.std(residual.real):.3f}, "
          f"{along:+.4f} of the signal left in it")
    if abs(along) > ALONG_LIMIT:
        print("FAIL the regenerated signal is not the stored one")
        return 1
    print("stored snapshot:     %s, strongest peak bin %d phase %d combination 0x%08x"
          % outcome(job, run_model(args.model, job, job["snapshot"])))
    print("noise-free snapshot: %s, strongest peak bin %d phase %d combination 0x%08x"
          % outcome(job, run_model(args.model, job, to_codes(signal))))

    gain = 10.0 ** (args.cn0_shift / 20.0)
    tasks = [(args.model, args.script, args.first_seed + d, gain) for d in range(args.draws)]
    misses = {}
    with Pool(args.jobs) as pool:
        for seed, (kind, bin_index, phase, combination) in pool.imap_unordered(one_draw, tasks, chunksize=4):
            if kind != "found":
                misses.setdefault(kind, []).append((seed, bin_index, phase, combination))
    total = sum(len(rows) for rows in misses.values())
    print(f"C/N0 {args.cn0_shift:+.1f} dB: {total} misses in {args.draws} draws, rate {total / args.draws:.4f}")
    for kind, rows in sorted(misses.items()):
        print(f"  {kind}: {len(rows)}")
        for seed, bin_index, phase, combination in sorted(rows)[:10]:
            print(f"    seed {seed}: bin {bin_index} phase {phase} combination 0x{combination:08x}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
