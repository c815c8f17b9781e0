#!/usr/bin/env python3
# =============================================================================
# acq_model.py : fixed-point model of one acquisition job
# =============================================================================
"""Peak list of one job as the interface specification defines it."""
import numpy as np

import acq_fft_model as fft_model

MIX_TABLE = np.array([8, 7, 6, 3, 0, -3, -6, -7, -8, -7, -6, -3, 0, 3, 6, 7])
POWER_SHIFT = 4
REPLICA_UNIT = 256
CODE_SCALE = 13
MIX_BITS = 6


def levels(sign, magnitude):
    return np.where(sign == 1, -1, 1) * np.where(magnitude == 1, 3, 1)


def samples_of(beats):
    nibbles = np.array([(int(w) >> (4 * k)) & 15 for w in beats for k in range(16)])
    i = levels((nibbles >> 3) & 1, (nibbles >> 2) & 1)
    q = levels((nibbles >> 1) & 1, nibbles & 1)
    return i, q


def resample(i, q, carrier_rate, resample_rate, points):
    k = np.arange(len(i), dtype=np.uint64)
    phase = ((k * np.uint64(carrier_rate)) & np.uint64(0xffffffff)) >> np.uint64(28)
    c = MIX_TABLE[phase.astype(int)]
    s = MIX_TABLE[(phase.astype(int) + 12) % 16]
    re = i * c + q * s
    im = q * c - i * s
    carries = ((k + np.uint64(1)) * np.uint64(resample_rate)) >> np.uint64(32)
    point_of = np.concatenate(([0], carries[:-1])).astype(np.int64)
    ends = np.nonzero(np.diff(carries.astype(np.int64), prepend=0))[0]
    count = min(points, len(ends))
    out_re = np.zeros(points, dtype=np.int64)
    out_im = np.zeros(points, dtype=np.int64)
    mask = point_of < count
    np.add.at(out_re, point_of[mask], re[mask])
    np.add.at(out_im, point_of[mask], im[mask])
    return out_re, out_im, count == points


def replica(code_bits, code_length, code_rate, signal, points):
    phase = np.arange(points, dtype=np.uint64) * np.uint64(code_rate)
    chip = ((phase >> np.uint64(32)) % np.uint64(code_length)).astype(np.int64)
    fraction = phase & np.uint64(0xffffffff)
    chip_value = np.where(code_bits[chip] == 1, -1, 1)
    boc1 = np.where(fraction >> np.uint64(31) == 1, -19, 19)
    boc6 = np.where(((fraction * np.uint64(12)) >> np.uint64(32)) & np.uint64(1) == 1, -6, 6)
    weight = {0: np.full(points, 25), 1: np.where(boc1 < 0, -25, 25),
              2: boc1 + boc6, 3: boc1 - boc6}[signal]
    return chip_value * weight * REPLICA_UNIT


def bit_length(value):
    return int(value).bit_length()


# =============================================================================
# Submission and code reads
# =============================================================================
REFUSE_FULL, REFUSE_SIZE, REFUSE_BLOCKS, REFUSE_RATE, REFUSE_BINS, REFUSE_REGION = range(1, 7)
QUEUE_DEPTH = 4
STATUS_CODE_ERROR = 3


