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

The block contains:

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
  estimate. A tone is found by the share of a pair of bins in a leaky sum of
  64-point FFT spectra (one search engine per antenna, serving both notches),
  tuned by the notch's own mixer, and kept while the notch's estimate holds
  enough of the input power.
  Carrier NCO and derotator, clock NCO with tap slips, frame labels and
  frame-boundary times.
- Second-order carrier and clock tracking loops, sign-corrected with the symbol
  decision, holding from a delimiter candidate to the first sequence block,
  updated once per AES block in the sequence with shifts of their own and
  decision directed through the header and payload (one update per header bit
  and per eight payload periods). A loss of lock in the preamble returns the
  receive to acquisition inside its window, and one after the delimiter ends
  the frame with LOCK_LOST once the timestamp group is out. After the
  delimiter a slip is seen by the size of the carrier error in the sequence
  and by its wraps in the header and payload. Fractional-timing
  correction of the timestamp. Each update runs in 64 clocks on two shared multipliers.
- AGC loop with hysteresis, settle handling, freeze at acquisition, forced
  step-down on sustained clipping, and the estimator restart and unverified
  rules for gain steps and notch restarts around the delimiter.
- Three-lane ternary correlator and accumulation engine per antenna (eight
  1R1W banks of 128 x 64), with the write-first frame and the zero write for
  skipped taps.
- Acquisition by differential accumulation with threshold and CFAR detection,
  in which a detecting block arms and the next block's second frame confirms
  and loads, with the carrier angle of both blocks joined when their peaks
  lie within four taps, block words scaled by a shift common to the frame, CORDIC
  carrier-offset estimate and frame re-phasing. Channel estimation over whole
  frames, delimiter detection with confirmation on shared multipliers,
  RMARKER from the frame-boundary history.
- Sequence estimate per antenna (128 taps in four 1R1W banks of 32 x 46), its
  first path, and the consistency check against the preamble estimate (late,
  early and power rules), with TAMPER, UNVERIFIED and STS_CHECKED.
- First path search (peak, noise floor, leading edge) with a least-squares
  fit of the transmit pulse's correlation for one and two paths on a
  1/8-sample grid and a sub-grid parabola to 1/64 sample, angle of arrival, quality figures and receive timestamp. The timestamp group
  is published before the header and payload are decoded.
- Header RAKE demodulation with CRC check, with the RAKE weights scaled from
  the leading one of the largest estimate component and truncated toward
  zero, payload demodulation with soft values scaled by the RAKE weights, a
  64-state Viterbi decoder (traceback 64) and frame check, payload to host
  memory. Estimate dump of both estimates over the AXI4 master.
- AXI4-Lite register file, 15 saturating event counters that count two events
  in one clock as two, level interrupt. AXI4 master with bursts of up to 16
  beats, no 4 KB crossing, several transactions outstanding, bus timeout with
  late responses dropped.
- Sequencer for single transmit and receive operations and whole two-way
  ranging rounds (initiator or responder, single- or double-sided, reply at the
  received RMARKER plus a programmed delay, per-message records with the
  receive status and LOCK_LOST), antenna-delay
  correction, an exit bound for every state, a hard receive deadline, return
  to acquisition after a delimiter timeout or a header error inside the
  window, and abort. The
  host can load the time base, and every receive starts with the correlators
  flushed.

The features that are missing or incomplete, failing tests and unmet figures
are listed in the known issues.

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
plan. `make ci` runs what continuous integration runs: `lint` (Verilator
-Wall and slang on mnr_top), `formal` (SymbiYosys: induction proofs of the
register port, the event counters, the keystream ownership, the sequencer
spans, the DMA FIFO, the RF control timeout and the owner multiplexer, and
bounded proofs of the sequencer state bounds and the DMA transfer order, see
Formal proofs), `elab` (Yosys reads the whole design and rejects latches,
loops, undriven and multiply driven nets), `test` with coverage, `coverage`
and `mutants` (one-line faults, each applied to a copy and run against its
unit test, see Mutants). `.ci/run` installs the Python packages and
ccache and runs the same targets, with `elab` and `mutants` beside `test`.
`make synth` and `make pnr` call the OpenROAD flow with `syn/config.mk`.
`make pnr` lays out a list of units one after another, the correlator at a
maximum code length of 31, the conditioning with one notch and the first-path
unit with narrower estimates and multipliers, and the synthesis and layout
guide names the units and their sizes. `make gls` runs the gate-level checks
outside CI (verification plan, Gate-level simulation).

The documents are in doc/: the specification, the interface guide (ports and
registers), one guide per unit in doc/units/, the verification plan, the
models, the formal proofs, the mutant table, the measured figures, synthesis,
the design review and the known issues.
The register header for software is sw/include/mnr_regs.h.

## Measured results

Each figure names the make target that measured it, and the figures of
`make figures` name the commit they ran on.

