#!/usr/bin/env python3
# =============================================================================
# sn_cold_model.py : cold start frequency search, Monte Carlo
# =============================================================================
"""Residual Doppler error of the cold start frequency search.

Errors are in units of 1/T, with T the dump interval of one primary period.
"""

import argparse
import hashlib
import sys

import numpy as np

# =============================================================================
# Signals
# =============================================================================
# Dump interval, carrier-to-chip ratio, half a transform point in chips, code
# correlation shape and the taps whose powers are summed, each with an equal
# share of the signal (E5 uses both lobes, pilot and data).
SIGNALS = {
    "e1": dict(period=4e-3, ratio=1540.0, half_point=0.125, shape="boc", taps=2),
    "e5": dict(period=1e-3, ratio=116.5, half_point=0.312, shape="bpsk", taps=4),
    "l5": dict(period=1e-3, ratio=115.0, half_point=0.312, shape="bpsk", taps=2),
    "e6": dict(period=1e-3, ratio=250.0, half_point=0.156, shape="bpsk", taps=2),
}

# Search stages: offsets in 1/T, dumps averaged, and whether each channel runs the
# code rate of its own carrier or that of the stage centre
STAGES = (
    (np.array([-1.0, -0.5, 0.0, 0.5, 1.0]), dict(e1=25, e5=200, l5=200, e6=200), True),
    (np.array([-0.2, -0.1, 0.0, 0.1, 0.2]), dict(e1=50, e5=200, l5=200, e6=200), False),
)

REQUANTIZER_LOSS_DB = 0.55
SUBSAMPLES = 32
FIT_STEP = 0.002


def seed_of(name):
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


# =============================================================================
# Dump response
# =============================================================================
TIMES = (np.arange(SUBSAMPLES) + 0.5) / SUBSAMPLES


def response(offset):
    """Complex gain of a one-period dump at a frequency offset in 1/T."""
    offset = np.asarray(offset, dtype=np.float64)
    return np.exp(1j * np.pi * offset) * np.sinc(offset) / np.sinc(offset / SUBSAMPLES)


def correlation(shape, tau):
    tau = np.abs(tau)
    if shape == "boc":
        return np.clip(1.0 - 3.0 * tau, 0.0, None)
    return np.clip(1.0 - tau, 0.0, None)


# =============================================================================
# Search
# =============================================================================
def search(rng, spec, rho, truth, code_error, centre, offsets, dumps, own_rate):
    """Estimate of the Doppler error from one stage centred on centre."""
    # With the centre's code rate on every channel the code drift is common to all of them
    # and does not bias the fit. The wide first stage gives each channel its own code rate
    # instead, so that the channel nearest the truth keeps its code over the longer average.
    carrier = truth - centre - (offsets if own_rate else 0.0 * offsets)
    drift = np.outer(carrier, np.arange(dumps)) / spec["ratio"]
    amplitude = (np.sqrt(rho) * correlation(spec["shape"], code_error + drift)
                 * response(truth - centre - offsets)[:, None])

    # Noise of the channels from the same samples, hence correlated between offsets, and
    # independent between taps of different codes
    rotate = np.exp(-2j * np.pi * np.outer(offsets, TIMES))
    power = np.zeros(offsets.size)
    for _ in range(spec["taps"]):
        white = (rng.standard_normal((dumps, SUBSAMPLES))
                 + 1j * rng.standard_normal((dumps, SUBSAMPLES))) * np.sqrt(SUBSAMPLES / 2.0)
        noise = np.mean(white[None, :, :] * rotate[:, None, :], axis=-1)
        power += np.mean(np.abs(amplitude + noise) ** 2, axis=1)

    # The noise tap power, once for every tap summed
    noise_tap = (rng.standard_normal(dumps) + 1j * rng.standard_normal(dumps)) / np.sqrt(2.0)
    power -= spec["taps"] * np.mean(np.abs(noise_tap) ** 2)

    # Least-squares fit of the response shape
    grid = np.arange(offsets[0] - 0.5, offsets[-1] + 0.5, FIT_STEP)
    shape = np.abs(response(np.subtract.outer(grid, offsets))) ** 2
    gain = (shape @ power) / np.sum(shape * shape, axis=1)
    cost = np.sum((power[None, :] - gain[:, None] * shape) ** 2, axis=1)
    return centre + grid[np.argmin(cost)]


