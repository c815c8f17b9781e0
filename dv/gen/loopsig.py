#!/usr/bin/env python3
# =============================================================================
# loopsig.py : two-bit band samples for the loop benches
# =============================================================================
"""Write the 2-bit samples and channel plan of one tracked signal.

samples.q2 holds one byte per sample with the sn_q2_sample_t bits
(i_sign, i_mag, q_sign, q_mag from bit 3 down). loopsig.json holds the
signal truth, and plan.txt the channel plan for the bench: configuration
words, code SRAM words, the band and the start sample. Samples are written in
chunks so that a 4 s run fits in memory.
"""

import argparse
import hashlib
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import codes  # noqa: E402

# =============================================================================
# Constants
# =============================================================================
CORE_HZ = 98.208e6
UNITS = 2**32
CHUNK = 1 << 20

MOD_BPSK = 0
MOD_CBOC_DATA = 2
MOD_CBOC_PILOT = 3
MOD_ALTBOC = 4

CBOC_P = np.sqrt(10.0 / 11.0)
CBOC_Q = np.sqrt(1.0 / 11.0)

# Two-bit magnitude threshold in noise sigmas
Q2_THRESHOLD = 1.0

SIGNALS = {
    "e1": dict(band=0, rate_div=4, carrier_hz=1575.42e6, chip_rate=1.023e6, length=4092,
               components=["e1b", "e1c"], pilot_mod=MOD_CBOC_PILOT, data_mod=MOD_CBOC_DATA,
               pilot_gen=1, data_gen=0, epoch_gen=1),
    "e5": dict(band=2, rate_div=2, carrier_hz=1191.795e6, chip_rate=10.23e6, length=10230,
               components=["e5ai", "e5aq", "e5bi", "e5bq"], pilot_mod=MOD_ALTBOC,
               data_mod=MOD_ALTBOC, pilot_gen=1, data_gen=0, epoch_gen=1),
}

# BPSK signals with the data component in I and the pilot in Q. The E5a and E5b
# entries stand for one AltBOC lobe tracked as BPSK(10).
for name, band, rate_div, carrier_hz, chip_rate, length, components in (
        ("l5", 2, 2, 1176.45e6, 10.23e6, 10230, ["l5i", "l5q"]),
        ("e5a", 2, 2, 1176.45e6, 10.23e6, 10230, ["e5ai", "e5aq"]),
        ("e5b", 2, 2, 1207.14e6, 10.23e6, 10230, ["e5bi", "e5bq"]),
        ("e6", 3, 4, 1278.75e6, 5.115e6, 5115, ["e6b", "e6c"])):
    SIGNALS[name] = dict(band=band, rate_div=rate_div, carrier_hz=carrier_hz,
                         chip_rate=chip_rate, length=length, components=components,
                         pilot_mod=MOD_BPSK, data_mod=MOD_BPSK, pilot_gen=1, data_gen=0,
                         epoch_gen=1, bpsk=True)

# Data symbols last this many primary periods on each data component
SYMBOL_PERIODS = {"e1b": 1, "e5ai": 20, "e5bi": 4, "l5i": 10, "e6b": 1}

# Early and late taps at 1/16 chip. The very-early and very-late taps sit on the
# side peaks (1/2 chip) of the BOC check, because at 1/4 chip their powers are
# equal on either side peak and the check cannot tell the jump direction.
EARLY_OFFSET = 0x1000
VERY_OFFSET = 0x8000

# Loop settings not derived from bandwidths
AVG_SHIFT = 4
PHASE_THRESHOLD = 0.4
SNR_THRESHOLD = 0.5
BOC_THRESHOLD = 1.0


# =============================================================================
# Seeds
# =============================================================================
def seed_of(name):
    """Integer seed of a readable seed name."""
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


