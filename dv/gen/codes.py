#!/usr/bin/env python3
# =============================================================================
# codes.py : project spreading and secondary code set
# =============================================================================
"""Spreading codes of the project's own code set.

Every code has the length that the signal plan gives for its signal, but the
sequences are the project's own: LFSR codes use feedback polynomials and start
states chosen here, and memory and secondary codes are drawn from a seeded
generator. Nothing here reproduces a published code table.

The interface is kept small for the signal generator and the testbenches:

    get_code(name, prn)       primary code, np.int8 array of +1/-1
    get_code_bits(name, prn)  primary code, np.uint8 array of 0/1
    get_secondary(name)       secondary code, np.int8 array of +1/-1
    lfsr_params(name, prn)    register pair of an LFSR code
    chips(name, prn, length)  either code by component name or alias
    code_config_words(...)    configuration words 16..63 of a channel
    memory_words(name, prn)   code SRAM words of a memory code
    tiered_chip(name, prn, k) primary times secondary at chip indices k
    SIGNALS                   name -> Signal (kind, length, rates)

Chip bit 0 maps to +1 and bit 1 to -1. Codes are computed once per
(name, prn) and cached, so callers must not modify the arrays they receive.
"""

import argparse
import functools
import hashlib
import sys
from dataclasses import dataclass

import numpy as np

# -----------------------------------------------------------------------------
# Signal table
# -----------------------------------------------------------------------------


@dataclass(frozen=True)
class Signal:
    """Static description of one code component."""

    kind: str            # "lfsr" or "memory"
    length: int          # primary code length in chips
    chip_rate: float     # chips per second
    secondary: int       # secondary code length in chips, 1 when none
    pilot: bool          # component without data
    subcarrier: str      # modulation of the component


SIGNALS = {
    "gps_l1ca": Signal("lfsr",   1023,    1.023e6,  1,   False, "bpsk1"),
    "e1b":      Signal("memory", 4092,    1.023e6,  1,   False, "cboc_data"),
    "e1c":      Signal("memory", 4092,    1.023e6,  25,  True,  "cboc_pilot"),
    "e6b":      Signal("memory", 5115,    5.115e6,  1,   False, "bpsk5"),
    "e6c":      Signal("memory", 5115,    5.115e6,  100, True,  "bpsk5"),
    "l5i":      Signal("lfsr",   10230,   10.23e6,  10,  False, "bpsk10"),
    "l5q":      Signal("lfsr",   10230,   10.23e6,  20,  True,  "bpsk10"),
    "e5ai":     Signal("lfsr",   10230,   10.23e6,  20,  False, "altboc"),
    "e5aq":     Signal("lfsr",   10230,   10.23e6,  100, True,  "altboc"),
    "e5bi":     Signal("lfsr",   10230,   10.23e6,  4,   False, "altboc"),
    "e5bq":     Signal("lfsr",   10230,   10.23e6,  100, True,  "altboc"),
    "l2cm":     Signal("lfsr",   10230,   511.5e3,  1,   False, "bpsk_cm"),
    "l2cl":     Signal("lfsr",   767250,  511.5e3,  1,   True,  "bpsk_cl"),
}

PRN_MIN = 1
PRN_MAX = 63

# -----------------------------------------------------------------------------
# LFSR register plans
# -----------------------------------------------------------------------------
# Registers are in Galois form: s' = (s >> 1) ^ (s[0] ? taps : 0), output s[0].
# Tap bit k - 1 stands for the term x^k of the polynomial 1 + ... + x^n, so
# bit n - 1 is always set. Every polynomial here is primitive, which the
# self-test checks. The two 10-stage polynomials form a preferred pair (the
# second is the first decimated by 65), so their sums are Gold codes.

@dataclass(frozen=True)
class RegisterPlan:
    stages: int
    taps: int
    restart: int         # chip at which the register restarts, 0 for none
    per_prn: bool        # start state drawn per PRN, else all ones


TAPS_10_A = 0x2FD
TAPS_10_B = 0x2C7
TAPS_13_A = 0x1747
TAPS_13_B = 0x180C
TAPS_14_A = 0x262A
TAPS_14_B = 0x31B6
TAPS_14_C = 0x2CDA
TAPS_14_D = 0x22CF
TAPS_27   = 0x4C44304

