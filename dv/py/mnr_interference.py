#!/usr/bin/env python3
"""Interference and gain-step stimulus on top of the channel model."""

import argparse
import math
import sys

import numpy as np

import mnr_air
from mnr_channel import (ANTENNAS, SAMPLE_RATE, Channel, parse_paths, quantize, signal_power, simulate,
                         write_adc)

FREQUENCY_UNITS = 1 << 16


class Tone:
    """A continuous-wave interferer: frequency in Hz, power in dB against the signal, start sample, drift in Hz."""

    def __init__(self, frequency_hz, power_db, start=0, drift_hz=0.0):
        self.frequency_hz = float(frequency_hz)
        self.power_db = float(power_db)
        self.start = int(start)
        self.drift_hz = float(drift_hz)

    @property
    def units(self):
        """Frequency in 2^-16 of the sample rate, as NOTCH_STATUS reports it."""
        return int(round(self.frequency_hz / SAMPLE_RATE * FREQUENCY_UNITS))

    @property
    def end_units(self):
        return int(round((self.frequency_hz + self.drift_hz) / SAMPLE_RATE * FREQUENCY_UNITS))


def parse_tone(text):
    parts = text.split(":")
    values = [float(parts[0]), float(parts[1])]
    values.append(int(parts[2]) if len(parts) > 2 else 0)
    values.append(float(parts[3]) if len(parts) > 3 else 0.0)
    return Tone(*values)


def tone_samples(tone, length, amplitude, antenna):
    """One antenna's tone, sweeping linearly by drift_hz over the whole stimulus."""
    n = np.arange(length, dtype=float)
    start = tone.frequency_hz / SAMPLE_RATE
    sweep = tone.drift_hz / SAMPLE_RATE / max(length, 1)
    turns = start * n + 0.5 * sweep * n * n + 0.1 * antenna
    samples = amplitude * np.exp(2j * np.pi * turns)
    return np.where(n >= tone.start, samples, 0.0)


def add_tones(result, tones, strongest_amplitude):
    """Add the tones to the analog samples of both antennas and quantize again."""
    strongest = max(tone.power_db for tone in tones)
    for antenna in range(ANTENNAS):
        analog = result["analog"][antenna]
        for tone in tones:
            amplitude = strongest_amplitude * 10.0 ** ((tone.power_db - strongest) / 20.0)
            analog = analog + tone_samples(tone, len(analog), amplitude, antenna)
        result["analog"][antenna] = analog
        result["i"][antenna], result["q"][antenna] = quantize(analog, 1.0)
    return result


def apply_gain_steps(result, steps):
    """Scale both antennas by a gain change in dB from a sample on, as a radio gain step would."""
    for antenna in range(ANTENNAS):
        analog = result["analog"][antenna].copy()
        n = np.arange(len(analog))
        for sample, step_db in steps:
            analog = np.where(n >= sample, analog * 10.0 ** (step_db / 20.0), analog)
        result["analog"][antenna] = analog
        result["i"][antenna], result["q"][antenna] = quantize(analog, 1.0)
    return result


def tone_gain(power, tones, amplitude):
    """Channel gain that puts the strongest tone at the given amplitude in ADC steps."""
    strongest = max(tone.power_db for tone in tones)
    return amplitude / math.sqrt(power * 10.0 ** (strongest / 10.0))