# =============================================================================
# Signal truth
# =============================================================================
class Truth:
    """Carrier and code of the signal as functions of the sample index."""

    def __init__(self, spec, args, start):
        self.fs = CORE_HZ / spec["rate_div"]
        self.carrier_hz = spec["carrier_hz"]
        self.chip_rate = spec["chip_rate"]
        self.doppler = args.doppler
        self.doppler_rate = args.doppler_rate
        self.carrier_phase = args.carrier_phase
        self.start = start
        offset = max(EARLY_OFFSET, VERY_OFFSET) / 2.0**16
        self.code_at_start = offset + args.code_error
        self.code_zero = 0.0
        self.code_zero = self.code_at_start - self.chips(np.array([start]))[0]

    def seconds(self, n):
        return np.asarray(n, dtype=np.float64) / self.fs

    def doppler_cycles(self, n):
        t = self.seconds(n)
        return self.doppler * t + 0.5 * self.doppler_rate * t * t

    def carrier_cycles(self, n):
        return self.doppler_cycles(n) + self.carrier_phase / (2.0 * np.pi)

    def chips(self, n):
        t = self.seconds(n)
        return self.code_zero + self.chip_rate * (t + self.doppler_cycles(n) / self.carrier_hz)

    def frequency(self, n):
        return self.doppler + self.doppler_rate * self.seconds(n)


def amplitude_profile(args, fs):
    """List of (first sample, amplitude) from the C/N0 profile.

    With --pilot-cn0 the figures are those of the pilot component, which
    carries half the power of either signal.
    """
    steps = [(0, args.cn0)]
    for text in args.cn0_step:
        ms, value = text.split(":")
        steps.append((int(round(float(ms) * 1e-3 * fs)), None if value == "off" else float(value)))
    n0 = 2.0 / fs
    share = 2.0 if args.pilot_cn0 else 1.0
    return [(first, 0.0 if cn0 is None else np.sqrt(share * 10.0 ** (cn0 / 10.0) * n0))
            for first, cn0 in sorted(steps)]


# =============================================================================
# Waveforms
# =============================================================================
def square(cycles):
    return np.where(np.mod(cycles, 1.0) < 0.5, 1.0, -1.0)


class Components:
    """Tiered chips of every component, with data symbols drawn up front."""

    def __init__(self, spec, prn, periods, rng, secondary_offset=0):
        self.length = spec["length"]
        self.secondary_offset = secondary_offset
        self.primary = {}
        self.secondary = {}
        self.symbols = {}
        for name in spec["components"]:
            self.primary[name] = codes.get_code(name, prn).astype(np.float64)
            self.secondary[name] = codes.get_secondary(name).astype(np.float64)
            if name in SYMBOL_PERIODS:
                count = (periods + secondary_offset) // SYMBOL_PERIODS[name] + 2
                self.symbols[name] = rng.choice([-1.0, 1.0], size=count)

    def chips(self, name, chip_pos):
        whole = np.floor(chip_pos).astype(np.int64)
        period = np.floor_divide(whole, self.length)
        value = self.primary[name][np.mod(whole, self.length)]
        value = value * self.secondary[name][np.mod(period + self.secondary_offset,
                                                    self.secondary[name].size)]
        if name in self.symbols:
            symbols = self.symbols[name]
            # Symbols start with the secondary code, as in the signal plan
            value = value * symbols[np.mod(np.floor_divide(period + self.secondary_offset,
                                                           SYMBOL_PERIODS[name]), symbols.size)]
        return value


