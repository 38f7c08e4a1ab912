"""Floating-point reference receiver for arrival time and angle."""

import numpy as np

import mnr_air


def template(frame, delay, length):
    """Preamble and delimiter waveform with its launch at a fractional delay."""
    positions, polarities = frame.impulses()
    keep = positions < frame.rmarker
    positions = positions[keep]
    polarities = polarities[keep]
    out = np.zeros(length)
    centre = delay + positions + mnr_air.PULSE_PEAK
    base = np.floor(centre).astype(np.int64)
    for offset in range(-4, 5):
        index = base + offset
        ok = (index >= 0) & (index < length)
        np.add.at(out, index[ok], polarities[ok] * mnr_air.pulse(index[ok] - centre[ok]))
    return out


def launch_estimate(samples, frame, step=0.005):
    """Launch in samples by matched filtering over a fine delay grid."""
    length = len(samples)
    reference = template(frame, 0.0, length)
    spectrum = np.fft.ifft(np.fft.fft(samples) * np.conj(np.fft.fft(reference)))
    coarse = int(np.argmax(np.abs(spectrum)))
    best = (-1.0, float(coarse))
    for delay in np.arange(coarse - 1.0, coarse + 1.0 + step / 2, step):
        score = abs(np.vdot(template(frame, delay, length), samples))
        if score > best[0]:
            best = (score, float(delay))
    return best[1]


def rmarker_estimate(samples, frame):
    """RMARKER peak time in samples."""
    return launch_estimate(samples, frame) + frame.rmarker + mnr_air.PULSE_PEAK


def phase_difference(samples_a, samples_b, frame):
    """Angle of A times conj(B) over the matched-filter output, in turns."""
    delay = launch_estimate(samples_a, frame)
    reference = template(frame, delay, len(samples_a))
    return float(np.angle(np.vdot(reference, samples_a) * np.conj(np.vdot(reference, samples_b))) / (2 * np.pi))


def symbol_rotation(samples, frame, start):
    """Carrier rotation per symbol in turns from consecutive symbols of the preamble."""
    symbol = frame.symbol
    count = (len(samples) - start) // symbol - 1
    products = [np.vdot(samples[start + k * symbol:start + (k + 1) * symbol],
                        samples[start + (k + 1) * symbol:start + (k + 2) * symbol]) for k in range(count)]
    return float(np.angle(np.sum(products)) / (2 * np.pi))
