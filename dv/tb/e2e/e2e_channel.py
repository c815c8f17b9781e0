#!/usr/bin/env python3
# =============================================================================
# e2e_channel.py : channel plan for the end-to-end benches
# =============================================================================
"""Write the host's view of channels to channel.txt.

Each channel gets its lane configuration words (0..15), its code words
(16..63) from the project code set, and the code SRAM words of its memory
codes. The bench writes these through the registers and hands the same words
to the reference model. A channel with the closed field set also gets the
loop settings of the loop benches and is started in closed loop.

Two further modes write the words that the host stages later to switch.txt.
A switch channel starts in open loop with a carrier error, and the host
corrects its rates and then closes the loops on them. A sec channel starts in
closed loop with sec_wait set and lengthens its dumps after the switch.
"""

import argparse
import os
import random
import sys
from types import SimpleNamespace

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "gen"))
import codes  # noqa: E402
import loopsig  # noqa: E402

# =============================================================================
# Signals
# =============================================================================
CORE_HZ = 98.208e6
UNITS = 2**32

MOD_BPSK = 0
MOD_CBOC_DATA = 2
MOD_CBOC_PILOT = 3
MOD_ALTBOC = 4

RATE_DIV = {
    "large": [4, 4, 2, 4],
    "small": [4, 4],
}

# Lobe offset of E5a on the E5 port, cycles per sample at 49.104 Msps
E5A_LOBE_HZ = -15.345e6

PLANS = {
    "e1_pilot": dict(pilot_mod=MOD_CBOC_PILOT, data_mod=MOD_CBOC_DATA, chip_rate=1.023e6,
                     generators=["e1b", "e1c"], roles=(1, 0, 1)),
    "l1ca":     dict(pilot_mod=MOD_BPSK, data_mod=MOD_BPSK, chip_rate=1.023e6,
                     generators=["gps_l1ca"], roles=(0, 0, 0)),
    "l2c":      dict(pilot_mod=MOD_BPSK, data_mod=MOD_BPSK, chip_rate=1.023e6,
                     generators=["l2cm", "l2cl"], roles=(1, 0, 0), interleave=True),
    "e6":       dict(pilot_mod=MOD_BPSK, data_mod=MOD_BPSK, chip_rate=5.115e6,
                     generators=["e6b", "e6c"], roles=(1, 0, 0)),
    "l5":       dict(pilot_mod=MOD_BPSK, data_mod=MOD_BPSK, chip_rate=10.23e6,
                     generators=["l5i", "l5q"], roles=(1, 0, 1)),
    "e5a":      dict(pilot_mod=MOD_BPSK, data_mod=MOD_BPSK, chip_rate=10.23e6,
                     generators=["e5ai", "e5aq"], roles=(1, 0, 1)),
    "e5":       dict(pilot_mod=MOD_ALTBOC, data_mod=MOD_ALTBOC, chip_rate=10.23e6,
                     generators=["e5ai", "e5aq", "e5bi", "e5bq"], roles=(1, 0, 1)),
}

# Rated mixes: per lane, (signal, band, count) in channel order
MIXES = {
    "large": dict(lanes=4, code_words=6144, parts={0: "A", 1: "B", 2: "AB", 3: "AB"},
                  lane_plan=[("e1_pilot", 0, 8), ("l1ca", 0, 4), ("l2c", 1, 2), ("l1ca", 1, 2),
                             ("e6", 3, 8), ("e5a", 2, 4), ("e5", 2, 4)]),
    "small": dict(lanes=1, code_words=3072, parts={0: "AB"},
                  lane_plan=[("e1_pilot", 0, 16), ("l1ca", 0, 16), ("l5", 1, 16)]),
}

# Loop settings of closed-loop channels, by the loop benches' signal names
LOOP_SIGNAL = {"e1_pilot": "e1", "e5": "e5"}
LOOP_BANDWIDTHS = {"e1": dict(pll_bw=10.0, dll_bw=1.0), "e5": dict(pll_bw=15.0, dll_bw=2.0)}

