#!/usr/bin/env python3
"""Floating-point channel model and ADC stimulus writer."""

import argparse
import math
import sys

import numpy as np
from scipy import signal as sps

import mnr_air
from mnr_keystream import keystream_bits, polarities

SAMPLE_RATE = 998.4e6
ANTENNAS = 2
LANES = 3
FILE_VERSION = 1


class Path:
    """One multipath component: delay in samples after the first path, power in dB, phase in turns."""

    def __init__(self, delay, power_db=0.0, phase=0.0):
        self.delay = float(delay)
        self.power_db = float(power_db)
        self.phase = float(phase)

    @property
    def gain(self):
        return 10.0 ** (self.power_db / 20.0) * np.exp(2j * np.pi * self.phase)


class Channel:
    """Channel and radio settings of one stimulus."""

    def __init__(self, seed=1):
        self.seed = seed
        self.ppm = 0.0
        self.carrier_hz = 8e9
        self.carrier_phase = 0.0
        self.paths = [Path(0.0)]
        self.snr_db = None
        self.noise_sigma = None
        self.angle_deg = 0.0
        self.phase_b = 0.0
        self.amplitude_b = 1.0
        self.noise_steps = []
        self.cw_db = None
        self.cw_offset_hz = 50e6
        self.cw_start = 0
        self.gain = 1.0
        self.step_ppm = None
        self.step_sample = 0.0
        self.phase_steps = []
        self.carrier_steps = []

    @property
    def turns_per_sample(self):
        """Carrier rotation per receive sample from the common offset."""
        return self.ppm * 1e-6 * self.carrier_hz / SAMPLE_RATE

    def arrival(self, launch, position):
        """Receive sample of a transmit position and the local stretch, with the optional clock step."""
        position = np.asarray(position, dtype=float)
        first = 1.0 + self.ppm * 1e-6
        if self.step_ppm is None:
            return launch + position / first, np.full(position.shape, first)

        # Positions past the step run at the second rate from the step sample on
        second = 1.0 + self.step_ppm * 1e-6
        split = (self.step_sample - launch) * first
        early = position < split
        sample = np.where(early, launch + position / first, self.step_sample + (position - split) / second)
        return sample, np.where(early, first, second)

    def carrier_turns(self, length):
        """Carrier phase in turns at every receive sample, continuous across the clock step."""
        n = np.arange(length, dtype=float)
        turns = self.turns_per_sample * n
        if self.step_ppm is not None:
            second = self.step_ppm * 1e-6 * self.carrier_hz / SAMPLE_RATE
            after = n >= self.step_sample
            turns[after] = self.turns_per_sample * self.step_sample + second * (n[after] - self.step_sample)

        # Add the carrier steps, which leave the sample clock as it is
        for sample, turns_step in self.phase_steps:
            turns[n >= sample] += turns_step
        for sample, ppm in self.carrier_steps:
            after = n >= sample
            turns[after] += ppm * 1e-6 * self.carrier_hz / SAMPLE_RATE * (n[after] - sample)
        return turns + self.carrier_phase

    @property
    def antenna_delay(self):
        """Extra delay of antenna B in samples for half-wavelength spacing."""
        return math.sin(math.radians(self.angle_deg)) / (2.0 * self.carrier_hz) * SAMPLE_RATE

    @property
    def antenna_turns(self):
        """Carrier phase of antenna A less that of antenna B at every path, in turns."""
        return self.carrier_hz * self.antenna_delay / SAMPLE_RATE


def waveform(frame, launches, length, channel, extra_delay):
    """Noiseless complex baseband at one antenna, in receive samples."""
    out = np.zeros(length, dtype=complex)
    positions, polarities_ = frame.impulses()
    for launch in launches:
        for path in channel.paths:
            centre, stretch = channel.arrival(launch + extra_delay + path.delay, positions + mnr_air.PULSE_PEAK)
            base = np.floor(centre).astype(np.int64)
            for offset in range(-4, 5):
                index = base + offset
                keep = (index >= 0) & (index < length)
                u = (index[keep] - centre[keep]) * stretch[keep]
                np.add.at(out, index[keep], path.gain * polarities_[keep] * mnr_air.pulse(u))
    rotation = np.exp(2j * np.pi * channel.carrier_turns(length))
    carrier = np.exp(-2j * np.pi * channel.carrier_hz * extra_delay / SAMPLE_RATE)
    return out * rotation * carrier


