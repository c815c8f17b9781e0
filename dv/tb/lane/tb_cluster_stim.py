#!/usr/bin/env python3
# =============================================================================
# tb_cluster_stim.py : ring samples and channel plans for the lane cluster
# =============================================================================
"""Write the ring samples and the channel plan of one lane-cluster scenario.

The plan (plan.txt) is read by the reference model and, through it, by the
testbench. Lines:

    code_words W
    split DATA PILOT                         code SRAM split between partitions
    band B FILE BLANKFILE|- WRITE_INDEX      2-bit samples, one byte each
    overrun B WORD                           ring word answered with overrun
    code PILOT ADDR HEX64                    code SRAM word loaded by the host
    chan C LANE BAND PART START DUMPS DEADLINE_ZERO
    cfg C WORD HEX32                         channel configuration word
    cmd C EPOCH SCR SCO SCP SMD JMP SLW STP MODE CARR CODE PHASE JUMP SLEW
    update C EPOCH CARR CODE JUMP            update entry of dump EPOCH
    update_sec C EPOCH CARR CODE JUMP INDEX  update entry that switches the secondary codes on
    meas SEQ S0 S1 S2 S3                     measurement epoch sample per band
"""

import argparse
import hashlib
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "gen"))
import codes  # noqa: E402

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
CORE_HZ = 98.208e6
UNREACHABLE = 2 ** 47
UNITS = 2 ** 32
WORD_SAMPLES = 128

BUILDS = {
    "large": dict(rates=[4, 4, 2, 4], code_words=6144, lanes=4),
    "small": dict(rates=[4, 4], code_words=3072, lanes=1),
}

MOD_BPSK = 0
MOD_BOC11 = 1
MOD_CBOC_DATA = 2
MOD_CBOC_PILOT = 3
MOD_ALTBOC = 4

# Signal kinds: components on generators 0..3, chip rate, modulations and
# generator roles (pilot, data, epoch)
KINDS = {
    "gps_l1ca": dict(gens=["gps_l1ca"], rate=1.023e6, pilot_mod=MOD_BPSK,
                     data_mod=MOD_BPSK, roles=(0, 0, 0)),
    "e1":       dict(gens=["e1b", "e1c"], rate=1.023e6, pilot_mod=MOD_CBOC_PILOT,
                     data_mod=MOD_CBOC_DATA, roles=(1, 0, 1)),
    "e1_boc":   dict(gens=["e1b", "e1c"], rate=1.023e6, pilot_mod=MOD_BOC11,
                     data_mod=MOD_BOC11, roles=(1, 0, 1)),
    "l2c":      dict(gens=["l2cm", "l2cl"], rate=1.023e6, pilot_mod=MOD_BPSK,
                     data_mod=MOD_BPSK, roles=(1, 0, 0), interleave=True),
    "e6":       dict(gens=["e6b", "e6c"], rate=5.115e6, pilot_mod=MOD_BPSK,
                     data_mod=MOD_BPSK, roles=(1, 0, 0)),
    "l5":       dict(gens=["l5i", "l5q"], rate=10.23e6, pilot_mod=MOD_BPSK,
                     data_mod=MOD_BPSK, roles=(1, 0, 0)),
    "e5a":      dict(gens=["e5ai", "e5aq"], rate=10.23e6, pilot_mod=MOD_BPSK,
                     data_mod=MOD_BPSK, roles=(1, 0, 0)),
    "e5b":      dict(gens=["e5bi", "e5bq"], rate=10.23e6, pilot_mod=MOD_BPSK,
                     data_mod=MOD_BPSK, roles=(1, 0, 0)),
    "e5":       dict(gens=["e5ai", "e5aq", "e5bi", "e5bq"], rate=10.23e6,
                     pilot_mod=MOD_ALTBOC, data_mod=MOD_ALTBOC, roles=(1, 0, 0)),
}

# Subcarrier offset of the E5 sidebands, cycles per chip (15.345 MHz / 10.23 MHz)
SIDEBAND = {"l5": -1.5, "e5a": -1.5, "e5b": 1.5}


def seed_of(name):
    """Integer seed of a readable seed name."""
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def s32(value):
    return int(value) & 0xFFFFFFFF


