#!/usr/bin/env python3
# =============================================================================
# acq_cases.py : snapshots, codes and jobs for the acquisition bench
# =============================================================================
"""Write the memory image, code SRAM words and jobs of one scenario into OUT.

Scenario e1 is one E1 CBOC snapshot at 24.552 Msps with a known delay and
Doppler. Scenario share is a noise snapshot used by jobs of both partitions.
Scenario reset adds a soft reset of B in mid-job, a read error and a short
snapshot. Scenario reset_reads places a soft reset of one partition across
its job's snapshot reads while the other partition's job waits. Scenario region
submits codes inside and outside the partitions' code regions and moves the data
code split under a queued job. Scenario groups gives each partition a job of two
noncoherent groups and then one of one group. Scenario groups_reset soft resets B
between the two groups of a bin of its job of two groups, and then gives A and B a
job of one group each.
Files: snapshot.txt (one 64-bit beat per line), code.txt (code SRAM words
from address 0, and from address A after a line @A),
jobs.txt (one job per line, fields in the order of sn_acq_job_t, partition
first), expect.txt (the model's record words per job) and truth.txt.
"""
import os
import sys
import zlib

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "gen"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model", "acq"))
import acq_model  # noqa: E402
import codes  # noqa: E402
import siggen  # noqa: E402

INPUT_RATE = 24.552e6
CHIP_RATE = 1.023e6
SNAPSHOT_BASE = 0x10_0000

# Code SRAM of the large build, split in half as after reset
CODE_WORDS = 6144
CODE_SPLIT = CODE_WORDS // 2


def seeded(name):
    return np.random.default_rng(zlib.crc32(name.encode()))


def quantize(values):
    """Two-bit samples with the magnitude threshold at one noise sigma."""
    def part(x):
        return (x < 0).astype(np.uint64), (np.abs(x) > 1.0).astype(np.uint64)
    i_sign, i_mag = part(values.real)
    q_sign, q_mag = part(values.imag)
    return (i_sign << 3) | (i_mag << 2) | (q_sign << 1) | q_mag


