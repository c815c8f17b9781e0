#!/usr/bin/env python3
# =============================================================================
# acq_code_cases.py : code read and job time cases for the acquisition bench
# =============================================================================
"""Write the files of acq_cases.py for one code read scenario into OUT.

The jobs are served one at a time on a snapshot of noise. Scenario slot is one
job of 16,384 points whose 64-chip words last 129 points. Scenario rates sweeps
code rates for the code SRAM frame ACQ_FRAME, with words of 128 to
128 + ACQ_FRAME points and rates whose word starts drift across the frame.
Scenario reached moves a split over a word that the chip of an accepted job
reaches, scenario ahead over the word after the last one it reaches, and
scenario one_word runs codes of one and two words. Scenario short_word runs
codes whose last word holds 1 to 5 chips, in frames of 6 and 3 clocks.
splits.txt holds one line per split move: the job after whose acceptance the
splits move, then the new data and pilot splits. frames.txt holds the code
SRAM frame of each job where a scenario sets it.
"""
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model", "acq"))
import acq_cases  # noqa: E402
import acq_model  # noqa: E402
from acq_cases import SNAPSHOT_BASE, beats, job_line, job_of_line, quantize, seeded  # noqa: E402

CODE_WORDS = int(os.environ.get("ACQ_CODE_WORDS", "6144"))
CODE_SPLIT = CODE_WORDS // 2
WORD_CHIPS = 64

# One input sample per transform point, so R is 2^n + 1
RESAMPLE_RATE = 0xFFFFFFFF

# Words of 129 points, so with F = 6 a code request that waits for each word
# is raised in the clock of the acquisition slot
SLOT_CODE_RATE = 0x7F01FC08

BPSK, BOC11, CBOC_DATA, CBOC_PILOT = range(4)


