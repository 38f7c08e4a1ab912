#!/usr/bin/env python3
"""Measure the acquisition, timestamp and latency figures on mnr_top."""

import argparse
import concurrent.futures
import math
import os
import pathlib
import subprocess
import sys
import time

import numpy as np
from scipy import stats

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "py"))

import mnr_air  # noqa: E402
import mnr_channel  # noqa: E402

SAMPLE_RATE = 998.4e6
CODE_LEN = 127
PRE_SYMBOLS = 64
SYMBOL = mnr_air.SAMPLES_PER_ELEMENT * CODE_LEN
UNIT_METRES = 299_792_458.0 / (SAMPLE_RATE * mnr_air.UNITS_PER_SAMPLE)
ACQ_SYMBOLS = 32
LATENCY_CLOCKS = 6656
RMS_TARGET_CM = 3.0
ACQ_TARGET = 0.99
FALSE_TARGET = 1e-4
POWER_TARGET = 2048.0
STATE_IDLE = 0
RX_VALID = 1 << 0
RX_HEADER_OK = 1 << 1

# Register settings of every run, the same for every trial
SETTINGS = {
    "code_len": CODE_LEN,
    "cfar": 1,
    "acq_block": 8,
    "acq_shift": 4,
    "acq_alpha": 128,
    "acq_threshold": 0x400,
    "delim_shift": 8,
    "rx_window": 256,
    "rx_delim_limit": 96,
}


