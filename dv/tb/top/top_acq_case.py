#!/usr/bin/env python3
# =============================================================================
# top_acq_case.py : job plan and expected peak record of top_acq
# =============================================================================
"""Plan the acquisition job of the top-level test, or predict its record.

"plan" runs at generation time, after siggen, and writes job.txt (register
values), code.txt (code SRAM words) and model.sh, the command that the bench
runs once the snapshot is captured. "expect" reads snapshot.txt, the captured
samples as the bench read them from the capture buffer, and writes expect.txt:
the seven record words that the model predicts, then the true delay in points
and Doppler in bins at the snapshot start.

With --case code_slot both steps serve the job-time run instead: a 4,092-chip
memory code of the played E1 signal, 2^14 points at one point per sample and a
code rate at which one code word lasts 129 points. Its expect.txt holds the
record words only, because the code rate does not follow the signal.

"jobs" plans the runs with both partitions (--scenario share or reset). The
noise snapshot is written by the bench into both memory windows, so the model
runs at generation time. It writes job.txt (fields common to every job),
snapshot.txt, code.txt and jobs.txt, one line per submission: partition, tag,
code address, first Doppler bin, bins, expected refusal code (0 for none) and
the seven record words of the model.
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

# Job-time case, a code word of 129 points
SLOT_CODE_NAME = "e1b"
SLOT_CODE_LENGTH = 4092
SLOT_LOG2_POINTS = 14
SLOT_RESAMPLE_RATE = 0xFFFFFFFF
SLOT_CODE_RATE = 0x7F01FC08
SLOT_TAG = 0x5107
SLOT_LENGTH_WORDS = 129

# Signal kind and code of each case
CASES = {"track": ("gps_ca", CODE_NAME), "code_slot": ("gal_e1", SLOT_CODE_NAME)}

# Runs with both partitions
CODE_WORDS = {"large": 6144, "small": 3072}
JOBS_LOG2_POINTS = 10
JOBS_SAMPLES = 8000
JOBS_FFT_RATE = 4.096e6


def signal_of(out, case):
    kind = CASES[case][0]
    with open(os.path.join(out, "siggen.json"), encoding="ascii") as handle:
        plan = json.load(handle)
    if len(plan["signals"]) != 1 or plan["signals"][0]["kind"] != kind:
        raise SystemExit(f"top_acq_case: siggen must carry exactly one {kind} signal")
    return plan["signals"][0]


def job_of(signal, case):
    if case == "code_slot":
        return dict(tag=SLOT_TAG, code_pilot=0, code_addr=CODE_ADDR,
                    code_length=SLOT_CODE_LENGTH, signal=SIGNAL_BPSK,
                    log2_points=SLOT_LOG2_POINTS, coherent=1, noncoherent=1, carrier_rate=0,
                    resample_rate=SLOT_RESAMPLE_RATE, code_rate=SLOT_CODE_RATE,
                    doppler_first=0, doppler_step=1, doppler_bins=1, threshold=THRESHOLD,
                    snapshot_beats=SLOT_LENGTH_WORDS * 8, length_words=SLOT_LENGTH_WORDS,
                    prn=signal["prn"])
    return dict(tag=TAG, code_pilot=0, code_addr=CODE_ADDR, code_length=CODE_LENGTH,
                signal=SIGNAL_BPSK, log2_points=LOG2_POINTS, coherent=1, noncoherent=1,
                carrier_rate=0, resample_rate=acq_cases.rate_word(FFT_RATE / INPUT_RATE),
                code_rate=acq_cases.rate_word(CHIP_RATE / FFT_RATE),
                doppler_first=DOPPLER_FIRST, doppler_step=DOPPLER_STEP,
                doppler_bins=DOPPLER_BINS, threshold=THRESHOLD,
                snapshot_beats=LENGTH_WORDS * 8, length_words=LENGTH_WORDS, prn=signal["prn"])


def plan(out, case):
    signal = signal_of(out, case)
    job = job_of(signal, case)
    code_name = CASES[case][1]
    with open(os.path.join(out, "job.txt"), "w", encoding="ascii") as handle:
        for key in ("tag", "code_pilot", "code_addr", "code_length", "signal", "log2_points",
                    "coherent", "noncoherent", "carrier_rate", "resample_rate", "code_rate",
                    "doppler_step", "doppler_bins", "threshold", "snapshot_beats"):
            handle.write(f"{key} {job[key]:x}\n")
        handle.write(f"doppler_first {job['doppler_first'] & 0x3fff:x}\n")
        handle.write(f"start_word {START_WORD:x}\nlength_words {job['length_words']:x}\n")
    with open(os.path.join(out, "code.txt"), "w", encoding="ascii") as handle:
        for word in codes.memory_words(code_name, signal["prn"]):
            handle.write(f"{word:016x}\n")
    with open(os.path.join(out, "model.sh"), "w", encoding="ascii") as handle:
        handle.write(f'exec python3 "{os.path.abspath(__file__)}" expect --case {case} --out .\n')
    print(f"top_acq_case: PRN {signal['prn']}, {job['doppler_bins']} bins of "
          f"2^{job['log2_points']} points")


def frame_exponent(n, scale):
    return n - min(n, 14 - scale)


def record_words(job, result, status, part):
    """Words 0 to 6 of the peak record that the model predicts."""
    n = job["log2_points"]
    points = 1 << n
    passing = [(v, d, o) for v, d, o in result["peaks"] if v >= job["threshold"]]
    signal_scale = acq_model.MIX_BITS + 33 - acq_model.bit_length(job["resample_rate"])
    if status:
        passing = []
    word0 = (RECORD_TYPE_PEAK | part << 15 | job["tag"] << 16 | status << 32
             | len(passing) << 36 | int(result["clipped"]) << 39 | n << 40)
    word2 = (job["doppler_bins"] * points | job["doppler_bins"] << 32
             | frame_exponent(n, signal_scale) << 44
             | frame_exponent(n, result["inverse_scale"]) << 48 | result["shift"] << 52)
    record = [word0, result["noise"] if not status else 0, word2]
    for value, delay, offset in passing:
        record.append((offset & 0xffff) << 48 | delay << 32 | value)
    return record + [0] * (7 - len(record))


def write_case(out, common, split, beats, code_words, lines):
    """Job fields, snapshot, code words and submissions for the bench."""
    with open(os.path.join(out, "job.txt"), "w", encoding="ascii") as handle:
        for key in ("code_pilot", "code_length", "signal", "log2_points", "coherent",
                    "noncoherent", "carrier_rate", "resample_rate", "code_rate", "doppler_step",
                    "threshold", "snapshot_beats"):
            handle.write(f"{key} {common[key]:x}\n")
        handle.write(f"code_split {split:x}\n")
    with open(os.path.join(out, "snapshot.txt"), "w", encoding="ascii") as handle:
        handle.write("".join(f"{int(w):016x}\n" for w in beats))
    with open(os.path.join(out, "code.txt"), "w", encoding="ascii") as handle:
        handle.write("".join(f"{w:016x}\n" for w in code_words))
    with open(os.path.join(out, "jobs.txt"), "w", encoding="ascii") as handle:
        handle.write("".join(line + "\n" for line in lines))


def plan_jobs(out, scenario, build):
    """Noise snapshot, one code and the submissions of the share or reset run."""
    rng = acq_cases.seeded(f"top_acq_{scenario}_{build}")
    split = CODE_WORDS[build] // 2
    values = rng.normal(size=JOBS_SAMPLES) + 1j * rng.normal(size=JOBS_SAMPLES)
    beats = acq_cases.beats(acq_cases.quantize(values * 1.2))
    code_words = [int(w) for w in rng.integers(0, 2**63, 64, dtype=np.uint64)]
    common = dict(code_pilot=0, code_length=4092, signal=1, log2_points=JOBS_LOG2_POINTS,
                  coherent=1, noncoherent=1, carrier_rate=0x00234567,
                  resample_rate=acq_cases.rate_word(JOBS_FFT_RATE / INPUT_RATE),
                  code_rate=acq_cases.rate_word(CHIP_RATE / JOBS_FFT_RATE), doppler_step=1,
                  threshold=0, snapshot_beats=len(beats))

    # Partition, code address, first bin, bins, refusal code
    if scenario == "share":
        plan = [(1, 0, -4, 8, acq_model.REFUSE_REGION)]
        plan += [(0, 0, -8 + 4 * k, 16, 0) for k in range(4)]
        plan += [(0, 0, 0, 16, acq_model.REFUSE_FULL)]
        plan += [(1, split, -4 + 2 * k, 8, 0) for k in range(4)]
    else:
        plan = [(0, 0, -12, 24, 0), (1, split, -12, 24, 0), (1, split, -4, 24, 0),
                (1, split, -2, 4, 0)]

    bits = acq_cases.code_bits_of(code_words, common["code_length"])
    results = {}
    lines = []
    for index, (part, addr, first, bins, refusal) in enumerate(plan):
        tag = 0x7000 + (part << 8) + index
        job = dict(common, tag=tag, code_addr=addr, doppler_first=first, doppler_bins=bins)
        record = [0] * 7
        if not refusal:
            key = (first, bins)
            if key not in results:
                results[key] = acq_model.run(job, beats, bits)
            if not results[key]["complete"]:
                raise SystemExit("top_acq_case: snapshot too short")
            record = record_words(job, results[key], 0, part)
        lines.append(" ".join(f"{v:x}" for v in (part, tag, addr, first & 0x3fff, bins, refusal,
                                                  *record)))

    write_case(out, common, split, beats, code_words, lines)
    print(f"top_acq_case: {scenario}, {len(plan)} submissions of 2^{JOBS_LOG2_POINTS} points")


def expect(out, case):
    signal = signal_of(out, case)
    job = job_of(signal, case)
    with open(os.path.join(out, "snapshot.txt"), encoding="ascii") as handle:
        beats = np.array([int(line, 16) for line in handle if line.strip()], dtype=np.uint64)
    words = codes.memory_words(CASES[case][1], signal["prn"])
    bits = acq_cases.code_bits_of(words, job["code_length"])
    result = acq_model.run(job, beats, bits)

    if case == "code_slot":
        if not result["complete"]:
            raise SystemExit("top_acq_case: snapshot too short for the job")
        record = record_words(job, result, 0, 0)
        with open(os.path.join(out, "expect.txt"), "w", encoding="ascii") as handle:
            handle.write(" ".join(f"{word:x}" for word in record) + "\n")
        print(f"top_acq_case: model peak {result['peaks'][0]}, noise {result['noise']}")
        return

    n = job["log2_points"]
    points = 1 << n
    status = 0 if result["complete"] else 2
    record = record_words(job, result, status, 0)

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
    parser.add_argument("step", choices=("plan", "expect", "jobs"))
    parser.add_argument("--out", required=True)
    parser.add_argument("--scenario", choices=("share", "reset"), default="share")
    parser.add_argument("--build", choices=tuple(CODE_WORDS), default="large")
    parser.add_argument("--case", choices=tuple(CASES), default="track")
    args = parser.parse_args(argv)
    if args.step == "plan":
        plan(args.out, args.case)
    elif args.step == "jobs":
        plan_jobs(args.out, args.scenario, args.build)
    else:
        expect(args.out, args.case)


if __name__ == "__main__":
    main(sys.argv[1:])