def period_rate(period):
    """Smallest code rate whose words start exactly every period points."""
    return -(-(1 << 38) // period)


def word_starts(code_rate, log2_points, code_length=1 << 32):
    """Points after point 0 at which the chip enters a word of the code."""
    chips = (np.arange(1 << log2_points, dtype=np.uint64) * np.uint64(code_rate)) >> np.uint64(32)
    words = (chips % np.uint64(code_length)) // np.uint64(WORD_CHIPS)
    return np.nonzero(np.diff(words.astype(np.int64)))[0] + 1


# One snapshot for every scenario, long enough for the largest transform
SNAPSHOT_SAMPLES = (1 << 14) + 128


class Case:
    """Jobs, code image and split moves of one scenario.

    The bench holds one image for both code SRAMs, so a word address names the
    same word in each.
    """

    def __init__(self, name):
        self.rng = seeded(name)
        noise = self.rng.normal(size=(2, SNAPSHOT_SAMPLES)) * 1.2
        self.beats = beats(quantize(noise[0] + 1j * noise[1]))
        self.memory = {}
        self.jobs = []
        self.splits = [CODE_SPLIT, CODE_SPLIT]
        self.moves = []
        self.frames = {}

    def code(self, addr, length):
        count = -(-length // WORD_CHIPS)
        for address in range(addr, addr + count):
            if address not in self.memory:
                self.memory[address] = int(self.rng.integers(0, 2**64 - 1, dtype=np.uint64,
                                                             endpoint=True))
        words = [self.memory[addr + k] for k in range(count)]
        return acq_cases.code_bits_of(words, length)

    def add(self, part, addr, length, log2_points, code_rate, signal=BPSK, pilot=0,
            moved=None):
        """Add one job, and move the splits after its acceptance when moved is given."""
        index = len(self.jobs)
        line = job_line(part, 0xc0de + index, SNAPSHOT_BASE, len(self.beats), addr, length,
                        signal, log2_points, 0x00300000 * (1 + index), RESAMPLE_RATE, code_rate,
                        0, 1, 1, 1, 1, 0, pilot)
        job = job_of_line(line)
        refusal = acq_model.refusal(job, part, 0, self.splits, CODE_WORDS)
        if refusal:
            raise SystemExit(f"job {index} would be refused with code {refusal}")
        if moved is not None:
            self.splits = list(moved)
            self.moves.append((index, *moved))
        failed = acq_model.code_read_fails(job, part, self.splits, CODE_WORDS)
        status = acq_model.STATUS_CODE_ERROR if failed else 0
        self.jobs.append((line, self.code(addr, length), status))

    def write(self, out):
        with open(os.path.join(out, "snapshot.txt"), "w") as f:
            f.write("".join(f"{int(w):016x}\n" for w in self.beats))
        with open(os.path.join(out, "code.txt"), "w") as f:
            f.write("".join(f"@{address:x}\n{word:016x}\n"
                            for address, word in sorted(self.memory.items())))
        with open(os.path.join(out, "jobs.txt"), "w") as f:
            f.write("".join(line + "\n" for line, _, _ in self.jobs))
        with open(os.path.join(out, "expect.txt"), "w") as f:
            for line, bits, status in self.jobs:
                if status == 0:
                    f.write("0 " + acq_cases.expected_line(line, self.beats, bits) + "\n")
                else:
                    f.write(f"{status:x} 0 0 0 0 0\n")
        with open(os.path.join(out, "splits.txt"), "w") as f:
            f.write("".join(f"{job} {data} {pilot}\n" for job, data, pilot in self.moves))
        if self.frames:
            with open(os.path.join(out, "frames.txt"), "w") as f:
                f.write("".join(f"{job} {frame}\n" for job, frame in sorted(self.frames.items())))
        with open(os.path.join(out, "truth.txt"), "w") as f:
            f.write("0 0\n")
        for index, (line, _, status) in enumerate(self.jobs):
            job = job_of_line(line)
            starts = word_starts(job["code_rate"], job["log2_points"], job["code_length"])
            print(f"job {index}: n {job['log2_points']}, code_rate {job['code_rate']:08x}, "
                  f"{-(-job['code_length'] // WORD_CHIPS)} words, {len(starts) + 1} word entries, "
                  f"status {status}")


def scenario_slot(case):
    case.add(0, 0, 4092, 14, SLOT_CODE_RATE)

    # Every word of 64 chips, so all but the last of the code, lasts 129 points
    starts = word_starts(SLOT_CODE_RATE, 14)
    if not np.array_equal(starts, 129 * np.arange(1, len(starts) + 1)):
        raise SystemExit("the words of the slot case do not last 129 points")


def scenario_rates(case):
    frame = int(os.environ.get("ACQ_FRAME", "6"))

    # Words of exactly 128 + k points, on the 4,092-chip code
    aligned = [period_rate(128 + k) for k in range(frame + 1)]
    if frame == 6:
        aligned.append(SLOT_CODE_RATE)
    for index, rate in enumerate(aligned):
        period = round(2**38 / rate)
        starts = word_starts(rate, 12)
        if not np.array_equal(starts, period * np.arange(1, len(starts) + 1)):
            raise SystemExit(f"rate {rate:08x} does not start its words every {period} points")
        part = index % 2
        case.add(part, part * CODE_SPLIT + 64 * index, 4092, 12, rate, signal=index % 4)

    # Word starts that drift across the frame, on codes that wrap within the job
    drifting = [(128.5, 300), (129.75, 1023), (131.2, 300), (133.6, 4092)]
    for index, (period, length) in enumerate(drifting):
        part = index % 2
        case.add(part, part * CODE_SPLIT + 640 + 64 * index, length, 10,
                 int(round(2**38 / period)), pilot=index // 2)

    # Slower codes, down to one that stays in its first word
    slow = [1 << 30, 0x3FF00000, 0x12345678, 1 << 20]
    for index, rate in enumerate(slow):
        part = index % 2
        case.add(part, part * CODE_SPLIT + 1024 + 64 * index, 4092, 10, rate)


def scenario_reached(case):
    # A's words 1,010 to 1,031 leave its region, and then its word 931 alone
    case.add(0, 1000, 4092, 12, 1 << 31, moved=(1010, CODE_SPLIT))
    case.add(0, 900, 4092, 12, 1 << 31, moved=(931, CODE_SPLIT))
    case.add(0, 0, 4092, 10, 0x3FF00000)
    case.add(1, 931, 4092, 10, 1 << 31)


def scenario_ahead(case):
    # The chip reaches words 0 to 31 and the split moves to word 32
    case.add(0, 1000, 4092, 12, 1 << 31, pilot=1, moved=(CODE_SPLIT, 1032))
    case.add(0, 1000, 4092, 12, period_rate(130), moved=(1032, 1032))
    for line, _, _ in case.jobs:
        job = job_of_line(line)
        last = int(((np.uint64((1 << job["log2_points"]) - 1) * np.uint64(job["code_rate"]))
                    >> np.uint64(32)) // np.uint64(WORD_CHIPS))
        if last != 31:
            raise SystemExit(f"the chip reaches word {last}, not 31")


def scenario_one_word(case):
    case.add(0, 0, 64, 12, 1 << 31)
    case.add(0, 1, 37, 10, SLOT_CODE_RATE, signal=CBOC_PILOT)
    case.add(1, CODE_SPLIT, 1, 10, 1 << 30)
    case.add(1, CODE_SPLIT + 10, 100, 12, 1 << 31, pilot=1, signal=BOC11)
    case.add(0, 5, 128, 10, period_rate(131), pilot=1, signal=CBOC_DATA)


def short_wraps(code_rate, log2_points, code_length):
    """Points spent in the last word before each wrap of the chip into word 0."""
    starts = word_starts(code_rate, log2_points, code_length)
    chips = (starts.astype(np.uint64) * np.uint64(code_rate)) >> np.uint64(32)
    words = (chips % np.uint64(code_length)) // np.uint64(WORD_CHIPS)
    entries = np.concatenate(([0], starts))
    return [int(entries[e + 1] - entries[e]) for e in range(1, len(starts)) if words[e] == 0]


def scenario_short_word(case):
    # Code lengths of 64 k + 1 to 64 k + 3 chips, with k of 2 (about 15 wraps
    # at 4,096 points) and 64 (one wrap at 16,384 points), so the last word
    # lasts 2 to 7 points. A last word of exactly F + 4 points, which must not
    # wait, comes from 133 chips at 2^31 in the frame of 6 and from 131 chips
    # at words of 134.3 points in the frame of 3. Rates below 2^31 place the
    # reads of word 0 in every slot of the frame.
    jobs = [
        (6, 129, 1 << 31, 12), (6, 129, 0x7F800000, 12), (6, 130, 0x7FC00000, 12),
        (6, 131, 0x7FE00000, 12), (6, 131, 0x7F000000, 10), (6, 130, 1 << 31, 10),
        (6, 4097, 1 << 31, 14), (6, 4098, 0x7FC00000, 14), (6, 4099, 0x7F000000, 14),
        (6, 133, 1 << 31, 10), (6, 132, 0x7A000000, 12), (6, 129, SLOT_CODE_RATE, 12),
        (6, 130, int(round(2**38 / 129.5)), 12), (6, 131, int(round(2**38 / 130.5)), 12),
        (3, 129, 0x7F800000, 12), (3, 130, 0x7FC00000, 12), (3, 131, 0x7F400000, 12),
        (3, 131, 0x7A000000, 12), (3, 132, 1 << 31, 10), (3, 4097, 0x7FE00000, 14),
        (3, 4099, 1 << 31, 14),
    ]
    free = [0, CODE_SPLIT]
    for index, (frame, length, rate, log2_points) in enumerate(jobs):
        part = index % 2
        case.frames[len(case.jobs)] = frame
        case.add(part, free[part], length, log2_points, rate, signal=index % 4,
                 pilot=(index // 2) % 2)
        free[part] += -(-length // WORD_CHIPS)
        spent = short_wraps(rate, log2_points, length)
        if not spent:
            raise SystemExit(f"job {index} never wraps into word 0")
        short = [points for points in spent if points < frame + 4]
        print(f"job {index}: frame {frame}, last word of {length % WORD_CHIPS} chips, "
              f"{len(spent)} wraps after {min(spent)} to {max(spent)} points, "
              f"{len(short)} after fewer than F + 4 = {frame + 4}")


def main():
    out = os.environ.get("OUT", ".")
    scenario = os.environ.get("ACQ_SCENARIO", "slot")
    frame = os.environ.get("ACQ_FRAME", "6")
    name = {"slot": "acq_code_slot", "rates": f"acq_code_rates_frame_{frame}",
            "reached": "acq_code_reached", "ahead": "acq_code_ahead",
            "one_word": "acq_code_one_word", "short_word": "acq_code_short_word"}[scenario]
    case = Case(name)
    {"slot": scenario_slot, "rates": scenario_rates, "reached": scenario_reached,
     "ahead": scenario_ahead, "one_word": scenario_one_word,
     "short_word": scenario_short_word}[scenario](case)
    case.write(out)


if __name__ == "__main__":
    main()
