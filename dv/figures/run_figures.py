#!/usr/bin/env python3
"""Measure the requirements' figures on mnr_top with the channel model."""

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
from mnr_keystream import keystream_bits, polarities  # noqa: E402

FIGURES = ("acquisition", "noise", "multipath", "interference", "tamper", "lock")
SAMPLE_RATE = 998.4e6
CODE_LEN = 127
PRE_SYMBOLS = 64
STS_PULSES = 1024
SYMBOL = mnr_air.SAMPLES_PER_ELEMENT * CODE_LEN
UNIT_METRES = 299_792_458.0 / (SAMPLE_RATE * mnr_air.UNITS_PER_SAMPLE)
BAND_CENTRE = 2048.0
LEVEL_SPAN_DB = 15.0
CW_DB = 25.0
INTERFERENCE_SNR_DB = -12.0
ANGLE_SPAN_DEG = 60.0
COPY_ADVANCE = (4.0, 48.0)
COPY_DB = (-3.0, 6.0)
ANGLE_OFFSET = 0
ACQ_BLOCK = 8

# Short preambles of the lock figure as (N, P), taken in turn. A 16-symbol preamble runs at ACQ_BLOCK 4,
# because at 8 it misses the rule E + N >= S + 9 when the receive opens less than a frame ahead of it
LOCK_SHAPES = ((24, 0), (24, 128), (16, 0), (16, 128))
SHORT_PREAMBLE = 16
SHORT_ACQ_BLOCK = 4

# Targets of the requirements
ACQ_SYMBOLS = 32
ACQ_TARGET = 0.99
FALSE_TARGET = 1e-4
RMS_TARGET_CM = 3.0
MULTIPATH_CM = 10.0
MULTIPATH_TARGET = 0.90
TAMPER_TARGET = 0.99
FALSE_FLAG_TARGET = 0.01
LATENCY_CLOCKS = 6656
NOISE_WINDOWS = 10_000
FRAMES_NEEDED = 500

# Register fields used here
STATE_DELIMITER = 5
RX_VALID = 1 << 0
RX_HEADER_OK = 1 << 1
RX_STS_CHECKED = 1 << 3
RX_TAMPER = 1 << 4
RX_TS_VALID = 1 << 6
RX_LOCK_LOST = 1 << 7
NOTCH_FOUND = 1 << 31
RX_DELIM_LIMIT = 96
COUNTER_NAMES = ("RX_TIMEOUT", "DELIM_TIMEOUT", "HEADER_ERROR", "PAYLOAD_ERROR", "TAMPER", "UNVERIFIED",
                 "LATE_TX", "TX_UNDERRUN", "RX_OVERRUN", "DMA_ERROR", "DMA_TIMEOUT", "AGC_RESTART", "ABORT",
                 "CONFIG_ERROR", "LOCK_LOST")
HEADER_ERROR_COUNTER = COUNTER_NAMES.index("HEADER_ERROR")
LOCK_LOST_COUNTER = COUNTER_NAMES.index("LOCK_LOST")

# The project's own target for LOCK_LOST, which the requirements do not give
LOCK_LOST_TARGET = "0 (project's)"

# Register settings of every run, in the order written
REG = {"CMD": 0x004, "IRQ_ENABLE": 0x010, "OP_CTRL": 0x01C, "CODE_LEN": 0x020, "PRE_SYMBOLS": 0x024,
       "STS_PULSES": 0x028, "RX_WINDOW": 0x048, "RX_DELIM_LIMIT": 0x04C, "ACQ_CONFIG": 0x070,
       "ACQ_THRESHOLD": 0x074, "ACQ_ALPHA": 0x078, "DELIM_CONFIG": 0x090, "NOTCH_CONFIG": 0x0B8,
       "KEY0": 0x100, "NONCE0": 0x110, "COUNTER_BASE": 0x11C, "CODE0": 0x140}
OP_DC = 1 << 4
OP_CFAR = 1 << 5
OP_AGC = 1 << 6
IRQ_RX_TIMESTAMP = 1 << 2
CMD_KEY_COMMIT = 1 << 5
NOTCH_BOTH = 0x3 | (6 << 8) | (8 << 12)