| Figure | Target | Result |
| --- | --- | --- |
| Unit and top-level tests | `make test` (in .ci/run) | 245 passed and 0 failed, with 11 listed known issues that ran and failed, in the run of .ci/run on a clean clone of commit 54fdeb8 with an empty HOME |
| RTL coverage (target 90% of lines and branches, every cover point) | `make test COVERAGE=1`, `make coverage` | 98.5% of lines (7,082 of 7,188), 97.4% of branches (3,164 of 3,247), 62 of 62 cover points, commit 54fdeb8, with the correlator delay line left out by a coverage_off and coverage_on pair in its source |
| One-line faults caught | `make mutants` | 39 rows: 35 killed, rows 9, 36 and 46 proved equivalent by eqy, row 45 waived (Mutants), commit 54fdeb8 |
| Lint, formal and elaboration | `make lint`, `make formal`, `make elab` | clean, 19 proof tasks pass (two of them bounded, at 10 and 12 clocks), `make formal` in 242 s within CI, commit 54fdeb8 |
| CI run time (aim half an hour) | `.ci/run` | 2,779 s (46 minutes) for commit 54fdeb8 on a clean clone with an empty HOME, held to four cores by taskset while a layout and a figure run shared the machine. The CI service ran commit 27a0ca6 in 1,053 s. A run on 2 cores was not measured |
| Noiseless loopback, receive minus transmit timestamp | `make test` (top_smoke, rx_loopback, sts_loopback) | exactly 64 D units, with and without the ranging sequence |
| Timestamp in the registers after the last sequence sample (target 6,656 clocks) | `make test` (sts_latency) | 281 clocks at P = 4,096 with a 1,023-byte payload, 5,715 clocks after the guard at P = 0 |
| First-path, tracking and delimiter units, slow corner before placement (targets 35,000, 20,000 and 15,000 cells) | `make -C syn synth DESIGN_NAME=<unit>` | 75,754 with the weight scaler (at commit 5fb2321), 26,343 and 16,119 cells, no negative slack, all three short of their targets |
| Full design, slow corner before placement | `make synth` | 864,627 cells, 121,898.2 um2, 100,753 flops, +855.0 ps worst setup slack, no failing endpoint, at commit cb3789a, whose RTL differs from this tree in the notch pair, the receive control's restart after a return and the acquisition's grid refusal (synthesis and layout guide, Full design). 25 minutes on the loaded machine with NUM_CORES=2, at most 4.9 GB in one process |
| Layout unit by unit, no negative slack at WC and BC, recovery and removal of the synchronized reset included, every net routed, no DRC | `make pnr` | all 28 units of the list pass, three of them at a reduced size (mnr_rx_corr, mnr_rx_cond and mnr_rx_fp), each with its commit in the synthesis and layout guide. mnr_rx_cond at NOTCHES = 1 took 94 minutes with at most 17.8 GB. The glue of mnr_rx_front, mnr_rx and mnr_top is not laid out |
| Gate-level netlist of mnr_top, from X in Icarus and in a loopback test in Verilator | `make gls` | both pass on the netlist of commit cb3789a. Every control output known after reset, in 3.6 minutes with at most 8.8 GB in the Icarus compile. sts_loopback passed with receive minus transmit equal to the delay, a clean sequence check and correct payload bytes, built block by block in 1,639 s with at most 1.39 GB in one process and run in 303 s. The tracking and abort probes of the testbench are left out of the netlist build |
| Acquisition within 32 symbols at -15 dB, +/-40 ppm, with CFAR_ENABLE set and ACQ_ALPHA 128 (target 99% of 500) | `make figures FIGURES=acquisition TRIALS=500` | 500 of 500, loaded 11.7 to 25.0 symbols after the preamble starts, at commit 29908e8 (the RTL of this tree), with the same summary figures as at ded62ab |
| Timestamp RMS error at -15 dB (target 3 cm) | the same run | 1.86 cm over 500 frames, worst -20.4 cm, every header good |
| Angle of arrival, RX_ANGLE against the channel's phase difference (no target) | the same run, angles within +/-60 degrees | RMS 2.29 degrees of phase, worst 6.93 degrees |
| Multipath, 90% within 10 cm (target on 500) | `make figures FIGURES=multipath TRIALS=500` | 484 of 500 (96.8%), at commit 29908e8, as at ded62ab |
| Tone 25 dB above the signal, acquisition at -12 dB (target 99% of 500) | `make figures FIGURES=interference TRIALS=500` | 500 of 500, a notch found in all 500, no LOCK_LOST, at commit 29908e8 |
| Early copy flagged (target 99% of 500), false flags on clean one-path and multipath frames (target at most 1% of 500 each) | `make figures FIGURES=tamper TRIALS=500` | 500 of 500 copies 4 to 48 samples ahead flagged, 0 of 500 clean one-path and 0 of 500 clean multipath frames flagged, at commit 29908e8, as at cb3789a |
| False acquisitions on noise, with CFAR_ENABLE set and ACQ_ALPHA 128 (target at most 1 in 10,000 windows) | `make figures FIGURES=noise` | 0 in 10,299 whole windows, at commit 29908e8, as at ded62ab |

The measured figures document gives the method, the settings and every run,
and the synthesis and layout guide the synthesis and layout of every unit. The tree is not a
release: the items of the known issues are open.

## Known issues

See the known issues in doc/.
