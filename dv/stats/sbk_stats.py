# =============================================================================
# sbk_stats.py : signal source and model driver of the statistics
# =============================================================================

import os
import subprocess
import tempfile

import numpy as np

# =============================================================================
# Constants
# =============================================================================

CHIPS          = 10230
RATE_ONE       = 1 << 30
RATE_NOMINAL   = 20.46e6 / 16.384e6
L5_CARRIER_HZ  = 1176.45e6
PERIOD_S       = 1.0e-3
NOISE_SIGMA    = 6.0

# L5 secondary codes, '1' for -1
L5_DATA_SECONDARY  = "0000110101"
L5_PILOT_SECONDARY = "00000100110101001110"

MODE_DUAL       = 0
MODE_EXHAUSTIVE = 3

SET_DATA  = 0
SET_PILOT = 1
SET_NOISE = 2

# =============================================================================
# Code sets
# =============================================================================


class CodeSet:
    """Primary and secondary chips as +1 or -1."""

    def __init__(self, rng, secondary):
        self.primary = 1 - 2 * rng.integers(0, 2, CHIPS)
        if isinstance(secondary, str):
            self.secondary = np.array([-1 if c == "1" else 1 for c in secondary])
        else:
            self.secondary = 1 - 2 * rng.integers(0, 2, secondary)

    def words(self):
        bits = np.concatenate([(self.primary < 0), np.zeros(32 * 320 - CHIPS, bool)])
        second = np.zeros(128, bool)
        second[:len(self.secondary)] = self.secondary < 0
        words = [int(np.dot(chunk, 1 << np.arange(32, dtype=np.uint64)))
                 for chunk in np.concatenate([bits, second]).reshape(-1, 32)]
        return words + [len(self.secondary)]


def l5_sets(rng):
    return {SET_DATA: CodeSet(rng, L5_DATA_SECONDARY),
            SET_PILOT: CodeSet(rng, L5_PILOT_SECONDARY),
            SET_NOISE: CodeSet(rng, 10)}

# =============================================================================
# Doppler plan, as software sets it
# =============================================================================


def input_rate(log2_n):
    """Input samples per second of the code-period timeline."""
    return (1 << (log2_n - 1)) * RATE_NOMINAL / PERIOD_S


def bin_words(log2_n, doppler_hz):
    """Carrier and rate words of a bin centred on doppler_hz."""
    rate = int(RATE_ONE * RATE_NOMINAL / (1.0 + doppler_hz / L5_CARRIER_HZ))
    cycles = doppler_hz / input_rate(log2_n) * rate / RATE_ONE
    return int(round(cycles * 2.0**32)) & 0xFFFFFFFF, rate


def snapshot_length(log2_n, blocks, start, rate_max):
    np_len = 1 << (log2_n - 1)
    return start + ((((blocks + 1) * np_len - 1) * rate_max) >> 30) + 3

# =============================================================================
# Tiered L5 signal in 4-bit codes
# =============================================================================


def tiered_snapshot(rng, log2_n, sets, length, carrier, rate, cn0=None, boundary=0.0, tier=0,
                    nav=None):
    """Stored bytes {cQ, cI} of data on I and pilot on Q, matched to one bin.

    The carrier and code rate follow the bin's words exactly, and the code
    period 'tier' starts at input index 'boundary'. With cn0 None the
    snapshot holds noise only.
    """
    t = np.arange(length, dtype=np.float64)
    value = NOISE_SIGMA * (rng.standard_normal(length) + 1j * rng.standard_normal(length))

    if cn0 is not None:
        np_len = 1 << (log2_n - 1)
        chip_rate = CHIPS / (np_len * rate / RATE_ONE)
        position = (t - boundary) * chip_rate
        period = np.floor(position / CHIPS).astype(np.int64)
        chip = np.clip(np.floor(position - period * CHIPS).astype(np.int64), 0, CHIPS - 1)
        symbol = period + tier

        data, pilot = sets[SET_DATA], sets[SET_PILOT]
        n_data, n_pilot = len(data.secondary), len(pilot.secondary)
        data_chip = (data.primary[chip] * data.secondary[symbol % n_data]
                     * nav[(symbol // n_data) % len(nav)])
        pilot_chip = pilot.primary[chip] * pilot.secondary[symbol % n_pilot]

        signed_carrier = carrier - (1 << 32) if carrier >= 1 << 31 else carrier
        cycles = signed_carrier / 2.0**32 / (rate / RATE_ONE)
        phase = 2 * np.pi * (rng.random() + cycles * t)
        amplitude = NOISE_SIGMA * np.sqrt(2.0 * 10.0 ** (cn0 / 10.0) / input_rate(log2_n))
        value += amplitude / np.sqrt(2.0) * (data_chip + 1j * pilot_chip) * np.exp(1j * phase)

    code_i = np.clip(np.floor((value.real + 15.0) / 2.0 + 0.5), 0, 15).astype(np.uint8)
    code_q = np.clip(np.floor((value.imag + 15.0) / 2.0 + 0.5), 0, 15).astype(np.uint8)
    return (code_q << 4) | code_i

# =============================================================================
# Transaction model
# =============================================================================


def descriptor(mode, channel, k, log2_w, bins, w0, f0, df, r0, dr, start, length, threshold):
    words = [0] * 16
    words[0] = mode | channel << 3 | k << 4 | log2_w << 9 | bins << 16
    words[1] = SET_DATA | SET_PILOT << 4 | SET_NOISE << 8
    words[2] = w0
    words[3:7] = [f0, df, r0, dr]
    words[7] = start
    words[8] = length
    words[9] = threshold
    return words


def run_model(binary, log2_n, sets, snapshot, desc, bins=()):
    """Record words and, for each bin named, {phase: (statistic, combination)}."""
    with tempfile.TemporaryDirectory() as folder:
        samples = os.path.join(folder, "snapshot.bin")
        snapshot.tofile(samples)
        lines = [f"init {log2_n}"]
        for index, code in sets.items():
            lines += [f"code {index} {w} {word}" for w, word in enumerate(code.words())]
        lines.append(f"snap_file {samples}")
        lines += [f"desc {w} {word}" for w, word in enumerate(desc)]
        lines += ["run 0 0", "record"] + [f"results {b}" for b in bins]
        script = os.path.join(folder, "job.txt")
        with open(script, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        output = subprocess.run([binary, script], capture_output=True, text=True, check=True).stdout

    record = [0] * 32
    results = {b: {} for b in bins}
    for line in output.splitlines():
        field = line.split()
        if field[0] == "record":
            record[int(field[1])] = int(field[2], 16)
        elif field[0] == "result":
            results[int(field[1])][int(field[2])] = (int(field[3], 16), int(field[4], 16))
    if record[0] == 0 and record[1] == 0:
        raise RuntimeError("the model returned no record")
    return record, results


def word_value(word):
    """Value of a float word, mantissa times 2^(exponent - 64)."""
    return float(word & 0xFFFFFF) * 2.0 ** ((word >> 24) - 64)