def code_words(code):
    """CODE0 to CODE7 values of a code."""
    words = [0] * 8
    for index, element in enumerate(code):
        words[index // 16] |= {1: 1, -1: 3, 0: 0}[element] << (2 * (index % 16))
    return words


def settings(code, sts=None, notch=False, noise=False, pre_symbols=PRE_SYMBOLS, acq_block=ACQ_BLOCK):
    """Register writes of one run as (address, value) pairs."""
    writes = [(REG["CODE0"] + 4 * n, word) for n, word in enumerate(code_words(code))]
    writes += [(REG["CODE_LEN"], len(code)), (REG["PRE_SYMBOLS"], pre_symbols),
               (REG["OP_CTRL"], OP_DC | OP_CFAR | OP_AGC), (REG["ACQ_CONFIG"], acq_block | (4 << 8)),
               (REG["ACQ_ALPHA"], 128), (REG["ACQ_THRESHOLD"], 0x400), (REG["DELIM_CONFIG"], 8 | (160 << 8)),
               (REG["RX_WINDOW"], 65535 if noise else 256), (REG["RX_DELIM_LIMIT"], RX_DELIM_LIMIT),
               (REG["IRQ_ENABLE"], IRQ_RX_TIMESTAMP)]
    if notch:
        writes.append((REG["NOTCH_CONFIG"], NOTCH_BOTH))
    if sts is not None:
        key, nonce, counter, pulses = sts
        writes += [(REG["KEY0"] + 4 * n, int.from_bytes(key[4 * n:4 * n + 4], "big")) for n in range(4)]
        writes += [(REG["NONCE0"] + 4 * n, int.from_bytes(nonce[4 * n:4 * n + 4], "big")) for n in range(3)]
        writes += [(REG["COUNTER_BASE"], counter), (REG["CMD"], CMD_KEY_COMMIT), (REG["STS_PULSES"], pulses)]
    return writes


def build(build_dir, jobs):
    """Build the figures testbench through the project's simulation script."""
    print(f"[figures] building the testbench in {build_dir}", flush=True)

    # Optimize harder than the test builds, because every trial runs tens of thousands of clocks
    environment = dict(os.environ, BUILD_DIR=str(build_dir), SIM_BUILD_ONLY="1", SIM_JOBS=str(jobs),
                       SIM_OPT=os.environ.get("SIM_OPT", "-O2"))
    subprocess.run(["scripts/sim.sh", "dv/figures"], cwd=ROOT, env=environment, check=True)
    return build_dir / "figures" / "sim_figures"


def simulate(binary, stimulus, writes, watchdog, restart=False):
    """Run the testbench on one stimulus and return its FIGURE fields."""
    settings_path = stimulus.with_suffix(".regs")
    settings_path.write_text("".join(f"{address:03x} {value:08x}\n" for address, value in writes), encoding="ascii")
    arguments = [str(binary), "+verilator+rand+reset+2", f"+stimulus={stimulus}", f"+settings={settings_path}",
                 f"+watchdog={watchdog}"]
    if restart:
        arguments.append("+restart=1")
    run = subprocess.run(arguments, cwd=stimulus.parent, capture_output=True, text=True)
    settings_path.unlink()
    lines = run.stdout.splitlines()
    figure = [line for line in lines if line.startswith("FIGURE ")]
    if run.returncode != 0 or not figure or "TEST PASSED figures" not in lines:
        tail = " | ".join((lines + run.stderr.splitlines())[-4:])
        raise RuntimeError(f"{stimulus.name}: testbench failed ({tail})")
    fields = dict(item.split("=", 1) for item in figure[0].split()[1:])
    return {key: (value if key in ("refused", "search_spans", "rf_log") else int(value))
            for key, value in fields.items()}


def scaled_gain(power, level_db):
    """Analog scale that puts a mean power at level_db against the AGC band centre at RF_GAIN 32."""
    return math.sqrt(BAND_CENTRE * 10.0 ** (level_db / 10.0) / power)


def signed_units(value):
    value %= mnr_air.TIME_MODULUS
    return value - mnr_air.TIME_MODULUS if value >= mnr_air.TIME_MODULUS // 2 else value


def wrapped_turns(turns):
    return (turns + 0.5) % 1.0 - 0.5


def commit_text():
    """Commit of the tree, and whether it has changes that are not committed."""
    try:
        head = subprocess.run(["git", "rev-parse", "HEAD"], cwd=ROOT, capture_output=True, text=True,
                              check=True).stdout.strip()
        changed = subprocess.run(["git", "status", "--porcelain"], cwd=ROOT, capture_output=True, text=True,
                                 check=True).stdout.splitlines()
    except (OSError, subprocess.CalledProcessError) as error:
        return f"unknown ({error})"
    if changed:
        return f"{head} with uncommitted changes in {len(changed)} files"
    return head


def run_trial(job):
    """One frame of a figure at a random offset, launch, phase and input level."""
    kind, index, seed = job["kind"], job["index"], job["seed"]
    pre_symbols = job.get("pre_symbols", PRE_SYMBOLS)
    pulses = job.get("sts_pulses", STS_PULSES if kind == "tamper" else 0)
    acq_block = SHORT_ACQ_BLOCK if pre_symbols <= SHORT_PREAMBLE else ACQ_BLOCK
    started = time.time()
    rng = np.random.default_rng(seed)
    ppm = rng.uniform(-40.0, 40.0)
    launch = rng.uniform(600.0, 1600.0)
    level_db = rng.uniform(-LEVEL_SPAN_DB, LEVEL_SPAN_DB)
    code = mnr_air.m_sequence(CODE_LEN)

    # Channel of the figure
    channel = mnr_channel.Channel(seed)
    channel.ppm = ppm
    channel.carrier_phase = rng.uniform()
    channel.snr_db = job["snr_db"]
    profile = "single"
    if kind == "multipath" or job.get("multipath"):
        profile = "dense" if index % 2 else "two"
        channel.paths = mnr_channel.multipath_profile(rng, profile)
    if kind == "interference":
        channel.snr_db = INTERFERENCE_SNR_DB
        channel.cw_db = CW_DB
        channel.cw_offset_hz = rng.choice((-1.0, 1.0)) * rng.uniform(20e6, 220e6)

    # Draw the arrival angle last, so that the other draws of a seed stay as they were
    if kind in ("acquisition", "lock"):
        channel.angle_deg = rng.uniform(-ANGLE_SPAN_DEG, ANGLE_SPAN_DEG)

    # Frame, with a sequence where the figure has one and an early copy for the tamper figure
    sts = None
    injected = kind == "tamper" and job.get("injected", False)
    advance = copy_db = None
    if pulses:
        key = rng.bytes(16)
        nonce = rng.bytes(12)
        counter = int(rng.integers(0, 1 << 20))
        sts = (key, nonce, counter, pulses)
        frame = mnr_air.Frame(code, pre_symbols, sts=polarities(keystream_bits(key, nonce, counter, pulses)))
    else:
        frame = mnr_air.Frame(code, pre_symbols)
    sent = frame
    if injected:
        advance = rng.uniform(*COPY_ADVANCE)
        copy_db = rng.uniform(*COPY_DB)
        sent = mnr_channel.early_copy(frame, advance, copy_db)

    # Scale the input for the drawn level at the reference gain
    power = mnr_channel.signal_power(frame, channel)
    total = power * (1.0 + 10.0 ** (-channel.snr_db / 10.0))
    if channel.cw_db is not None:
        total += power * 10.0 ** (channel.cw_db / 10.0)
    channel.gain = scaled_gain(total, level_db)
    length = int(math.ceil(launch + frame.length * 1.0001 + 64))
    result = mnr_channel.simulate(sent, channel, [launch], length)
    suffix = "_copy" if injected else "_multipath" if kind == "tamper" and job.get("multipath") else ""
    path = job["work"] / f"{kind}_{index:04d}{suffix}.ana"
    fields = {"kind": kind, "seed": seed, "ppm": f"{ppm:.4f}", "launch": f"{launch:.4f}",
              "paths": mnr_channel.paths_text(channel.paths), "angle_deg": f"{channel.angle_deg:.4f}"}
    mnr_channel.write_analog(path, result, 0, fields)
    written = time.time()
    figure = simulate(job["binary"], path,
                      settings(code, sts, notch=kind == "interference", pre_symbols=pre_symbols,
                               acq_block=acq_block), length // 3 + 200_000)
    simulated = time.time()
    if not job["keep"]:
        path.unlink()

    # Score against the channel truth
    stretch = 1.0 + ppm * 1e-6
    truth = figure["stream_time"] + result["truth"][0][0] * mnr_air.UNITS_PER_SAMPLE
    timestamp = (figure["ts_hi"] << 32) | figure["ts_lo"]
    confirmed = bool(figure["rx_status"] & RX_VALID)
    detect_symbols = None
    if figure["detect_cycle"]:
        detect_symbols = (3 * (figure["detect_cycle"] - figure["stream_first"]) - launch) / (SYMBOL / stretch)
    error_units = signed_units(timestamp - round(truth)) + (round(truth) - truth) if confirmed else None
    sequence_end = launch + frame.header_start / stretch
    published = figure["irq_cycle"] or figure["ts_valid_cycle"] or figure["ts_cycle"]
    latency = published - (figure["stream_first"] + int(sequence_end) // 3) if confirmed and published else None
    notch_found = any(figure[f"notch{n}"] & NOTCH_FOUND for n in range(4))

    # A testbench that does not print the LOCK_LOST counter cannot give the count
    if f"counter{LOCK_LOST_COUNTER}" not in figure:
        raise RuntimeError(f"{path.name}: no LOCK_LOST counter (counter{LOCK_LOST_COUNTER}) in the FIGURE line")
    lock_lost = bool(figure["rx_status"] & RX_LOCK_LOST) or figure[f"counter{LOCK_LOST_COUNTER}"] > 0

    # Keep the receive start and the accepted gains in stream clocks, to replay a frame elsewhere
    gain_log = []
    if figure["rf_log"] != "none":
        for request in figure["rf_log"].split(","):
            cycle, mode, gain = (int(field) for field in request.split(":"))
            if mode == 1:
                gain_log.append((cycle - figure["stream_first"], gain))

    # RX_ANGLE is the phase difference less ANGLE_OFFSET, in 2^-16 turn
    angle_error = None
    if confirmed:
        measured = ((figure["angle"] + ANGLE_OFFSET) & 0xFFFF) / 65536.0
        angle_error = 360.0 * wrapped_turns(measured - channel.antenna_turns)
    return {
        "kind": kind, "index": index, "seed": seed, "ppm": ppm, "launch": launch, "level_db": level_db,
        "pre_symbols": pre_symbols, "sts_pulses": pulses, "acq_block": acq_block, "profile": profile,
        "paths": mnr_channel.paths_text(channel.paths), "injected": injected,
        "multipath": bool(job.get("multipath")), "angle_deg": channel.angle_deg, "angle_error_deg": angle_error,
        "advance": advance, "copy_db": copy_db, "confirmed": confirmed,
        "received": confirmed and bool(figure["rx_status"] & RX_HEADER_OK),
        "rx_status": figure["rx_status"], "detections": figure["detections"], "detect_symbols": detect_symbols,
        "acquired": detect_symbols is not None and 0.0 <= detect_symbols <= ACQ_SYMBOLS,
        "error_units": error_units, "latency_clocks": latency,
        "latency_source": "irq" if figure["irq_cycle"] else "ts_valid" if figure["ts_valid_cycle"] else "poll",
        "checked": bool(figure["rx_status"] & RX_STS_CHECKED), "tamper": bool(figure["rx_status"] & RX_TAMPER),
        "lock_lost": lock_lost, "header_error": figure[f"counter{HEADER_ERROR_COUNTER}"] > 0,
        "fit_residual": figure["fit_residual"], "notch_found": notch_found, "gain": figure["gain"],
        "clock_rate": figure["clock_rate"], "timing_correction": figure["timing_correction"],
        "gain_steps": max(figure["rf_requests"] - figure["starts"], 0), "refused": figure["refused"],
        "counters": [COUNTER_NAMES[n] for n in range(len(COUNTER_NAMES)) if figure[f"counter{n}"]],
        "start_clock": figure["start_cycle"] - figure["stream_first"], "gain_log": gain_log,
        "stimulus_seconds": written - started, "simulation_seconds": simulated - written,
    }


def run_noise(job):
    """Noise alone for a number of symbol windows, restarting every receive."""
    started = time.time()
    rng = np.random.default_rng(job["seed"])
    channel = mnr_channel.Channel(job["seed"])
    channel.snr_db = job["snr_db"]
    frame = mnr_air.Frame(mnr_air.m_sequence(CODE_LEN), PRE_SYMBOLS)
    power = mnr_channel.signal_power(frame, channel)
    level_db = rng.uniform(-LEVEL_SPAN_DB, LEVEL_SPAN_DB)
    channel.gain = scaled_gain(power * 10.0 ** (-channel.snr_db / 10.0), level_db)

    # Add windows for the receive start and the polls at both ends of a search, and for the
    # delimiter wait of one false acquisition, which is not search time
    samples = (job["symbols"] + RX_DELIM_LIMIT + 4) * SYMBOL + 64
    result = mnr_channel.simulate(frame, channel, [], samples)
    path = job["work"] / f"noise_{job['index']:02d}.ana"
    mnr_channel.write_analog(path, result, 0, {"kind": "noise", "seed": job["seed"]})
    figure = simulate(job["binary"], path, settings(frame.code, noise=True), samples // 3 + 200_000, restart=True)
    if not job["keep"]:
        path.unlink()
    if f"counter{LOCK_LOST_COUNTER}" not in figure:
        raise RuntimeError(f"{path.name}: no LOCK_LOST counter (counter{LOCK_LOST_COUNTER}) in the FIGURE line")

    # Count only whole windows inside each search, from the first to the last poll that saw it
    spans = [] if figure["search_spans"] == "none" else [int(span) for span in figure["search_spans"].split(",")]
    return {"index": job["index"], "seed": job["seed"], "level_db": level_db, "searches": len(spans),
            "windows": sum(3 * span // SYMBOL for span in spans), "detections": figure["detections"],
            "lock_lost": figure[f"counter{LOCK_LOST_COUNTER}"],
            "detect_cycle": figure["detect_cycle"], "stream_first": figure["stream_first"],
            "seconds": time.time() - started}


def clopper_pearson(successes, trials, level=0.95):
    tail = (1.0 - level) / 2.0
    low = 0.0 if successes == 0 else stats.beta.ppf(tail, successes, trials - successes + 1)
    high = 1.0 if successes == trials else stats.beta.ppf(1.0 - tail, successes + 1, trials - successes)
    return low, high


def poisson_upper(events, exposure, level=0.95):
    return stats.chi2.ppf(level, 2 * (events + 1)) / 2.0 / exposure


def centimetres(trial):
    return 100.0 * UNIT_METRES * trial["error_units"]


def describe(trial):
    """One line of a miss."""
    text = f"seed {trial['seed']} ppm {trial['ppm']:+.2f} launch {trial['launch']:.1f} level {trial['level_db']:+.1f} dB"
    if trial["kind"] == "lock":
        text += f" N {trial['pre_symbols']} P {trial['sts_pulses']} ACQ_BLOCK {trial['acq_block']}"
    if trial["profile"] != "single":
        text += f" {trial['profile']} paths {trial['paths']}"
    if trial["kind"] in ("acquisition", "lock"):
        text += f" angle {trial['angle_deg']:+.1f} deg"
    if trial["injected"]:
        text += f" copy {trial['advance']:.1f} samples early at {trial['copy_db']:+.1f} dB"
    if trial["detect_symbols"] is None:
        text += ": no detection"
    else:
        text += f": detected at {trial['detect_symbols']:.1f} symbols"
    if trial["error_units"] is not None:
        text += f", error {centimetres(trial):+.1f} cm"
    if trial["kind"] in ("acquisition", "lock") and trial["angle_error_deg"] is not None:
        text += f", RX_ANGLE error {trial['angle_error_deg']:+.2f} deg"
    if trial["latency_clocks"] is not None:
        text += f", latency {trial['latency_clocks']} clocks"
    text += f", RX_STATUS 0x{trial['rx_status']:02x}, gain {trial['gain']} after {trial['gain_steps']} steps"
    text += f", counters {','.join(trial['counters']) or 'none'}, receive start in stream clock {trial['start_clock']}"
    return text + ", gains taken in stream clocks " + (",".join(f"{c}:{g}" for c, g in trial["gain_log"]) or "none")


def run_batch(pool, jobs, label, function=run_trial):
    """Run jobs in the pool and print each as it finishes."""
    done = []
    futures = [pool.submit(function, job) for job in jobs]
    for future in concurrent.futures.as_completed(futures):
        trial = future.result()
        done.append(trial)
        if function is run_noise:
            print(f"[figures] {label} part {trial['index']}: {trial['windows']} whole symbol windows in "
                  f"{trial['searches']} searches, {trial['detections']} detections, {trial['lock_lost']} LOCK_LOST "
                  f"({trial['seconds']:.0f} s)", flush=True)
            continue
        detect = "none" if trial["detect_symbols"] is None else f"{trial['detect_symbols']:.1f}"
        error = "-" if trial["error_units"] is None else f"{centimetres(trial):+.1f} cm"
        extra = f", flagged {trial['tamper']}" if trial["kind"] == "tamper" else ""
        if trial["kind"] == "acquisition" and trial["angle_error_deg"] is not None:
            extra = f", angle {trial['angle_deg']:+.1f} deg, RX_ANGLE error {trial['angle_error_deg']:+.2f} deg"
        if trial["kind"] == "lock":
            extra = (f", N {trial['pre_symbols']} P {trial['sts_pulses']}, header "
                     f"{'good' if trial['received'] else 'not received'}")
        if trial["lock_lost"]:
            extra += ", LOCK_LOST"
        print(f"[figures] {label} {len(done)}/{len(jobs)} seed {trial['seed']} ppm {trial['ppm']:+.1f}: "
              f"detect {detect} symbols, error {error}{extra} ({trial['stimulus_seconds']:.1f} s stimulus, "
              f"{trial['simulation_seconds']:.0f} s simulation)", flush=True)
    done.sort(key=lambda t: t.get("index", 0))
    return done


def print_misses(title, misses, line=describe):
    print(f"[figures] {title}: {len(misses)} misses", flush=True)
    for trial in misses:
        print(f"  {line(trial)}", flush=True)


def report(rows, name, target, measured, verdict):
    """Keep a figure for the closing table and print it at once."""
    rows.append((name, target, measured, verdict))
    print(f"[figures] {name}: target {target}, measured {measured}, {verdict or 'no target'}", flush=True)


def report_lock_lost(rows, label, done, clean=True):
    """Count the frames of a figure that ended with LOCK_LOST, which has no target in the requirements."""
    lost = [t for t in done if t["lock_lost"]]
    report(rows, f"Frames with LOCK_LOST, {label}", LOCK_LOST_TARGET if clean else "none",
           f"{len(lost)}/{len(done)}", "reported only")
    print_misses(f"{label}, LOCK_LOST", lost)


def verdict(passed, frames=FRAMES_NEEDED):
    """Pass or fail, and whether the run had the frames that the requirements ask for."""
    text = "pass" if passed else "fail"
    return text if frames >= FRAMES_NEEDED else f"{text} on {frames} < {FRAMES_NEEDED} frames"


def frame_jobs(args, binary, work, kind, offset, count, **extra):
    return [dict(kind=kind, index=n, seed=args.seed + offset + n, binary=binary, work=work, keep=args.keep,
                 snr_db=args.snr_db, **extra) for n in range(count)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/figures", help="build folder")
    parser.add_argument("--figure", action="append", choices=FIGURES, help="figure to run, repeatable, default all")
    parser.add_argument("--trials", type=int, default=500, help="frames per figure")
    parser.add_argument("--noise-symbols", type=int, default=NOISE_WINDOWS, help="whole symbol windows of noise")
    parser.add_argument("--snr-db", type=float, default=-15.0)
    parser.add_argument("--seed", type=int, default=1000)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--keep", action="store_true", help="keep the stimulus files")
    parser.add_argument("--binary", help="testbench already built, instead of building one")
    args = parser.parse_args()
    chosen = args.figure or list(FIGURES)

    build_dir = (ROOT / args.build).resolve()
    work = build_dir / "cases"
    work.mkdir(parents=True, exist_ok=True)
    commit = commit_text()
    print(f"[figures] commit {commit}", flush=True)
    binary = pathlib.Path(args.binary).resolve() if args.binary else build(build_dir, args.jobs)
    started = time.time()
    print(f"[figures] {', '.join(chosen)}: {args.trials} frames each, {args.noise_symbols} noise symbol windows, "
          f"SNR {args.snr_db} dB per sample, {args.jobs} jobs", flush=True)
    rows = []
    trials = []

    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        # Acquisition, timestamp accuracy and angle
        if "acquisition" in chosen:
            done = run_batch(pool, frame_jobs(args, binary, work, "acquisition", 0, args.trials), "acquisition")
            trials += done
            acquired = sum(t["acquired"] for t in done)
            low, high = clopper_pearson(acquired, len(done))
            report(rows, "Acquisition within 32 symbols", f">= {ACQ_TARGET:.0%} of trials",
                   f"{acquired}/{len(done)} (95% CI {low:.3f} to {high:.3f})",
                   verdict(acquired >= ACQ_TARGET * len(done), len(done)))
            print_misses("acquisition", [t for t in done if not t["acquired"]])

            stamped = [t for t in done if t["error_units"] is not None]
            if stamped:
                errors = [centimetres(t) for t in stamped]
                rms = math.sqrt(sum(e * e for e in errors) / len(errors))
                report(rows, "Timestamp RMS error", f"<= {RMS_TARGET_CM} cm",
                       f"{rms:.2f} cm over {len(errors)} frames with a timestamp, mean "
                       f"{sum(errors) / len(errors):+.2f} cm, worst {max(abs(e) for e in errors):.2f} cm",
                       verdict(rms <= RMS_TARGET_CM and len(stamped) == len(done), len(done)))
            else:
                report(rows, "Timestamp RMS error", f"<= {RMS_TARGET_CM} cm", "no frame with a timestamp", "fail")
            print_misses(f"timestamp, no timestamp or more than {RMS_TARGET_CM} cm off",
                         [t for t in done if t["error_units"] is None or abs(centimetres(t)) > RMS_TARGET_CM])

            # The requirements give the angle no target, so it is reported only
            angled = [t for t in done if t["angle_error_deg"] is not None]
            if angled:
                worst = max(angled, key=lambda t: abs(t["angle_error_deg"]))
                rms = math.sqrt(sum(t["angle_error_deg"] ** 2 for t in angled) / len(angled))
                measured = (f"RMS {rms:.2f} deg of phase over {len(angled)} frames with arrival angles within "
                            f"+/-{ANGLE_SPAN_DEG:.0f} deg, worst {worst['angle_error_deg']:+.2f} deg (seed "
                            f"{worst['seed']}, angle {worst['angle_deg']:+.1f} deg)")
            else:
                measured = "no frame with a result"
            report(rows, "RX_ANGLE error against the channel phase difference", "none", measured, "")
            print_misses("angle, no result", [t for t in done if t["angle_error_deg"] is None])

            report(rows, "Frames with a good header", "none", f"{sum(t['received'] for t in done)}/{len(done)}", "")
            print_misses("header not received", [t for t in done if not t["received"]])
            report_lock_lost(rows, "acquisition", done)

        # False acquisitions on noise alone
        if "noise" in chosen and args.noise_symbols > 0:
            share = math.ceil(args.noise_symbols / args.jobs)
            jobs = [dict(index=n, seed=args.seed + 100_000 + n, symbols=share, binary=binary, work=work,
                         keep=args.keep, snr_db=args.snr_db) for n in range(args.jobs)]
            parts = run_batch(pool, jobs, "noise", run_noise)
            windows = sum(p["windows"] for p in parts)
            count = sum(p["detections"] for p in parts)
            passed = count <= FALSE_TARGET * windows and windows >= NOISE_WINDOWS
            report(rows, "False acquisitions per symbol window", f"<= 1 in {NOISE_WINDOWS:,}",
                   f"{count} in {windows:,} whole windows (95% upper bound {poisson_upper(count, windows):.1e})"
                   + ("" if windows >= NOISE_WINDOWS else f", fewer than {NOISE_WINDOWS:,} windows"),
                   verdict(passed))
            print_misses("noise, parts with a false acquisition", [p for p in parts if p["detections"]],
                         lambda p: (f"part {p['index']} seed {p['seed']} level {p['level_db']:+.1f} dB: "
                                    f"{p['detections']} detections, the first in clock "
                                    f"{p['detect_cycle'] - p['stream_first']} of the stream"))

            # Noise alone has no frame, so the LOCK_LOST counter is summed over the parts
            report(rows, "LOCK_LOST counts, noise", "none",
                   f"{sum(p['lock_lost'] for p in parts)} in {len(parts)} parts", "reported only")
            print_misses("noise, parts with LOCK_LOST", [p for p in parts if p["lock_lost"]],
                         lambda p: f"part {p['index']} seed {p['seed']} level {p['level_db']:+.1f} dB: "
                                   f"{p['lock_lost']} LOCK_LOST counts, {p['detections']} detections")

        # Multipath accuracy
        if "multipath" in chosen:
            done = run_batch(pool, frame_jobs(args, binary, work, "multipath", 20_000, args.trials), "multipath")
            trials += done
            good = [t for t in done if t["error_units"] is not None and abs(centimetres(t)) <= MULTIPATH_CM]
            fitted = any(t["fit_residual"] for t in done)
            note = "" if fitted else ", RX_FIT_RESIDUAL always 0 (no least-squares fit in the design)"
            report(rows, "Multipath errors within 10 cm", f">= {MULTIPATH_TARGET:.0%} of trials",
                   f"{len(good)}/{len(done)}{note}",
                   verdict(len(good) >= MULTIPATH_TARGET * len(done), len(done)))
            print_misses("multipath", [t for t in done if t not in good])
            report_lock_lost(rows, "multipath", done)

        # Continuous-wave interferer, once a probe frame shows a notch at work
        if "interference" in chosen:
            name = "Acquisition at -12 dB with a tone 25 dB above the signal"
            jobs = frame_jobs(args, binary, work, "interference", 40_000, args.trials)
            probe = run_batch(pool, jobs[:1], "interference probe")
            if "w0b8" in probe[0]["refused"]:
                report(rows, name, f">= {ACQ_TARGET:.0%}",
                       "not measured: NOTCH_CONFIG was refused, so the notches are absent", "not measured")
                report_lock_lost(rows, "interference probe", probe)
            else:
                done = probe + run_batch(pool, jobs[1:], "interference")
                trials += done
                acquired = sum(t["acquired"] for t in done)
                found = sum(t["notch_found"] for t in done)
                measured = f"{acquired}/{len(done)}, a notch reported FOUND in {found}"

                # Count no verdict for a run in which no notch ever found the tone
                if found == 0:
                    report(rows, name, f">= {ACQ_TARGET:.0%}",
                           f"not measured: {measured}, so the notches are taken to be absent", "not measured")
                else:
                    report(rows, name, f">= {ACQ_TARGET:.0%}", measured,
                           verdict(acquired >= ACQ_TARGET * len(done), len(done)))
                print_misses("interference", [t for t in done if not t["acquired"]])
                report_lock_lost(rows, "interference", done)

        # Tamper flags, once a clean probe frame shows a sequence check
        if "tamper" in chosen:
            clean = frame_jobs(args, binary, work, "tamper", 60_000, args.trials)
            clean_multipath = frame_jobs(args, binary, work, "tamper", 70_000, args.trials, multipath=True)
            copied = frame_jobs(args, binary, work, "tamper", 80_000, args.trials, injected=True)
            probe = run_batch(pool, clean[:1], "tamper probe")
            false_names = ("False flags on clean one-path frames", "False flags on clean multipath frames")
            if not probe[0]["checked"]:
                reason = (f"a clean frame with P = {STS_PULSES} ended with RX_STATUS 0x{probe[0]['rx_status']:02x} "
                          f"and counters {','.join(probe[0]['counters']) or 'none'}, so the design made no "
                          f"sequence check")
                report(rows, "Early copies flagged", f">= {TAMPER_TARGET:.0%}", f"not measured: {reason}",
                       "not measured")
                for name in false_names:
                    report(rows, name, f"<= {FALSE_FLAG_TARGET:.0%}", "not measured", "not measured")
                report_lock_lost(rows, "tamper probe", probe)
            else:
                clean_done = probe + run_batch(pool, clean[1:], "tamper clean")
                multipath_done = run_batch(pool, clean_multipath, "tamper clean multipath")
                copied_done = run_batch(pool, copied, "tamper copy")
                trials += clean_done + multipath_done + copied_done
                flagged = sum(t["tamper"] for t in copied_done)
                report(rows, "Early copies flagged", f">= {TAMPER_TARGET:.0%}", f"{flagged}/{len(copied_done)}",
                       verdict(flagged >= TAMPER_TARGET * len(copied_done), len(copied_done)))
                print_misses("tamper, copy not flagged", [t for t in copied_done if not t["tamper"]])
                for name, done in zip(false_names, (clean_done, multipath_done)):
                    false_flags = sum(t["tamper"] for t in done)
                    report(rows, name, f"<= {FALSE_FLAG_TARGET:.0%}", f"{false_flags}/{len(done)}",
                           verdict(false_flags <= FALSE_FLAG_TARGET * len(done), len(done)))
                    print_misses(f"tamper, {name[len('False flags on '):]} flagged", [t for t in done if t["tamper"]])
                report_lock_lost(rows, "tamper clean one path", clean_done)
                report_lock_lost(rows, "tamper clean multipath", multipath_done)
                report_lock_lost(rows, "tamper early copy", copied_done, clean=False)

        # False loss of lock on clean frames with short preambles
        if "lock" in chosen:
            jobs = frame_jobs(args, binary, work, "lock", 90_000, args.trials)
            for job in jobs:
                job["pre_symbols"], job["sts_pulses"] = LOCK_SHAPES[job["index"] % len(LOCK_SHAPES)]
            done = run_batch(pool, jobs, "lock")
            trials += done
            shapes = []
            for pre_symbols, pulses in LOCK_SHAPES:
                group = [t for t in done if (t["pre_symbols"], t["sts_pulses"]) == (pre_symbols, pulses)]
                if group:
                    shapes.append(f"N {pre_symbols} P {pulses}: {sum(t['received'] for t in group)}/{len(group)} "
                                  f"headers, {sum(t['lock_lost'] for t in group)} LOCK_LOST, "
                                  f"{sum(t['header_error'] for t in group)} HEADER_ERROR")
            print("[figures] lock by preamble and sequence: " + " | ".join(shapes), flush=True)
            report(rows, "Headers decoded, lock", "none", f"{sum(t['received'] for t in done)}/{len(done)}",
                   "reported only")
            report(rows, "Frames with HEADER_ERROR, lock", "none",
                   f"{sum(t['header_error'] for t in done)}/{len(done)}", "reported only")
            report_lock_lost(rows, "lock", done)
            print_misses("lock, header not received", [t for t in done if not t["received"]])

            # Time the lock frames apart, against the true end of the sequence or guard
            timed = [t for t in done if t["latency_clocks"] is not None]
            late = [t for t in timed if t["latency_clocks"] > LATENCY_CLOCKS]
            if timed:
                report(rows, "Timestamp latency, lock", "none",
                       f"{min(t['latency_clocks'] for t in timed)} to {max(t['latency_clocks'] for t in timed)} "
                       f"clocks over {len(timed)} frames, {len(late)} over {LATENCY_CLOCKS}", "reported only")
            print_misses(f"lock, latency over {LATENCY_CLOCKS} clocks", late)

    # Latency over every frame with a timestamp, leaving out the lock figure, whose late false delimiters
    # would be timed against the true end of the frame
    latencies = [t for t in trials if t["latency_clocks"] is not None and t["kind"] != "lock"]
    if latencies:
        worst = max(t["latency_clocks"] for t in latencies)
        sources = sorted({t["latency_source"] for t in latencies})
        sequence = any(t["sts_pulses"] for t in latencies)
        report(rows, "Timestamp latency after the last sequence sample", f"<= {LATENCY_CLOCKS} clocks",
               f"{min(t['latency_clocks'] for t in latencies)} to {worst} clocks over {len(latencies)} frames "
               f"({'/'.join(sources)}{'' if sequence else ', end of guard with P = 0'})",
               verdict(worst <= LATENCY_CLOCKS))
        print_misses("latency", [t for t in latencies if t["latency_clocks"] > LATENCY_CLOCKS])

    # Keep every trial for later study
    with (build_dir / "trials.tsv").open("w", encoding="ascii") as table:
        keys = ("kind", "seed", "ppm", "launch", "level_db", "pre_symbols", "sts_pulses", "acq_block", "profile",
                "paths", "injected", "multipath", "advance", "copy_db", "angle_deg", "angle_error_deg",
                "detect_symbols", "rx_status", "error_units", "latency_clocks", "tamper", "received", "lock_lost",
                "header_error", "counters", "gain_steps", "gain", "clock_rate", "timing_correction", "start_clock",
                "gain_log")
        table.write("\t".join(keys) + "\n")
        for trial in trials:
            table.write("\t".join(str(trial[key]) for key in keys) + "\n")

    # Figures
    print(f"[figures] finished in {time.time() - started:.0f} s on commit {commit}")
    width = max(len(row[0]) for row in rows) if rows else 10
    verdict_width = max([len(row[3]) for row in rows] + [9])
    print(f"{'Figure (make figures)':<{width}}  {'Target':<16}  {'Verdict':<{verdict_width}}  Measured")
    for name, target, measured, result in rows:
        print(f"{name:<{width}}  {target:<16}  {result or 'no target':<{verdict_width}}  {measured}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