def region(job, part, splits, code_words):
    """First word and end of the code, and whether they lie in the partition's region."""
    split = splits[job["code_pilot"]]
    first = job["code_addr"]
    end = first + -(-job["code_length"] // 64)
    inside = end <= code_words and (end <= split if part == 0 else first >= split)
    return inside


def refusal(job, part, queued, splits, code_words):
    """Refusal code of a submission, 0 when the job is queued."""
    n = job["log2_points"]
    if queued >= QUEUE_DEPTH:
        return REFUSE_FULL
    if not 10 <= n <= 14:
        return REFUSE_SIZE
    if not (1 <= job["coherent"] <= 16 and 1 <= job["noncoherent"] <= 16) \
            or job["noncoherent"] << n > 1 << 14:
        return REFUSE_BLOCKS
    if job["resample_rate"] < 1 << 24 or job["code_rate"] > 1 << 31:
        return REFUSE_RATE
    if job["doppler_bins"] == 0 or job["code_length"] == 0:
        return REFUSE_BINS
    if not region(job, part, splits, code_words):
        return REFUSE_REGION
    return 0


def code_read_fails(job, part, splits, code_words):
    """Whether a code word that the replica reads lies outside the partition's region."""
    points = 1 << job["log2_points"]
    chips = (np.arange(points, dtype=np.uint64) * np.uint64(job["code_rate"])) >> np.uint64(32)
    words = job["code_addr"] + np.unique(chips % np.uint64(job["code_length"])) // 64
    split = splits[job["code_pilot"]]
    if part == 0:
        return bool((words >= min(split, code_words)).any())
    return bool(((words < split) | (words >= code_words)).any())


def run(job, beats, code_bits):
    """Return the sorted peak list, the noise sum and the scaling of a job."""
    n = job["log2_points"]
    points = 1 << n
    coherent = job["coherent"]
    noncoherent = job["noncoherent"]

    code = replica(code_bits, job["code_length"], job["code_rate"], job["signal"], points)
    code_re, code_im, _ = fft_model.fft(code, np.zeros(points, int), n, CODE_SCALE, False)

    i, q = samples_of(beats)
    total = coherent * noncoherent * points
    sig_re, sig_im, complete = resample(i, q, job["carrier_rate"], job["resample_rate"], total)
    scale = MIX_BITS + 33 - bit_length(job["resample_rate"])
    spectra = []
    for group in range(noncoherent):
        acc_re = np.zeros(points, dtype=np.int64)
        acc_im = np.zeros(points, dtype=np.int64)
        for block in range(coherent):
            first = (group * coherent + block) * points
            out_re, out_im, _ = fft_model.fft(sig_re[first:first + points],
                                              sig_im[first:first + points], n, scale, False)
            acc_re = np.clip(acc_re + out_re, -32768, 32767)
            acc_im = np.clip(acc_im + out_im, -32768, 32767)
        spectra.append((acc_re, acc_im))

    signal_bits = bit_length(max(int(np.abs(np.concatenate(s)).max()) for s in spectra))
    code_bits = bit_length(max(np.abs(code_re).max(), np.abs(code_im).max()))
    bits = signal_bits + code_bits
    shift = max(0, bits - 16)
    inverse_scale = min(14, bits + 1)
    limit = (1 << 14) - 1
    clipped = False

    natural = fft_model.bit_reverse(np.arange(points), n)
    code_natural = (code_re[natural], code_im[natural])
    peaks = []
    noise = 0
    for b in range(job["doppler_bins"]):
        offset = job["doppler_first"] + b * job["doppler_step"]
        power = np.zeros(points, dtype=np.int64)
        for group in range(noncoherent):
            s_re, s_im = spectra[group]
            k = (np.arange(points) + offset) % points
            a = s_re[natural[k]]
            bb = s_im[natural[k]]
            c, d = code_natural
            half = (1 << (shift - 1)) if shift else 0
            p_re = (a * c + bb * d + half) >> shift
            p_im = (bb * c - a * d + half) >> shift
            clipped |= bool(np.abs(p_re).max() > limit or np.abs(p_im).max() > limit)
            p_re = np.clip(p_re, -limit, limit)
            p_im = np.clip(p_im, -limit, limit)
            out_re, out_im, _ = fft_model.fft(p_re, p_im, n, inverse_scale, True)
            square = out_re * out_re + out_im * out_im
            power += square >> POWER_SHIFT
            noise += int(square.sum())
        delay = fft_model.bit_reverse(np.arange(points), n)
        for p in range(points):
            peaks.append((int(power[p]), -(b * points + p), int(delay[p]), offset))
    peaks.sort(reverse=True)
    top = [(value, delay, offset) for value, _, delay, offset in peaks[:4]]
    return dict(peaks=top, noise=noise, shift=shift, inverse_scale=inverse_scale, clipped=clipped,
                signal_bits=signal_bits, code_bits=code_bits, complete=complete)