def signal_power(frame, channel):
    """Mean power per sample over the preamble of one clean copy."""
    length = frame.symbol * frame.pre_symbols + 16
    clean = waveform(frame, [8.0], length, channel, 0.0)
    return float(np.mean(np.abs(clean[8:8 + frame.symbol * frame.pre_symbols]) ** 2))


def quantize(samples, gain):
    """8-bit ADC with rounding and clipping."""
    scaled = samples * gain
    i = np.clip(np.round(scaled.real), -128, 127).astype(np.int64)
    q = np.clip(np.round(scaled.imag), -128, 127).astype(np.int64)
    return i, q


def simulate(frame, channel, launches, length, strays=()):
    """ADC samples of both antennas and the true RMARKER time per frame and antenna in samples.

    Each (frame, launch) pair of strays goes through the same channel and has no truth.
    """
    rng = np.random.default_rng(channel.seed)
    power = signal_power(frame, channel)
    result = {"power": power, "i": [], "q": [], "truth": [], "analog": []}
    first = min(path.delay for path in channel.paths)
    for antenna in range(ANTENNAS):
        extra = channel.antenna_delay if antenna == 1 else 0.0
        samples = waveform(frame, launches, length, channel, extra)
        for stray, launch in strays:
            samples = samples + waveform(stray, [launch], length, channel, extra)
        if antenna == 1:
            samples = samples * channel.amplitude_b * np.exp(2j * np.pi * channel.phase_b)

        # Noise is set against the preamble power, or in ADC steps at the output
        sigma = None
        if channel.snr_db is not None:
            sigma = math.sqrt(power / 10.0 ** (channel.snr_db / 10.0) / 2.0)
        elif channel.noise_sigma is not None:
            sigma = np.full(length, channel.noise_sigma / channel.gain)
            for sample, level in channel.noise_steps:
                sigma[sample:] = level / channel.gain
        if sigma is not None:
            samples = samples + sigma * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
        if channel.cw_db is not None:
            amplitude = math.sqrt(power * 10.0 ** (channel.cw_db / 10.0))
            n = np.arange(length)
            tone = amplitude * np.exp(2j * np.pi * (channel.cw_offset_hz / SAMPLE_RATE * n + 0.1 * antenna))
            samples = samples + np.where(n >= channel.cw_start, tone, 0.0)
        i, q = quantize(samples, channel.gain)
        result["i"].append(i)
        result["q"].append(q)
        result["analog"].append(samples * channel.gain)
        result["truth"].append([float(channel.arrival(launch + extra + first, frame.rmarker + mnr_air.PULSE_PEAK)[0])
                                for launch in launches])
    return result


def radio(result, steps, scale=256, reference=32):
    """Requantize as the figures radio does, with the gain index taken from each (clock, index) step on."""
    for antenna, analog in enumerate(result["analog"]):
        clock = np.arange(len(analog)) // LANES
        index = np.full(len(analog), reference)
        for first, gain in sorted(steps):
            index[clock >= first] = gain
        factor = 10.0 ** ((index - reference) / 20.0)
        parts = []
        for part in (analog.real, analog.imag):
            steps_256 = np.clip(np.round(part * scale), -(1 << 23), (1 << 23) - 1)
            parts.append(np.clip(np.floor(steps_256 / scale * factor + 0.5), -128, 127).astype(np.int64))
        result["i"][antenna], result["q"][antenna] = parts


def skip_clocks(result, clocks):
    """Leave out the first clocks of a stimulus and move the truth with them."""
    samples = LANES * clocks
    for key in ("i", "q", "analog"):
        result[key] = [values[samples:] for values in result[key]]
    result["truth"] = [[t - samples for t in times] for times in result["truth"]]


class PreambleFrame(mnr_air.Frame):
    """A preamble with nothing after it, as from a transmitter that stopped."""

    def impulses(self):
        positions, polarities_ = super().impulses()
        keep = positions < self.symbol * self.pre_symbols
        return positions[keep], polarities_[keep]


