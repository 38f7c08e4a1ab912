"""Menorca-UWB air format, written from the specification tables."""

import numpy as np

SAMPLES_PER_ELEMENT = 8
DELIM = (-1, 1, -1, -1, 1, 1, 1, -1)
SPREAD = (1, 1, 1, -1, 1, 1, -1, -1, 1, -1, 1, -1, -1, -1, -1, 1)
PULSE = (-8, 0, 38, 63, 38, 0, -8)
PULSE_PEAK = 3
ROLL_OFF = 0.5
PULSE_SCALE = 63.0
GUARD_SYMBOLS = 4
DELIM_SYMBOLS = 8
STS_SPACING = 128
DATA_PERIOD = 128
HEADER_BITS = 32
HEADER_PERIODS = 8
TAIL_BITS = 6
UNITS_PER_SAMPLE = 64
UNITS_PER_CLOCK = 192
TIME_MODULUS = 1 << 40
CRC_POLY = 0x1021
G171 = 0o171
G133 = 0o133


def crc16(bits, init):
    """CRC-16 (0x1021), one bit at a time, no reflection, no final inversion."""
    crc = init
    for bit in bits:
        feedback = ((crc >> 15) & 1) ^ bit
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= CRC_POLY
    return crc


def header_crc(fields):
    return crc16([(fields >> b) & 1 for b in range(16)], 0xFFFF)


def payload_crc(data):
    return crc16([(byte >> b) & 1 for byte in data for b in range(8)], 0xFFFF)


def encode(bits):
    """K = 7 (171,133) encoder, zero start, 171 output first."""
    register = 0
    coded = []
    for bit in bits:
        register = ((register >> 1) | (bit << 6)) & 0x7F
        coded.append(bin(register & G171).count("1") & 1)
        coded.append(bin(register & G133).count("1") & 1)
    return coded


def raised_cosine(u):
    """Pulse shape at u samples from its peak, two samples per chip, scaled to 63."""
    x = np.asarray(u, dtype=float) / 2.0
    denominator = 1.0 - (2.0 * ROLL_OFF * x) ** 2
    singular = np.abs(denominator) < 1e-9
    safe = np.where(singular, 1.0, denominator)
    value = np.sinc(x) * np.cos(np.pi * ROLL_OFF * x) / safe
    limit = np.pi / 4.0 * np.sinc(1.0 / (2.0 * ROLL_OFF))
    return PULSE_SCALE * np.where(singular, limit, value)


def pulse(u):
    """Continuous pulse, limited to the seven samples of the FIR."""
    u = np.asarray(u, dtype=float)
    return np.where(np.abs(u) < 3.5, raised_cosine(u), 0.0)


def metric(decisions, last):
    return sum(DELIM[i] * decisions[last - 7 + i] for i in range(8) if 0 <= last - 7 + i < len(decisions))


class Frame:
    """One frame: code, lengths, header fields, payload and keystream."""

    def __init__(self, code, pre_symbols, header=0, payload=b"", sts=None):
        self.code = list(code)
        self.pre_symbols = pre_symbols
        self.header = header & 0x3FFF
        self.payload = bytes(payload[: self.header & 0x3FF])
        self.sts = list(sts) if sts is not None else []

    @property
    def symbol(self):
        return SAMPLES_PER_ELEMENT * len(self.code)

    @property
    def rmarker(self):
        """Sample of RMARKER after the launch."""
        return self.symbol * (self.pre_symbols + DELIM_SYMBOLS)

    @property
    def sequence_start(self):
        return self.rmarker + GUARD_SYMBOLS * self.symbol

    @property
    def header_start(self):
        return self.sequence_start + STS_SPACING * len(self.sts)

    def header_bits(self):
        fields = self.header & 0x3FFF
        crc = header_crc(fields)
        return [(fields >> b) & 1 for b in range(16)] + [(crc >> b) & 1 for b in range(15, -1, -1)]

    def payload_bits(self):
        crc = payload_crc(self.payload)
        plain = [(byte >> b) & 1 for byte in self.payload for b in range(8)]
        plain += [(crc >> b) & 1 for b in range(15, -1, -1)] + [0] * TAIL_BITS
        return encode(plain)

    @property
    def length(self):
        return self.header_start + DATA_PERIOD * (HEADER_BITS * HEADER_PERIODS + 2 * (8 * len(self.payload) + 22))

    def impulses(self):
        """Pulse positions and polarities, in samples after the launch."""
        positions = []
        polarities = []
        for s in range(self.pre_symbols + DELIM_SYMBOLS):
            sign = 1 if s < self.pre_symbols else DELIM[s - self.pre_symbols]
            for k, element in enumerate(self.code):
                if element:
                    positions.append(s * self.symbol + SAMPLES_PER_ELEMENT * k)
                    polarities.append(sign * element)
        for p, polarity in enumerate(self.sts):
            positions.append(self.sequence_start + STS_SPACING * p)
            polarities.append(polarity)
        periods = [bit for bit in self.header_bits() for _ in range(HEADER_PERIODS)] + self.payload_bits()
        for n, bit in enumerate(periods):
            start = self.header_start + DATA_PERIOD * n
            for k in range(16):
                positions.append(start + SAMPLES_PER_ELEMENT * k)
                polarities.append((1 - 2 * bit) * SPREAD[k])
        return np.array(positions, dtype=np.int64), np.array(polarities, dtype=np.int64)

    def dac(self):
        """Digital DAC samples (I) from the launch sample to the frame end."""
        out = np.zeros(self.length, dtype=np.int64)
        positions, polarities = self.impulses()
        for j, tap in enumerate(PULSE):
            index = positions + j
            keep = index < self.length
            np.add.at(out, index[keep], tap * polarities[keep])
        return out


def parse_code(text):
    return [1 if ch == "+" else -1 if ch == "-" else 0 for ch in text]


def code_text(code):
    return "".join("+" if c > 0 else "-" if c < 0 else "0" for c in code)


def m_sequence(length):
    """Maximal-length +1/-1 code of length 31, 63 or 127 for tests."""
    order, taps = {31: (5, (5, 3)), 63: (6, (6, 5)), 127: (7, (7, 6))}[length]
    state = [1] * order
    out = []
    for _ in range(length):
        out.append(1 if state[-1] else -1)
        feedback = 0
        for tap in taps:
            feedback ^= state[tap - 1]
        state = [feedback] + state[:-1]
    return out