def envelope(kind, parts, chip_pos):
    """Unit-power complex envelope at the given chip positions."""
    if SIGNALS[kind].get("bpsk"):
        data, pilot = SIGNALS[kind]["components"]
        value = parts.chips(data, chip_pos) + 1j * parts.chips(pilot, chip_pos)
        return value / np.sqrt(2.0)

    if kind == "e1":
        boc1 = square(chip_pos)
        boc6 = square(6.0 * chip_pos)
        data = parts.chips("e1b", chip_pos)
        pilot = parts.chips("e1c", chip_pos)
        value = (data * (CBOC_P * boc1 + CBOC_Q * boc6)
                 - pilot * (CBOC_P * boc1 - CBOC_Q * boc6)) / np.sqrt(2.0)
        return value.astype(np.complex128)

    a_i = parts.chips("e5ai", chip_pos)
    a_q = parts.chips("e5aq", chip_pos)
    b_i = parts.chips("e5bi", chip_pos)
    b_q = parts.chips("e5bq", chip_pos)
    step = np.floor(8.0 * np.mod(1.5 * chip_pos, 1.0)) + 0.5
    rotor = np.exp(2j * np.pi * step / 8.0)
    return ((a_i + 1j * a_q) * np.conj(rotor) + (b_i + 1j * b_q) * rotor) / 2.0


def dll_slope(kind):
    """Slope of the normalized early-minus-late discriminator per chip of code error."""
    rng = np.random.default_rng(seed_of("loopsig/dll_slope"))
    chips = 4000
    step = 1.0 / 384.0
    y = np.arange(0.0, chips - 4.0, step)
    names = ["p", "q"]
    code = {name: rng.choice([-1.0, 1.0], size=chips) for name in names}

    def replica(phase):
        whole = np.floor(phase).astype(np.int64)
        frac = phase - whole
        if SIGNALS[kind].get("bpsk"):
            return code["p"][whole]
        if kind == "e1":
            s1 = np.where(frac < 0.5, 1.0, -1.0)
            s6 = np.where(np.mod(np.floor(12.0 * frac), 2) == 0, 1.0, -1.0)
            return code["p"][whole] * (CBOC_P * s1 - CBOC_Q * s6)
        k = np.mod(np.floor(12.0 * frac) + 4 * np.mod(whole, 2), 8)
        angle = np.pi / 8.0 + k * np.pi / 4.0
        p, q = code["p"][whole], code["q"][whole]
        return (p - q) * np.sin(angle) + 1j * (p + q) * np.cos(angle)

    signal = replica(y + 1.0)
    offset = EARLY_OFFSET / 65536.0
    tau = 0.01

    def discriminator(error):
        early = abs(np.mean(signal * np.conj(replica(y + 1.0 + error - offset))))
        late = abs(np.mean(signal * np.conj(replica(y + 1.0 + error + offset))))
        return (early - late) / (early + late)

    return (discriminator(tau) - discriminator(-tau)) / (2.0 * tau)


def coefficient(gain):
    """Coefficient-format word (mantissa 10:0, exponent 15:11) of a gain in rate units."""
    value = gain * 2.0**48
    if value <= 0.0:
        return 0
    exponent = max(0, int(np.ceil(np.log2(value / 2047.0))))
    mantissa = int(round(value / 2.0**exponent))
    if mantissa > 2047:
        mantissa //= 2
        exponent += 1
    if exponent > 31:
        raise SystemExit(f"loopsig: gain {gain} out of range")
    return mantissa | (exponent << 11)


