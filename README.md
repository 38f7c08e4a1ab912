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

- Transmitter for the whole air format: preamble from the host-loaded code
  (L = 31 to 127, 16 to 4,096 symbols), delimiter, guard, the scrambled
  ranging sequence (0 or 128 to 4,096 pulses, polarity from AES-128 counter
  mode), header with CRC-16, payload with frame check and the K = 7 (171,133)
  encoder, pulse-shaping FIR, launch at a scheduled sample on any lane, late
  detection across the 40-bit time-base wrap, transmit timestamp, underrun.
- One AES-128 core and keystream generator shared by transmit and receive,
  write-only key and nonce with commit, a stored counter that steps by 32
  blocks per message.
- Receive front end per antenna: DC removal, saturation flags, impulse
  blanking, requantization, AGC statistics and two cascaded adaptive complex
  notches that find and follow narrowband interferers, on after reset, which
  keep following a tone found after acquisition and then restart the
  estimate.
  Carrier NCO and derotator, clock NCO with tap slips, frame labels and
  frame-boundary times.
- Second-order carrier and clock tracking loops, sign-corrected with the symbol
  decision, holding from a delimiter candidate to the first sequence block,
  updated once per AES block in the sequence and decision directed through
  the header and payload (one update per header bit and per eight payload
  periods). A loss of lock in the preamble returns the receive to
  acquisition inside its window. Fractional-timing correction of the
  timestamp.
- AGC loop with hysteresis, settle handling, freeze at acquisition, forced
  step-down on sustained clipping, and the estimator restart and unverified
  rules for forced steps.
- Three-lane ternary correlator and accumulation engine per antenna (eight
  1R1W banks of 128 x 64), with the write-first frame and the zero write for
  skipped taps.
- Acquisition by differential accumulation with threshold and CFAR detection,
  in which a detecting block arms and the next block's second frame confirms
  and loads, CORDIC carrier-offset estimate and frame re-phasing. Channel estimation over
  whole frames, delimiter detection with confirmation, RMARKER from the
  frame-boundary history.
- Sequence estimate per antenna (128 taps in four 1R1W banks of 32 x 46), its
  first path, and the consistency check against the preamble estimate (late,
  early and power rules), with TAMPER, UNVERIFIED and STS_CHECKED.
- First path search (peak, noise floor, leading edge) with a least-squares
  fit of the transmit pulse's correlation for one and two paths on a
  1/8-sample grid and a sub-grid parabola to 1/64 sample, angle of arrival, quality figures and receive timestamp. The timestamp group
  is published before the header and payload are decoded.
- Header RAKE demodulation with CRC check, payload demodulation with soft
  values scaled by the RAKE weights, a 64-state Viterbi decoder (traceback
  64) and frame check, payload to host memory. Estimate dump of both estimates over the AXI4 master.
- AXI4-Lite register file, 14 saturating event counters that count two events
  in one clock as two, level interrupt. AXI4 master with bursts of up to 16
  beats, no 4 KB crossing, several transactions outstanding, bus timeout with
  late responses dropped.
- Sequencer for single transmit and receive operations and whole two-way
  ranging rounds (initiator or responder, single- or double-sided, reply at the
  received RMARKER plus a programmed delay, per-message records), antenna-delay
  correction, an exit bound for every state, a hard receive deadline, return
  to acquisition after a delimiter timeout inside the window, and abort. The
  host can load the time base, and every receive starts with the correlators
  flushed.

The features that are missing or incomplete, failing tests and unmet figures
are listed in doc/known_issues.rst.

## Using it

You need Verilator 5.052, slang, Yosys with read_slang, eqy, SymbiYosys with
Bitwuzla, Python 3 with NumPy, SciPy and cryptography, and GNU make. ccache is
used when it is installed. The test command is

```
make test
```

