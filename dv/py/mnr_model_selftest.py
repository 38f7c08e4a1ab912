#!/usr/bin/env python3
"""Self-test of the Python air format, keystream and channel models."""

import math
import os
import sys
import tempfile

import numpy as np
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import mnr_air  # noqa: E402
import mnr_channel  # noqa: E402
import mnr_receiver  # noqa: E402
from mnr_keystream import keystream_bits  # noqa: E402

results = {"passed": 0, "failed": 0}


def check(ok, what):
    if ok:
        results["passed"] += 1
        print(f"[selftest] pass {what}")
    else:
        results["failed"] += 1
        print(f"[selftest] FAIL {what}")


def small_frame(pre_symbols=16, code_len=31):
    return mnr_air.Frame(mnr_air.m_sequence(code_len), pre_symbols)


# Check the air format tables and codes
def test_air():
    check([mnr_air.header_crc(f) for f in (0x0000, 0x0123, 0x3FFF, 0x02A5)] == [0x1D0F, 0x5617, 0x3063, 0xB740],
          "header CRC values")
    check(mnr_air.payload_crc(b"123456789") == 0x89F6 and mnr_air.payload_crc(b"\xa5\x3c") == 0x085B,
          "frame check values")
    check(mnr_air.encode([1] + [0] * 7) == [1, 1, 1, 0, 1, 1, 1, 1, 0, 0, 0, 1, 1, 1, 0, 0], "encoder impulse response")
    check(list(np.round(mnr_air.raised_cosine(np.arange(-3, 4))).astype(int)) == list(mnr_air.PULSE),
          "pulse table is the rounded raised cosine")
    check(sum(mnr_air.DELIM) == 0, "delimiter pattern sums to zero")
    decisions = [1] * 12 + list(mnr_air.DELIM) + [0] * 12
    metrics = [mnr_air.metric(decisions, s) for s in range(7, len(decisions))]
    peak = max(metrics)
    check(peak == 8 and metrics.index(peak) + 7 == 19, "delimiter metric peak of 8")
    check(max(abs(m) for m in metrics if m != peak) <= 2, "delimiter metric sidelobes within 2")
    frame = small_frame()
    check(frame.length == 45344, "frame length for L = 31, N = 16, no payload")
    dac = frame.dac()
    check(int(np.max(np.abs(dac))) == 63 and dac[0] == -8 and dac[3] == 63, "DAC stream of the first pulse")
    coded = mnr_air.Frame(mnr_air.m_sequence(31), 16, header=3, payload=b"\x01\x02\x03").payload_bits()
    check(len(coded) == 2 * (8 * 3 + 22), "coded payload length")