def loop_words(spec, args, fs, periods=1, pll_bw=None):
    """Configuration words 8 to 15 from the loop bandwidths, for dumps of some periods."""
    period = periods * spec["length"] / spec["chip_rate"]
    pll_bw = args.pll_bw if pll_bw is None else pll_bw
    words = [0] * 8
    words[0] = ((1 if args.sync_data else 0) | (1 if args.fll_bw > 0 else 0) << 1
                | (1 if args.boc else 0) << 2
                | (args.sec_length << 8) | (AVG_SHIFT << 16) | (1 << 24))
    words[1] = int(round(spec["chip_rate"] / spec["carrier_hz"] * UNITS))

    # Carrier loop, phase error in turns, rates in cycles per sample
    if args.pll_order == 3:
        w0 = pll_bw / 0.7845
        c1, c2, c3 = 2.4 * w0 / fs, 1.1 * w0**2 * period / fs, w0**3 * period**2 / fs
    else:
        w0 = pll_bw / 0.53
        c1, c2, c3 = np.sqrt(2.0) * w0 / fs, w0**2 * period / fs, 0.0
    f1 = 4.0 * args.fll_bw / fs
    k1 = 4.0 * args.dll_bw / (fs * dll_slope(args.signal))
    words[2] = coefficient(c1) | (coefficient(c2) << 16)
    words[3] = coefficient(c3) | (coefficient(f1) << 16)
    words[4] = coefficient(k1) << 16
    words[5] = int(round(PHASE_THRESHOLD * 65536)) << 16
    words[6] = int(round(SNR_THRESHOLD * 256)) | (int(round(BOC_THRESHOLD * 256)) << 16)
    words[7] = int(round(2**14 / requantizer_loss(Q2_THRESHOLD)))
    return words


def requantizer_loss(threshold):
    """SNR factor of the 2-bit levels 1 and 3 at a threshold in noise sigmas."""
    density = math.exp(-0.5 * threshold**2) / math.sqrt(2.0 * math.pi)
    tail = 0.5 * math.erfc(threshold / math.sqrt(2.0))
    gain = 2.0 / math.sqrt(2.0 * math.pi) + 4.0 * density
    return gain**2 / (1.0 + 16.0 * tail)


def quantize(samples):
    """sn_q2_sample_t codes of complex samples in noise sigmas."""
    i_sign = (samples.real < 0).astype(np.uint8)
    q_sign = (samples.imag < 0).astype(np.uint8)
    i_mag = (np.abs(samples.real) >= Q2_THRESHOLD).astype(np.uint8)
    q_mag = (np.abs(samples.imag) >= Q2_THRESHOLD).astype(np.uint8)
    return (i_sign << 3) | (i_mag << 2) | (q_sign << 1) | q_mag


# =============================================================================
# Channel plan
# =============================================================================
def channel_plan(spec, args, truth):
    pilot_base, data_base = 256, 0
    fs = truth.fs
    words = [0] * 8
    pilot_gen = spec["data_gen"] if args.sync_data else spec["pilot_gen"]
    pilot_mod = spec["data_mod"] if args.data_taps else spec["pilot_mod"]
    words[0] = (pilot_mod | (spec["data_mod"] << 4) | (pilot_gen << 8)
                | (spec["data_gen"] << 10) | (spec["epoch_gen"] << 12)
                | (1 << 17 if args.sec_wait else 0))
    nco_hz = truth.frequency(args.start) + args.carrier_error
    words[1] = int(round(nco_hz / fs * UNITS)) & 0xFFFFFFFF
    # The code seed carries the same Doppler as the carrier seed, because the code loop's
    # aiding counts carrier rate changes from the carrier seed.
    code_hz = spec["chip_rate"] * (1.0 + nco_hz / spec["carrier_hz"])
    words[3] = int(code_hz / fs * UNITS)
    words[5] = EARLY_OFFSET | (VERY_OFFSET << 16)
    words[6] = 1
    words[7] = seed_of(args.seed_name + "/noise") & 0xFFFFF
    words += loop_words(spec, args, fs)

    generators = []
    memory = []
    for g, name in enumerate(spec["components"]):
        if codes.SIGNALS[name].kind == "memory":
            base = data_base if g == 0 else pilot_base
            generators.append((name, args.prn, base))
            memory += [(g, base + k, value)
                       for k, value in enumerate(codes.memory_words(name, args.prn))]
        else:
            generators.append((name, args.prn))
    code_words = codes.code_config_words(generators)

    # For sync the pilot generator keeps its chips but runs without its secondary code, unless
    # the lane holds every secondary code until the switch
    if args.sec_length and not args.sec_wait:
        first = 12 * pilot_gen
        if (code_words[first] >> 8) & 0x7F != args.sec_length:
            raise SystemExit(f"loopsig: the pilot secondary code is not {args.sec_length} chips")
        code_words[first] &= ~(0x7F << 8)

    # A held secondary code must repeat within the sync length, or the store refuses the setup,
    # so a generator that is not synchronized runs without its secondary code
    if args.sec_length and args.sec_wait:
        for g in range(len(generators)):
            length = (code_words[12 * g] >> 8) & 0x7F
            if length > 1 and args.sec_length % length:
                code_words[12 * g] &= ~(0x7F << 8)
    words += code_words
    plan = dict(cfg=words, code=memory, start=args.start, band=spec["band"],
                closed=not args.open_loop)
    if args.lengthen:
        longer = loop_words(spec, args, fs, args.lengthen, args.pll_bw_long or args.pll_bw)
        plan["lengthen"] = dict(periods=args.lengthen, words=longer[2:6])
    return plan


