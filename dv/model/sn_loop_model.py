#!/usr/bin/env python3
# =============================================================================
# sn_loop_model.py : tracking loops in double precision
# =============================================================================
"""Close the tracking loops of one channel on the bench's 2-bit samples.

The correlator, discriminators, filters and update rule follow the lane and
tracking processor sections of the interface specification, in double
precision: carrier wipe-off by exact phasors, exact CBOC weights and AltBOC
sideband phasors, no accumulator limits, and unrounded rates. The entry of
dump k applies at the start of epoch k + 2, as in the hardware.

trajectory.txt gets one line per epoch: first sample, code phase (chips)
after any jump, code rate (chips per sample), carrier phase (cycles) and
carrier rate (cycles per sample). model.txt gets the loop results of every
dump, and epochs.txt the epoch, loop mode, sec_on and integrated samples.
"""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "gen"))
import codes  # noqa: E402

# =============================================================================
# Constants
# =============================================================================
UNITS = 2.0**32
GAIN_SCALE = 2.0**-48
MOD_BPSK, MOD_BOC11, MOD_CBOC_DATA, MOD_CBOC_PILOT, MOD_ALTBOC = range(5)
CBOC_P = np.sqrt(10.0 / 11.0)
CBOC_Q = np.sqrt(1.0 / 11.0)
JOB_MAX = 2048
SEC_MAX = 100


def signed32(word):
    word &= 0xFFFFFFFF
    return word - (1 << 32) if word & 0x80000000 else word


def coefficient(gain):
    """Coefficient-format gain as rate (cycles per sample) per turn or per unit."""
    return (gain & 0x7FF) * 2.0 ** (gain >> 11) * GAIN_SCALE


def fold(turns):
    """Angle in turns folded into a half turn, [-1/4, 1/4)."""
    return np.mod(turns + 0.25, 0.5) - 0.25


def wrap(turns):
    return np.mod(turns + 0.5, 1.0) - 0.5