# Switch channels: the open-loop carrier error at the start, and after the
# secondary-code switch the periods per dump and the PLL bandwidth for them
SWITCH_CARRIER_ERROR_HZ = 40.0
SWITCH_SEC_LENGTH = 25
SWITCH_PERIODS = 5
SWITCH_PLL_BW = 5.0


def signed_word(value):
    return int(value) & 0xFFFFFFFF


def lane_words(plan, fs, doppler_hz, lobe_hz, offsets, seed):
    pilot_gen, data_gen, epoch_gen = plan["roles"]
    words = [0] * 16
    words[0] = (plan["pilot_mod"] | (plan["data_mod"] << 4) | (pilot_gen << 8)
                | (data_gen << 10) | (epoch_gen << 12))
    words[1] = signed_word(round((doppler_hz + lobe_hz) / fs * UNITS))
    # Rounded down, because a rate a fraction above nominal makes a 1 ms epoch too short
    words[3] = int(plan["chip_rate"] * UNITS // fs)
    words[5] = offsets[0] | (offsets[1] << 16)
    words[6] = 1
    words[7] = seed & 0xFFFFF
    return words


def loop_words(kind, fs, sec_length=0, periods=1, pll_bw=None):
    """Loop settings (words 8 to 15) of a closed-loop channel."""
    if kind not in LOOP_SIGNAL:
        raise SystemExit(f"e2e_channel: no loop settings for {kind}")
    signal = LOOP_SIGNAL[kind]
    args = SimpleNamespace(signal=signal, fll_bw=0.0, boc=False, sec_length=sec_length,
                           pll_order=2, sync_data=False,
                           **LOOP_BANDWIDTHS[signal])
    return loopsig.loop_words(loopsig.SIGNALS[signal], args, fs, periods, pll_bw)


def channel_lines(slot, kind, prn, chan, lane, band, part, doppler, bases, build, closed=False,
                  mode="", staged=None):
    plan = PLANS[kind]
    fs = CORE_HZ / RATE_DIV[build][band]
    lobe = E5A_LOBE_HZ if kind == "e5a" else 0.0
    entries = [(name, prn, base) for name, base in zip(plan["generators"], bases)]
    words = lane_words(plan, fs, doppler, lobe, (0x1000, 0x4000), 0x5A5A5 + 977 * slot)
    if closed or mode:
        sec_length = SWITCH_SEC_LENGTH if mode == "sec" else 0
        loop = loop_words(kind, fs, sec_length)
        spec = loopsig.SIGNALS[LOOP_SIGNAL[kind]]
        code_rate = int(spec["chip_rate"] * (1.0 + doppler / spec["carrier_hz"]) / fs * UNITS)
    if closed or mode == "sec":
        words[8:16] = loop
        words[3] = code_rate
    if mode == "sec":
        words[0] |= 1 << 17
        longer = loop_words(kind, fs, sec_length, SWITCH_PERIODS, SWITCH_PLL_BW)
        staged.append(f"lengthen {slot} 6 {SWITCH_PERIODS:08x}")
        staged += [f"lengthen {slot} {10 + k} {longer[2 + k]:08x}" for k in range(4)]
    if mode == "switch":
        words[1] = signed_word(round((doppler + SWITCH_CARRIER_ERROR_HZ) / fs * UNITS))
        carr_rate = signed_word(round(doppler / fs * UNITS))
        staged.append(f"rates {slot} {carr_rate:08x} {code_rate:08x}")
        staged += [f"loop {slot} {8 + k} {value:08x}" for k, value in enumerate(loop)]
    words += codes.code_config_words(entries, interleave=plan.get("interleave", False))

    lines = [f"chan {slot} {chan} {lane} {band} {part}"]
    if closed or mode == "sec":
        lines.append(f"closed {slot}")
    for w, value in enumerate(words):
        lines.append(f"cfg {slot} {w} {value:08x}")
    for g, (name, base) in enumerate(zip(plan["generators"], bases)):
        if codes.SIGNALS[name].kind != "memory":
            continue
        for k, value in enumerate(codes.memory_words(name, prn)):
            lines.append(f"code {slot} {g & 1} {base + k} {value:016x}")
    return lines


def mix_lines(build, seed_name):
    """Every channel of the rated mix, with the memory codes of both partitions."""
    mix = MIXES[build]
    rng = random.Random(seed_name)
    half = mix["code_words"] // 2
    next_base = {0: 0, 1: half}
    prn = {}
    lines = []
    slot = 0
    for lane in range(mix["lanes"]):
        owners = mix["parts"][lane]
        index = 0
        for kind, band, count in mix["lane_plan"]:
            for _ in range(count):
                part = 0 if owners == "A" else 1 if owners == "B" else index % 2
                index += 1
                prn[kind] = prn.get(kind, 0) + 1
                words = -(-codes.SIGNALS[PLANS[kind]["generators"][0]].length // 64)
                if codes.SIGNALS[PLANS[kind]["generators"][0]].kind == "memory":
                    bases = (next_base[part], next_base[part])
                    next_base[part] += words
                else:
                    bases = (0, 0, 0, 0)
                doppler = rng.uniform(-4000.0, 4000.0)
                lines += channel_lines(slot, kind, prn[kind], slot, lane, band, part, doppler,
                                       bases, build)
                slot += 1
    if max(next_base[0], next_base[1] - half) > half:
        raise SystemExit(f"e2e_channel: memory codes overflow a partition's {half} words")
    return lines


# =============================================================================
# Main
# =============================================================================
def parse_args(argv):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", choices=sorted(RATE_DIV), default="large")
    parser.add_argument("--channel", action="append", default=[],
                        help="SIGNAL:PRN:CHAN:LANE:BAND:PART:DOPPLER_HZ:DATA_BASE:PILOT_BASE"
                             "[:closed|switch|sec]; a channel number of the mix takes its slot")
    parser.add_argument("--mix", action="store_true", help="every channel of the rated mix")
    parser.add_argument("--seed-name", default="e2e_channel")
    return parser.parse_args(argv)


def main(argv):
    args = parse_args(argv)
    os.makedirs(args.out, exist_ok=True)
    lines = mix_lines(args.build, args.seed_name) if args.mix else []
    staged = []
    slot = len({ln.split()[1] for ln in lines})
    for text in args.channel:
        fields = text.split(":")
        mode = fields[9] if len(fields) == 10 else ""
        if len(fields) not in (9, 10) or mode not in ("", "closed", "switch", "sec"):
            raise SystemExit(f"e2e_channel: '{text}' needs 9 fields and an optional mode")
        kind = fields[0]
        prn, chan, lane, band, part = (int(x) for x in fields[1:6])

        # A channel of the mix with the same number is replaced in its own slot
        taken = [ln.split()[1] for ln in lines
                 if ln.startswith("chan ") and int(ln.split()[2]) == chan]
        if taken:
            lines = [ln for ln in lines if ln.split()[1] != taken[0]]
            number = int(taken[0])
        else:
            number = slot
            slot += 1
        lines += channel_lines(number, kind, prn, chan, lane, band, part, float(fields[6]),
                               (int(fields[7]), int(fields[8]), 0, 0), args.build,
                               mode == "closed", "" if mode == "closed" else mode, staged)
    if not lines:
        raise SystemExit("e2e_channel: no channel given")
    if staged:
        with open(os.path.join(args.out, "switch.txt"), "w", encoding="ascii") as handle:
            handle.write("\n".join(staged) + "\n")

    path = os.path.join(args.out, "channel.txt")
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    count = len({line.split()[1] for line in lines})
    print(f"e2e_channel: {count} channel(s) -> {path}")


if __name__ == "__main__":
    main(sys.argv[1:])
