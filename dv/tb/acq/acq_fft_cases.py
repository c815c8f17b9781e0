#!/usr/bin/env python3
# =============================================================================
# acq_fft_cases.py : FFT bench frames and expected outputs
# =============================================================================
"""Write fft_input.txt and fft_expect.txt into the folder given by OUT.

Every size from 2^10 to 2^14 gets full-scale, tiny, impulse, tone and random
frames in both directions, and the random frames sweep every input scale, so
every stage is seen both shifting and not shifting.
"""
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model", "acq"))
import acq_fft_model as model  # noqa: E402


def seeded(name):
    return np.random.default_rng(zlib.crc32(name.encode()))


def frames_for(log2_points, rng):
    points = 1 << log2_points
    frames = []
    top = (1 << model.INPUT_MAX) - 1
    signs = rng.choice([-1, 1], (2, points))
    frames.append(("full_scale", 14, signs[0] * top, signs[1] * top))
    frames.append(("zero", 0, np.zeros(points, int), np.zeros(points, int)))
    frames.append(("tiny", 1, rng.integers(-1, 2, points), rng.integers(-1, 2, points)))
    impulse = np.zeros(points, int)
    impulse[rng.integers(points)] = top
    frames.append(("impulse", 14, impulse, -impulse))
    tone = np.arange(points) * rng.integers(1, points) * 2 * np.pi / points
    frames.append(("tone", 13, np.round(8000 * np.cos(tone)).astype(int),
                   np.round(8000 * np.sin(tone)).astype(int)))
    for scale in range(2, 14):
        limit = 1 << scale
        frames.append((f"random_{scale}", scale, rng.integers(-limit + 1, limit, points),
                       rng.integers(-limit + 1, limit, points)))
    return frames


def main():
    out = os.environ.get("OUT", ".")
    sizes = [int(value) for value in os.environ.get("FFT_SIZES", "10 11 12 13 14").split()]
    frames_per_size = int(os.environ.get("FFT_FRAMES", "0"))
    rng = seeded(os.environ.get("SEED_NAME", "fft_every_size"))
    with open(os.path.join(out, "fft_input.txt"), "w") as stimulus, \
            open(os.path.join(out, "fft_expect.txt"), "w") as expect:
        for log2_points in sizes:
            frames = frames_for(log2_points, rng)
            order = rng.permutation(len(frames))
            if frames_per_size:
                order = order[:frames_per_size]
            for position, index in enumerate(order):
                name, scale, re, im = frames[index]
                inverse = int(rng.integers(2))
                last = int(position == len(order) - 1)
                stimulus.write(f"{log2_points} {inverse} {scale} {last}\n")
                stimulus.write("".join(f"{v & 0xffff:04x} {w & 0xffff:04x}\n" for v, w in zip(re, im)))
                out_re, out_im, exponent = model.fft(re, im, log2_points, scale, bool(inverse))
                expect.write(f"{exponent} {name}\n")
                expect.write("".join(f"{v & 0xffff:04x} {w & 0xffff:04x}\n"
                                     for v, w in zip(out_re, out_im)))
                assert np.abs(out_re).max() < 1 << 15 and np.abs(out_im).max() < 1 << 15
    print(f"fft cases for sizes {sizes} written to {out}")


if __name__ == "__main__":
    main()
