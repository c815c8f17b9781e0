#!/usr/bin/env python3
# =============================================================================
# acq_fft_model.py : fixed-point model of the acquisition FFT
# =============================================================================
"""Block floating point radix-2^2 FFT as the interface specification defines it.

The transform is written as a decimation-in-frequency recursion over sub-blocks
and knows nothing of delay lines. Outputs are returned in the order in which
the engine emits them, which is bit-reversed frequency order.
"""
import numpy as np

LOG2_MAX = 14
INPUT_MAX = 14
TWIDDLE_FRAC = 14
POINTS_MAX = 1 << LOG2_MAX


def round_away(values):
    return np.sign(values) * np.floor(np.abs(values) + 0.5)


def twiddle_table():
    angle = 2.0 * np.pi * np.arange(POINTS_MAX) / POINTS_MAX
    cosine = round_away(np.cos(angle) * (1 << TWIDDLE_FRAC)).astype(np.int64)
    sine = round_away(np.sin(angle) * (1 << TWIDDLE_FRAC)).astype(np.int64)
    return cosine, sine


COSINE, SINE = twiddle_table()


def butterfly(upper, lower, shift):
    total = upper + lower
    difference = upper - lower
    if shift:
        return (total + 1) >> 1, (difference + 1) >> 1
    return total, difference


def rotate(re, im, exponent, inverse):
    """Multiply by exp(-+j 2 pi exponent / 16384), rounded to 14 fraction bits."""
    cosine = COSINE[exponent]
    sine = -SINE[exponent] if inverse else SINE[exponent]
    half = 1 << (TWIDDLE_FRAC - 1)
    out_re = (re * cosine + im * sine + half) >> TWIDDLE_FRAC
    out_im = (im * cosine - re * sine + half) >> TWIDDLE_FRAC
    return out_re, out_im


def times_j(re, im, inverse):
    """Multiply by -j, or by +j in an inverse transform."""
    if inverse:
        return -im, re
    return im, -re


class Transform:
    def __init__(self, log2_points, scale, inverse):
        self.log2_points = log2_points
        self.inverse = inverse
        self.unscaled = INPUT_MAX - scale

    def shifts(self, stage):
        return stage > self.unscaled

    def run(self, re, im):
        re = np.asarray(re, dtype=np.int64).reshape(1, -1)
        im = np.asarray(im, dtype=np.int64).reshape(1, -1)
        stage = 1
        if self.log2_points % 2:
            re, im = self.radix2(re, im, stage)
            stage += 1
        while re.shape[1] > 1:
            re, im = self.radix4(re, im, stage)
            stage += 2
        return re.reshape(-1), im.reshape(-1)

    def radix2(self, re, im, stage):
        points = re.shape[1]
        half = points // 2
        sum_re, diff_re = butterfly(re[:, :half], re[:, half:], self.shifts(stage))
        sum_im, diff_im = butterfly(im[:, :half], im[:, half:], self.shifts(stage))
        exponent = np.arange(half) * (POINTS_MAX // points)
        diff_re, diff_im = rotate(diff_re, diff_im, exponent, self.inverse)
        blocks = re.shape[0]
        out_re = np.stack([sum_re, diff_re], axis=1).reshape(2 * blocks, half)
        out_im = np.stack([sum_im, diff_im], axis=1).reshape(2 * blocks, half)
        return out_re, out_im

    def radix4(self, re, im, stage):
        points = re.shape[1]
        half = points // 2
        quarter = points // 4
        first = self.shifts(stage)
        second = self.shifts(stage + 1)
        sum_re, diff_re = butterfly(re[:, :half], re[:, half:], first)
        sum_im, diff_im = butterfly(im[:, :half], im[:, half:], first)
        outputs_re = []
        outputs_im = []
        for k1, (part_re, part_im) in enumerate(((sum_re, sum_im), (diff_re, diff_im))):
            low_re, high_re = part_re[:, :quarter], part_re[:, quarter:]
            low_im, high_im = part_im[:, :quarter], part_im[:, quarter:]
            if k1:
                high_re, high_im = times_j(high_re, high_im, self.inverse)
            y0_re, y1_re = butterfly(low_re, high_re, second)
            y0_im, y1_im = butterfly(low_im, high_im, second)
            for k2, (y_re, y_im) in enumerate(((y0_re, y0_im), (y1_re, y1_im))):
                if quarter > 1:
                    exponent = np.arange(quarter) * (k1 + 2 * k2) * (POINTS_MAX // points)
                    y_re, y_im = rotate(y_re, y_im, exponent, self.inverse)
                outputs_re.append(y_re)
                outputs_im.append(y_im)
        blocks = re.shape[0]
        out_re = np.stack(outputs_re, axis=1).reshape(4 * blocks, quarter)
        out_im = np.stack(outputs_im, axis=1).reshape(4 * blocks, quarter)
        return out_re, out_im

    def exponent(self):
        return max(0, self.log2_points - max(0, self.unscaled))


def fft(re, im, log2_points, scale, inverse):
    """Return (re, im, exponent) in emission order."""
    transform = Transform(log2_points, scale, inverse)
    out_re, out_im = transform.run(re, im)
    return out_re, out_im, transform.exponent()


def bit_reverse(index, bits):
    result = np.zeros_like(index)
    for bit in range(bits):
        result |= ((index >> bit) & 1) << (bits - 1 - bit)
    return result