# -----------------------------------------------------------------------------
# Chips of a generator at lane chip indices
# -----------------------------------------------------------------------------
def tiered_bits(name, prn, index):
    primary = codes.get_code_bits(name, prn).astype(np.int64)
    secondary = codes.get_secondary_bits(name).astype(np.int64)
    length = len(primary)
    return primary[np.mod(index, length)] ^ secondary[np.mod(index // length, len(secondary))]


def lane_chip_values(kind, prn, lane_chip):
    """Chip values (+1/-1, 0 in a zero slot) of every generator of a kind."""
    spec = KINDS[kind]
    values = []
    for g, name in enumerate(spec["gens"]):
        if spec.get("interleave"):
            own = lane_chip // 2
            bits = tiered_bits(name, prn, own)
            value = 1 - 2 * bits
            value = np.where(np.mod(lane_chip, 2) == g, value, 0)
        else:
            value = 1 - 2 * tiered_bits(name, prn, lane_chip)
        values.append(value.astype(np.float64))
    return values


# -----------------------------------------------------------------------------
# Signals
# -----------------------------------------------------------------------------
class Signal:
    """One transmitted signal, positioned by the NCO words of a channel."""

    def __init__(self, kind, prn, band, start, psi, code_rate, carr_rate, carr_phase=0,
                 amplitude=1.0, sideband=0.0):
        self.kind = kind
        self.prn = prn
        self.band = band
        self.start = start
        self.psi = psi
        self.code_rate = code_rate
        self.carr_rate = carr_rate
        self.carr_phase = carr_phase
        self.amplitude = amplitude
        self.sideband = sideband

    def baseband(self, count):
        s = np.arange(count, dtype=np.int64)
        psi = self.psi + (s - self.start) * self.code_rate
        chip = np.floor_divide(psi, UNITS)
        frac = np.mod(psi, UNITS) / UNITS
        pos = psi / UNITS
        values = lane_chip_values(self.kind, self.prn, chip)

        if self.kind in ("gps_l1ca", "l2c"):
            wave = values[0] + values[1] if len(values) > 1 else values[0]
            wave = wave.astype(np.complex128)
        elif self.kind.startswith("e1"):
            s1 = np.where(frac < 0.5, 1.0, -1.0)
            s6 = np.where(np.mod(np.floor(12 * frac), 2) == 0, 1.0, -1.0)
            p, q = np.sqrt(10 / 11), np.sqrt(1 / 11)
            wave = (values[0] * (p * s1 + q * s6) + values[1] * (p * s1 - q * s6)) / np.sqrt(2)
            wave = wave.astype(np.complex128)
        elif self.kind == "e6":
            wave = ((values[0] + values[1]) / np.sqrt(2)).astype(np.complex128)
        elif self.kind in SIDEBAND:
            rotor = np.exp(2j * np.pi * self.sideband * pos)
            wave = (values[0] + 1j * values[1]) / np.sqrt(2) * rotor
        elif self.kind == "e5":
            rotor = np.exp(2j * np.pi * 1.5 * pos)
            wave = ((values[0] + 1j * values[1]) * np.conj(rotor)
                    + (values[2] + 1j * values[3]) * rotor) / 2.0
        else:
            raise ValueError(self.kind)

        phase = (self.carr_phase + (s - self.start) * self.carr_rate) / UNITS
        return self.amplitude * wave * np.exp(2j * np.pi * phase)


def quantize(samples, threshold):
    """2-bit samples as sn_q2_sample_t nibbles."""
    i_sign = (samples.real < 0).astype(np.uint8)
    q_sign = (samples.imag < 0).astype(np.uint8)
    i_mag = (np.abs(samples.real) > threshold).astype(np.uint8)
    q_mag = (np.abs(samples.imag) > threshold).astype(np.uint8)
    return (i_sign << 3) | (i_mag << 2) | (q_sign << 1) | q_mag


# -----------------------------------------------------------------------------
# Channels
# -----------------------------------------------------------------------------
class Channel:
    """A channel plan: lane words 0..15, code words 16..63 and its signal."""

    def __init__(self, chan, lane, band, kind, prn, start, build, part=0, dumps=2,
                 early=0x4000, very=0x8000, code_phase=0, doppler_hz=0.0, dump_periods=1,
                 sec_align=False, sec_wait=False, noise_seed=None, bases=(0, 0),
                 deadline_zero=False,
                 roles=None, pilot_mod=None, data_mod=None, reserved=0):
        self.chan = chan
        self.lane = lane
        self.band = band
        self.kind = kind
        self.prn = prn
        self.start = start
        self.part = part
        self.dumps = dumps
        self.deadline_zero = deadline_zero
        spec = KINDS[kind]
        rate_div = BUILDS[build]["rates"][band]
        fs = CORE_HZ / rate_div
        carrier_hz = {0: 1575.42e6, 1: 1227.60e6, 2: 1191.795e6, 3: 1278.75e6}[band]
        if build == "small" and band == 1:
            carrier_hz = 1176.45e6

        chip_rate = spec["rate"] * (1.0 + doppler_hz / carrier_hz)
        self.code_rate = int(round(chip_rate / fs * UNITS))
        # The sideband of an E5 lobe rides on the code, so the signal carries it
        # through its subcarrier and only the Doppler through its carrier
        self.sideband = 0.0
        if kind in SIDEBAND and not (build == "small" and band == 1):
            self.sideband = SIDEBAND[kind]
        self.doppler_rate = int(round(doppler_hz / fs * UNITS))
        self.carr_rate = int(round((doppler_hz + self.sideband * spec["rate"]) / fs * UNITS))
        self.carr_phase = 0
        self.early = early
        self.very = very
        self.code_phase = code_phase
        self.psi = (max(early, very) << 16) + code_phase

        pilot_gen, data_gen, epoch_gen = roles if roles else spec["roles"]
        words = [0] * 64
        words[0] = ((spec["pilot_mod"] if pilot_mod is None else pilot_mod)
                    | ((spec["data_mod"] if data_mod is None else data_mod) << 4)
                    | (pilot_gen << 8) | (data_gen << 10) | (epoch_gen << 12)
                    | (int(sec_align) << 16) | (int(sec_wait) << 17))
        words[1] = s32(self.carr_rate)
        words[2] = s32(self.carr_phase)
        words[3] = s32(self.code_rate)
        words[4] = s32(code_phase)
        words[5] = (early & 0xFFFF) | ((very & 0xFFFF) << 16)
        words[6] = dump_periods | (reserved << 12)
        words[7] = (noise_seed if noise_seed is not None else (0x5A5A5 ^ chan * 0x1357)) & 0xFFFFF

        entries = []
        for g, name in enumerate(spec["gens"]):
            entry = (name, prn)
            if codes.SIGNALS[name].kind == "memory":
                entry = (name, prn, bases[g])
            entries.append(entry)
        words[16:64] = codes.code_config_words(entries, interleave=spec.get("interleave", False))
        self.words = words

    def signal(self, amplitude=1.0, code_offset=0):
        """The signal this channel tracks, code_offset units late of the channel."""
        return Signal(self.kind, self.prn, self.band, self.start, self.psi - code_offset,
                      self.code_rate, self.doppler_rate, self.carr_phase, amplitude,
                      self.sideband)


# -----------------------------------------------------------------------------
# Scenario writer
# -----------------------------------------------------------------------------
class Scenario:
    def __init__(self, build, seed_name):
        self.build = build
        self.seed_name = seed_name
        self.rng = np.random.default_rng(seed_of(seed_name))
        self.channels = []
        self.signals = []
        self.lengths = {}
        self.code_loads = []
        self.code_owner = {}
        self.commands = []
        self.updates = []
        self.meas = []
        self.overruns = []
        self.blank_ranges = []
        self.noise = 1.0
        self.threshold = 1.0
        self.chip_checks = False
        self.split = None

    def add(self, channel, amplitude=1.0, code_offset=0, signal=True):
        self.channels.append(channel)
        if signal:
            self.signals.append(channel.signal(amplitude, code_offset))
        for g, name in enumerate(KINDS[channel.kind]["gens"]):
            if codes.SIGNALS[name].kind == "memory":
                base = (channel.words[16 + 12 * g + 2]) & 0x1FFF
                self.load_code(g, base, name, channel.prn)
        return channel

    def load_code(self, pilot, base, name, prn):
        for k, word in enumerate(codes.memory_words(name, prn)):
            key = (pilot, base + k)
            if key in self.code_owner:
                if self.code_owner[key] != word:
                    raise ValueError(f"code SRAM word {key} loaded twice with different codes")
                continue
            self.code_owner[key] = word
            self.code_loads.append((pilot, base + k, word))

    def need(self, band, samples):
        self.lengths[band] = max(self.lengths.get(band, 0), samples)

    def command(self, chan, epoch, carr_rate=None, code_rate=None, carr_phase=None,
                mode=None, jump=None, slew=None, stop=False):
        self.commands.append((chan, epoch, carr_rate, code_rate, carr_phase, mode, jump,
                              slew, stop))

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        rates = BUILDS[self.build]["rates"]
        lines = [f"code_words {BUILDS[self.build]['code_words']}"]
        if self.split is not None:
            lines.append(f"split {self.split[0]} {self.split[1]}")
        for band in range(len(rates)):
            count = self.lengths.get(band, WORD_SAMPLES * 4)
            count = -(-count // WORD_SAMPLES) * WORD_SAMPLES
            total = np.zeros(count, dtype=np.complex128)
            for signal in self.signals:
                if signal.band == band:
                    total += signal.baseband(count)
            if self.noise > 0:
                total += self.noise * (self.rng.standard_normal(count)
                                       + 1j * self.rng.standard_normal(count))
            q2 = quantize(total, self.threshold)
            q2.astype(np.uint8).tofile(os.path.join(out, f"band{band}.q2"))
            blank_name = "-"
            ranges = [r for r in self.blank_ranges if r[0] == band]
            if ranges:
                blank = np.zeros(count, dtype=np.uint8)
                for _, first, last in ranges:
                    blank[(first // 4) * 4:(last // 4 + 1) * 4] = 1
                blank_name = f"band{band}.blank"
                blank.tofile(os.path.join(out, blank_name))
            lines.append(f"band {band} band{band}.q2 {blank_name} {count}")
        for band, word in self.overruns:
            lines.append(f"overrun {band} {word}")
        for pilot, addr, word in self.code_loads:
            lines.append(f"code {pilot} {addr} {word:016x}")
        for ch in self.channels:
            lines.append(f"chan {ch.chan} {ch.lane} {ch.band} {ch.part} {ch.start} {ch.dumps}"
                         f" {int(ch.deadline_zero)}")
            for w, value in enumerate(ch.words):
                if value:
                    lines.append(f"cfg {ch.chan} {w} {value:08x}")
        for (chan, epoch, carr_rate, code_rate, carr_phase, mode, jump, slew,
             stop) in self.commands:
            flags = [carr_rate is not None, code_rate is not None, carr_phase is not None,
                     mode is not None, jump is not None, slew is not None, stop,
                     bool(mode)]
            lines.append(f"cmd {chan} {epoch} " + " ".join(str(int(f)) for f in flags)
                         + f" {s32(carr_rate or 0)} {s32(code_rate or 0)}"
                         f" {s32(carr_phase or 0)} {int(jump or 0)} {int(slew or 0)}")
        for chan, epoch, carr_rate, code_rate, jump, *sec in self.updates:
            if sec:
                lines.append(f"update_sec {chan} {epoch} {s32(carr_rate)} {s32(code_rate)}"
                             f" {jump} {sec[0]}")
            else:
                lines.append(f"update {chan} {epoch} {s32(carr_rate)} {s32(code_rate)} {jump}")
        for seq, samples in self.meas:
            padded = list(samples) + [0] * (4 - len(samples))
            lines.append(f"meas {seq} " + " ".join(str(s) for s in padded))
        with open(os.path.join(out, "plan.txt"), "w", encoding="ascii") as handle:
            handle.write("\n".join(lines) + "\n")
        if self.chip_checks:
            self.write_chips(os.path.join(out, "chips.txt"))
            self.write_first_epochs(out)

    def write_first_epochs(self, out):
        """Epoch 0 of every channel as the NumPy model computes it."""
        with open(os.path.join(out, "first_epoch.txt"), "w", encoding="ascii") as handle:
            for ch in self.channels:
                q2 = np.fromfile(os.path.join(out, f"band{ch.band}.q2"), dtype=np.uint8)
                count, end, acc = first_epoch(ch, q2)
                values = " ".join(f"{i} {q}" for i, q in acc)
                # A sideband lobe's prompt phase depends on the subcarrier phase at
                # start. The AltBOC pilot's steep correlation makes its early and late
                # taps differ by the offset of the sample grid, about 0.04 chip here.
                checks = int(ch.sideband == 0 and ch.kind != "e5") | (int(ch.kind != "e5") << 1)
                handle.write(f"{ch.chan} {checks} {count} {end} {values}\n")

    def write_chips(self, path):
        """Expected window chips of every channel's generators, from codes.py."""
        rows = []
        for ch in self.channels:
            spec = KINDS[ch.kind]
            for g, name in enumerate(spec["gens"]):
                length = codes.SIGNALS[name].length
                period = length * max(1, codes.SIGNALS[name].secondary)
                marks = [0, 1, length - 1, length, length + 1, 2 * length, period - 1, period,
                         period + 5, 8189, 8190, 8191, 3 * length + 17]
                picks = marks + list(self.rng.integers(0, 3 * period, 64))
                for own in sorted(set(int(p) for p in picks)):
                    bit = int(tiered_bits(name, ch.prn, np.array([own]))[0])
                    primary_start = int(own % length == 0)
                    secondary_start = int(own % period == 0)
                    if spec.get("interleave"):
                        lane_chip = 2 * own + g
                        rows.append((ch.chan, g, lane_chip, bit, 0, primary_start,
                                     secondary_start))
                        other = codes.SIGNALS[spec["gens"][1 - g]]
                        other_period = other.length * max(1, other.secondary)
                        rows.append((ch.chan, g, 2 * own + (1 - g), 0, 1,
                                     int(own % other.length == 0),
                                     int(own % other_period == 0)))
                    else:
                        rows.append((ch.chan, g, own, bit, 0, primary_start, secondary_start))
        with open(path, "w", encoding="ascii") as handle:
            for row in rows:
                handle.write(" ".join(str(v) for v in row) + "\n")


# -----------------------------------------------------------------------------
# Independent NumPy model of a channel's first epoch
# -----------------------------------------------------------------------------
CARRIER_COS = np.array([6, 5, 3, 1, -1, -3, -5, -6, -6, -5, -3, -1, 1, 3, 5, 6])
CARRIER_SIN = np.array([1, 3, 5, 6, 6, 5, 3, 1, -1, -3, -5, -6, -6, -5, -3, -1])
SIDEBAND_C = np.array([12, 5, -5, -12, -12, -5, 5, 12])
SIDEBAND_S = np.array([5, 12, 12, 5, -5, -12, -12, -5])


def noise_signs(seed, count):
    """Signs of the noise tap, x^20 + x^3 + 1 stepped once per sample."""
    state = seed & 0xFFFFF or 1
    signs = np.empty(count, dtype=np.int64)
    for k in range(count):
        new = ((state >> 19) ^ (state >> 16)) & 1
        state = ((state << 1) | new) & 0xFFFFF
        signs[k] = -1 if new else 1
    return signs


def first_epoch(channel, q2):
    """Dump of epoch 0 of a fresh channel with no command, jump or blanking."""
    spec = KINDS[channel.kind]
    words = channel.words
    pilot_mod, data_mod = words[0] & 7, (words[0] >> 4) & 7
    pilot_gen, data_gen, epoch_gen = ((words[0] >> 8) & 3, (words[0] >> 10) & 3,
                                      (words[0] >> 12) & 3)
    name = spec["gens"][epoch_gen]
    length = codes.SIGNALS[name].length * (2 if spec.get("interleave") else 1)
    periods = max(1, words[6] & 0xFFF)
    end = channel.start + -(-(length * periods * UNITS - channel.psi) // channel.code_rate)
    s = np.arange(channel.start, end, dtype=np.int64)
    rel = s - channel.start

    sample = q2[s].astype(np.int64)
    in_i = np.where(sample & 8, -1, 1) * np.where(sample & 4, 3, 1)
    in_q = np.where(sample & 2, -1, 1) * np.where(sample & 1, 3, 1)
    j = ((channel.carr_phase + rel * (channel.carr_rate & 0xFFFFFFFF)) >> 28) & 15
    u_i = in_i * CARRIER_COS[j] + in_q * CARRIER_SIN[j]
    u_q = in_q * CARRIER_COS[j] - in_i * CARRIER_SIN[j]

    psi = channel.psi + rel * channel.code_rate

    def replica(y, pilot):
        chip = np.floor_divide(y, UNITS)
        f = np.mod(y, UNITS)
        s1 = np.where(f >> 31, -1, 1)
        h12 = (12 * f) >> 32
        s6 = np.where(h12 & 1, -1, 1)
        values = lane_chip_values(channel.kind, channel.prn, chip)
        values = [v.astype(np.int64) for v in values] + [np.zeros_like(chip)] * 4
        mod = pilot_mod if pilot else data_mod
        if mod == MOD_ALTBOC:
            k = np.mod(h12 + 4 * np.mod(chip, 2), 8)
            a, p, b, q = values[0], values[1], values[2], values[3]
            if pilot:
                return (p - q) * SIDEBAND_S[k], (p + q) * SIDEBAND_C[k]
            return (a + b) * SIDEBAND_C[k], (b - a) * SIDEBAND_S[k]
        c = values[pilot_gen if pilot else data_gen]
        zero = np.zeros_like(c)
        if mod == MOD_BOC11:
            return c * s1, zero
        if mod == MOD_CBOC_DATA:
            return c * (19 * s1 + 6 * s6), zero
        if mod == MOD_CBOC_PILOT:
            return c * (19 * s1 - 6 * s6), zero
        return c, zero

    early = (words[5] & 0xFFFF) << 16
    very = ((words[5] >> 16) & 0xFFFF) << 16
    taps = [replica(psi + off, True) for off in (-very, -early, 0, early, very)]
    taps.append(replica(psi, False))
    noise = noise_signs(words[7], len(s))
    taps.append((taps[2][0] * noise, taps[2][1] * noise))
    acc = []
    for r_i, r_q in taps:
        z_i = int(np.sum(u_i * r_i + u_q * r_q))
        z_q = int(np.sum(u_q * r_i - u_i * r_q))
        if max(abs(z_i), abs(z_q)) >= 2 ** 23:
            raise ValueError(f"chan {channel.chan}: first epoch would saturate")
        acc.append((z_i, z_q))
    return len(s), int(end), acc


# -----------------------------------------------------------------------------
# Sample spans
# -----------------------------------------------------------------------------
def epoch_samples(channel, epochs, dump_periods=1):
    """Samples that a channel needs for a number of epochs, with a margin."""
    spec = KINDS[channel.kind]
    epoch_gen = spec["roles"][2]
    name = spec["gens"][epoch_gen]
    length = codes.SIGNALS[name].length * (2 if spec.get("interleave") else 1)
    chips = length * dump_periods * epochs
    return channel.start + int(chips * UNITS / channel.code_rate) + 4096


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def scenario_model_check(build):
    """Aligned and offset channels on clean signals of every kind."""
    sc = Scenario(build, "cluster_model_check")
    sc.chip_checks = True

    # Weak signals in unit noise keep every accumulator clear of saturation
    kinds = [("gps_l1ca", 0), ("e1", 0), ("l2c", 1), ("e6", 3), ("l5", 2), ("e5a", 2),
             ("e5b", 2), ("e5", 2)]
    chan = 0
    base = {0: 0, 1: 0}
    for kind, band in kinds:
        prn = 3 + chan
        bases = (base[0], base[1])
        aligned = Channel(chan, 0, band, kind, prn, 1000 + 37 * chan, build, dumps=1,
                          bases=bases)
        for g, name in enumerate(KINDS[kind]["gens"][:2]):
            if codes.SIGNALS[name].kind == "memory":
                base[g] += -(-codes.SIGNALS[name].length // 64)
        sc.add(aligned, amplitude=0.15)
        quarter = Channel(chan + 1, 0, band, kind, prn, aligned.start, build, dumps=1,
                          code_phase=1 << 30, bases=bases)
        sc.add(quarter, signal=False)
        sc.need(band, epoch_samples(aligned, 1))
        chan += 2
    return sc


def meas_samples(build, tick):
    """Sample index of a tick on every band of a build."""
    return [tick // r for r in BUILDS[build]["rates"]]


def scenario_signals(build):
    """Every signal type on its own channel, spread over the lanes."""
    plan = Plan(build, "cluster_signals")
    sc = plan.sc
    lanes = BUILDS[build]["lanes"]
    if build == "large":
        kinds = [("gps_l1ca", 0, 3), ("e1", 0, 2), ("l2c", 1, 1), ("e6", 3, 3), ("l5", 2, 3),
                 ("e5a", 2, 3), ("e5b", 2, 3), ("e5", 2, 3), ("e1_boc", 0, 2)]
    else:
        kinds = [("gps_l1ca", 0, 3), ("e1", 0, 2), ("l5", 1, 3), ("e5a", 1, 3)]
    for chan, (kind, band, dumps) in enumerate(kinds):
        plan.channel(chan % lanes, band, kind, 5 + chan, 777 + 1111 * chan, dumps,
                     code_phase=(0x2468ACE * (chan + 1)) & 0xFFFFFFFF,
                     doppler_hz=350.0 * (chan - 4))
    for seq, tick in ((3, 150_000), (4, 500_000)):
        sc.meas.append((seq, meas_samples(build, tick)))
    return plan.fillers()


def boundary(channel, periods):
    """First sample of the epoch that starts after a number of periods, no jumps."""
    spec = KINDS[channel.kind]
    name = spec["gens"][spec["roles"][2]]
    length = codes.SIGNALS[name].length * (2 if spec.get("interleave") else 1)
    return channel.start + -(-(length * periods * UNITS - channel.psi) // channel.code_rate)


class Plan:
    """Scenario builder with memory-code bases and background channels."""

    def __init__(self, build, seed_name):
        self.sc = Scenario(build, seed_name)
        self.build = build
        self.base = [0, 0]
        self.chan = 0

    def channel(self, lane, band, kind, prn, start, dumps, amplitude=0.2, signal=True,
                samples=None, **options):
        bases = tuple(self.base)
        ch = Channel(self.chan, lane, band, kind, prn, start, self.build, dumps=dumps,
                     bases=bases, **options)
        for g, name in enumerate(KINDS[kind]["gens"][:2]):
            if codes.SIGNALS[name].kind == "memory":
                self.base[g] += -(-codes.SIGNALS[name].length // 64)
        self.sc.add(ch, amplitude=amplitude, signal=signal)
        if dumps:
            periods = max(1, ch.words[6] & 0xFFF)
            self.sc.need(band, samples if samples else epoch_samples(ch, dumps + 0.3, periods))
        self.chan += 1
        return ch

    def fillers(self, per_lane=3):
        """Background C/A channels on every lane, so a lane always has a next job.

        They go on a band without other channels where there is one, and that
        band's measurement sample lies beyond its samples, so the measurement
        rules of the testbench never hold them back.
        """
        used = {ch.band for ch in self.sc.channels}
        free = [b for b in range(len(BUILDS[self.build]["rates"])) if b not in used]
        band = free[0] if free else 0
        longest = max(self.sc.lengths.values())
        for lane in range(BUILDS[self.build]["lanes"]):
            for _ in range(per_lane):
                self.channel(lane, band, "gps_l1ca", 1 + self.chan % 32, 64 + 33 * self.chan, 0,
                             amplitude=0.1)
        self.sc.need(band, int(longest * 1.6) + 8192)
        if free:
            self.sc.meas = [(seq, [UNREACHABLE if b == band else m for b, m in enumerate(samples)])
                            for seq, samples in self.sc.meas]
        return self.sc


def scenario_single(build):
    """One channel alone on a lane, so every job retires with no next context."""
    plan = Plan(build, "cluster_single")
    plan.channel(0, 0, "gps_l1ca", 9, 300, 2)
    return plan.sc


def scenario_epoch_edges(build):
    """Period wrap, secondary edge, NCO chip wrap and measurement in one block."""
    plan = Plan(build, "cluster_epoch_edges")
    band = 2 if build == "large" else 1
    # E5b-I has a 4-chip secondary code, so every fourth period wrap is a secondary edge
    ch = plan.channel(0, band, "e5b", 12, 16 * 40 + 7, 6, code_phase=0x3000_0000,
                      doppler_hz=900.0, sec_align=True, dump_periods=2)
    marks = [boundary(ch, 4), boundary(ch, 8) - 1, boundary(ch, 10) + 3]
    rates = BUILDS[build]["rates"]
    for seq, mark in zip((21, 22, 23), marks):
        tick = mark * rates[band]
        plan.sc.meas.append((seq, meas_samples(build, tick)))
    # A pilot code on an odd generator with its own secondary code as epoch generator,
    # with reserved bits set above the dump interval
    plan.channel(1 % BUILDS[build]["lanes"], band, "e5a", 14, 16 * 90 + 15, 4,
                 roles=(1, 0, 1), sec_align=True, dump_periods=3, code_phase=0x7FFF_FFFF,
                 reserved=0x5)
    return plan.fillers()


def scenario_slew(build):
    """A slew longer than a code period while the previous dump waits."""
    plan = Plan(build, "cluster_slew")
    ch = plan.channel(0, 0, "gps_l1ca", 4, 1500, 5, code_phase=0x1234_5678, doppler_hz=-2100.0)
    plan.sc.command(ch.chan, 2, slew=30011)
    start_of_slew = boundary(ch, 2)
    plan.sc.meas.append((40, meas_samples(build, (start_of_slew + 7000) * 4)))
    plan.sc.meas.append((41, meas_samples(build, (start_of_slew + 60000) * 4)))
    plan.sc.need(0, epoch_samples(ch, 6.5))
    ch2 = plan.channel(1 % BUILDS[build]["lanes"], 0, "e1", 6, 2222, 2)
    plan.sc.command(ch2.chan, 1, slew=98208 + 5000, carr_rate=ch2.carr_rate + 4000)
    plan.sc.need(0, epoch_samples(ch2, 3.5))
    return plan.fillers()


def scenario_slew_epochs(build):
    """A slew over two measurement epochs, with one epoch before and two after it."""
    plan = Plan(build, "cluster_slew_epochs")
    ch = plan.channel(0, 0, "gps_l1ca", 9, 1200, 7, code_phase=0x2345_6789, doppler_hz=1300.0)
    plan.sc.command(ch.chan, 2, slew=60000)
    start_of_slew = boundary(ch, 2)
    for seq, offset in ((60, -10000), (61, 15000), (62, 40000), (63, 90000), (64, 115000)):
        plan.sc.meas.append((seq, meas_samples(build, (start_of_slew + offset) * 4)))
    plan.sc.need(0, epoch_samples(ch, 7) + 60000)
    return plan.fillers()


def scenario_jumps(build):
    """Forward and backward jumps at epoch starts on the E1 pilot, open and closed loop."""
    plan = Plan(build, "cluster_jumps")
    ch = plan.channel(0, 0, "e1", 8, 999, 6, code_phase=0x0800_0000, doppler_hz=1500.0)
    sc = plan.sc
    sc.command(ch.chan, 1, jump=40)
    sc.command(ch.chan, 2, mode=1, jump=-40)
    sc.updates.append((ch.chan, 0, ch.carr_rate + 100000, ch.code_rate + 3000, 64))
    sc.updates.append((ch.chan, 1, ch.carr_rate - 100000, ch.code_rate - 2000, -128))
    sc.updates.append((ch.chan, 2, ch.carr_rate, ch.code_rate, 128))
    sc.updates.append((ch.chan, 3, ch.carr_rate + 7, ch.code_rate + 1, -3))
    sc.command(ch.chan, 4, jump=-100, code_rate=ch.code_rate)
    sc.command(ch.chan, 5, mode=0, carr_rate=ch.carr_rate, carr_phase=0x4000_0000)
    # Inside the 8-chip hold at the start of epoch 3
    sc.meas.append((50, meas_samples(build, (boundary(ch, 3) + 60) * 4)))
    sc.need(0, epoch_samples(ch, 7))
    # E1 pilot with its secondary code as the dump boundary
    ch2 = plan.channel(1 % BUILDS[build]["lanes"], 0, "e1", 10, 1555, 3, sec_align=True,
                       dump_periods=2, code_phase=0xFFFF_0000)
    sc.command(ch2.chan, 1, jump=-128)
    sc.command(ch2.chan, 2, jump=128)
    return plan.fillers()


def scenario_saturation(build):
    """Strong CBOC signal that drives the prompt accumulators to their limits."""
    plan = Plan(build, "cluster_saturation")
    plan.sc.noise = 0.2
    plan.sc.threshold = 0.3
    plan.channel(0, 0, "e1", 7, 600, 2, amplitude=3.0)
    return plan.fillers()


def scenario_overrun(build):
    """Ring overrun inside an epoch, a read past the write index, blanking, stop, deadline."""
    plan = Plan(build, "cluster_overrun")
    lanes = BUILDS[build]["lanes"]
    band_a = 3 if build == "large" else 1
    ch = plan.channel(0, band_a, "e6" if build == "large" else "l5", 3, 1000, 3)
    plan.sc.overruns.append((band_a, (boundary(ch, 1) + 9000) // WORD_SAMPLES))
    if build == "large":
        # Wants three dumps but its band holds 1.5 epochs, so it reads past the write index
        span = epoch_samples(Channel(99, 0, 1, "gps_l1ca", 5, 333, build), 1.5)
        plan.channel(1 % lanes, 1, "gps_l1ca", 5, 333, 3, samples=span)
    # Asks for two dumps, so the stop at epoch 1 is reached
    ch2 = plan.channel(2 % lanes, 0, "e1", 4, 1200, 2)
    plan.sc.command(ch2.chan, 1, stop=True)
    plan.channel(3 % lanes, 0, "gps_l1ca", 6, 800, 3, deadline_zero=True)
    plan.sc.blank_ranges.append((0, 40000, 40900))
    plan.sc.blank_ranges.append((0, 52001, 52002))
    return plan.fillers()


def scenario_switch(build, seed_name="cluster_switch"):
    """Channels of every band and type sharing each lane, one job each in turn."""
    plan = Plan(build, seed_name)
    lanes = BUILDS[build]["lanes"]
    if build == "large":
        # L2C is left to the signals test, because its 20 ms epoch would set the run time
        kinds = [("gps_l1ca", 0), ("e1", 0), ("e6", 3), ("e5", 2), ("l5", 2), ("e5a", 2),
                 ("e5b", 2), ("e1_boc", 0)]
    else:
        kinds = [("gps_l1ca", 0), ("e1", 0), ("l5", 1), ("e5a", 1), ("e1_boc", 0)]
    for k in range(4 * lanes if build == "large" else 6):
        kind, band = kinds[k % len(kinds)]
        dumps = 1 if kind in ("e1", "e1_boc") else 2
        plan.channel(k % lanes, band, kind, 1 + k, 100 + 613 * k, dumps,
                     code_phase=(0x9E3779B9 * (k + 1)) & 0xFFFFFFFF,
                     doppler_hz=(k - 8) * 410.0, amplitude=0.15)
    return plan.fillers()


def scenario_code_sram(build):
    """Every memory code of the rated mix in the code SRAMs, split between partitions."""
    plan = Plan(build, "cluster_code_sram")
    sc = plan.sc
    lanes = BUILDS[build]["lanes"]
    e1_words = -(-codes.SIGNALS["e1b"].length // 64)
    e6_words = -(-codes.SIGNALS["e6b"].length // 64)
    mix = [("e1", 0, 32, e1_words), ("e6", 3, 32, e6_words)]
    if build == "small":
        mix = [("e1", 0, 32, e1_words)]
    split = sum((count // 2) * words for _, _, count, words in mix)
    sc.split = (split, split)
    base = {0: 0, 1: split}
    for kind, band, count, words in mix:
        for k in range(count):
            part = 0 if k < count // 2 else 1
            plan.base = [base[part], base[part]]
            plan.channel(plan.chan % lanes, band, kind, 1 + k, 400 + 97 * plan.chan, 1,
                         part=part, amplitude=0.15)
            base[part] += words
    return plan.fillers()


def scenario_sec_switch(build):
    """Secondary codes held from the start and switched on by update entries."""
    plan = Plan(build, "cluster_sec_switch")
    sc = plan.sc
    lanes = BUILDS[build]["lanes"]
    # E1 pilot, three periods per epoch with secondary edges as boundaries once switched on,
    # placed two periods before an edge, with a forward jump in the same entry
    ch = plan.channel(0, 0, "e1", 8, 999, 6, code_phase=0x0800_0000, doppler_hz=1500.0,
                      sec_wait=True, sec_align=True, dump_periods=3)
    sc.command(ch.chan, 1, mode=1)
    sc.updates.append((ch.chan, 1, ch.carr_rate, ch.code_rate, 24, 23))
    # E1 pilot, one period per epoch, switched with a backward jump and a slew at the same
    # epoch start, then placed again at an index of its own
    ch = plan.channel(1 % lanes, 0, "e1", 11, 1777, 7, code_phase=0xFFFF_0000, sec_wait=True)
    sc.command(ch.chan, 1, mode=1)
    sc.updates.append((ch.chan, 1, ch.carr_rate + 3, ch.code_rate, -40, 7))
    sc.command(ch.chan, 3, slew=20000)
    sc.updates.append((ch.chan, 3, ch.carr_rate, ch.code_rate, 0, 110))
    # An entry whose epoch starts in open loop does not switch
    ch = plan.channel(2 % lanes, 0, "e1", 12, 2500, 4, sec_wait=True)
    sc.updates.append((ch.chan, 1, ch.carr_rate, ch.code_rate, 0, 5))
    if build == "large":
        # L5 with 10 and 20-chip codes on the data and pilot generators
        band = 2
        ch = plan.channel(3 % lanes, band, "l5", 21, 3000, 6, code_phase=0x4000_0000,
                          doppler_hz=-700.0, sec_wait=True)
        sc.command(ch.chan, 1, mode=1)
        sc.updates.append((ch.chan, 1, ch.carr_rate, ch.code_rate, 0, 13))
        # Secondary codes on from the start, placed again by an entry
        ch = plan.channel(0, band, "e5a", 23, 4100, 5, sec_align=True, dump_periods=2)
        sc.command(ch.chan, 1, mode=1)
        sc.updates.append((ch.chan, 2, ch.carr_rate, ch.code_rate, 0, 61))
    return plan.fillers()


def scenario_throughput(build):
    """Full jobs on many channels per lane, to measure the block rate."""
    return scenario_switch(build, "cluster_throughput")


SCENARIOS = {
    "model_check":  scenario_model_check,
    "signals":      scenario_signals,
    "single":       scenario_single,
    "epoch_edges":  scenario_epoch_edges,
    "slew":         scenario_slew,
    "slew_epochs":  scenario_slew_epochs,
    "jumps":        scenario_jumps,
    "saturation":   scenario_saturation,
    "overrun":      scenario_overrun,
    "switch":       scenario_switch,
    "throughput":   scenario_throughput,
    "code_sram":    scenario_code_sram,
    "sec_switch":   scenario_sec_switch,
}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--build", choices=sorted(BUILDS), default="large")
    args = parser.parse_args(argv)
    sc = SCENARIOS[args.scenario](args.build)
    sc.write(args.out)
    print(f"tb_cluster_stim: {args.scenario} ({args.build}): {len(sc.channels)} channels,"
          f" {len(sc.code_loads)} code words, bands {sc.lengths}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