def trials(name, cn0, count, stages):
    spec = SIGNALS[name]
    rho = 10.0 ** ((cn0 - REQUANTIZER_LOSS_DB) / 10.0) * spec["period"] / spec["taps"]
    rng = np.random.default_rng(seed_of(f"cold_search/{name}/{cn0:g}"))
    errors = np.zeros(count)
    for trial in range(count):
        truth = rng.uniform(-1.0, 1.0)
        code_error = rng.uniform(-spec["half_point"], spec["half_point"])
        estimate = 0.0
        for offsets, dumps, own_rate in STAGES[:stages]:
            estimate = search(rng, spec, rho, truth, code_error, estimate, offsets, dumps[name],
                              own_rate)
        errors[trial] = estimate - truth
    return np.abs(errors)


# =============================================================================
# Lock criterion on the double-precision loops
# =============================================================================
def check_lock(folder, lock_by, sync_by):
    """Phase lock in every dump from lock_by on, and secondary sync by sync_by."""
    last_unlocked = -1
    first_sync = -1
    for line in open(f"{folder}/model.txt", encoding="ascii"):
        fields = line.split()
        epoch = int(fields[0])
        result = dict(field.split("=", 1) for field in fields[1:])
        if result.get("phase_lock") != "True" or result.get("code_lock") != "True":
            last_unlocked = epoch
        if first_sync < 0 and result.get("sec_sync") == "True":
            first_sync = epoch
    held = last_unlocked + 1
    print(f"double-precision loops: phase lock held from epoch {held}"
          f" (wanted by {lock_by}), secondary sync at epoch {first_sync}")
    failed = False
    if held > lock_by:
        print(f"cold start FAILED: double-precision phase lock held from epoch {held},"
              f" wanted by {lock_by}")
        failed = True
    if sync_by >= 0 and (first_sync < 0 or first_sync > sync_by):
        print(f"cold start FAILED: double-precision secondary sync at epoch {first_sync},"
              f" wanted by {sync_by}")
        failed = True
    return not failed


# =============================================================================
# Main
# =============================================================================
def main(argv):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--trials", type=int, default=200)
    parser.add_argument("--stages", type=int, choices=(1, 2), default=2)
    parser.add_argument("--cn0", type=float, action="append", default=[])
    parser.add_argument("--signal", choices=sorted(SIGNALS), action="append", default=[])
    parser.add_argument("--bound", type=float, default=0.0,
                        help="largest error allowed, 1/T, 0 to report only")
    parser.add_argument("--lock-dir", help="check the loop model's results in this folder")
    parser.add_argument("--lock-by", type=int, default=0)
    parser.add_argument("--sync-by", type=int, default=-1)
    args = parser.parse_args(argv)
    if args.lock_dir:
        sys.exit(0 if check_lock(args.lock_dir, args.lock_by, args.sync_by) else 1)

    failed = False
    for cn0 in args.cn0 or [35.0, 45.0]:
        for name in args.signal or sorted(SIGNALS):
            errors = trials(name, cn0, args.trials, args.stages)
            period = SIGNALS[name]["period"]
            worst = errors.max()
            verdict = ""
            if args.bound > 0.0:
                verdict = "pass" if worst <= args.bound else "FAIL"
            print(f"{name} {cn0:4.1f} dB-Hz  {args.trials} trials  rms {np.sqrt(np.mean(errors**2)):.3f}/T"
                  f"  99% {np.percentile(errors, 99):.3f}/T  max {worst:.3f}/T"
                  f" ({worst / period:.1f} Hz)  {verdict}")
            if args.bound > 0.0 and worst > args.bound:
                print(f"cold start FAILED: {name} search at {cn0:.1f} dB-Hz, trials above"
                      f" {args.bound:g}/T {np.count_nonzero(errors > args.bound)} of {args.trials},"
                      f" largest error {worst:.3f}/T")
                failed = True
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main(sys.argv[1:])
