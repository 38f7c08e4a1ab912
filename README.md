# Menorca-UWB

Menorca-UWB is a two-antenna impulse-radio UWB ranging baseband in
synthesizable SystemVerilog. It runs on one 332.8 MHz clock and moves three
complex samples per clock (998.4 Msps) from the ADC ports to host memory and
from host memory to the DAC port. The reference flow is ASAP7.

```
             +----------------------------- mnr_top ------------------------------+
ADC 0, 1 --->| conditioning -> derotator -> labels -> correlator -> engine    (x2) |
             |   (x2)     |                   ^                     |     |        |
             |   AGC <----+                   |      acquisition <--+     |        |
             |                                +----- receive controller <-+        |
             |                                       delimiter, header, payload,   |
             |                                       Viterbi, first path, dump     |
DAC <--------| pulse shaping <- frame builder <- launch <---+                      |
RF ctrl <--->| RF control <------------------------- sequencer --- time base       |
AXI4-Lite -->| registers, counters, key and nonce, interrupt                       |
AXI4 <------>| DMA master: transmit payload, estimate dump, receive payload        |
             +--------------------------------------------------------------------+
```

## Features

This release contains:

- Transmitter for the air format without the ranging sequence: preamble from
  the host-loaded code (L = 31 to 127, 16 to 4,096 symbols), delimiter, guard,
  header with CRC-16, payload with frame check and the K = 7 (171,133)
  encoder, pulse-shaping FIR, launch at a scheduled sample on any lane, late
  detection across the 40-bit time-base wrap, transmit timestamp, underrun.
- Receive front end per antenna: DC removal, saturation flags, impulse
  blanking, requantization and AGC statistics. Carrier NCO and derotator,
  clock NCO with tap slips, frame labels and frame-boundary times.
- AGC loop with hysteresis, settle handling, freeze at acquisition, forced
  step-down on sustained clipping, and the estimator restart and unverified
  rules for forced steps.
- Three-lane ternary correlator and accumulation engine per antenna (eight
  1R1W banks of 128 x 64), with the write-first frame and the zero write for
  skipped taps.
- Acquisition by differential accumulation with threshold and CFAR detection,
  CORDIC carrier-offset estimate and frame re-phasing. Channel estimation over
  whole frames, delimiter detection with confirmation, RMARKER from the
  frame-boundary history.
- Header RAKE demodulation with CRC check, payload demodulation with a
  64-state Viterbi decoder (traceback 64) and frame check, payload to host
  memory.
- First path search (peak, noise floor, leading edge, parabolic fraction),
  angle of arrival and receive timestamp. Estimate dump over the AXI4 master.
- AXI4-Lite register file, 14 saturating event counters, write-only key and
  nonce with commit, level interrupt. AXI4 master with bursts of up to 16
  beats, no 4 KB crossing, several transactions outstanding, bus timeout with
  late responses dropped.
- Sequencer for single transmit and receive operations, now or at a time, with
  an exit bound for every state, a hard receive deadline, return to
  acquisition after a delimiter timeout inside the window, and abort.

Built and tested as units but not yet part of mnr_top: the AES-128 core with
its counter-mode keystream generator, and the adaptive complex notch. The
features that are missing are listed in doc/known_issues.rst.

## Using it

You need Verilator 5.052, slang, Yosys with read_slang, eqy, Python 3 with
NumPy, SciPy and cryptography, and GNU make. The test command is

```
make test
```

It runs every unit test and every top-level test on fixed seeds, reports each
as it finishes and closes with a line `N passed, N failed`. Known issues run
and are reported apart. `make ci` runs what continuous integration runs:
`lint` (Verilator -Wall and slang on mnr_top), `elab` (Yosys reads the whole
design and rejects latches, loops, undriven and multiply driven nets), `test`
and `mutants` (30 one-line faults, each applied to a copy and run against its
unit test). `.ci/run` installs the Python packages and runs the same targets,
with `elab` beside `test`. `make synth` and `make pnr` call the OpenROAD flow
with `syn/config.mk`, and doc/synthesis.rst says how to run units one at a
time.

The documents are in doc/: the specification, the interface guide (ports and
registers), one guide per unit in doc/units/, the verification plan, the
models, the mutant table, synthesis, the design review and the known issues.
The register header for software is sw/include/mnr_regs.h.

## Measured results

Each figure names the make target that measured it.

| Figure | Target | Result |
| --- | --- | --- |
| Unit and top-level tests | `make test` | 65 passed, 0 failed |
| One-line faults caught | `make mutants` | 28 of 30 killed, rows 9 and 16 proved equivalent by eqy |
| Lint and elaboration | `make lint`, `make elab` | clean |
| Noiseless loopback, receive minus transmit timestamp | `make test` (unit test top_smoke) | exactly 64 D units for L = 31 and 127 and three delays |
| Setup slack at the slow corner before placement, full design | `make synth` | +986 ps at 3,004.8 ps, no failing endpoint (534,027 cells, 80,101 um2, without the notch and AES) |
| Layout of mnr_tx and mnr_sequencer | `make -C syn pnr DESIGN_NAME=...` | routed, no DRC violation, setup and hold met at both corners |
| Acquisition within 32 symbols at -15 dB, +/-40 ppm (target 99% of 500) | `make figures` | 500 of 500 |
| False acquisitions on noise (target at most 1 in 10,000 windows) | `make figures` | 0 in 10,000 |
| Timestamp RMS error at -15 dB (target 3 cm) | `make figures` | 10.0 cm, missed, on the 301 frames with a good header |
| Frames received with a good header at -15 dB | `make figures` | 301 of 500 |
| Timestamp in the registers after the last frame sample (target 20 us, 6,656 clocks) | `make figures` | 125 to 129 clocks |
| Multipath accuracy, interference and tampering figures | none | not measured, the features are not built |

The layout figures were measured on an earlier tree, before the payload
decoder and the AGC were added to mnr_top. The figures were
measured with the AGC off and a fixed ADC gain, without tracking loops, and
doc/figures.rst gives the method, the settings and the misses.

## Known issues

See doc/known_issues.rst.
