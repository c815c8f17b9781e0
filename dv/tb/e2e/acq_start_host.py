#!/usr/bin/env python3
# =============================================================================
# acq_start_host.py : host steps from an E1 peak to a tracking START
# =============================================================================
"""Host steps of an E1 cold start for the top-level bench."""
import argparse
import json
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "gen"))
sys.path.insert(0, os.path.join(HERE, "..", "acq"))
import acq_cases  # noqa: E402
import codes  # noqa: E402
import e2e_channel  # noqa: E402
import loopsig  # noqa: E402

# =============================================================================
# Signal and build
# =============================================================================
FS = 24.552e6
CARRIER_HZ = 1575.42e6
CHIP_RATE = 1.023e6
CODE_LENGTH = 4092
PERIOD_S = CODE_LENGTH / CHIP_RATE
UNITS = 2**32

# Tap offsets of word 5, and the prompt's lead on chip 0 at a fresh start
EARLY_OFFSET = 0x1000
VERY_OFFSET = 0x4000
PROMPT_LEAD = max(EARLY_OFFSET, VERY_OFFSET) / 2**16

CODE_BASE = 64
SEARCH_OFFSETS = (-1.0, -0.5, 0.0, 0.5, 1.0)
TRACK_SLOT = len(SEARCH_OFFSETS)
FIT_STEP = 0.002

# Acquisition job, one primary period per block
LOG2_POINTS = 14
FFT_RATE = 4.096e6
SIGNAL_CBOC_PILOT = 3
DOPPLER_FIRST = -4
DOPPLER_BINS = 9
START_WORD = 2
LENGTH_WORDS = 770
RING_WORD_SAMPLES = 128

# Loop settings of the E1 pilot, from the cold-start table
LOOP = dict(signal="e1", pll_bw=10.0, fll_bw=2.0, dll_bw=3.0, sec_length=25, boc=False,
            pll_order=2, sync_data=False)

# Samples between the write index and the earliest start
START_MARGIN = 2048


def resample_word():
    return acq_cases.rate_word(FFT_RATE / FS)


def code_rate_word():
    return acq_cases.rate_word(CHIP_RATE / FFT_RATE)


def point_offset():
    """Mean lag of transform point k behind input sample k / resample ratio, in points."""
    points = 1 << LOG2_POINTS
    count = LENGTH_WORDS * RING_WORD_SAMPLES
    centres = acq_cases.point_centres(count, resample_word())[:points]
    return float(np.mean(centres * FFT_RATE / FS - np.arange(points)))


def chips_per_sample(doppler_hz):
    return CHIP_RATE * (1.0 + doppler_hz / CARRIER_HZ) / FS


def read_json(path):
    with open(path, encoding="ascii") as handle:
        return json.load(handle)


def write_json(path, value):
    with open(path, "w", encoding="ascii") as handle:
        json.dump(value, handle, indent=2)