def parse_strays(items, code):
    """LAUNCH:SYMBOLS pairs of --stray-preamble."""
    strays = []
    for item in items or []:
        launch, _, symbols = item.partition(":")
        strays.append((PreambleFrame(code, int(symbols)), float(launch)))
    return strays


class BadCrcFrame(mnr_air.Frame):
    """A whole frame whose header carries the inverse of its CRC, so the header always fails."""

    def header_bits(self):
        bits = super().header_bits()
        return bits[:16] + [1 - bit for bit in bits[16:]]


def parse_bad_frames(items, frame):
    """LAUNCH:BYTES pairs of --bad-crc-frame, with the main frame's code and preamble."""
    strays = []
    for item in items or []:
        launch, _, count = item.partition(":")
        payload = bytes((17 * n + 3) & 0xFF for n in range(int(count)))
        strays.append((BadCrcFrame(frame.code, frame.pre_symbols, header=int(count), payload=payload),
                       float(launch)))
    return strays


def parse_noise_steps(items):
    """SAMPLE:SIGMA pairs of --noise-step, in sample order."""
    steps = []
    for item in items or []:
        sample, _, level = item.partition(":")
        steps.append((int(sample), float(level)))
    return sorted(steps)


class EarlyCopyFrame:
    """A frame whose ranging sequence also arrives early, as from an attacker's replay."""

    def __init__(self, frame, advance, power_db):
        self.frame = frame
        self.advance = float(advance)
        self.amplitude = 10.0 ** (float(power_db) / 20.0)

    def __getattr__(self, name):
        return getattr(self.frame, name)

    def impulses(self):
        """The frame's pulses, then each sequence pulse again, advance samples earlier."""
        positions, polarities_ = self.frame.impulses()
        inside = (positions >= self.frame.sequence_start) & (positions < self.frame.header_start)
        copy_positions = positions[inside] - self.advance
        copy_polarities = self.amplitude * polarities_[inside]
        return (np.concatenate((positions.astype(float), copy_positions)),
                np.concatenate((polarities_.astype(float), copy_polarities)))


def early_copy(frame, advance, power_db):
    """Inject a copy of the sequence, advance samples ahead of every path, power_db against the frame."""
    return EarlyCopyFrame(frame, advance, power_db)


def lowpass_check(samples):
    """Fraction of power inside the 499.2 MHz channel, used by the self-test."""
    frequencies, density = sps.welch(samples, fs=SAMPLE_RATE, nperseg=256, return_onesided=False)
    inside = np.abs(frequencies) <= 249.6e6
    return float(np.sum(density[inside]) / np.sum(density))


def write_adc(path, result, time0, fields):
    """Write the stimulus: one header line, then one line of 24 hex digits per clock."""
    length = len(result["i"][0])
    clocks = (length + LANES - 1) // LANES
    words = []
    for clock in range(clocks):
        digits = []
        for antenna in reversed(range(ANTENNAS)):
            for lane in reversed(range(LANES)):
                n = LANES * clock + lane
                i = int(result["i"][antenna][n]) if n < length else 0
                q = int(result["q"][antenna][n]) if n < length else 0
                digits.append(f"{i & 0xFF:02x}{q & 0xFF:02x}")
        words.append("".join(digits))
    header = dict(fields)
    header["version"] = FILE_VERSION
    header["clocks"] = clocks
    header["time0"] = f"0x{time0 % mnr_air.TIME_MODULUS:010x}"
    for antenna, name in enumerate(("rmarker_a", "rmarker_b")):
        units = [(time0 + mnr_air.UNITS_PER_SAMPLE * t) % mnr_air.TIME_MODULUS for t in result["truth"][antenna]]
        header[name] = ",".join(f"{u:.3f}" for u in units)
    with open(path, "w", encoding="ascii") as out:
        out.write("# mnr_adc " + " ".join(f"{key}={value}" for key, value in header.items()) + "\n")
        out.write("\n".join(words) + "\n")
    return clocks


