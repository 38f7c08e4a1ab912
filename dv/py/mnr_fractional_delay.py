#!/usr/bin/env python3
"""Accuracy of the testbench channel's fractional-delay interpolator."""

import argparse

import numpy as np

from mnr_air import PULSE, SAMPLES_PER_ELEMENT

HALF_TAPS = 16
KAISER_BETA = 6.0


def pulse_stream(count, seed):
    """Shaped DAC samples of random ternary pulses on every element position."""
    rng = np.random.default_rng(seed)
    impulses = np.zeros(count)
    impulses[::SAMPLES_PER_ELEMENT] = rng.choice([-1, 0, 1], count // SAMPLES_PER_ELEMENT)
    return np.real(np.fft.ifft(np.fft.fft(impulses) * np.fft.fft(np.array(PULSE, float), count)))


def ideal_delay(stream, delay):
    """Band-limited delay of a periodic stream, exact in the frequency domain."""
    frequency = np.fft.fftfreq(len(stream))
    return np.real(np.fft.ifft(np.fft.fft(stream) * np.exp(-2j * np.pi * frequency * delay)))


def interpolated_delay(stream, delay):
    """The testbench rule: a Kaiser-windowed sinc over 2 x HALF_TAPS samples."""
    position = -delay
    base = int(np.floor(position))
    fraction = position - base
    result = np.zeros(len(stream))
    for tap in range(-HALF_TAPS + 1, HALF_TAPS + 1):
        distance = fraction - tap
        window = np.i0(KAISER_BETA * np.sqrt(max(0.0, 1.0 - (distance / HALF_TAPS) ** 2)))
        result += np.roll(stream, -(base + tap)) * np.sinc(distance) * window / np.i0(KAISER_BETA)
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--samples", type=int, default=16384)
    parser.add_argument("--steps", type=int, default=32)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    # Compare every fraction of a sample on one stream
    stream = pulse_stream(args.samples, args.seed)
    worst_rms = 0.0
    worst_peak = 0.0
    for step in range(args.steps + 1):
        delay = step / args.steps
        error = interpolated_delay(stream, delay) - ideal_delay(stream, delay)
        worst_rms = max(worst_rms, float(np.sqrt(np.mean(error ** 2))))
        worst_peak = max(worst_peak, float(np.max(np.abs(error))))
        print(f"[delay] fraction {delay:.4f}: error {np.sqrt(np.mean(error ** 2)):.4f} rms")
    print(f"[delay] stream {np.sqrt(np.mean(stream ** 2)):.2f} rms, peak {np.max(np.abs(stream)):.1f}")
    print(f"[delay] worst error {worst_rms:.4f} rms and {worst_peak:.4f} peak, in DAC steps")


if __name__ == "__main__":
    main()