# =============================================================================
# Plan
# =============================================================================
def plan(out):
    info = read_json(os.path.join(out, "siggen.json"))
    signals = [s for s in info["signals"] if s["kind"] == "gal_e1"]
    if len(signals) != 1 or len(info["signals"]) != 1:
        raise SystemExit("acq_start_host: siggen must carry exactly one gal_e1 signal")
    signal = signals[0]
    prn = signal["prn"]

    # Search channels start open loop, the tracking channel closed loop
    lines = []
    for slot in range(TRACK_SLOT + 1):
        closed = slot == TRACK_SLOT
        chan_lines = e2e_channel.channel_lines(slot, "e1_pilot", prn, slot, 0, 0, 0, 0.0,
                                               (CODE_BASE, CODE_BASE, 0, 0), "small")
        if closed:
            loop = loopsig.loop_words(loopsig.SIGNALS["e1"], argparse.Namespace(**LOOP), FS)
            fixed = []
            for text in chan_lines:
                fields = text.split()
                if fields[0] == "cfg":
                    word = int(fields[2])
                    value = int(fields[3], 16)
                    if word == 0:
                        value |= 1 << 17
                    elif 8 <= word < 16:
                        value = loop[word - 8]
                    text = f"cfg {slot} {word} {value:08x}"
                fixed.append(text)
            chan_lines = [fixed[0], f"closed {slot}"] + fixed[1:]
        lines += chan_lines
    with open(os.path.join(out, "channel.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")

    # Capture and job registers
    points = 1 << LOG2_POINTS
    job = dict(start_word=START_WORD, length_words=LENGTH_WORDS,
               snapshot_beats=LENGTH_WORDS * 8, code_addr=CODE_BASE, code_length=CODE_LENGTH,
               mode=SIGNAL_CBOC_PILOT | LOG2_POINTS << 4 | 1 << 8 | 1 << 16,
               resample_rate=resample_word(), code_rate=code_rate_word(),
               doppler=(DOPPLER_FIRST & 0x3FFF) | 1 << 16, bins=DOPPLER_BINS)
    with open(os.path.join(out, "acq_job.txt"), "w", encoding="ascii") as handle:
        for key, value in job.items():
            handle.write(f"{key} {value:x}\n")

    # Expected peak from the signal parameters at the first captured sample
    first = START_WORD * RING_WORD_SAMPLES
    chip = signal["code_phase_chips"] + chips_per_sample(signal["doppler_hz"]) * first
    delay = (-(chip / (code_rate_word() / UNITS) + point_offset())) % points
    bin_hz = FFT_RATE / points
    with open(os.path.join(out, "truth.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{delay:.4f} {signal['doppler_hz'] / bin_hz:.4f}\n")
    write_json(os.path.join(out, "host_state.json"),
               dict(truth_doppler_hz=signal["doppler_hz"],
                    truth_code_phase=signal["code_phase_chips"], bin_hz=bin_hz))

    with open(os.path.join(out, "host.sh"), "w", encoding="ascii") as handle:
        handle.write(f'exec python3 "{os.path.abspath(__file__)}" "$@" --dir .\n')
    print(f"acq_start_host: PRN {prn}, peak expected at delay {delay:.3f} points, "
          f"bin {signal['doppler_hz'] / bin_hz:.3f}")


# =============================================================================
# Start settings
# =============================================================================
def place(chip_at_capture, doppler_hz, capture_sample, widx):
    """First sample at or after widx + margin whose prompt lead lies on the signal's chip
    0, and the code fraction left over, for a channel at a given Doppler."""
    rate = chips_per_sample(doppler_hz)
    earliest = widx + START_MARGIN
    chip = chip_at_capture + rate * (earliest - capture_sample)
    ahead = (PROMPT_LEAD - chip) % CODE_LENGTH
    first = earliest + math.ceil(ahead / rate)
    fraction = (chip + rate * (first - earliest) - PROMPT_LEAD) % CODE_LENGTH
    if fraction >= 1.0:
        raise SystemExit(f"acq_start_host: code fraction {fraction} at sample {first}")
    return first, min(int(fraction * UNITS), UNITS - 1)


def fraction_at(chip_at_capture, doppler_hz, capture_sample, first):
    """Code fraction of a channel whose offset moves its chip by less than a thousandth
    from the centre's over the wait, so a lead just below chip 0 is taken as chip 0."""
    chip = chip_at_capture + chips_per_sample(doppler_hz) * (first - capture_sample)
    fraction = (chip - PROMPT_LEAD + 0.5) % CODE_LENGTH - 0.5
    if not -0.01 < fraction < 1.0:
        raise SystemExit(f"acq_start_host: code fraction {fraction} at sample {first}")
    return min(max(int(fraction * UNITS), 0), UNITS - 1)


def nco_words(doppler_hz):
    carrier = int(round(doppler_hz / FS * UNITS)) & 0xFFFFFFFF
    code = int(chips_per_sample(doppler_hz) * UNITS)
    return carrier, code


def truth_chip(state, sample):
    return (state["truth_code_phase"]
            + chips_per_sample(state["truth_doppler_hz"]) * sample) % CODE_LENGTH


def chip_error(state, sample, fraction):
    prompt = PROMPT_LEAD + fraction / UNITS
    return (prompt - truth_chip(state, sample) + CODE_LENGTH / 2) % CODE_LENGTH \
        - CODE_LENGTH / 2


def start(directory, widx):
    state = read_json(os.path.join(directory, "host_state.json"))
    with open(os.path.join(directory, "peak.txt"), encoding="ascii") as handle:
        delay, doppler_bin, capture_sample = (int(x) for x in handle.read().split())
    chip = (-(delay + point_offset()) * code_rate_word() / UNITS) % CODE_LENGTH
    peak_hz = doppler_bin * state["bin_hz"]
    state.update(peak_hz=peak_hz, chip_at_capture=chip, capture_sample=capture_sample)

    centre = SEARCH_OFFSETS.index(0.0)
    first, _ = place(chip, peak_hz, capture_sample, widx)
    lines = [f"first {first}"]
    for slot, offset in enumerate(SEARCH_OFFSETS):
        doppler = peak_hz + offset / PERIOD_S
        fraction = fraction_at(chip, doppler, capture_sample, first)
        carrier, code = nco_words(doppler)
        lines += [f"cfg {slot} 1 {carrier:08x}", f"cfg {slot} 3 {code:08x}",
                  f"cfg {slot} 4 {fraction:08x}"]
        if slot == centre:
            state["search_error"] = chip_error(state, first, fraction)
    with open(os.path.join(directory, "search.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    write_json(os.path.join(directory, "host_state.json"), state)
    print(f"acq_start_host: peak {peak_hz:.1f} Hz, chip {chip:.4f} at sample {capture_sample}, "
          f"search from sample {first}, code error {state['search_error']:+.4f} chip")


# =============================================================================
# Fit and tracking start
# =============================================================================
def response(x):
    """Power response of a one-period dump to a frequency offset of x times 1/T."""
    return np.sinc(x) ** 2


def fit(directory, widx):
    state = read_json(os.path.join(directory, "host_state.json"))
    records = np.loadtxt(os.path.join(directory, "records.txt"), dtype=np.uint64, ndmin=2)
    sums = np.zeros(len(SEARCH_OFFSETS))
    counts = np.zeros(len(SEARCH_OFFSETS))
    for row in records:
        slot = int(row[0])
        words = row[1:]

        def power(word):
            i = int(np.int32(np.uint32(int(word) & 0xFFFFFFFF)))
            q = int(np.int32(np.uint32(int(word) >> 32)))
            return float(i * i + q * q)
        sums[slot] += power(words[5]) + power(words[8]) - 2.0 * power(words[9])
        counts[slot] += 1
    if np.any(counts == 0):
        raise SystemExit("acq_start_host: a search channel has no record")
    averages = sums / counts

    # Least squares in a for every x of the grid, then the x of least residual
    offsets = np.array(SEARCH_OFFSETS)
    grid = np.arange(-1.5, 1.5 + FIT_STEP / 2, FIT_STEP)
    shape = response(grid[:, None] - offsets[None, :])
    scale = (shape @ averages) / np.sum(shape * shape, axis=1)
    residual = np.sum((averages[None, :] - scale[:, None] * shape) ** 2, axis=1)
    best = grid[int(np.argmin(residual))]
    estimate = state["peak_hz"] + best / PERIOD_S

    first, fraction = place(state["chip_at_capture"], estimate, state["capture_sample"], widx)
    carrier, code = nco_words(estimate)
    error = chip_error(state, first, fraction)
    lines = [f"first {first}",
             f"cfg {TRACK_SLOT} 1 {carrier:08x}", f"cfg {TRACK_SLOT} 3 {code:08x}",
             f"cfg {TRACK_SLOT} 4 {fraction:08x}",
             f"estimate {estimate:.3f} {state['truth_doppler_hz']:.3f} {error:.5f}"]
    with open(os.path.join(directory, "track.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print("acq_start_host: search powers " + " ".join(f"{a:.0f}" for a in averages))
    print(f"acq_start_host: fit {best:+.3f}/T, estimate {estimate:.2f} Hz "
          f"(signal {state['truth_doppler_hz']:.2f} Hz), tracking from sample {first}, "
          f"code error {error:+.4f} chip")


# =============================================================================
# Main
# =============================================================================
def main(argv):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("step", choices=("plan", "start", "fit"))
    parser.add_argument("widx", nargs="?", type=int, default=0)
    parser.add_argument("--out", default=".")
    parser.add_argument("--dir", default=None)
    args = parser.parse_args(argv)
    directory = args.dir or args.out
    if args.step == "plan":
        plan(directory)
    elif args.step == "start":
        start(directory, args.widx)
    else:
        fit(directory, args.widx)


if __name__ == "__main__":
    main(sys.argv[1:])