def parse_step(text):
    sample, step_db = text.split(":")
    return int(sample), float(step_db)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="ADC stimulus file to write")
    parser.add_argument("--code-len", type=int, default=31, choices=(31, 63, 127))
    parser.add_argument("--pre-symbols", type=int, default=64)
    parser.add_argument("--payload", type=int, default=0, help="payload bytes")
    parser.add_argument("--launch", type=float, default=600.0, help="launch in samples after the first sample")
    parser.add_argument("--samples", type=int, help="samples to write, default the whole frame")
    parser.add_argument("--no-frame", action="store_true", help="noise and tones only")
    parser.add_argument("--seed", type=int, default=1)
    noise = parser.add_mutually_exclusive_group()
    noise.add_argument("--snr-db", type=float)
    noise.add_argument("--noise-sigma", type=float, help="noise per component in ADC steps")
    parser.add_argument("--paths", default="0:0:0", help="delay:dB:turns,... after the first path")
    parser.add_argument("--gain", type=float,
                        help="channel gain, by default 1 or the gain that puts the strongest tone at its amplitude")
    parser.add_argument("--tone", action="append", default=[], type=parse_tone,
                        help="HZ:DB[:START[:DRIFT_HZ]], repeatable")
    parser.add_argument("--tone-amplitude", type=float, default=90.0,
                        help="ADC steps of the strongest tone")
    parser.add_argument("--step", action="append", default=[], type=parse_step,
                        help="SAMPLE:DB gain step, repeatable")
    args = parser.parse_args()

    # Build the frame as the channel model does
    code = mnr_air.m_sequence(args.code_len)
    payload = bytes((17 * n + 3) & 0xFF for n in range(args.payload))
    frame = mnr_air.Frame(code, args.pre_symbols, header=args.payload, payload=payload)
    channel = Channel(args.seed)
    channel.snr_db = args.snr_db
    channel.noise_sigma = args.noise_sigma
    channel.paths = parse_paths(args.paths)
    power = signal_power(frame, channel)
    if args.gain is not None:
        channel.gain = args.gain
    else:
        channel.gain = tone_gain(power, args.tone, args.tone_amplitude) if args.tone else 1.0

    # Simulate the clean channel, then add tones and steps
    launches = [] if args.no_frame else [args.launch]
    length = args.samples or int(math.ceil(args.launch + frame.length + 64))
    print(f"[interference] L={len(code)} N={args.pre_symbols} samples={length} "
          f"tones={len(args.tone)} steps={len(args.step)} gain={channel.gain:.4f} seed={args.seed}")
    result = simulate(frame, channel, launches, length)
    if args.tone:
        add_tones(result, args.tone, args.tone_amplitude)
        above = 20.0 * math.log10(args.tone_amplitude / (channel.gain * math.sqrt(power)))
        print(f"[interference] strongest tone {above:.2f} dB above the preamble power per sample")
    if args.step:
        apply_gain_steps(result, args.step)

    # Report clipping, which the notch tests must avoid
    clipped = sum(int(np.count_nonzero((np.abs(result[part][antenna]) >= 127)))
                  for part in ("i", "q") for antenna in range(ANTENNAS))
    print(f"[interference] {clipped} clipped components")

    fields = {
        "code_len": len(code),
        "code": mnr_air.code_text(code),
        "pre_symbols": args.pre_symbols,
        "sts_pulses": 0,
        "payload": args.payload,
        "frames": len(launches),
        "launch": ",".join(f"{value:.4f}" for value in launches),
        "seed": args.seed,
        "snr_db": "none" if args.snr_db is None else args.snr_db,
        "noise_sigma": "none" if args.noise_sigma is None else args.noise_sigma,
        "paths": args.paths,
        "ppm": 0.0,
        "carrier_hz": channel.carrier_hz,
        "gain": f"{channel.gain:.6f}",
        "tones": len(args.tone),
        "tone_units": ",".join(str(tone.units) for tone in args.tone) or "none",
        "tone_end_units": ",".join(str(tone.end_units) for tone in args.tone) or "none",
        "tone_db": ",".join(f"{tone.power_db:g}" for tone in args.tone) or "none",
        "tone_start": ",".join(str(tone.start) for tone in args.tone) or "none",
        "steps": ",".join(f"{sample}:{step_db:g}" for sample, step_db in args.step) or "none",
    }
    clocks = write_adc(args.out, result, 0, fields)
    print(f"[interference] wrote {clocks} clocks to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