# Check the keystream against the AES known answer and the counter rule
def test_keystream():
    key = bytes(range(16))
    block = Cipher(algorithms.AES(key), modes.ECB()).encryptor().update(bytes.fromhex("00112233445566778899aabbccddeeff"))
    check(block.hex() == "69c4e0d86a7b0430d8cdb78070b4c55a", "AES-128 known answer")
    nonce = bytes(range(12))
    bits = keystream_bits(key, nonce, 0xFFFFFFFF, 256)
    second = Cipher(algorithms.AES(key), modes.ECB()).encryptor().update(nonce + bytes(4))
    expected = [(second[n // 8] >> (7 - n % 8)) & 1 for n in range(128)]
    check(bits[128:] == expected, "counter wraps in 32 bits")
    check(bits[0] == (Cipher(algorithms.AES(key), modes.ECB()).encryptor().update(nonce + b"\xff" * 4)[0] >> 7),
          "bit 0 is the most significant bit of byte 0")
    committed = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases",
                             "model_keystream_bits.txt")
    with open(committed, encoding="ascii") as source:
        header = dict(item.split("=") for item in source.readline()[2:].split())
        lines = [line.strip() for line in source]
    again = keystream_bits(bytes.fromhex(header["key"]), bytes.fromhex(header["nonce"]), int(header["counter"]),
                           int(header["pulses"]))
    check("".join(lines) == "".join(str(b) for b in again), "committed keystream file is current")


# Check the channel against the digital transmitter and the truth
def test_channel():
    frame = small_frame()
    channel = mnr_channel.Channel(seed=3)
    length = frame.length + 500
    clean = mnr_channel.simulate(frame, channel, [200.0], length)
    dac = frame.dac()
    check(np.array_equal(clean["i"][0][200:200 + len(dac)], dac) and not np.any(clean["q"][0]),
          "integer delay reproduces the DAC stream")
    check(abs(clean["truth"][0][0] - (200 + frame.rmarker + 3)) < 1e-9, "truth of an integer delay")

    # Fractional delay and angle
    channel.angle_deg = 30.0
    channel.gain = 1.0
    launch = 150.37
    short = frame.rmarker + 200
    noiseless = mnr_channel.waveform(frame, [launch], short, channel, 0.0)
    estimate = mnr_receiver.rmarker_estimate(noiseless.real, frame)
    check(abs(estimate - (launch + frame.rmarker + 3)) < 0.02, f"fractional delay recovered ({estimate:.3f})")
    side = mnr_channel.waveform(frame, [launch], short, channel, channel.antenna_delay)
    turns = mnr_receiver.phase_difference(noiseless, side, frame)
    check(abs(turns - 0.25) < 0.01, f"phase difference at 30 degrees ({turns:.4f} turns)")

    # Noise level in a stretch before the frame
    channel = mnr_channel.Channel(seed=5)
    channel.snr_db = -15.0
    power = mnr_channel.signal_power(frame, channel)
    channel.gain = 20.0 / math.sqrt(power * 10 ** 1.5 / 2)
    sim = mnr_channel.simulate(frame, channel, [40000.0], 40000)
    noise = (sim["i"][0] + 1j * sim["q"][0]) / channel.gain
    measured = 10 * math.log10(power / np.mean(np.abs(noise) ** 2))
    check(abs(measured + 15.0) < 0.2, f"noise for -15 dB SNR per sample ({measured:.2f} dB)")
    check(np.max(sim["i"][0]) <= 127 and np.min(sim["i"][0]) >= -128, "ADC range")
    clipped = mnr_channel.quantize(np.array([300.0 - 300.0j, 0.49 + 0.51j]), 1.0)
    check(list(clipped[0]) == [127, 0] and list(clipped[1]) == [-128, 1], "ADC clipping and rounding")

    # Carrier offset
    channel = mnr_channel.Channel(seed=7)
    channel.ppm = 40.0
    channel.carrier_hz = 8e9
    offset_wave = mnr_channel.waveform(frame, [0.0], frame.symbol * 16, channel, 0.0)
    rotation = mnr_receiver.symbol_rotation(offset_wave, frame, 0)
    expected = (40e-6 * 8e9 / mnr_channel.SAMPLE_RATE * frame.symbol + 0.5) % 1.0 - 0.5
    check(abs(rotation - expected) < 2e-3, f"carrier rotation per symbol ({rotation:.4f} against {expected:.4f})")
    stretched = mnr_channel.simulate(frame, channel, [0.0], 100)["truth"][0][0]
    check(abs(stretched - (frame.rmarker + 3) / (1 + 40e-6)) < 1e-9, "truth under a clock offset")

    # Interferer power and frequency
    channel = mnr_channel.Channel(seed=9)
    channel.cw_db = 25.0
    channel.cw_offset_hz = 100e6
    channel.cw_start = 8192
    channel.gain = 0.05
    sim = mnr_channel.simulate(frame, channel, [0.0], 16384)
    tone = (sim["i"][0] + 1j * sim["q"][0]).astype(complex)
    check(np.all(np.abs(tone[:8000]) < 10), "interferer silent before its start")
    spectrum = np.abs(np.fft.fft(tone[8192:])) ** 2
    peak_hz = np.fft.fftfreq(8192, 1 / mnr_channel.SAMPLE_RATE)[int(np.argmax(spectrum))]
    check(abs(peak_hz - 100e6) < 2 * mnr_channel.SAMPLE_RATE / 8192, f"interferer frequency ({peak_hz / 1e6:.1f} MHz)")
    ratio = 10 * math.log10(np.mean(np.abs(tone[8192:]) ** 2) / (power * 0.05 ** 2))
    check(abs(ratio - 25.0) < 0.5, f"interferer level ({ratio:.2f} dB)")
    check(mnr_channel.lowpass_check(mnr_channel.waveform(frame, [0.0], 8192, mnr_channel.Channel(), 0.0)) > 0.9,
          "pulse power inside the channel")

    # Multipath with a weaker first path half a sample ahead
    channel = mnr_channel.Channel(seed=11)
    channel.paths = [mnr_channel.Path(0.0, -6.0, 0.0), mnr_channel.Path(0.5, 0.0, 0.0)]
    sim = mnr_channel.simulate(frame, channel, [100.0], 2000)
    check(abs(sim["truth"][0][0] - (100 + frame.rmarker + 3)) < 1e-9, "truth follows the first path")


# Check the early copy of the sequence
def test_early_copy():
    sts = [1, -1] * 64
    frame = mnr_air.Frame(mnr_air.m_sequence(31), 16, sts=sts)
    length = frame.length + 400
    channel = mnr_channel.Channel()
    clean = mnr_channel.waveform(frame, [100.0], length, channel, 0.0)
    copied = mnr_channel.waveform(mnr_channel.early_copy(frame, 20, -6.0), [100.0], length, channel, 0.0)
    extra = np.real(copied - clean)
    start = 100 + frame.sequence_start - 20
    end = 100 + frame.header_start - 20
    check(not np.any(np.abs(extra[:start]) > 1e-9) and not np.any(np.abs(extra[end + 8:]) > 1e-9),
          "copy only over the sequence, 20 samples early")
    peaks = extra[start + 3:end:128]
    expected = 63.0 * 10.0 ** (-6.0 / 20.0) * np.array(sts)
    check(np.allclose(peaks, expected, atol=1e-6), "copy polarities and -6 dB amplitude")
    check(np.allclose(np.real(clean[100 + frame.sequence_start + 3::128][:len(sts)]), 63.0 * np.array(sts)),
          "true sequence path left intact")


# Check the noise step, the level of antenna B and the frame with a wrong header CRC
def test_stimulus_options():
    frame = small_frame()
    channel = mnr_channel.Channel(seed=14)
    channel.noise_sigma = 32.0
    channel.noise_steps = [(20000, 4.0)]
    sim = mnr_channel.simulate(frame, channel, [30000.0], 60000)
    before = np.std(sim["analog"][0][:20000].real)
    after = np.std(sim["analog"][0][20000:30000].real)
    check(abs(before - 32.0) < 1.0 and abs(after - 4.0) < 0.2, f"noise step ({before:.2f} then {after:.2f})")

    channel = mnr_channel.Channel()
    channel.amplitude_b = 0.9
    sim = mnr_channel.simulate(frame, channel, [100.0], 2000)
    check(np.allclose(sim["analog"][1], 0.9 * sim["analog"][0]), "antenna B at 0.9 of antenna A")

    bad = mnr_channel.BadCrcFrame(frame.code, 16, header=3, payload=b"\x01\x02\x03")
    good = mnr_air.Frame(frame.code, 16, header=3, payload=b"\x01\x02\x03")
    crc = sum(bit << (15 - n) for n, bit in enumerate(bad.header_bits()[16:]))
    check(bad.header_bits()[:16] == good.header_bits()[:16] and crc == mnr_air.header_crc(3) ^ 0xFFFF
          and bad.payload_bits() == good.payload_bits(), "wrong header CRC, fields and payload intact")


# Round trip through the stimulus file
def test_file():
    frame = small_frame()
    channel = mnr_channel.Channel(seed=13)
    channel.snr_db = 0.0
    channel.gain = 0.5
    sim = mnr_channel.simulate(frame, channel, [77.0], 3001)
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "case.adc")
        clocks = mnr_channel.write_adc(path, sim, (1 << 40) - 192 * 10, {"code": mnr_air.code_text(frame.code)})
        fields, i, q = mnr_channel.read_adc(path)
    check(clocks == 1001 and fields["clocks"] == "1001", "clock count")
    check(np.array_equal(i[:, :3001], np.array(sim["i"])) and np.array_equal(q[:, :3001], np.array(sim["q"])),
          "samples survive the file")
    check(not np.any(i[:, 3001:]), "padding of the last clock")
    truth = float(fields["rmarker_a"])
    check(abs(truth - ((64 * (77 + frame.rmarker + 3) - 1920) % (1 << 40))) < 1e-3, "truth across the time wrap")


def main():
    print("[selftest] start")
    for test in (test_air, test_keystream, test_channel, test_early_copy, test_stimulus_options, test_file):
        print(f"[selftest] {test.__name__}")
        try:
            test()
        except Exception as error:  # a crash counts as a failure
            check(False, f"{test.__name__} raised {error!r}")
    print(f"{results['passed']} passed, {results['failed']} failed")
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
