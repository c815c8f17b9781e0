#!/usr/bin/env python3
# =============================================================================
# acq_float_model.py : double-precision acquisition search of one job
# =============================================================================
"""Search grid of one acquisition job in double precision.

The signal chain follows the acquisition specification, with exact carrier
mixing, an unquantized replica and a floating-point FFT in place of the
fixed-point arithmetic. Delays and Doppler offsets are reported in the same
units as the peak record.
"""
import numpy as np

CBOC_BOC1 = np.sqrt(10.0 / 11.0)
CBOC_BOC6 = np.sqrt(1.0 / 11.0)


# =============================================================================
# Signal chain
# =============================================================================
def samples_of(beats):
    words = np.asarray(beats, dtype=np.uint64)
    shifts = np.arange(16, dtype=np.uint64) * np.uint64(4)
    nibbles = ((words[:, None] >> shifts) & np.uint64(15)).astype(np.int64).ravel()
    sign_i = np.where((nibbles >> 3) & 1, -1.0, 1.0)
    sign_q = np.where((nibbles >> 1) & 1, -1.0, 1.0)
    level_i = np.where((nibbles >> 2) & 1, 3.0, 1.0)
    level_q = np.where(nibbles & 1, 3.0, 1.0)
    return sign_i * level_i + 1j * sign_q * level_q


def mix(samples, carrier_rate):
    k = np.arange(len(samples), dtype=np.float64)
    return samples * np.exp(-2j * np.pi * k * (carrier_rate / 2.0**32))


def resample(mixed, resample_rate, points):
    """Integrate-and-dump on the carries of the 32-bit rate accumulator."""
    k = np.arange(1, len(mixed) + 1, dtype=np.uint64)
    carries = ((k * np.uint64(resample_rate)) >> np.uint64(32)).astype(np.int64)
    point_of = np.concatenate(([0], carries[:-1]))
    complete = carries[-1] >= points
    keep = point_of < points
    summed = np.zeros(points, dtype=np.complex128)
    np.add.at(summed, point_of[keep], mixed[keep])
    return summed, bool(complete)


def replica(code_bits, code_length, code_rate, signal, points):
    phase = np.arange(points, dtype=np.float64) * (code_rate / 2.0**32)
    chip = np.floor(phase).astype(np.int64)
    fraction = phase - chip
    value = np.where(code_bits[chip % code_length] == 1, -1.0, 1.0)
    boc1 = np.where(fraction < 0.5, 1.0, -1.0)
    boc6 = np.where(np.floor(12.0 * fraction).astype(np.int64) % 2 == 0, 1.0, -1.0)
    shape = {0: np.ones(points), 1: boc1,
             2: CBOC_BOC1 * boc1 + CBOC_BOC6 * boc6,
             3: CBOC_BOC1 * boc1 - CBOC_BOC6 * boc6}[signal]
    return value * shape


# =============================================================================
# Search
# =============================================================================
def run(job, beats, code_bits):
    """Noncoherent values of every cell, with the largest and the mean."""
    points = 1 << job["log2_points"]
    coherent = job["coherent"]
    noncoherent = job["noncoherent"]

    mixed = mix(samples_of(beats), job["carrier_rate"])
    signal, complete = resample(mixed, job["resample_rate"], coherent * noncoherent * points)
    code = np.fft.fft(replica(code_bits, job["code_length"], job["code_rate"], job["signal"],
                              points))
    spectra = [np.fft.fft(signal[g * coherent * points:(g + 1) * coherent * points]
                          .reshape(coherent, points), axis=1).sum(axis=0)
               for g in range(noncoherent)]

    offsets = job["doppler_first"] + job["doppler_step"] * np.arange(job["doppler_bins"])
    values = np.zeros((len(offsets), points))
    for row, offset in enumerate(offsets):
        for spectrum in spectra:
            values[row] += np.abs(np.fft.ifft(np.roll(spectrum, -offset) * np.conj(code))) ** 2

    row, delay = np.unravel_index(int(np.argmax(values)), values.shape)
    return dict(values=values, peak=float(values[row, delay]), delay=int(delay),
                offset=int(offsets[row]), mean=float(values.mean()), complete=complete)


def threshold(cells, false_alarm):
    """Peak-to-mean ratio that noise alone exceeds in a fraction false_alarm of jobs.

    Valid for one noncoherent group, where noise alone gives every cell an
    exponential value and the largest of the cells passes x with probability
    1 - (1 - exp(-x))^cells.
    """
    per_cell = -np.expm1(np.log1p(-false_alarm) / cells)
    return float(-np.log(per_cell))