LFSR_PLANS = {
    "gps_l1ca": (RegisterPlan(10, TAPS_10_A, 0,    False),
                 RegisterPlan(10, TAPS_10_B, 0,    True)),
    "l5i":      (RegisterPlan(13, TAPS_13_A, 8190, False),
                 RegisterPlan(13, TAPS_13_B, 0,    True)),
    "l5q":      (RegisterPlan(13, TAPS_13_A, 8190, False),
                 RegisterPlan(13, TAPS_13_B, 0,    True)),
    "e5ai":     (RegisterPlan(14, TAPS_14_A, 0,    False),
                 RegisterPlan(14, TAPS_14_B, 0,    True)),
    "e5aq":     (RegisterPlan(14, TAPS_14_A, 0,    False),
                 RegisterPlan(14, TAPS_14_B, 0,    True)),
    "e5bi":     (RegisterPlan(14, TAPS_14_C, 0,    False),
                 RegisterPlan(14, TAPS_14_D, 0,    True)),
    "e5bq":     (RegisterPlan(14, TAPS_14_C, 0,    False),
                 RegisterPlan(14, TAPS_14_D, 0,    True)),
    "l2cm":     (RegisterPlan(27, TAPS_27,   0,    True),
                 None),
    "l2cl":     (RegisterPlan(27, TAPS_27,   0,    True),
                 None),
}

# -----------------------------------------------------------------------------
# Seeded draws
# -----------------------------------------------------------------------------


def _rng(label):
    """NumPy generator seeded from a readable label."""
    digest = hashlib.sha256(("snaefell-codes:" + label).encode()).digest()
    return np.random.default_rng(int.from_bytes(digest[:8], "little"))


def _check_name(name):
    if name not in SIGNALS:
        raise KeyError(f"unknown code {name!r}, expected one of {sorted(SIGNALS)}")


def _check_prn(prn):
    if not PRN_MIN <= int(prn) <= PRN_MAX:
        raise ValueError(f"PRN {prn} outside {PRN_MIN}..{PRN_MAX}")


@functools.lru_cache(maxsize=None)
def _start_states(name, stages):
    """Distinct nonzero start states of a signal, index PRN - 1."""
    rng = _rng(f"{name}:start")
    states = []
    while len(states) < PRN_MAX:
        state = int(rng.integers(1, 1 << stages))
        if state != (1 << stages) - 1 and state not in states:
            states.append(state)
    return tuple(states)


# -----------------------------------------------------------------------------
# LFSR arithmetic
# -----------------------------------------------------------------------------


def lfsr_step(taps, state):
    """One Galois step: returns (output bit, next state)."""
    out = state & 1
    return out, (state >> 1) ^ (taps if out else 0)


def lfsr_sequence(taps, start, count):
    """First count output bits of a register from its start state."""
    bits = bytearray(count)
    state = start
    for t in range(count):
        out = state & 1
        bits[t] = out
        state = (state >> 1) ^ (taps if out else 0)
    return np.frombuffer(bytes(bits), dtype=np.uint8).copy()


def register_bits(register, length):
    """Output bits of one register over a code period, with its restart."""
    if register is None:
        return np.zeros(length, dtype=np.uint8)
    run = register["restart"] if register["restart"] else length
    base = lfsr_sequence(register["taps"], register["start"], run)
    return np.resize(base, length)