It runs every unit test and every top-level test on fixed seeds, reports each
as it finishes with its run time, and closes with a line `N passed, N failed`.
Known issues run and are reported apart. `make test COVERAGE=1` builds every
test with line, branch and cover point coverage, and `make coverage` then
checks 90% of the RTL's lines and branches and every cover point of the test
plan. `make ci` runs what continuous integration runs: `lint` (Verilator -Wall and slang on mnr_top), `formal`
(SymbiYosys proofs of the DMA FIFO, the RF control timeout and the keystream
owner multiplexer, see doc/formal.rst), `elab` (Yosys reads the whole design
and rejects latches, loops, undriven and multiply driven nets), `test` with
coverage, `coverage` and `mutants` (37 one-line faults, each applied to a copy
and run against its unit test). `.ci/run` installs the Python packages and
ccache and runs the same targets, with `elab` and `mutants` beside `test`. `make synth` and `make pnr`
call the OpenROAD flow with `syn/config.mk`, and doc/synthesis.rst says how to
run units one at a time.

The documents are in doc/: the specification, the interface guide (ports and
registers), one guide per unit in doc/units/, the verification plan, the
models, the mutant table, synthesis, the design review and the known issues.
The register header for software is sw/include/mnr_regs.h.

## Measured results

Each figure names the make target that measured it.

| Figure | Target | Result |
| --- | --- | --- |
| Unit and top-level tests | `make test` (in .ci/run) | 166 passed, 0 failed, 3 listed known issues ran and failed |
| RTL coverage (target 90% of lines and branches, every cover point) | `make test COVERAGE=1`, `make coverage` | 98.3% of lines, 96.7% of branches, 50 of 50 cover points |
| One-line faults caught | `make mutants` | 32 of 37 killed, rows 9, 16 and 36 proved equivalent by eqy, rows 32 and 35 waived |
| Lint, formal and elaboration | `make lint`, `make formal`, `make elab` | clean, 7 proof tasks pass |
| CI run time (aim half an hour) | `.ci/run` | 1,362 s on 8 shared cores, the tests done at 1,190 s; estimated at 47 to 67 minutes on 2 cores |
| Noiseless loopback, receive minus transmit timestamp | `make test` (top_smoke, rx_loopback, sts_loopback) | exactly 64 D units, with and without the ranging sequence |
| Timestamp in the registers after the last sequence sample (target 6,656 clocks) | `make test` (sts_latency) | 281 clocks at P = 4,096 with a 1,023-byte payload |
| One notch, slow corner before placement (target 30,000 cells) | `make -C syn synth DESIGN_NAME=mnr_rx_notch` | 28,981 cells, no negative slack |
| Full design, slow corner before placement | `make synth` | 951,695 cells, 131,730 um2, +1,042.5 ps worst setup slack, no failing endpoint, on an earlier tree (doc/synthesis.rst) |
| Acquisition within 32 symbols at -15 dB, +/-40 ppm (target 99% of 500) | `make figures FIGURES=acquisition TRIALS=500` | 500 of 500, loaded 11.7 to 25.0 symbols after the preamble starts |
| Timestamp RMS error at -15 dB (target 3 cm) | the same run | 2.76 cm over 500 frames, worst -56.2 cm, every header good |
| Multipath, 90% within 10 cm (target on 500) | `make figures FIGURES=multipath TRIALS=200` | 193 of 200, not established at 500 |
| Tone 25 dB above the signal, acquisition at -12 dB (target 99% of 500) | `make figures FIGURES=interference TRIALS=30` | 30 of 30 on an earlier tree, not established at 500 |
| Early copy flagged (target 99%), false flags (target at most 1%) | `make figures FIGURES=tamper TRIALS=30` | 30 of 30 flagged, 0 of 30 false, on an earlier tree, not established at 500 |
| False acquisitions on noise (target at most 1 in 10,000 windows) | `make figures` | 0 in just under 10,000, on an earlier build |

doc/figures.rst gives the method, the settings and every run. The layout of
mnr_tx and mnr_sequencer predates the ranging sequence and the rounds, and
the whole design has not been laid out.

## Known issues

See doc/known_issues.rst.
