#!/usr/bin/env python3
# =============================================================================
# top_acq_case.py : job plan and expected peak record of top_acq
# =============================================================================
"""Plan the acquisition job of the top-level test, or predict its record.

"plan" runs at generation time, after siggen, and writes job.txt (register
values), code.txt (code SRAM words) and model.sh, the command that the bench
runs once the snapshot is captured. "expect" reads snapshot.txt, the captured
samples as the bench compacted them, and writes expect.txt: the seven record
words that the model predicts, then the true delay in points and Doppler in
bins at the snapshot start.
"""
import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "gen"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model", "acq"))
sys.path.insert(0, os.path.join(HERE, "..", "acq"))
import acq_cases  # noqa: E402
import acq_model  # noqa: E402
import codes  # noqa: E402

INPUT_RATE = 24.552e6
CHIP_RATE = 1.023e6
FFT_RATE = 2.048e6
CODE_NAME = "gps_l1ca"
CODE_LENGTH = 1023
CODE_ADDR = 128

# Job, as written to the ACQ_* registers
LOG2_POINTS = 11
SIGNAL_BPSK = 0
DOPPLER_FIRST = -3
DOPPLER_STEP = 1
DOPPLER_BINS = 7
TAG = 0x5A11
THRESHOLD = 0

# Capture, in ring words of 128 samples
START_WORD = 8
LENGTH_WORDS = 193

RECORD_TYPE_PEAK = 3


def signal_of(out):
    with open(os.path.join(out, "siggen.json"), encoding="ascii") as handle:
        plan = json.load(handle)
    if len(plan["signals"]) != 1 or plan["signals"][0]["kind"] != "gps_ca":
        raise SystemExit("top_acq_case: siggen must carry exactly one gps_ca signal")
    return plan["signals"][0]


def job_of(signal):
    return dict(tag=TAG, code_pilot=0, code_addr=CODE_ADDR, code_length=CODE_LENGTH,
                signal=SIGNAL_BPSK, log2_points=LOG2_POINTS, coherent=1, noncoherent=1,
                carrier_rate=0, resample_rate=acq_cases.rate_word(FFT_RATE / INPUT_RATE),
                code_rate=acq_cases.rate_word(CHIP_RATE / FFT_RATE),
                doppler_first=DOPPLER_FIRST, doppler_step=DOPPLER_STEP,
                doppler_bins=DOPPLER_BINS, threshold=THRESHOLD,
                snapshot_beats=LENGTH_WORDS * 8, prn=signal["prn"])


def plan(out):
    signal = signal_of(out)
    job = job_of(signal)
    with open(os.path.join(out, "job.txt"), "w", encoding="ascii") as handle:
        for key in ("tag", "code_pilot", "code_addr", "code_length", "signal", "log2_points",
                    "coherent", "noncoherent", "carrier_rate", "resample_rate", "code_rate",
                    "doppler_step", "doppler_bins", "threshold", "snapshot_beats"):
            handle.write(f"{key} {job[key]:x}\n")
        handle.write(f"doppler_first {job['doppler_first'] & 0x3fff:x}\n")
        handle.write(f"start_word {START_WORD:x}\nlength_words {LENGTH_WORDS:x}\n")
    with open(os.path.join(out, "code.txt"), "w", encoding="ascii") as handle:
        for word in codes.memory_words(CODE_NAME, signal["prn"]):
            handle.write(f"{word:016x}\n")
    with open(os.path.join(out, "model.sh"), "w", encoding="ascii") as handle:
        handle.write(f'exec python3 "{os.path.abspath(__file__)}" expect --out .\n')
    print(f"top_acq_case: PRN {signal['prn']}, {DOPPLER_BINS} bins of 2^{LOG2_POINTS} points")


def frame_exponent(n, scale):
    return n - min(n, 14 - scale)


def expect(out):
    signal = signal_of(out)
    job = job_of(signal)
    with open(os.path.join(out, "snapshot.txt"), encoding="ascii") as handle:
        beats = np.array([int(line, 16) for line in handle if line.strip()], dtype=np.uint64)
    words = codes.memory_words(CODE_NAME, signal["prn"])
    bits = acq_cases.code_bits_of(words, CODE_LENGTH)
    result = acq_model.run(job, beats, bits)

    n = job["log2_points"]
    points = 1 << n
    passing = [(v, d, o) for v, d, o in result["peaks"] if v >= job["threshold"]]
    signal_scale = acq_model.MIX_BITS + 33 - acq_model.bit_length(job["resample_rate"])
    status = 0 if result["complete"] else 2
    if status:
        passing = []
    word0 = (RECORD_TYPE_PEAK | job["tag"] << 16 | status << 32 | len(passing) << 36
             | int(result["clipped"]) << 39 | n << 40)
    word2 = (job["doppler_bins"] * points | job["doppler_bins"] << 32
             | frame_exponent(n, signal_scale) << 44
             | frame_exponent(n, result["inverse_scale"]) << 48 | result["shift"] << 52)
    record = [word0, result["noise"] if not status else 0, word2]
    for value, delay, offset in passing:
        record.append((offset & 0xffff) << 48 | delay << 32 | value)
    record += [0] * (7 - len(record))

    # Truth at the first captured sample
    first = START_WORD * 128
    ratio = 1.0 + signal["doppler_hz"] / 1575.42e6
    phase = signal["code_phase_chips"] + CHIP_RATE * ratio * first / INPUT_RATE
    samples = len(beats) * 16
    centres = acq_cases.point_centres(samples, job["resample_rate"])[:points]
    offset = np.mean(centres * FFT_RATE / INPUT_RATE - np.arange(points))
    chips_per_point = job["code_rate"] / 2**32
    delay = (-((phase % CODE_LENGTH) / chips_per_point + offset)) % points
    bins = signal["doppler_hz"] / (FFT_RATE / points)

    with open(os.path.join(out, "expect.txt"), "w", encoding="ascii") as handle:
        handle.write(" ".join(f"{word:x}" for word in record) + "\n")
        handle.write(f"{delay:.4f} {bins:.4f}\n")
    print(f"top_acq_case: model peak {result['peaks'][0]}, truth delay {delay:.3f} points, "
          f"Doppler {bins:.3f} bins")


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("step", choices=("plan", "expect"))
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    if args.step == "plan":
        plan(args.out)
    else:
        expect(args.out)


if __name__ == "__main__":
    main(sys.argv[1:])