def is_primitive(stages, taps):
    """True when the polynomial of Galois taps is primitive over GF(2)."""
    poly = (taps << 1) | 1
    if poly >> stages != 1:
        return False
    if not poly & 1:
        return False

    def mulmod(a, b):
        result = 0
        while b:
            if b & 1:
                result ^= a
            b >>= 1
            a <<= 1
            if a >> stages & 1:
                a ^= poly
        return result

    def powmod(exponent):
        result, base = 1, 2
        while exponent:
            if exponent & 1:
                result = mulmod(result, base)
            base = mulmod(base, base)
            exponent >>= 1
        return result

    order = (1 << stages) - 1
    factors, rest, d = set(), order, 2
    while d * d <= rest:
        while rest % d == 0:
            factors.add(d)
            rest //= d
        d += 1
    if rest > 1:
        factors.add(rest)
    return powmod(order) == 1 and all(powmod(order // q) != 1 for q in factors)


# -----------------------------------------------------------------------------
# Public interface
# -----------------------------------------------------------------------------


def lfsr_params(name, prn):
    """Register pair of an LFSR code.

    Returns a dict with "length" (code period in chips) and "registers", a
    list of two dicts with "stages", "taps", "start" and "restart". The code
    chip t (bit form) is r0[t mod c0] XOR r1[t mod c1], where rk is the
    output of register k from its start state (see lfsr_step) and ck its
    restart chip, or the code length when restart is 0. Both registers
    restart at chip 0 of every period. A single-register code has None as
    its second entry.
    """
    _check_name(name)
    _check_prn(prn)
    if name not in LFSR_PLANS:
        raise ValueError(f"{name} is a memory code")
    registers = []
    for plan in LFSR_PLANS[name]:
        if plan is None:
            registers.append(None)
            continue
        if plan.per_prn:
            start = _start_states(name, plan.stages)[prn - 1]
        else:
            start = (1 << plan.stages) - 1
        registers.append({"stages": plan.stages, "taps": plan.taps,
                          "start": start, "restart": plan.restart})
    return {"length": SIGNALS[name].length, "registers": registers}


@functools.lru_cache(maxsize=None)
def _code_bits(name, prn):
    signal = SIGNALS[name]
    if signal.kind == "memory":
        bits = _rng(f"{name}:prn{prn}").integers(0, 2, signal.length, dtype=np.uint8)
    else:
        params = lfsr_params(name, prn)
        bits = register_bits(params["registers"][0], signal.length)
        bits ^= register_bits(params["registers"][1], signal.length)
    bits.setflags(write=False)
    return bits


def get_code_bits(name, prn):
    """Primary code of (name, prn) as np.uint8 bits, one per chip."""
    _check_name(name)
    _check_prn(prn)
    return _code_bits(name, int(prn))


def get_code(name, prn):
    """Primary code of (name, prn) as np.int8 chips, +1 for bit 0, -1 for bit 1."""
    return (1 - 2 * get_code_bits(name, prn).astype(np.int8)).astype(np.int8)


@functools.lru_cache(maxsize=None)
def _secondary_bits(name):
    length = SIGNALS[name].secondary
    if length == 1:
        bits = np.zeros(1, dtype=np.uint8)
    else:
        # A constant draw would hide secondary edges, so redraw until mixed
        rng = _rng(f"{name}:secondary")
        while True:
            bits = rng.integers(0, 2, length, dtype=np.uint8)
            if 0 < int(bits.sum()) < length:
                break
    bits.setflags(write=False)
    return bits


def get_secondary_bits(name):
    """Secondary code of a signal as np.uint8 bits (a single 0 when none)."""
    _check_name(name)
    return _secondary_bits(name)


def get_secondary(name):
    """Secondary code of a signal as np.int8 chips.

    The secondary code is the same for every PRN of the signal. A signal
    without a secondary code returns the one-chip code [+1].
    """
    return (1 - 2 * get_secondary_bits(name).astype(np.int8)).astype(np.int8)


ALIASES = {
    "gps_ca":    "gps_l1ca",
    "gal_e1b":   "e1b",
    "gal_e1c":   "e1c",
    "gal_e6b":   "e6b",
    "gal_e6c":   "e6c",
    "gps_l5_i":  "l5i",
    "gps_l5_q":  "l5q",
    "gal_e5a_i": "e5ai",
    "gal_e5a_q": "e5aq",
    "gal_e5b_i": "e5bi",
    "gal_e5b_q": "e5bq",
    "gps_l2cm":  "l2cm",
    "gps_l2cl":  "l2cl",
}


def chips(name, prn, length):
    """Chips by component name, with "_secondary" appended for a secondary code.

    Accepts the names of SIGNALS and of ALIASES. The requested length must
    match the code's own length, so a caller cannot silently truncate a code.
    """
    secondary = name.endswith("_secondary")
    base = name[: -len("_secondary")] if secondary else name
    base = ALIASES.get(base, base)
    code = get_secondary(base) if secondary else get_code(base, prn)
    if len(code) != length:
        raise ValueError(f"{name}: length {length} requested, code has {len(code)}")
    return code


def tiered_chip(name, prn, chip_index):
    """Chips of the tiered code at absolute chip indices (array-like)."""
    index = np.asarray(chip_index, dtype=np.int64)
    primary = get_code(name, prn)
    secondary = get_secondary(name)
    length = len(primary)
    return (primary[index % length] * secondary[(index // length) % len(secondary)]).astype(np.int8)


# -----------------------------------------------------------------------------
# Host configuration
# -----------------------------------------------------------------------------
CODE_CFG_FIRST = 16
CODE_GEN_WORDS = 12
MODE_OFF = 0
MODE_LFSR = 1
MODE_MEMORY = 2


def memory_words(name, prn):
    """Code SRAM words of a memory code, chip k in bit k mod 64 of word k / 64."""
    bits = get_code_bits(name, prn)
    count = -(-len(bits) // 64)
    padded = np.zeros(count * 64, dtype=np.uint64)
    padded[: len(bits)] = bits
    weights = np.left_shift(np.uint64(1), np.arange(64, dtype=np.uint64))
    return [int(w) for w in (padded.reshape(count, 64) * weights).sum(axis=1, dtype=np.uint64)]


def generator_words(name, prn, base=0, with_secondary=True):
    """Twelve configuration words of one code generator for (name, prn).

    base is the first code SRAM word of a memory code and is ignored for LFSR
    codes. with_secondary=False leaves the secondary code at length 0.
    """
    signal = SIGNALS[name]
    words = [0] * CODE_GEN_WORDS
    sec_length = signal.secondary if with_secondary and signal.secondary > 1 else 0
    if signal.kind == "memory":
        words[0] = MODE_MEMORY | (sec_length << 8)
        words[2] = base
    else:
        params = lfsr_params(name, prn)
        reg_a, reg_b = params["registers"]
        words[0] = MODE_LFSR | (sec_length << 8)
        words[2] = reg_a["taps"]
        words[3] = reg_a["start"]
        words[6] = reg_a["restart"]
        if reg_b is not None:
            words[4] = reg_b["taps"]
            words[5] = reg_b["start"]
            words[7] = reg_b["restart"]
    words[1] = signal.length
    if sec_length:
        secondary = get_secondary_bits(name)
        for k, bit in enumerate(secondary):
            words[8 + k // 32] |= int(bit) << (k % 32)
    return words


def code_config_words(generators, interleave=False):
    """Channel configuration words 16 to 63 as a list of 48 integers.

    generators holds up to four entries, one per code generator, each None
    (off) or a tuple (name, prn) or (name, prn, base). With interleave set,
    generators 0 and 1 must be l2cm and l2cl.
    """
    words = [0] * (4 * CODE_GEN_WORDS)
    for g, entry in enumerate(generators):
        if entry is None:
            continue
        name, prn = entry[0], entry[1]
        base = entry[2] if len(entry) > 2 else 0
        words[g * CODE_GEN_WORDS:(g + 1) * CODE_GEN_WORDS] = generator_words(name, prn, base)
    if interleave:
        words[0] |= 1 << 31
    return words


# -----------------------------------------------------------------------------
# Self-test
# -----------------------------------------------------------------------------


def self_test(prns=range(1, 9)):
    """Check lengths, balance, distinctness and register plans; returns failures."""
    failures = []
    checks = 0

    for name, plan in LFSR_PLANS.items():
        for register in plan:
            if register is None:
                continue
            checks += 1
            if not is_primitive(register.stages, register.taps):
                failures.append(f"{name}: taps {register.taps:#x} not primitive")

    for name, signal in SIGNALS.items():
        seen = set()
        for prn in prns if name != "l2cl" else range(1, 3):
            code = get_code(name, prn)
            checks += 3
            if code.dtype != np.int8 or len(code) != signal.length:
                failures.append(f"{name} prn {prn}: length {len(code)} dtype {code.dtype}")
            if not np.all(np.abs(code) == 1):
                failures.append(f"{name} prn {prn}: chip outside +1/-1")
            imbalance = abs(int(code.astype(np.int64).sum())) / signal.length
            if imbalance > 0.07:
                failures.append(f"{name} prn {prn}: imbalance {imbalance:.3f}")
            seen.add(code.tobytes())
        checks += 1
        if len(seen) != (len(prns) if name != "l2cl" else 2):
            failures.append(f"{name}: two PRNs share a code")
        secondary = get_secondary(name)
        checks += 1
        if len(secondary) != signal.secondary:
            failures.append(f"{name}: secondary length {len(secondary)}")

    # Pairwise cross-correlation of the C/A set stays near the Gold bound
    codes = [get_code("gps_l1ca", prn).astype(np.int64) for prn in prns]
    worst = 0
    for a in range(len(codes)):
        for b in range(len(codes)):
            spectrum = np.fft.fft(codes[a]) * np.conj(np.fft.fft(codes[b]))
            corr = np.rint(np.real(np.fft.ifft(spectrum))).astype(np.int64)
            if a == b:
                corr = corr[1:]
            worst = max(worst, int(np.abs(corr).max()))
    checks += 1
    if worst > 65:
        failures.append(f"gps_l1ca: correlation sidelobe {worst} above the Gold bound 65")

    altboc = [get_secondary(n).tobytes() for n in ("e5ai", "e5aq", "e5bi", "e5bq")]
    checks += 1
    if len(set(altboc)) != 4:
        failures.append("AltBOC secondary codes not distinct")

    return checks, failures


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--self-test", action="store_true", help="check the code set")
    parser.add_argument("--show", metavar="NAME", help="print the first chips of a code")
    parser.add_argument("--prn", type=int, default=1)
    args = parser.parse_args(argv)

    if args.self_test:
        checks, failures = self_test()
        for failure in failures:
            print("FAIL", failure)
        if checks == 0 or failures:
            print(f"codes self-test: {len(failures)} failures in {checks} checks")
            return 1
        print(f"codes self-test: {checks} checks passed")
    if args.show:
        code = get_code_bits(args.show, args.prn)
        print(args.show, args.prn, "".join(str(b) for b in code[:64]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