def mode_schedule(args):
    """Epochs at which the loop mode changes, alternating from closed loop."""
    rng = np.random.default_rng(seed_of(args.seed_name + "/switches"))
    schedule = {}
    epoch = 0
    mode = 0
    for _ in range(args.switches):
        epoch += int(rng.integers(8, 40))
        if epoch >= args.epochs - 8:
            break
        schedule[epoch] = mode
        mode ^= 1
    return schedule


# =============================================================================
# Main
# =============================================================================
def parse_args(argv):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed-name", required=True)
    parser.add_argument("--signal", choices=sorted(SIGNALS), required=True)
    parser.add_argument("--prn", type=int, default=11)
    parser.add_argument("--epochs", type=int, required=True,
                        help="primary code periods of signal after the start")
    parser.add_argument("--start", type=int, default=4096, help="start sample of the channel")
    parser.add_argument("--cn0", type=float, default=45.0)
    parser.add_argument("--pilot-cn0", action="store_true",
                        help="C/N0 figures are those of the pilot component")
    parser.add_argument("--cn0-step", action="append", default=[],
                        help="MS:CN0 from MS on, CN0 'off' for a signal loss")
    parser.add_argument("--doppler", type=float, default=-800.0)
    parser.add_argument("--doppler-rate", type=float, default=0.0, help="Hz/s")
    parser.add_argument("--carrier-phase", type=float, default=0.7, help="radians at sample 0")
    parser.add_argument("--carrier-error", type=float, default=0.0,
                        help="initial NCO frequency minus the signal's, Hz")
    parser.add_argument("--code-error", type=float, default=0.0,
                        help="signal code minus the prompt at the start, chips")
    parser.add_argument("--open-loop", action="store_true", help="start in open loop")
    parser.add_argument("--pll-bw", type=float, default=10.0, help="PLL noise bandwidth, Hz")
    parser.add_argument("--pll-order", type=int, choices=(2, 3), default=2)
    parser.add_argument("--fll-bw", type=float, default=0.0, help="FLL assist bandwidth, 0 off")
    parser.add_argument("--dll-bw", type=float, default=1.0, help="code loop bandwidth, Hz")
    parser.add_argument("--boc", action="store_true", help="enable the BOC ambiguity check")
    parser.add_argument("--switches", type=int, default=0,
                        help="loop mode changes at random epochs, the first to open loop")
    parser.add_argument("--secondary-offset", type=int, default=0,
                        help="secondary chips by which the signal leads the channel's count")
    parser.add_argument("--keep-seeds", action="store_true",
                        help="the host closes the loops again without writing new seeds")
    parser.add_argument("--sec-length", type=int, default=0,
                        help="secondary code length for sync; the lane then runs without it")
    parser.add_argument("--sec-wait", action="store_true",
                        help="every secondary code held until the processor's switch")
    parser.add_argument("--lengthen", type=int, default=0,
                        help="periods per dump that the host commands after the switch")
    parser.add_argument("--pll-bw-long", type=float, default=0.0,
                        help="PLL noise bandwidth of the longer dumps, Hz, 0 for --pll-bw")
    parser.add_argument("--lose-first-switch", action="store_true",
                        help="open loop for the epoch of the first switch entry")
    parser.add_argument("--sync-data", action="store_true",
                        help="prompt taps and sync on the data component, Costas loop")
    parser.add_argument("--data-taps", action="store_true",
                        help="as --sync-data, with the data modulation on every tap")
    args = parser.parse_args(argv)
    args.sync_data |= args.data_taps
    return args


