#!/usr/bin/env python3
# =============================================================================
# top_acq_sweep.py : jobs and model records of the soft-reset sweep
# =============================================================================
"""Write the plan files of the soft-reset sweep through sn_top.

The files have the layout that tb_top_acq reads for its runs with both
partitions: job.txt, snapshot.txt, code.txt and jobs.txt, one line per
submission with the seven record words of the model.
"""
import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model", "acq"))
sys.path.insert(0, os.path.join(HERE, "..", "acq"))
import acq_cases  # noqa: E402
import acq_model  # noqa: E402
import top_acq_case  # noqa: E402

SAMPLES = 4096
LOG2_POINTS = 10
HALF_RATE = 1 << 31

# Two jobs of the partition that is reset and one of the other: partition,
# first Doppler bin, bins
def plan_of(victim):
    return [(victim, -3, 6), (victim, -1, 6), (1 - victim, -2, 1)]


def plan(out, build, seed_name, victim):
    rng = acq_cases.seeded(seed_name)
    split = top_acq_case.CODE_WORDS[build] // 2
    values = rng.normal(size=SAMPLES) + 1j * rng.normal(size=SAMPLES)
    beats = acq_cases.beats(acq_cases.quantize(values * 1.2))
    code_words = [int(w) for w in rng.integers(0, 2**63, 64, dtype=np.uint64)]
    common = dict(code_pilot=0, code_length=4092, signal=0, log2_points=LOG2_POINTS, coherent=1,
                  noncoherent=1, carrier_rate=0x01000000, resample_rate=HALF_RATE,
                  code_rate=HALF_RATE, doppler_step=1, threshold=0, snapshot_beats=len(beats))
    bits = acq_cases.code_bits_of(code_words, common["code_length"])

    lines = []
    jobs = plan_of(victim)
    for index, (part, first, bins) in enumerate(jobs):
        tag = 0x5300 + (part << 8) + index
        addr = part * split
        job = dict(common, tag=tag, code_addr=addr, doppler_first=first, doppler_bins=bins)
        result = acq_model.run(job, beats, bits)
        if not result["complete"]:
            raise SystemExit("top_acq_sweep: snapshot too short")
        record = top_acq_case.record_words(job, result, 0, part)
        lines.append(" ".join(f"{v:x}" for v in (part, tag, addr, first & 0x3fff, bins, 0,
                                                  *record)))

    top_acq_case.write_case(out, common, split, beats, code_words, lines)
    print(f"top_acq_sweep: {len(jobs)} jobs of 2^{LOG2_POINTS} points, seed {seed_name}")


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", choices=tuple(top_acq_case.CODE_WORDS), default="small")
    parser.add_argument("--seed-name", required=True)
    parser.add_argument("--victim", choices=("a", "b"), default="a")
    args = parser.parse_args(argv)
    plan(args.out, args.build, args.seed_name, "ab".index(args.victim))


if __name__ == "__main__":
    main(sys.argv[1:])