def write_analog(path, result, time0, fields, scale=256):
    """Write the samples ahead of the ADC, in 1/scale of an ADC step at the reference gain, 24 bits each."""
    analog = result["analog"]
    length = len(analog[0])
    clocks = (length + LANES - 1) // LANES
    columns = []
    for antenna in reversed(range(ANTENNAS)):
        padded = np.zeros(clocks * LANES, dtype=complex)
        padded[:length] = analog[antenna]
        for lane in reversed(range(LANES)):
            for part in (padded[lane::LANES].real, padded[lane::LANES].imag):
                value = np.clip(np.round(part * scale), -(1 << 23), (1 << 23) - 1).astype(np.int64)
                columns.append(value & 0xFFFFFF)
    table = np.stack(columns, axis=1)
    header = dict(fields)
    header["version"] = FILE_VERSION
    header["clocks"] = clocks
    header["scale"] = scale
    header["time0"] = f"0x{time0 % mnr_air.TIME_MODULUS:010x}"
    for antenna, name in enumerate(("rmarker_a", "rmarker_b")):
        units = [(time0 + mnr_air.UNITS_PER_SAMPLE * t) % mnr_air.TIME_MODULUS for t in result["truth"][antenna]]
        header[name] = ",".join(f"{u:.3f}" for u in units)
    with open(path, "w", encoding="ascii") as out:
        out.write("# mnr_analog " + " ".join(f"{key}={value}" for key, value in header.items()) + "\n")
        line = "%06x" * (2 * ANTENNAS * LANES) + "\n"
        out.writelines(line % tuple(row) for row in table.tolist())
    return clocks


def multipath_profile(rng, kind):
    """Draw paths whose first lies 0 to 6 dB below the strongest, which follows 0.5 to 4 samples later."""
    spacing = rng.uniform(0.5, 4.0)
    paths = [Path(0.0, -rng.uniform(0.0, 6.0), rng.uniform()), Path(spacing, 0.0, rng.uniform())]

    # Add a later cluster, always weaker than the strongest path
    if kind == "dense":
        for _ in range(int(rng.integers(2, 6))):
            paths.append(Path(spacing + rng.uniform(1.0, 30.0), -rng.uniform(3.0, 15.0), rng.uniform()))
    return paths


def paths_text(paths):
    return ",".join(f"{p.delay:.4f}:{p.power_db:.3f}:{p.phase:.4f}" for p in paths)


def read_adc(path):
    """Read a stimulus back: header fields and int arrays indexed [antenna][sample]."""
    with open(path, encoding="ascii") as source:
        header_line = source.readline().split()
        if header_line[:2] != ["#", "mnr_adc"]:
            raise ValueError(f"{path}: missing '# mnr_adc' header")
        fields = dict(item.split("=", 1) for item in header_line[2:])
        lines = [line.strip() for line in source if line.strip()]
    raw = np.array([[int(line[k:k + 2], 16) for k in range(0, 24, 2)] for line in lines], dtype=np.int64)
    raw = np.where(raw > 127, raw - 256, raw)
    i = np.zeros((ANTENNAS, LANES * len(lines)), dtype=np.int64)
    q = np.zeros_like(i)
    column = 0
    for antenna in reversed(range(ANTENNAS)):
        for lane in reversed(range(LANES)):
            i[antenna, lane::LANES] = raw[:, column]
            q[antenna, lane::LANES] = raw[:, column + 1]
            column += 2
    return fields, i, q


def step_sample(channel, frame, launch, where):
    """Receive sample of a step given as a number, or as sequence+N or header+N transmit samples."""
    part, _, offset = where.partition("+")
    starts = {"sequence": frame.sequence_start, "header": frame.header_start}
    if part not in starts:
        return float(where)
    position = starts[part] + float(offset or 0) + mnr_air.PULSE_PEAK
    return float(channel.arrival(launch, position)[0])


def parse_steps(items, channel, frame, launch):
    """WHERE:VALUE pairs of --phase-step and --carrier-step."""
    steps = []
    for item in items or []:
        where, _, value = item.rpartition(":")
        steps.append((step_sample(channel, frame, launch, where), float(value)))
    return steps


def parse_paths(text):
    paths = []
    for item in text.split(","):
        parts = [float(v) for v in item.split(":")]
        paths.append(Path(*parts))
    return paths