def main(argv):
    args = parse_args(argv)
    spec = SIGNALS[args.signal]
    os.makedirs(args.out, exist_ok=True)
    truth = Truth(spec, args, args.start)
    fs = truth.fs
    period_samples = spec["length"] / spec["chip_rate"] * fs
    count = args.start + int(np.ceil((args.epochs + 2) * period_samples))
    rng = np.random.default_rng(seed_of(args.seed_name))
    parts = Components(spec, args.prn, args.epochs + 4, rng, args.secondary_offset)
    profile = amplitude_profile(args, fs)

    with open(os.path.join(args.out, "samples.q2"), "wb") as handle:
        for first in range(0, count, CHUNK):
            n = np.arange(first, min(first + CHUNK, count), dtype=np.int64)
            amplitude = np.zeros(n.size)
            for step_first, value in profile:
                amplitude[n >= step_first] = value
            carrier = np.exp(2j * np.pi * truth.carrier_cycles(n))
            samples = amplitude * envelope(args.signal, parts, truth.chips(n)) * carrier
            samples += rng.standard_normal(n.size) + 1j * rng.standard_normal(n.size)
            handle.write(quantize(samples).tobytes())

    plan = channel_plan(spec, args, truth)
    schedule = mode_schedule(args)
    lines = [f"cfg {w} {value:08x}" for w, value in enumerate(plan["cfg"])]
    lines += [f"mode {epoch} {mode}" for epoch, mode in sorted(schedule.items())]
    lines += ["keep_seeds 1"] if args.keep_seeds else []
    if "lengthen" in plan:
        lines += ["lengthen %d " % plan["lengthen"]["periods"]
                  + " ".join(f"{w:08x}" for w in plan["lengthen"]["words"])]
    lines += ["lose_first_switch 1"] if args.lose_first_switch else []
    lines += [f"code {pilot} {addr} {value:016x}" for pilot, addr, value in plan["code"]]
    lines += [f"band {plan['band']}", f"start {plan['start']}", f"closed {int(plan['closed'])}"]
    with open(os.path.join(args.out, "plan.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")

    info = dict(signal=args.signal, seed_name=args.seed_name, seed=seed_of(args.seed_name),
                samples=count, fs=fs, epochs=args.epochs, cn0=args.cn0,
                cn0_step=args.cn0_step, doppler=args.doppler, doppler_rate=args.doppler_rate,
                carrier_phase=args.carrier_phase, carrier_error=args.carrier_error,
                code_error=args.code_error, secondary_offset=args.secondary_offset,
                carrier_hz=spec["carrier_hz"],
                chip_rate=spec["chip_rate"], length=spec["length"], code_zero=truth.code_zero,
                q2_threshold=Q2_THRESHOLD, prn=args.prn, components=spec["components"],
                plan=plan, keep_seeds=args.keep_seeds, lengthen=plan.get("lengthen"),
                lose_first_switch=args.lose_first_switch,
                schedule={str(k): dict(mode=v) for k, v in schedule.items()})
    with open(os.path.join(args.out, "loopsig.json"), "w", encoding="ascii") as handle:
        json.dump(info, handle, indent=1)
    print(f"loopsig: {args.signal} {count} samples at {fs / 1e6:.3f} Msps, seed {args.seed_name}")


if __name__ == "__main__":
    main(sys.argv[1:])
