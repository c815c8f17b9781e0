#!/usr/bin/env python3
# =============================================================================
# acq_fft_selfcheck.py : fixed-point FFT model against the float DFT
# =============================================================================
import sys

import numpy as np

sys.path.insert(0, __file__.rsplit("/", 1)[0])
import acq_fft_model as model  # noqa: E402


def check(log2_points, scale, inverse, rng):
    points = 1 << log2_points
    limit = 1 << scale
    re = rng.integers(-limit + 1, limit, points)
    im = rng.integers(-limit + 1, limit, points)
    out_re, out_im, exponent = model.fft(re, im, log2_points, scale, inverse)
    order = model.bit_reverse(np.arange(points), log2_points)
    result = np.zeros(points, dtype=complex)
    result[order] = (out_re + 1j * out_im) * 2.0**exponent
    signal = re + 1j * im
    reference = np.fft.ifft(signal) * points if inverse else np.fft.fft(signal)
    # Rounding noise of every stage, amplified by the unscaled stages after it
    error = np.sqrt(np.mean(np.abs(result - reference) ** 2))
    bound = 2.0 * log2_points * max(2.0**exponent, np.sqrt(points) / 4)
    status = "ok" if error <= bound else "FAIL"
    print(f"n={log2_points} scale={scale} inverse={int(inverse)} exponent={exponent} "
          f"rms error {error:.1f} bound {bound:.1f} {status}")
    return error <= bound


def main():
    rng = np.random.default_rng(int.from_bytes(b"fft_selfcheck", "little") % (1 << 32))
    good = True
    for log2_points in range(10, 15):
        for scale in (1, 7, 14):
            for inverse in (False, True):
                good &= check(log2_points, scale, inverse, rng)
    print("TEST PASSED" if good else "TEST FAILED")
    return 0 if good else 1


if __name__ == "__main__":
    sys.exit(main())