def build_frame(args):
    code = mnr_air.parse_code(args.code) if args.code else mnr_air.m_sequence(args.code_len)
    sts = None
    if args.sts_pulses:
        bits = keystream_bits(bytes.fromhex(args.key), bytes.fromhex(args.nonce), args.counter, args.sts_pulses)
        sts = polarities(bits)
    payload = bytes((17 * n + 3) & 0xFF for n in range(args.payload))
    return mnr_air.Frame(code, args.pre_symbols, header=args.payload, payload=payload, sts=sts)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="ADC stimulus file to write")
    parser.add_argument("--code-len", type=int, default=31, choices=(31, 63, 127))
    parser.add_argument("--code", help="code as + - 0 characters, overrides --code-len")
    parser.add_argument("--pre-symbols", type=int, default=32)
    parser.add_argument("--sts-pulses", type=int, default=0)
    parser.add_argument("--key", default="000102030405060708090a0b0c0d0e0f")
    parser.add_argument("--nonce", default="000000000000000000000000")
    parser.add_argument("--counter", type=int, default=0)
    parser.add_argument("--payload", type=int, default=0, help="payload bytes")
    parser.add_argument("--launch", type=float, default=300.0, help="launch in samples after the first sample")
    parser.add_argument("--frames", type=int, default=1)
    parser.add_argument("--frame-gap", type=float, default=0.0, help="samples between frame starts")
    parser.add_argument("--samples", type=int, help="samples to write, default the whole frame")
    parser.add_argument("--time0", type=lambda v: int(v, 0), default=0)
    parser.add_argument("--seed", type=int, default=1)
    noise = parser.add_mutually_exclusive_group()
    noise.add_argument("--snr-db", type=float)
    noise.add_argument("--noise-sigma", type=float, help="noise per component in ADC steps")
    parser.add_argument("--ppm", type=float, default=0.0)
    parser.add_argument("--carrier-hz", type=float, default=8e9)
    parser.add_argument("--carrier-phase", type=float, default=0.0, help="turns")
    parser.add_argument("--paths", default="0:0:0", help="delay:dB:turns,... after the first path")
    parser.add_argument("--angle-deg", type=float, default=0.0)
    parser.add_argument("--phase-b", type=float, default=0.0,
                        help="carrier phase of antenna B over antenna A in turns, without a delay")
    parser.add_argument("--amplitude-b", type=float, default=1.0, help="amplitude of antenna B over antenna A")
    parser.add_argument("--noise-step", action="append", metavar="SAMPLE:SIGMA",
                        help="noise per component in ADC steps from a sample on, with --noise-sigma")
    parser.add_argument("--cw-db", type=float)
    parser.add_argument("--cw-offset-hz", type=float, default=50e6)
    parser.add_argument("--cw-start", type=int, default=0)
    parser.add_argument("--gain", type=float, default=1.0)
    parser.add_argument("--stray-preamble", action="append", metavar="LAUNCH:SYMBOLS",
                        help="preamble alone of the same code, with no delimiter, from a receive sample")
    parser.add_argument("--bad-crc-frame", action="append", metavar="LAUNCH:BYTES",
                        help="whole frame of the same code and preamble with a payload of BYTES and a wrong "
                             "header CRC, from a receive sample")
    parser.add_argument("--step-ppm", type=float, help="offset after a step of the transmitter clock")
    parser.add_argument("--step-sample", type=float, default=0.0, help="receive sample of the clock step")
    parser.add_argument("--phase-step", action="append", metavar="WHERE:TURNS",
                        help="carrier phase step from a receive sample, or sequence+N or header+N")
    parser.add_argument("--carrier-step", action="append", metavar="WHERE:PPM",
                        help="carrier frequency step alone, placed as --phase-step")
    parser.add_argument("--analog", action="store_true", help="write the samples ahead of the ADC")
    parser.add_argument("--gain-steps", help="CLOCK:INDEX,... gain index of the figures radio from each clock on")
    parser.add_argument("--skip-clocks", type=int, default=0, help="clocks left out at the start of the file")
    args = parser.parse_args()

    frame = build_frame(args)
    channel = Channel(args.seed)
    channel.ppm = args.ppm
    channel.carrier_hz = args.carrier_hz
    channel.carrier_phase = args.carrier_phase
    channel.paths = parse_paths(args.paths)
    channel.snr_db = args.snr_db
    channel.noise_sigma = args.noise_sigma
    channel.angle_deg = args.angle_deg
    channel.phase_b = args.phase_b
    channel.amplitude_b = args.amplitude_b
    channel.noise_steps = parse_noise_steps(args.noise_step)
    if channel.noise_steps and args.noise_sigma is None:
        parser.error("--noise-step needs --noise-sigma")
    channel.cw_db = args.cw_db
    channel.cw_offset_hz = args.cw_offset_hz
    channel.cw_start = args.cw_start
    channel.gain = args.gain
    channel.step_ppm = args.step_ppm
    channel.step_sample = args.step_sample

    gap = args.frame_gap or frame.length + 1000
    launches = [args.launch + n * gap for n in range(args.frames)]
    channel.phase_steps = parse_steps(args.phase_step, channel, frame, launches[0])
    channel.carrier_steps = parse_steps(args.carrier_step, channel, frame, launches[0])
    for sample, turns in channel.phase_steps:
        print(f"[channel] carrier phase step of {turns} turn at receive sample {sample:.1f}")
    for sample, ppm in channel.carrier_steps:
        print(f"[channel] carrier frequency step of {ppm} ppm at receive sample {sample:.1f}")
    strays = parse_strays(args.stray_preamble, frame.code)
    for stray, launch in strays:
        print(f"[channel] preamble alone of {stray.pre_symbols} symbols from receive sample {launch}")
    bad_frames = parse_bad_frames(args.bad_crc_frame, frame)
    for bad, launch in bad_frames:
        print(f"[channel] frame with a wrong header CRC and {len(bad.payload)} payload bytes from receive "
              f"sample {launch}, ending at {launch + bad.length:.0f}")
    strays += bad_frames
    for sample, level in channel.noise_steps:
        print(f"[channel] noise of {level} per component from receive sample {sample}")
    length = args.samples or int(math.ceil(launches[-1] + frame.length * 1.001 + 64))
    print(f"[channel] L={len(frame.code)} N={frame.pre_symbols} P={len(frame.sts)} "
          f"frames={args.frames} samples={length} seed={args.seed}")
    result = simulate(frame, channel, launches, length, strays)

    # Replay the ADC of a figures run, with its gain steps and from its receive start
    if args.gain_steps:
        radio(result, [tuple(int(v) for v in step.split(":")) for step in args.gain_steps.split(",")])
    if args.skip_clocks:
        skip_clocks(result, args.skip_clocks)
    fields = {
        "code_len": len(frame.code),
        "code": mnr_air.code_text(frame.code),
        "pre_symbols": frame.pre_symbols,
        "sts_pulses": len(frame.sts),
        "payload": len(frame.payload),
        "frames": args.frames,
        "launch": ",".join(f"{value - LANES * args.skip_clocks:.4f}" for value in launches),
        "seed": args.seed,
        "snr_db": "none" if args.snr_db is None else args.snr_db,
        "noise_sigma": "none" if args.noise_sigma is None else args.noise_sigma,
        "strays": ",".join(args.stray_preamble or []) or "none",
        "bad_crc_frames": ",".join(args.bad_crc_frame or []) or "none",
        "noise_steps": ",".join(f"{a}:{b}" for a, b in channel.noise_steps) or "none",
        "payload_data": frame.payload.hex() or "none",
        "ppm": args.ppm,
        "carrier_hz": args.carrier_hz,
        "paths": args.paths,
        "angle_deg": args.angle_deg,
        "angle_turns": f"{0.5 * math.sin(math.radians(args.angle_deg)):.6f}",
        "phase_b": args.phase_b,
        "amplitude_b": args.amplitude_b,
        "cw_db": "none" if args.cw_db is None else args.cw_db,
        "gain": args.gain,
        "key": args.key,
        "nonce": args.nonce,
        "counter": args.counter,
        "step_ppm": "none" if args.step_ppm is None else args.step_ppm,
        "step_sample": args.step_sample,
        "gain_steps": args.gain_steps or "none",
        "skip_clocks": args.skip_clocks,
        "phase_steps": ",".join(f"{a:.1f}:{b}" for a, b in channel.phase_steps) or "none",
        "carrier_steps": ",".join(f"{a:.1f}:{b}" for a, b in channel.carrier_steps) or "none",
    }
    writer = write_analog if args.analog else write_adc
    clocks = writer(args.out, result, args.time0, fields)
    print(f"[channel] wrote {clocks} clocks to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