def code_words(code):
    """CODE0 to CODE7 register values of a code."""
    words = [0] * 8
    for index, element in enumerate(code):
        field = {1: 1, -1: 3, 0: 0}[element]
        words[index // 16] |= field << (2 * (index % 16))
    return words


def adc_gain(snr_db):
    """Fixed ADC gain that puts the mean power per sample at POWER_TARGET."""
    frame = mnr_air.Frame(mnr_air.m_sequence(CODE_LEN), PRE_SYMBOLS)
    power = mnr_channel.signal_power(frame, mnr_channel.Channel())
    return math.sqrt(POWER_TARGET / (power * (1.0 + 10.0 ** (-snr_db / 10.0))))


def build(build_dir):
    """Build the figures testbench through the project's simulation script."""
    print(f"[figures] building the testbench in {build_dir}", flush=True)
    environment = dict(os.environ, BUILD_DIR=str(build_dir), SIM_BUILD_ONLY="1")
    subprocess.run(["scripts/sim.sh", "dv/figures"], cwd=ROOT, env=environment, check=True)
    return build_dir / "figures" / "sim_figures"


def channel(path, seed, launch, samples=None, **options):
    """Write one stimulus file with the channel model."""
    command = [sys.executable, str(ROOT / "dv" / "py" / "mnr_channel.py"), "--out", str(path),
               "--code-len", str(CODE_LEN), "--pre-symbols", str(PRE_SYMBOLS),
               "--seed", str(seed), "--launch", f"{launch:.4f}"]
    if samples is not None:
        command += ["--samples", str(samples)]
    for key, value in options.items():
        command += [f"--{key.replace('_', '-')}", str(value)]
    subprocess.run(command, check=True, stdout=subprocess.DEVNULL)
    header = path.open(encoding="ascii").readline().split()[2:]
    return dict(item.split("=", 1) for item in header)


def simulate(binary, stimulus, extra, watchdog):
    """Run the testbench on one stimulus and return its FIGURE fields."""
    words = code_words(mnr_air.m_sequence(CODE_LEN))
    arguments = [str(binary), "+verilator+rand+reset+2", f"+stimulus={stimulus}", f"+watchdog={watchdog}"]
    arguments += [f"+code{index}={word:08x}" for index, word in enumerate(words)]
    arguments += [f"+{key}={value}" for key, value in {**SETTINGS, **extra}.items()]
    run = subprocess.run(arguments, cwd=stimulus.parent, capture_output=True, text=True)
    lines = run.stdout.splitlines()
    figure = [line for line in lines if line.startswith("FIGURE ")]
    if run.returncode != 0 or not figure or "TEST PASSED figures" not in lines:
        tail = " | ".join((lines + run.stderr.splitlines())[-4:])
        raise RuntimeError(f"{stimulus.name}: testbench failed ({tail})")
    return {key: int(value) for key, value in (item.split("=") for item in figure[0].split()[1:])}


def stream_time(result):
    """Time base of the clock that drives the first stimulus line."""
    time_cycle = (result["time_hi"] << 32) | result["time_lo"]
    return time_cycle + mnr_air.UNITS_PER_CLOCK * (result["stream_first"] - result["time_cycle"])


def signed_units(value):
    value %= mnr_air.TIME_MODULUS
    return value - mnr_air.TIME_MODULUS if value >= mnr_air.TIME_MODULUS // 2 else value


def run_trial(binary, work, index, seed, snr_db, gain, keep, ppm=None):
    """One frame at a random offset, launch and carrier phase."""
    rng = np.random.default_rng(seed)
    drawn = rng.uniform(-40.0, 40.0)
    ppm = drawn if ppm is None else ppm
    launch = rng.uniform(600.0, 1600.0)
    phase = rng.uniform(0.0, 1.0)
    path = work / f"trial_{index:04d}.adc"
    options = {"ppm": f"{ppm:.4f}", "carrier_phase": f"{phase:.4f}", "gain": f"{gain:.5f}"}
    if snr_db is not None:
        options["snr_db"] = snr_db
    fields = channel(path, seed, launch, **options)
    result = simulate(binary, path, {}, 2_000_000)
    if not keep:
        path.unlink()

    # Score the trial against the channel truth
    stretch = 1.0 + ppm * 1e-6
    frame = mnr_air.Frame(mnr_air.m_sequence(CODE_LEN), PRE_SYMBOLS)
    first = stream_time(result)
    truth = first + float(fields["rmarker_a"])
    timestamp = (result["ts_hi"] << 32) | result["ts_lo"]
    confirmed = bool(result["rx_status"] & RX_VALID)
    received = confirmed and bool(result["rx_status"] & RX_HEADER_OK)
    error_units = signed_units(timestamp - round(truth)) + (round(truth) - truth)
    detect_symbols = None
    if result["detect_cycle"]:
        detect_sample = 3 * (result["detect_cycle"] - result["stream_first"])
        detect_symbols = (detect_sample - launch) / (SYMBOL / stretch)
    last_sample = launch + (frame.length - 1) / stretch
    last_cycle = result["stream_first"] + int(last_sample) // 3
    guard_end = launch + frame.sequence_start / stretch
    guard_cycle = result["stream_first"] + int(guard_end) // 3
    published = result["ts_cycle"]
    return {
        "index": index,
        "seed": seed,
        "ppm": ppm,
        "launch": launch,
        "confirmed": confirmed,
        "received": received,
        "symbol_slip": confirmed and abs(error_units) > SYMBOL * mnr_air.UNITS_PER_SAMPLE / 2,
        "rx_status": result["rx_status"],
        "header_ok": bool(result["rx_status"] & RX_HEADER_OK),
        "detections": result["detections"],
        "detect_symbols": detect_symbols,
        "acquired": detect_symbols is not None and 0.0 <= detect_symbols <= ACQ_SYMBOLS,
        "error_units": error_units if confirmed else None,
        "latency_clocks": published - last_cycle if received else None,
        "guard_latency_clocks": published - guard_cycle if received else None,
        "quality_latency_clocks": result["quality_cycle"] - last_cycle if received else None,
        "counters": [result[f"counter{n}"] for n in range(14)],
    }


def run_noise(binary, work, index, seed, symbols, snr_db, gain, keep):
    """Noise alone for a number of symbol periods, restarting every receive."""
    path = work / f"noise_{index:02d}.adc"
    samples = symbols * SYMBOL + 64
    channel(path, seed, 1e12, samples=samples, snr_db=snr_db, gain=f"{gain:.5f}")
    result = simulate(binary, path, {"restart": 1, "rx_window": 65535}, samples + 200_000)
    if not keep:
        path.unlink()
    return {
        "index": index,
        "seed": seed,
        "windows": 3.0 * result["preamble_cycles"] / SYMBOL,
        "detections": result["detections"],
        "delim_timeouts": result["counter1"],
    }


def clopper_pearson(successes, trials, level=0.95):
    tail = (1.0 - level) / 2.0
    low = 0.0 if successes == 0 else stats.beta.ppf(tail, successes, trials - successes + 1)
    high = 1.0 if successes == trials else stats.beta.ppf(1.0 - tail, successes + 1, trials - successes)
    return low, high


def poisson_upper(events, exposure, level=0.95):
    return stats.chi2.ppf(level, 2 * (events + 1)) / 2.0 / exposure


def rms_interval(errors, level=0.95):
    count = len(errors)
    rms = math.sqrt(sum(e * e for e in errors) / count)
    tail = (1.0 - level) / 2.0
    low = rms * math.sqrt(count / stats.chi2.ppf(1.0 - tail, count))
    high = rms * math.sqrt(count / stats.chi2.ppf(tail, count))
    return rms, low, high


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/figures", help="build folder")
    parser.add_argument("--trials", type=int, default=500)
    parser.add_argument("--noise-symbols", type=int, default=10_000)
    parser.add_argument("--snr-db", type=float, default=-15.0)
    parser.add_argument("--seed", type=int, default=1000)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--clean-trials", type=int, default=20, help="noiseless repeats of the first draws")
    parser.add_argument("--keep", action="store_true", help="keep the stimulus files")
    args = parser.parse_args()

    build_dir = (ROOT / args.build).resolve()
    work = build_dir / "cases"
    work.mkdir(parents=True, exist_ok=True)
    binary = build(build_dir)
    gain = adc_gain(args.snr_db)
    started = time.time()
    print(f"[figures] SNR {args.snr_db} dB per sample, ADC gain {gain:.5f}, {args.trials} trials, "
          f"{args.noise_symbols} noise symbols, {args.jobs} jobs", flush=True)

    # Clean frame as a check of the time bookkeeping
    clean = run_trial(binary, work, 9999, args.seed - 1, None, 0.27, args.keep, ppm=0.0)
    print(f"[figures] clean frame: received {clean['received']}, error {clean['error_units']} units, "
          f"latency {clean['latency_clocks']} clocks", flush=True)

    # Frames in noise
    trials = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run_trial, binary, work, n, args.seed + n, args.snr_db, gain, args.keep)
                   for n in range(args.trials)]
        for future in concurrent.futures.as_completed(futures):
            trial = future.result()
            trials.append(trial)
            detect = "none" if trial["detect_symbols"] is None else f"{trial['detect_symbols']:.1f}"
            error = "-" if trial["error_units"] is None else f"{trial['error_units']:.1f}"
            print(f"[figures] trial {len(trials)}/{args.trials} seed {trial['seed']} ppm {trial['ppm']:+.1f} "
                  f"detect {detect} symbols, received {trial['received']}, error {error} units", flush=True)

    # Noise alone, split across the jobs
    noise = []
    if args.noise_symbols > 0:
        share = math.ceil(args.noise_symbols / args.jobs)
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            futures = [pool.submit(run_noise, binary, work, n, args.seed + 100_000 + n, share, args.snr_db, gain,
                                   args.keep) for n in range(args.jobs)]
            for future in concurrent.futures.as_completed(futures):
                part = future.result()
                noise.append(part)
                print(f"[figures] noise part {part['index']}: {part['windows']:.0f} symbol windows, "
                      f"{part['detections']} detections", flush=True)

    # Keep every trial for later study
    trials.sort(key=lambda t: t["index"])
    with (build_dir / "trials.tsv").open("w", encoding="ascii") as table:
        table.write("seed\tppm\tlaunch\tdetect_symbols\treceived\trx_status\terror_units\tlatency_clocks\n")
        for t in trials:
            table.write(f"{t['seed']}\t{t['ppm']:.4f}\t{t['launch']:.4f}\t{t['detect_symbols']}\t"
                        f"{int(t['received'])}\t{t['rx_status']}\t{t['error_units']}\t{t['latency_clocks']}\n")

    # Misses of acquisition and of reception
    misses = [t for t in trials if not (t["acquired"] and t["received"])]
    print(f"[figures] misses ({len(misses)}):")
    for t in misses:
        if not t["acquired"]:
            reason = "no detection" if t["detect_symbols"] is None else f"detected at {t['detect_symbols']:.1f} symbols"
        elif not t["confirmed"]:
            reason = "no delimiter"
        elif t["symbol_slip"]:
            symbols = t["error_units"] / (SYMBOL * mnr_air.UNITS_PER_SAMPLE)
            reason = f"header error, RMARKER {symbols:+.0f} symbols off"
        else:
            reason = f"header error, timestamp error {t['error_units']:+.1f} units"
        print(f"  seed {t['seed']} ppm {t['ppm']:+.2f} launch {t['launch']:.2f}: {reason}, "
              f"counters {[n for n, c in enumerate(t['counters']) if c]}")

    # Noiseless frames with the first draws, to separate noise from the offset
    clean_errors = []
    for n in range(min(args.clean_trials, args.trials)):
        trial = run_trial(binary, work, 8000 + n, args.seed + n, None, 0.27, args.keep)
        clean_errors.append(100.0 * UNIT_METRES * trial["error_units"] if trial["received"] else math.nan)
        print(f"[figures] noiseless seed {args.seed + n} ppm {trial['ppm']:+.1f}: received {trial['received']}, "
              f"error {clean_errors[-1]:+.2f} cm", flush=True)

    # Figures
    count = max(len(trials), 1)
    acquired = sum(t["acquired"] for t in trials)
    confirmed = sum(t["confirmed"] for t in trials)
    slipped = sum(t["symbol_slip"] for t in trials)
    received = sum(t["received"] for t in trials)
    low, high = clopper_pearson(acquired, len(trials))
    errors_cm = [100.0 * UNIT_METRES * t["error_units"] for t in trials if t["received"]]
    latencies = [t["latency_clocks"] for t in trials if t["received"]]
    quality_latencies = [t["quality_latency_clocks"] for t in trials if t["received"]]
    guard_latencies = [t["guard_latency_clocks"] for t in trials if t["received"]]
    windows = sum(part["windows"] for part in noise)
    false_count = sum(part["detections"] for part in noise)
    rows = [("Acquisition within 32 symbols", f">= {ACQ_TARGET:.0%} of 500",
             f"{acquired}/{len(trials)} = {acquired / count:.3f} (95% CI {low:.3f} to {high:.3f})"),
            ("Delimiter confirmed", "none", f"{confirmed}/{len(trials)}, {slipped} of them whole symbols off"),
            ("Header received (CRC good)", "none", f"{received}/{len(trials)}")]
    if windows:
        rows.append(("False acquisitions per symbol window", "<= 1e-4 (1 in 10,000)",
                     f"{false_count} in {windows:.0f} (95% upper bound {poisson_upper(false_count, windows):.2e})"))
    if errors_cm:
        rms, rms_low, rms_high = rms_interval(errors_cm)
        mean = sum(errors_cm) / len(errors_cm)
        rows.append(("Timestamp RMS error, received frames", f"<= {RMS_TARGET_CM} cm",
                     f"{rms:.2f} cm over {len(errors_cm)} frames (95% CI {rms_low:.2f} to {rms_high:.2f}), "
                     f"mean {mean:+.2f} cm, worst {max(abs(e) for e in errors_cm):.2f} cm"))
        rows.append(("Timestamp latency after the last frame sample", f"<= {LATENCY_CLOCKS} clocks (20 us)",
                     f"{min(latencies)} to {max(latencies)} clocks"))
        rows.append(("Quality latency after the last frame sample", f"<= {LATENCY_CLOCKS} clocks (20 us)",
                     f"{min(quality_latencies)} to {max(quality_latencies)} clocks"))
        rows.append(("Timestamp latency after the guard (P = 0)", f"<= {LATENCY_CLOCKS} clocks",
                     f"{min(guard_latencies)} to {max(guard_latencies)} clocks"))
    valid_clean = [e for e in clean_errors if not math.isnan(e)]
    if valid_clean:
        rows.append(("Timestamp RMS error, noiseless frames", "none",
                     f"{math.sqrt(sum(e * e for e in valid_clean) / len(valid_clean)):.2f} cm over "
                     f"{len(valid_clean)} of {len(clean_errors)} frames, worst {max(abs(e) for e in valid_clean):.2f} cm"))
    print(f"[figures] finished in {time.time() - started:.0f} s")
    width = max(len(row[0]) for row in rows)
    print(f"{'Figure':<{width}}  {'Target':<26}  Measured")
    for name, target, measured in rows:
        print(f"{name:<{width}}  {target:<26}  {measured}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
