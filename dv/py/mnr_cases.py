#!/usr/bin/env python3
"""Write the generated inputs of the model self-tests into a build folder."""

import os
import subprocess
import sys

import mnr_air

HERE = os.path.dirname(os.path.abspath(__file__))

# Channel cases as (file name, channel options)
ADC_CASES = [
    ("clean_l31.adc", ["--code-len", "31", "--pre-symbols", "32", "--launch", "300.37", "--angle-deg", "20",
                       "--samples", "11500", "--time0", "0x3000", "--seed", "21"]),
    ("offset_l31.adc", ["--code-len", "31", "--pre-symbols", "48", "--payload", "3", "--launch", "411.6",
                        "--snr-db", "0", "--ppm", "20", "--carrier-hz", "6.5e9", "--carrier-phase", "0.3",
                        "--gain", "0.5", "--samples", "48500", "--time0", "0xFFFFFFF400", "--seed", "22"]),
    ("drift_l127.adc", ["--code-len", "127", "--pre-symbols", "64", "--launch", "1500.5", "--ppm", "40",
                        "--carrier-hz", "8e9", "--carrier-phase", "0.6", "--samples", "80000", "--seed", "24"]),
    ("noisy_l127.adc", ["--code-len", "127", "--pre-symbols", "64", "--launch", "1500.25", "--snr-db", "-10",
                        "--gain", "0.35", "--samples", "80000", "--seed", "23"]),
]


def write_tx_case(path):
    """Digital DAC stream of one frame, one clock a line, launch on lane 0."""
    frame = mnr_air.Frame(mnr_air.m_sequence(31), 16, header=0x1403, payload=b"\x5a\x01\xff")
    dac = frame.dac()
    clocks = (len(dac) + 2) // 3
    with open(path, "w", encoding="ascii") as out:
        out.write(f"# mnr_dac code={mnr_air.code_text(frame.code)} pre_symbols=16 header=0x1403 "
                  f"payload=5a01ff samples={len(dac)} clocks={clocks}\n")
        for clock in range(clocks):
            lanes = [int(dac[3 * clock + lane]) if 3 * clock + lane < len(dac) else 0 for lane in (2, 1, 0)]
            out.write("".join(f"{value & 0xFF:02x}00" for value in lanes) + "\n")
    print(f"[cases] wrote {path} ({clocks} clocks)")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: mnr_cases.py BUILD_FOLDER")
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)
    write_tx_case(os.path.join(folder, "tx_l31.txt"))
    for name, options in ADC_CASES:
        command = [sys.executable, os.path.join(HERE, "mnr_channel.py"), "--out", os.path.join(folder, name)]
        subprocess.run(command + options, check=True)
    print(f"[cases] {len(ADC_CASES) + 1} files in {folder}")


if __name__ == "__main__":
    main()
