#!/usr/bin/env python3
# =============================================================================
# acq_rate_cases.py : seeded E1 CBOC trials for the detection rate
# =============================================================================
"""Snapshots, codes and jobs of the detection rate trials, written into OUT.

Besides the files of acq_cases.py, rate.txt holds the ratio threshold on its
first line and one line per trial: float model pass, peak-to-mean ratio, delay
and Doppler offset, then the true delay and Doppler in points and bins.
With ACQ_NOISE_ONLY=1 the trials hold noise alone, for the false-alarm rate at
the same threshold.
"""
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model", "acq"))
import acq_cases  # noqa: E402
import acq_float_model  # noqa: E402
from acq_cases import codes, siggen  # noqa: E402

# -----------------------------------------------------------------------------
# Search grid
# -----------------------------------------------------------------------------
LOG2_POINTS     = 13
DOPPLER_FIRST   = -4
DOPPLER_BINS    = 9
CODE_LENGTH     = 4092
CN0_DBHZ        = 48.0
FALSE_ALARM     = 0.01
PAGE_BEATS      = 512
WORDS_PER_CODE  = 64

# 8,192 points span exactly one 4,092-chip code, so the circular correlation
# has no seam. The point rate is then 2.048 MHz and a bin is 250 Hz.
CODE_RATE       = 1023 << 21
POINT_RATE      = acq_cases.CHIP_RATE * 2**32 / CODE_RATE
RESAMPLE_RATE   = acq_cases.rate_word(POINT_RATE / acq_cases.INPUT_RATE)


def trial(index, rng, base_beat, code_addr, noise_only):
    points = 1 << LOG2_POINTS
    prn = int(rng.integers(1, 51))
    bin_hz = POINT_RATE / points
    doppler = rng.uniform(DOPPLER_FIRST, DOPPLER_FIRST + DOPPLER_BINS - 1) * bin_hz
    delay = int(rng.integers(0, points))
    count = points * 12 + 64

    # Code phase placed so the true delay falls on a whole point
    centres = acq_cases.point_centres(count, RESAMPLE_RATE)[:points]
    offset = np.mean(centres * POINT_RATE / acq_cases.INPUT_RATE - np.arange(points))
    chips_per_point = CODE_RATE / 2**32
    code_phase = (-(delay + offset) * chips_per_point) % (CODE_LENGTH * 25)
    truth_delay = (-(code_phase / chips_per_point + offset)) % points

    t = np.arange(count) / acq_cases.INPUT_RATE
    envelope = siggen.baseband("gal_e1", prn, t, code_phase, 1.0, codes.chips, rng)
    amplitude = 0.0 if noise_only else np.sqrt(2.0 * 10 ** (CN0_DBHZ / 10.0) /
                                               acq_cases.INPUT_RATE)
    noise = rng.normal(size=count) + 1j * rng.normal(size=count)
    signal = amplitude * envelope * np.exp(2j * np.pi * (doppler * t + rng.random()))
    words = acq_cases.beats(acq_cases.quantize(signal + noise))

    code_words = codes.memory_words("e1c", prn)
    line = acq_cases.job_line(0, 0xa000 + index, acq_cases.SNAPSHOT_BASE + 8 * base_beat,
                              len(words), code_addr, CODE_LENGTH, 3, LOG2_POINTS, 0,
                              RESAMPLE_RATE, CODE_RATE, DOPPLER_FIRST, 1, DOPPLER_BINS, 1, 1, 0)
    return words, code_words, line, truth_delay, doppler / bin_hz


def main():
    out = os.environ.get("OUT", ".")
    noise_only = os.environ.get("ACQ_NOISE_ONLY", "0") == "1"
    trials = int(os.environ.get("ACQ_TRIALS", "20" if noise_only else "50"))
    seed_stem = "acq_false_alarm_trial" if noise_only else "acq_rate_e1_trial"
    cells = DOPPLER_BINS << LOG2_POINTS
    limit = acq_float_model.threshold(cells, FALSE_ALARM)
    started = time.time()

    image = []
    code_image = []
    jobs = []
    rows = []
    expected = []
    for index in range(trials):
        rng = acq_cases.seeded(f"{seed_stem}_{index:02d}")
        words, code_words, line, truth_delay, truth_doppler = trial(
            index, rng, len(image), len(code_image), noise_only)
        image.extend(int(w) for w in words)
        image.extend([0] * (-len(image) % PAGE_BEATS))
        code_image.extend(code_words)
        jobs.append(line)

        job = dict(log2_points=LOG2_POINTS, coherent=1, noncoherent=1, code_length=CODE_LENGTH,
                   code_rate=CODE_RATE, signal=3, carrier_rate=0, resample_rate=RESAMPLE_RATE,
                   doppler_first=DOPPLER_FIRST, doppler_step=1, doppler_bins=DOPPLER_BINS)
        code_bits = acq_cases.code_bits_of(code_words, CODE_LENGTH)
        result = acq_float_model.run(job, words, code_bits)
        if not result["complete"]:
            sys.exit(f"trial {index}: snapshot too short")
        ratio = result["peak"] / result["mean"]
        detected = int(ratio >= limit)
        rows.append(f"{detected} {ratio:.4f} {result['delay']} {result['offset']} "
                    f"{truth_delay:.4f} {truth_doppler:.4f}")
        expected.append("0 " + acq_cases.expected_line(line, words, code_bits))

    with open(os.path.join(out, "snapshot.txt"), "w") as f:
        f.write("".join(f"{w:016x}\n" for w in image))
    with open(os.path.join(out, "code.txt"), "w") as f:
        f.write("".join(f"{w:016x}\n" for w in code_image))
    with open(os.path.join(out, "jobs.txt"), "w") as f:
        f.write("".join(line + "\n" for line in jobs))
    with open(os.path.join(out, "truth.txt"), "w") as f:
        f.write("0 0\n")
    with open(os.path.join(out, "expect.txt"), "w") as f:
        f.write("".join(line + "\n" for line in expected))
    with open(os.path.join(out, "rate.txt"), "w") as f:
        f.write(f"{limit:.6f}\n" + "".join(row + "\n" for row in rows))

    float_rate = 100.0 * sum(int(row.split()[0]) for row in rows) / trials
    level = "noise only" if noise_only else f"{CN0_DBHZ} dB-Hz"
    print(f"{trials} trials at {level}, threshold {limit:.3f} for a false alarm "
          f"rate of {FALSE_ALARM}, float model passes in {float_rate:.1f}%, "
          f"{time.time() - started:.1f} s")
    if noise_only:
        return

    # Outside this band the RTL could hardly miss the margin
    if not 40.0 <= float_rate <= 90.0:
        sys.exit(f"float model passes in {float_rate:.1f}% of trials, outside 40% to 90%")


if __name__ == "__main__":
    main()