def beats(nibbles):
    padded = np.zeros(-(-len(nibbles) // 16) * 16, dtype=np.uint64)
    padded[: len(nibbles)] = nibbles
    shifts = np.arange(16, dtype=np.uint64) * np.uint64(4)
    return (padded.reshape(-1, 16) << shifts).sum(axis=1, dtype=np.uint64)


def rate_word(ratio):
    return int(round(ratio * 2**32))


def point_centres(samples, resample_rate):
    """Centre, in input samples, of every point of the integrate-and-dump."""
    phase = (np.arange(1, samples + 1, dtype=np.uint64) * np.uint64(resample_rate))
    carry = np.nonzero(np.diff(np.concatenate(([0], phase >> np.uint64(32)))))[0]
    starts = np.concatenate(([0], carry[:-1] + 1))
    return (starts + carry) / 2.0


def job_line(part, tag, addr, beat_count, code_addr, code_length, signal, log2_points,
             carrier, resample, code_rate, first, step, bins, coherent, noncoherent, threshold,
             pilot=0):
    fields = [part, tag, addr, beat_count, pilot, code_addr, code_length, signal, log2_points,
              carrier & 0xffffffff, resample, code_rate, first & 0x3fff, step, bins, coherent,
              noncoherent, threshold]
    return " ".join(f"{value:x}" for value in fields)


def job_of_line(line):
    field = [int(value, 16) for value in line.split()]
    first = field[12] - (1 << 14) if field[12] >= 1 << 13 else field[12]
    return dict(log2_points=field[8], coherent=field[15], noncoherent=field[16],
                code_pilot=field[4], code_addr=field[5], code_length=field[6],
                code_rate=field[11], signal=field[7], carrier_rate=field[9],
                resample_rate=field[10], doppler_first=first, doppler_step=field[13],
                doppler_bins=field[14])


def expected_line(line, beats, code_bits):
    """Noise sum and peak words of the record that the model predicts for a job."""
    field = [int(value, 16) for value in line.split()]
    job = job_of_line(line)
    result = acq_model.run(job, beats, code_bits)
    words = [result["noise"]]
    for value, delay, offset in result["peaks"]:
        passing = value >= field[17]
        words.append(((offset & 0xffff) << 48 | delay << 32 | value) if passing else 0)
    return " ".join(f"{word:x}" for word in words)


def write_code(out, code_words, addresses):
    with open(os.path.join(out, "code.txt"), "w") as f:
        for address in addresses:
            f.write(f"@{address:x}\n" + "".join(f"{w:016x}\n" for w in code_words))


def write_expected(out, beats, code_bits, outcomes=None):
    """One line per job: status (7 for no record, 8 + c for refusal code c), noise sum and
    four peak words."""
    with open(os.path.join(out, "jobs.txt")) as jobs, \
            open(os.path.join(out, "expect.txt"), "w") as expect:
        for index, line in enumerate(jobs):
            status = outcomes[index] if outcomes else 0
            if status == 0:
                expect.write("0 " + expected_line(line, beats, code_bits) + "\n")
            else:
                expect.write(f"{status:x} 0 0 0 0 0\n")


def code_bits_of(words, length):
    bits = np.array([(w >> k) & 1 for w in words for k in range(64)], dtype=np.uint8)
    return bits[:length]


def scenario_e1(out):
    rng = seeded("acq_e1_cboc")
    prn = 11
    log2_points = 14
    fft_rate = 4.096e6
    doppler = 1130.0
    code_phase = 205.37
    cn0 = 48.0
    seconds = 4.2e-3
    count = int(seconds * INPUT_RATE)
    t = np.arange(count) / INPUT_RATE
    envelope = siggen.baseband("gal_e1", prn, t, code_phase, 1.0, codes.chips, rng)
    amplitude = np.sqrt(2.0 * 10 ** (cn0 / 10.0) / INPUT_RATE)
    noise = rng.normal(size=count) + 1j * rng.normal(size=count)
    signal = amplitude * envelope * np.exp(2j * np.pi * (doppler * t + rng.random()))
    nibbles = quantize(signal + noise)
    words = beats(nibbles)

    resample = rate_word(fft_rate / INPUT_RATE)
    code_rate = rate_word(CHIP_RATE / fft_rate)
    points = 1 << log2_points
    centres = point_centres(count, resample)[:points]
    offset = np.mean(centres * fft_rate / INPUT_RATE - np.arange(points))
    chips_per_point = code_rate / 2**32
    delay = (-(code_phase / chips_per_point + offset)) % points
    bin_hz = fft_rate / points

    code_words = codes.memory_words("e1c", prn)
    with open(os.path.join(out, "snapshot.txt"), "w") as f:
        f.write("".join(f"{int(w):016x}\n" for w in words))
    with open(os.path.join(out, "code.txt"), "w") as f:
        f.write("".join(f"{w:016x}\n" for w in code_words))
    with open(os.path.join(out, "jobs.txt"), "w") as f:
        f.write(job_line(0, 0xe111, SNAPSHOT_BASE, len(words), 0, 4092, 3, log2_points, 0,
                         resample, code_rate, -8, 1, 17, 1, 1, 0) + "\n")
    with open(os.path.join(out, "truth.txt"), "w") as f:
        f.write(f"{delay:.4f} {doppler / bin_hz:.4f}\n")
    write_expected(out, words, code_bits_of(code_words, 4092))
    print(f"e1 snapshot: {len(words)} beats, delay {delay:.3f} points, "
          f"Doppler {doppler / bin_hz:.3f} bins")


def scenario_share(out):
    rng = seeded("acq_share_three_to_one")
    log2_points = 10
    fft_rate = 4.096e6
    count = 8000
    nibbles = quantize(rng.normal(size=count) * 1.2 + 1j * rng.normal(size=count) * 1.2)
    words = beats(nibbles)
    resample = rate_word(fft_rate / INPUT_RATE)
    code_rate = rate_word(CHIP_RATE / fft_rate)
    code_words = [int(w) for w in rng.integers(0, 2**63, 64, dtype=np.uint64)]
    with open(os.path.join(out, "snapshot.txt"), "w") as f:
        f.write("".join(f"{int(w):016x}\n" for w in words))
    write_code(out, code_words, (0, CODE_SPLIT))
    with open(os.path.join(out, "jobs.txt"), "w") as f:
        for part, bins in ((0, 96), (0, 96), (1, 32), (1, 32)):
            f.write(job_line(part, 0x5000 + part, SNAPSHOT_BASE, len(words),
                             part * CODE_SPLIT, 4092, 1,
                             log2_points, 0, resample, code_rate, -bins // 2, 1, bins, 1, 1,
                             0) + "\n")
    with open(os.path.join(out, "truth.txt"), "w") as f:
        f.write("0 0\n")
    write_expected(out, words, code_bits_of(code_words, 4092))
    print(f"share snapshot: {len(words)} beats")


def scenario_reset(out):
    """B is soft reset while its first job is served and its second is queued."""
    rng = seeded("acq_reset_and_errors")
    log2_points = 10
    fft_rate = 4.096e6
    count = 16000
    nibbles = quantize(rng.normal(size=count) * 1.2 + 1j * rng.normal(size=count) * 1.2)
    words = beats(nibbles)
    resample = rate_word(fft_rate / INPUT_RATE)
    code_rate = rate_word(CHIP_RATE / fft_rate)
    code_words = [int(w) for w in rng.integers(0, 2**63, 64, dtype=np.uint64)]
    jobs = [(0, 0xa001, SNAPSHOT_BASE, len(words), 40),
            (1, 0xb001, SNAPSHOT_BASE, len(words), 40),
            (1, 0xb002, SNAPSHOT_BASE, len(words), 40),
            (1, 0xb003, SNAPSHOT_BASE, len(words), 24),
            (0, 0xa0e1, SNAPSHOT_BASE - 0x1000, len(words), 8),
            (0, 0xa0e2, SNAPSHOT_BASE, 20, 8)]
    outcomes = [0, 7, 7, 0, 1, 2]
    with open(os.path.join(out, "snapshot.txt"), "w") as f:
        f.write("".join(f"{int(w):016x}\n" for w in words))
    write_code(out, code_words, (0, CODE_SPLIT))
    with open(os.path.join(out, "jobs.txt"), "w") as f:
        for part, tag, addr, beat_count, bins in jobs:
            f.write(job_line(part, tag, addr, beat_count, part * CODE_SPLIT, 4092, 1,
                             log2_points, 0x01234567,
                             resample, code_rate, -bins // 2, 1, bins, 2, 1, 0) + "\n")
    with open(os.path.join(out, "truth.txt"), "w") as f:
        f.write("0 0\n")
    write_expected(out, words, code_bits_of(code_words, 4092), outcomes)
    print(f"reset snapshot: {len(words)} beats")


def scenario_reset_reads(out):
    """Soft reset of one partition across its job's snapshot reads, the other's job queued.

    Jobs 0 and 2 are the reset jobs of A and B, jobs 1 and 3 the queued jobs of B
    and A that must still write the model's record.
    """
    rng = seeded("acq_reset_across_reads")
    log2_points = 10
    count = 2560
    nibbles = quantize(rng.normal(size=count) * 1.2 + 1j * rng.normal(size=count) * 1.2)
    words = beats(nibbles)
    rate = 2**31
    code_words = [int(w) for w in rng.integers(0, 2**63, 64, dtype=np.uint64)]
    with open(os.path.join(out, "snapshot.txt"), "w") as f:
        f.write("".join(f"{int(w):016x}\n" for w in words))
    write_code(out, code_words, (0, CODE_SPLIT))
    jobs = [(0, 0xa5e1, 6), (1, 0xb0b1, 4), (1, 0xb5e1, 6), (0, 0xa0b1, 4)]
    with open(os.path.join(out, "jobs.txt"), "w") as f:
        for part, tag, bins in jobs:
            f.write(job_line(part, tag, SNAPSHOT_BASE, len(words), part * CODE_SPLIT, 1023, 0,
                             log2_points, 0x01000000, rate, rate, -(bins // 2), 1, bins, 1, 1,
                             0) + "\n")
    with open(os.path.join(out, "truth.txt"), "w") as f:
        f.write("0 0\n")
    write_expected(out, words, code_bits_of(code_words, 1023), [7, 0, 7, 0])
    print(f"reset_reads snapshot: {len(words)} beats")


def scenario_region(out):
    """Codes inside and outside the regions, and a split moved under a queued job.

    The data code split starts at CODE_SPLIT and moves to MOVED_SPLIT once job 1
    is accepted, so job 1 reads words that belong to B by the time it is served.
    """
    rng = seeded("acq_code_regions")
    log2_points = 10
    fft_rate = 4.096e6
    count = 8000
    moved = CODE_SPLIT - 64
    nibbles = quantize(rng.normal(size=count) * 1.2 + 1j * rng.normal(size=count) * 1.2)
    words = beats(nibbles)
    resample = rate_word(fft_rate / INPUT_RATE)
    code_rate = rate_word(CHIP_RATE / fft_rate)
    code_words = [int(w) for w in rng.integers(0, 2**63, 64, dtype=np.uint64)]
    with open(os.path.join(out, "snapshot.txt"), "w") as f:
        f.write("".join(f"{int(w):016x}\n" for w in words))
    write_code(out, code_words, (0, moved - 64, moved))

    # Partition, tag, code address, code length, pilot SRAM
    plan = [(0, 0xc000, 0, 4092, 0),
            (0, 0xc001, moved, 4092, 0),
            (0, 0xc002, moved, 4092, 0),
            (1, 0xc003, moved, 4092, 0),
            (1, 0xc004, 0, 64, 0),
            (1, 0xc005, CODE_WORDS - 10, 4092, 0),
            (0, 0xc006, moved - 64, 4097, 0),
            (0, 0xc007, moved - 64, 4092, 0),
            (0, 0xc008, moved, 4092, 1)]
    lines = [job_line(part, tag, SNAPSHOT_BASE, len(words), addr, length, 1, log2_points,
                      0x00456789, resample, code_rate, -2, 1, 4, 1, 1, 0, pilot)
             for part, tag, addr, length, pilot in plan]
    with open(os.path.join(out, "jobs.txt"), "w") as f:
        f.write("".join(line + "\n" for line in lines))

    # Outcomes from the model, with the split as each job meets it
    outcomes = []
    queued = 0
    for index, ((part, *_), line) in enumerate(zip(plan, lines)):
        splits = (CODE_SPLIT if index <= 1 else moved, CODE_SPLIT)
        job = job_of_line(line)
        code = acq_model.refusal(job, part, queued if part == 0 else 0, splits, CODE_WORDS)
        if code:
            outcomes.append(8 + code)
            continue
        queued += part == 0
        service = (moved, CODE_SPLIT)
        failed = acq_model.code_read_fails(job, part, service, CODE_WORDS)
        outcomes.append(acq_model.STATUS_CODE_ERROR if failed else 0)
    with open(os.path.join(out, "truth.txt"), "w") as f:
        f.write("0 0\n")
    write_expected(out, words, code_bits_of(code_words, 4092), outcomes)
    print(f"region jobs: outcomes {outcomes}")


def scenario_groups(out):
    """Jobs of n = 10 and C = 1 whose group count falls from one job to the next."""
    rng = seeded("acq_group_count_falls")
    log2_points = 10
    fft_rate = 4.096e6
    count = 16000
    nibbles = quantize(rng.normal(size=count) * 1.2 + 1j * rng.normal(size=count) * 1.2)
    words = beats(nibbles)
    resample = rate_word(fft_rate / INPUT_RATE)
    code_rate = rate_word(CHIP_RATE / fft_rate)
    code_words = [int(w) for w in rng.integers(0, 2**63, 64, dtype=np.uint64)]
    with open(os.path.join(out, "snapshot.txt"), "w") as f:
        f.write("".join(f"{int(w):016x}\n" for w in words))
    write_code(out, code_words, (0, CODE_SPLIT))

    # Partition, tag, noncoherent groups
    plan = [(0, 0x6002, 2), (0, 0x6001, 1), (1, 0x6012, 2), (1, 0x6011, 1)]
    with open(os.path.join(out, "jobs.txt"), "w") as f:
        for part, tag, groups in plan:
            f.write(job_line(part, tag, SNAPSHOT_BASE, len(words), part * CODE_SPLIT, 4092, 1,
                             log2_points, 0x00345678, resample, code_rate, 3, 1, 1, 1, groups,
                             0) + "\n")
    with open(os.path.join(out, "truth.txt"), "w") as f:
        f.write("0 0\n")
    write_expected(out, words, code_bits_of(code_words, 4092))
    print(f"group jobs: {len(words)} beats, groups {[groups for *_, groups in plan]}")


def scenario_groups_reset(out):
    """B's job of two groups is cut short in its bins, then jobs of one group follow."""
    rng = seeded("acq_group_count_reset")
    log2_points = 10
    fft_rate = 4.096e6
    count = 16000
    nibbles = quantize(rng.normal(size=count) * 1.2 + 1j * rng.normal(size=count) * 1.2)
    words = beats(nibbles)
    resample = rate_word(fft_rate / INPUT_RATE)
    code_rate = rate_word(CHIP_RATE / fft_rate)
    code_words = [int(w) for w in rng.integers(0, 2**63, 64, dtype=np.uint64)]
    with open(os.path.join(out, "snapshot.txt"), "w") as f:
        f.write("".join(f"{int(w):016x}\n" for w in words))
    write_code(out, code_words, (0, CODE_SPLIT))

    # Partition, tag, Doppler bins, noncoherent groups
    plan = [(1, 0x6102, 40, 2), (0, 0x6101, 1, 1), (1, 0x6111, 1, 1)]
    with open(os.path.join(out, "jobs.txt"), "w") as f:
        for part, tag, bins, groups in plan:
            f.write(job_line(part, tag, SNAPSHOT_BASE, len(words), part * CODE_SPLIT, 4092, 1,
                             log2_points, 0x00345678, resample, code_rate, -bins // 2, 1, bins,
                             1, groups, 0) + "\n")
    with open(os.path.join(out, "truth.txt"), "w") as f:
        f.write("0 0\n")
    write_expected(out, words, code_bits_of(code_words, 4092), [7, 0, 0])
    print(f"group jobs with a soft reset: {len(words)} beats")


def main():
    out = os.environ.get("OUT", ".")
    scenario = os.environ.get("ACQ_SCENARIO", "e1")
    {"e1": scenario_e1, "share": scenario_share, "reset": scenario_reset,
     "reset_reads": scenario_reset_reads, "region": scenario_region,
     "groups": scenario_groups, "groups_reset": scenario_groups_reset}[scenario](out)


if __name__ == "__main__":
    main()