# =============================================================================
# Channel configuration
# =============================================================================
class Lane:
    """Lane words 0 to 7 and the codes of the four generators."""

    def __init__(self, cfg):
        w0 = cfg[0]
        self.pilot_mod = w0 & 7
        self.data_mod = (w0 >> 4) & 7
        self.pilot_gen = (w0 >> 8) & 3
        self.data_gen = (w0 >> 10) & 3
        self.epoch_gen = (w0 >> 12) & 3
        self.sec_wait = bool((w0 >> 17) & 1)
        self.carr_rate = signed32(cfg[1]) / UNITS
        self.carr_phase = cfg[2] / UNITS
        self.code_rate = (cfg[3] & 0x7FFFFFFF) / UNITS
        early = cfg[5] & 0xFFFF
        very = (cfg[5] >> 16) & 0xFFFF
        self.early = early / 65536.0
        self.very = very / 65536.0
        self.code_phase = max(early, very) / 65536.0 + cfg[4] / UNITS
        self.periods = (cfg[6] & 0xFFF) or 1

        # Generators: primary chips and secondary chips as +1/-1
        self.primary = []
        self.secondary = []
        for g in range(4):
            words = cfg[16 + 12 * g:28 + 12 * g]
            mode = words[0] & 3
            sec_length = (words[0] >> 8) & 0x7F
            length = words[1] & 0xFFFFF
            if mode == 0 or length == 0:
                self.primary.append(None)
                self.secondary.append(None)
                continue
            self.primary.append(length)
            bits = [(words[8 + k // 32] >> (k % 32)) & 1 for k in range(max(sec_length, 1))]
            self.secondary.append(1.0 - 2.0 * np.array(bits if sec_length > 1 else [0],
                                                      dtype=np.float64))
        self.length = self.primary[self.epoch_gen]
        self.tables = [None] * 4

        # Secondary codes held until a switch, then indexed from the switch's offsets
        self.sec_on = not self.sec_wait
        self.sec_offset = [0] * 4

    def attach_codes(self, tables):
        """Primary chip tables (+1/-1) by generator, from the project code set."""
        self.tables = tables

    def chips(self, g, index):
        table = self.tables[g]
        if table is None:
            return np.zeros(index.shape)
        length = table.size
        period = np.floor_divide(index, length)
        if not self.sec_on:
            return table[np.mod(index, length)]
        sec = self.secondary[g]
        return table[np.mod(index, length)] * sec[np.mod(period + self.sec_offset[g], sec.size)]

    def load_secondary(self, prompt, index):
        """The period of every generator that holds the prompt gets index mod S."""
        for g in range(4):
            if self.primary[g] is None:
                continue
            size = self.secondary[g].size
            period = int(np.floor(prompt / self.primary[g]))
            self.sec_offset[g] = (index % size - period) % size
        self.sec_on = True

    def replica(self, pilot, y):
        """Complex replica of one tap kind at code phases y (chips)."""
        i = np.floor(y).astype(np.int64)
        f = y - i
        mod = self.pilot_mod if pilot else self.data_mod
        if mod == MOD_ALTBOC:
            k = np.mod(np.floor(12.0 * f) + 4 * np.mod(i, 2), 8)
            angle = np.pi / 8.0 + k * np.pi / 4.0
            c, s = np.cos(angle), np.sin(angle)
            if pilot:
                p, q = self.chips(1, i), self.chips(3, i)
                return (p - q) * s + 1j * (p + q) * c
            a, b = self.chips(0, i), self.chips(2, i)
            return (a + b) * c + 1j * (b - a) * s
        c = self.chips(self.pilot_gen if pilot else self.data_gen, i)
        s1 = np.where(f < 0.5, 1.0, -1.0)
        s6 = np.where(np.mod(np.floor(12.0 * f), 2) == 0, 1.0, -1.0)
        if mod == MOD_BOC11:
            return c * s1
        if mod == MOD_CBOC_DATA:
            return c * (CBOC_P * s1 + CBOC_Q * s6)
        if mod == MOD_CBOC_PILOT:
            return c * (CBOC_P * s1 - CBOC_Q * s6)
        return c.astype(np.complex128)


class Settings:
    """Loop settings of configuration words 8 to 14."""

    def __init__(self, cfg, lane):
        w8 = cfg[8]
        self.carr_seed = signed32(cfg[1]) / UNITS
        self.code_seed = cfg[3] / UNITS
        self.costas = bool(w8 & 1)
        self.fll = bool(w8 & 2)
        self.boc = bool(w8 & 4)
        self.sec_length = (w8 >> 8) & 0x7F
        self.avg = 2.0 ** -((w8 >> 16) & 0xF)
        self.boc_window = ((w8 >> 24) & 0xFF) or 1
        self.aid_ratio = signed32(cfg[9]) / UNITS
        self.set_gains(cfg)
        self.phase_thr = (cfg[13] >> 16) / 65536.0
        self.snr_thr = (cfg[14] & 0xFFFF) / 256.0
        self.boc_thr = (cfg[14] >> 16) / 256.0
        self.snr_scale = ((cfg[15] & 0xFFFF) or 0x4000) / 16384.0
        words = cfg[16 + 12 * lane.pilot_gen + 8:16 + 12 * lane.pilot_gen + 12]
        self.sec_bits = [(words[k // 32] >> (k % 32)) & 1 for k in range(SEC_MAX)]

    def set_gains(self, cfg):
        """Gains of configuration words 10 to 13."""
        self.c1, self.c2 = coefficient(cfg[10] & 0xFFFF), coefficient(cfg[10] >> 16)
        self.c3, self.f1 = coefficient(cfg[11] & 0xFFFF), coefficient(cfg[11] >> 16)
        self.f2, self.k1 = coefficient(cfg[12] & 0xFFFF), coefficient(cfg[12] >> 16)
        self.k2 = coefficient(cfg[13] & 0xFFFF)


# =============================================================================
# Loops
# =============================================================================
class Loops:
    """Loop state and the steps of one closed-loop dump."""

    def __init__(self, settings):
        self.cfg = settings
        self.valid = False
        self.epoch = -1

    def initialize(self, dp, pp, pn):
        cfg = self.cfg
        self.W = cfg.carr_seed
        self.A = 0.0
        self.V = cfg.code_seed
        self.PD, self.PP, self.PN = dp, pp, pn
        self.Sve = self.Svl = self.Sp = 0.0
        self.boc_count = 0
        self.holdoff = False
        self.lock_count = 15
        self.code_lock = True
        self.sec_index = self.sec_count = 0
        self.sec_sync = self.sec_pol = False
        self.sign = False
        self.theta = 0.0

    def open_loop(self, epoch):
        self.valid = False
        self.epoch = epoch

    def step(self, epoch, taps, sec_on):
        """One closed-loop dump. Returns the entry (carr, code, jump, sec_set, sec_index)
        or None, and results."""
        cfg = self.cfg
        ve, e, p, l, vl, _, n = taps
        pp, pn = abs(p) ** 2, abs(n) ** 2
        dp = p.real ** 2 - p.imag ** 2
        pve, pvl = abs(ve) ** 2, abs(vl) ** 2
        theta = np.angle(p) / (2.0 * np.pi)
        mag_e, mag_l = abs(e), abs(l)
        d = (mag_e - mag_l) / (mag_e + mag_l) if mag_e + mag_l > 0 else 0.0

        continued = self.valid and self.epoch == epoch - 1 and epoch != 0
        result = dict(init=not continued)
        if not continued:
            self.initialize(dp, pp, pn)
        else:
            self.PD += (dp - self.PD) * cfg.avg
            self.PP += (pp - self.PP) * cfg.avg
            self.PN += (pn - self.PN) * cfg.avg

        phase_lock = self.PD > self.PP * cfg.phase_thr
        snr = max(self.PP - self.PN, 0.0) / self.PN * cfg.snr_scale if self.PN > 0 else 0.0
        if snr >= cfg.snr_thr:
            self.lock_count = min(self.lock_count + 1, 15)
        else:
            self.lock_count = max(self.lock_count - 1, 0)
        if self.lock_count == 0:
            self.code_lock = False
        result.update(snr=snr, phase_lock=phase_lock, code_lock=self.code_lock)

        entry = None
        angle = theta
        if self.code_lock:
            # Secondary sync
            b = p.real < 0
            m = cfg.sec_length
            j = self.sec_index
            bits = cfg.sec_bits
            synced_before = self.sec_sync
            if m >= 2 and not sec_on:
                skip = 0
                if continued and not self.sec_sync:
                    t = bits[j] != bits[(j + m - 1) % m]
                    o = b != self.sign
                    if j == 0 or o == t:
                        self.sec_count += 1
                        if self.sec_count >= m:
                            self.sec_sync = True
                            self.sec_pol = b != bool(bits[j])
                    else:
                        self.sec_count = 0
                        skip = 1
                self.sec_index = (j + 1 + skip) % m
            elif m >= 2 and continued and not self.sec_sync:
                # Codes wiped in the lane: the sign alone must hold
                if b == self.sign:
                    self.sec_count += 1
                    if self.sec_count >= m:
                        self.sec_sync = True
                        self.sec_pol = b
                else:
                    self.sec_count = 0
            self.sign = b

            # Switch request until the dumps come back with the code wiped
            sec_set = m >= 2 and self.sec_sync and not sec_on
            sec_index = (j + 2) % m if sec_set else 0

            # Carrier and FLL discriminators, four quadrants once the prompt is unambiguous
            pure = not cfg.costas and (m < 2 or self.sec_sync)
            chip = False if sec_on else bool(bits[j])
            flip = pure and m >= 2 and chip != self.sec_pol
            angle = wrap(theta + (0.5 if flip else 0.0))
            err = angle if pure else fold(theta)
            ferr = 0.0
            if cfg.fll and continued:
                quad = not cfg.costas and (m < 2 or synced_before or sec_on)
                ferr = wrap(angle - self.theta) if quad else fold(angle - self.theta)

            # Filters, the FLL only until phase lock
            ep = err
            fa = ferr if (cfg.fll and continued and not phase_lock) else 0.0
            self.A += cfg.c3 * ep + cfg.f2 * fa
            self.W += self.A + cfg.c2 * ep + cfg.f1 * fa
            carr = self.W + cfg.c1 * ep
            self.V -= cfg.k2 * d
            code = max(self.V - cfg.k1 * d + (carr - cfg.carr_seed) * cfg.aid_ratio, 0.0)

            # BOC ambiguity check
            jump = 0
            if cfg.boc:
                if self.holdoff:
                    self.holdoff = False
                else:
                    self.Sve += pve
                    self.Svl += pvl
                    self.Sp += pp
                    self.boc_count += 1
                    if self.boc_count >= cfg.boc_window:
                        limit = self.Sp * cfg.boc_thr
                        jump = -8 if self.Sve > limit else (8 if self.Svl > limit else 0)
                        self.Sve = self.Svl = self.Sp = 0.0
                        self.boc_count = 0
                        self.holdoff = jump != 0
            entry = (carr, code, jump, sec_set, sec_index)
            result.update(err=err, ferr=ferr, d=d, jump=jump, sec_sync=self.sec_sync,
                          sec_set=int(sec_set))

        self.valid = True
        self.epoch = epoch
        self.theta = angle
        return entry, result


# =============================================================================
# Channel
# =============================================================================
class Channel:
    """NCOs, correlator and loops of one channel, epoch by epoch."""

    def __init__(self, lane, settings, samples, start, noise_seed, keep_seeds=False):
        self.lane = lane
        self.loops = Loops(settings)
        self.x = samples
        self.b = start
        self.psi = lane.code_phase
        self.code_rate = lane.code_rate
        self.phi = lane.carr_phase
        self.carr_rate = lane.carr_rate
        self.mode = False
        self.entries = {}
        self.keep_seeds = keep_seeds
        self.noise = np.random.default_rng(noise_seed)

    def epoch_samples(self, hold):
        """Samples of the epoch from b, with the held count at its start."""
        lane = self.lane
        held = int(np.ceil(hold / self.code_rate)) if hold > 0 else 0
        first = self.psi + held * self.code_rate
        target = (np.floor(first / lane.length) + lane.periods) * lane.length
        end = held + max(int(np.ceil((target - self.psi) / self.code_rate)), held + 1)
        return held, end

    def correlate(self, held, end):
        lane = self.lane
        n = np.arange(held, end, dtype=np.float64)
        raw = self.x[self.b + held:self.b + end]
        i = (1.0 - 2.0 * ((raw >> 3) & 1)) * (1.0 + 2.0 * ((raw >> 2) & 1))
        q = (1.0 - 2.0 * ((raw >> 1) & 1)) * (1.0 + 2.0 * (raw & 1))
        u = (i + 1j * q) * np.exp(-2j * np.pi * (self.phi + n * self.carr_rate))
        psi = self.psi + n * self.code_rate
        taps = []
        for offset in (-lane.very, -lane.early, 0.0, lane.early, lane.very):
            taps.append(np.sum(u * np.conj(lane.replica(True, psi + offset))))
        prompt = lane.replica(True, psi)
        taps.append(np.sum(u * np.conj(lane.replica(False, psi))))
        signs = self.noise.choice([-1.0, 1.0], size=n.size)
        taps.append(np.sum(u * np.conj(prompt) * signs))
        return taps

    def run_epoch(self, k, mode):
        """Epoch k: apply the entry of k - 2, correlate and dump."""
        # The host seeds the loops with the current rates before it closes them
        if mode and not self.mode and not self.keep_seeds:
            self.loops.cfg.carr_seed = self.carr_rate
            self.loops.cfg.code_seed = self.code_rate
        self.mode = mode
        jump = 0
        entry = self.entries.pop(k - 2, None)
        if self.mode and entry is not None:
            self.carr_rate, self.code_rate, jump, sec_set, sec_index = entry
            if sec_set:
                self.lane.load_secondary(self.psi, sec_index)
        sec_on = self.lane.sec_on
        hold = 0.0
        if jump > 0:
            self.psi += jump / 16.0
        elif jump < 0:
            hold = min(-jump / 16.0, (JOB_MAX - 1) * self.code_rate)
            self.psi -= hold
        start = (self.b, self.psi, self.code_rate, self.phi, self.carr_rate)

        held, end = self.epoch_samples(hold)
        taps = self.correlate(held, end)
        if self.mode:
            next_entry, result = self.loops.step(k, taps, sec_on)
        else:
            self.loops.open_loop(k)
            next_entry, result = None, dict(open=True)
        if next_entry is not None:
            self.entries[k] = next_entry

        self.phi += end * self.carr_rate
        self.psi += end * self.code_rate
        self.b += end
        result["samples"] = end - held
        result["sec_on"] = int(sec_on)
        return start, result


# =============================================================================
# Main
# =============================================================================
def parse_args(argv):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--dir", required=True, help="folder of loopsig.json and samples.q2")
    parser.add_argument("--epochs", type=int, required=True)
    parser.add_argument("--open-loop", action="store_true")
    parser.add_argument("--long-epochs", type=int, default=0,
                        help="end this many epochs after the command to longer dumps, plus two")
    return parser.parse_args(argv)


def main(argv):
    args = parse_args(argv)
    with open(os.path.join(args.dir, "loopsig.json"), encoding="ascii") as handle:
        info = json.load(handle)
    plan = info["plan"]
    cfg = [int(w) for w in plan["cfg"]]
    lane = Lane(cfg)
    names = info["components"]
    tables = [None] * 4
    for g, name in enumerate(names):
        tables[g] = codes.get_code(name, info["prn"]).astype(np.float64)
    lane.attach_codes(tables)
    settings = Settings(cfg, lane)
    samples = np.fromfile(os.path.join(args.dir, "samples.q2"), dtype=np.uint8)
    channel = Channel(lane, settings, samples, plan["start"], info["seed"] ^ 0x5EED,
                      info.get("keep_seeds", False))
    schedule = {int(k): v for k, v in info.get("schedule", {}).items()}
    lengthen = info.get("lengthen")
    lose_first = info.get("lose_first_switch", False)

    # Host actions that follow the records: the command to longer dumps two epochs after the
    # first record with sec_on, and with lose_first_switch an open-loop epoch where the first
    # switch entry would apply
    actions = {}
    first_on = None
    first_set = None
    lengthen_epoch = None
    ran = 0
    mode = not args.open_loop and plan.get("closed", True)
    with open(os.path.join(args.dir, "trajectory.txt"), "w", encoding="ascii") as trajectory, \
            open(os.path.join(args.dir, "model.txt"), "w", encoding="ascii") as results, \
            open(os.path.join(args.dir, "epochs.txt"), "w", encoding="ascii") as epochs:
        for k in range(args.epochs):
            if args.long_epochs and lengthen_epoch is not None and \
                    k >= lengthen_epoch + args.long_epochs + 2:
                break
            if k in schedule:
                mode = bool(schedule[k]["mode"])
            for action in actions.pop(k, []):
                if action == "open":
                    mode = False
                elif action == "closed":
                    mode = True
                else:
                    lengthen_epoch = k
                    lane.periods = lengthen["periods"]
                    settings.set_gains([0] * 10 + [int(w) for w in lengthen["words"]])
            start, result = channel.run_epoch(k, mode)
            ran = k + 1
            if result.get("sec_set") and first_set is None:
                first_set = k
                if lose_first:
                    actions.setdefault(k + 2, []).append("open")
                    actions.setdefault(k + 3, []).append("closed")
            if result["sec_on"] and mode and first_on is None:
                first_on = k
                if lengthen:
                    actions.setdefault(k + 2, []).append("lengthen")
            result["mode"] = int(mode)
            trajectory.write("%d %.12f %.15e %.12f %.15e\n" % start)
            results.write(f"{k} " + " ".join(f"{key}={value}" for key, value in
                                              sorted(result.items())) + "\n")
            epochs.write(f"{k} {int(mode)} {result['sec_on']} {result['samples']}\n")
    print(f"sn_loop_model: {ran} epochs -> {args.dir}/trajectory.txt")


if __name__ == "__main__":
    main(sys.argv[1:])
