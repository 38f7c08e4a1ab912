Menorca-UWB measured figures
============================

This guide gives the acquisition, timestamp and latency figures of the
requirements as measured on mnr_top in its current state, and tells you how to
measure them again. The receive path measured here has DC removal, the
correlator, differential acquisition with CFAR, the channel estimator, the
delimiter, the header and payload demodulators and the first-path search. The
AGC is left off (OP_CTRL.AGC_ENABLE clear), and a fixed ADC gain stands in
for it. The path has no notches, no carrier or clock tracking loops and no
sequence unit. The timestamp does not contain the fractional-timing correction, which
the Menorca-UWB specification (First path and timestamp) leaves out of this
release. The numbers below therefore describe this release and not the
finished block.

Running the measurement
-----------------------

You run every figure with one command from the repository root:

.. code-block:: sh

   python3 dv/figures/run_figures.py --build build/figures --trials 500 \
       --noise-symbols 10000 --jobs 4

The script builds the figures testbench through scripts/sim.sh, writes one
stimulus file per trial with the channel model (Menorca-UWB reference models,
Python models), runs the testbench on it and scores the result against the
channel truth. It prints one line per trial as it goes, then every miss, then
a table of the figures. It also writes every trial to trials.tsv in the build
folder. The run above takes about 13 minutes on four cores. The Makefile
target figures runs the same command.

Every draw comes from a NumPy generator seeded with the trial seed (1,000 plus
the trial number by default, set with --seed), so a run with the same
arguments repeats every number. Use --snr-db to measure at another SNR and
--keep to keep the stimulus files for a closer look.

Method
------

Stimulus
~~~~~~~~

Every trial is one frame from the channel model with these properties:

- L = 127 with the channel model's maximal-length code, N = 64 preamble
  symbols, no ranging sequence (P = 0) and LENGTH = 0,
- a carrier of 8 GHz, one path and an angle of arrival of zero, so both
  antennas see the same arrival time,
- an offset drawn uniformly within +/-40 ppm, a launch drawn uniformly between
  samples 600 and 1,600 of the stimulus, and a carrier phase drawn uniformly,
- complex white noise at -15 dB SNR per sample, relative to the mean
  preamble power,
- a fixed ADC gain that puts the mean power of signal and noise at 2,048 per
  sample (I^2 + Q^2). This is the geometric middle of the reset AGC band
  (AGC_LOW 1,024 and AGC_HIGH 4,096), where a settled AGC would hold it. The
  gain is 0.269 at -15 dB, so clipping is rare.

The noise-only runs use the same noise level and gain with no frame. They are
split into four files of 2,500 symbol periods each.

Testbench
~~~~~~~~~

The figures testbench (dv/figures/mnr_figures_tb.sv) drives mnr_top through
its ports only, with the design checkers bound. It resets the block, loads the
code and the settings below, reads TIME_LO and TIME_HI, starts streaming the
stimulus one line a clock and writes RX_START 24 clocks later. The receiver
therefore sees an ADC that already runs, as it would on a chip. The AXI4 master
sees a slave that accepts every write, and the RF control port is always ready.

While the receive runs, the testbench reads STATUS without pause. From the
header state on it also reads RX_STATUS, RX_TS_LO, RX_TS_HI, RX_FIRST_PATH,
RX_PEAK_POWER and RX_ANGLE, and keeps the clock of the last change of each.
One pass over these registers takes about 28 clocks, which is the resolution
of the latency figure. The noise-only runs start a new receive whenever one
ends, until the stimulus runs out.

Scoring
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Rule
   * - Acquisition
     - The first clock in which STATUS.STATE moves from the preamble search
       to the delimiter wait, counted in symbol periods from the first
       preamble sample at the ADC port. A trial acquires when this lies
       between 0 and 32 symbol periods.
   * - Received
     - RX_STATUS.VALID and RX_STATUS.HEADER_OK are both set at the end.
   * - Timestamp error
     - RX_TS less the true RMARKER time of antenna A. The time base of the
       first stimulus clock is the TIME_LO and TIME_HI value plus 192 units for
       every clock between that read and the first stimulus clock.
   * - Latency
     - The clock of the last change of RX_TS less the clock that holds the
       last sample of the frame (the end of its last data period).
   * - False acquisitions
     - Moves from the preamble search to the delimiter wait on noise alone,
       divided by the symbol periods spent in the preamble search.

Confidence intervals are 95 %. The acquisition interval is Clopper-Pearson,
the false-acquisition figure gives the Poisson upper bound, and the RMS interval
is the chi-square interval for the RMS of a zero-mean normal error.

A noiseless frame at 0 ppm checks the time bookkeeping before the trials. It
must give an error of a few units. A mistake of one clock would show as 192
units.

Register settings
-----------------

Every trial uses the same settings. Registers not listed keep their reset
values, among them the first-path settings (FP_CONFIG, FP_NOISE_OFFSET and
FP_THRESHOLD), RAKE_SHIFT, P_REF, CARRIER_RATE, CLOCK_RATE and CLOCK_RATIO
(8,179 for an 8 GHz carrier).

.. list-table::
   :header-rows: 1

   * - Register or field
     - Value
     - Reason
   * - CODE_LEN, CODE0 to CODE7
     - 127 and the channel model's code
     - The code of the frames
   * - OP_CTRL
     - DC_ENABLE and CFAR_ENABLE set
     - A CFAR detector holds its false-alarm rate at any noise level
   * - ACQ_CONFIG
     - ACQ_BLOCK 8, ACQ_SHIFT 4
     - Reset values. By estimate, the preamble peak of the correlator stays
       inside sat9 after the shift at this gain
   * - ACQ_ALPHA
     - 128 (a peak 8 times the mean)
     - By estimate, the largest of 1,016 noise taps is about 4 times the
       mean, and the -15 dB preamble gives about 50 times the mean. A factor
       of 8 sits between them with margin on both sides. The reset value (64
       times the mean) was not run.
   * - ACQ_THRESHOLD
     - 0x400
     - Reset value. It only guards against an empty input, because the CFAR
       test decides.
   * - DELIM_CONFIG
     - DELIM_SHIFT 8, DELIM_BETA 160
     - By estimate, the peak of H after 30 to 60 frames at this gain is
       50,000 to 120,000, so a shift of 8 keeps 8 to 9 bits in the weights.
       The reset shift of 12 was not run
   * - RX_WINDOW
     - 256 symbol periods, 65,535 on noise alone
     - Covers the 64-symbol preamble with room to spare
   * - RX_DELIM_LIMIT
     - 96 symbol periods
     - The delimiter of a 64-symbol preamble arrives at most 72 symbol
       periods after detection
   * - IRQ_ENABLE
     - 0x3F
     - Not used by the scoring

Results
-------

The table gives the run of the command above on the design as it stands in
the working tree. It ran 500 frames and 10,000 noise symbol windows, which is
the full count the requirements ask for, and took 770 seconds.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Verdict
   * - Acquisition within 32 symbols
     - At least 99 % of 500 trials
     - 500 of 500 (95 % interval 99.3 % to 100 %), every detection 9.7 to
       10.6 symbol periods after the first preamble sample
     - Met
   * - False acquisitions on noise alone
     - At most 1 in 10,000 symbol windows
     - 0 in 10,000 (95 % upper bound 3.0 in 10,000)
     - Met as counted, but 10,000 windows cannot show the rate at 95 %
   * - Timestamp RMS error of received frames
     - At most 3 cm
     - 10.03 cm over 301 frames (95 % interval 9.29 to 10.90 cm), mean
       -2.91 cm, worst 26.30 cm
     - Missed
   * - Timestamp latency after the last frame sample
     - 6,656 clocks (20 us)
     - 125 to 129 clocks
     - Met
   * - Quality latency after the last frame sample
     - 6,656 clocks (20 us)
     - 115 to 136 clocks
     - Met
   * - Timestamp latency after the guard
     - 6,656 clocks, counted from the last sequence sample
     - 12,925 to 12,929 clocks
     - Missed, see below

Reception of the same 500 frames:

.. list-table::
   :header-rows: 1

   * - Outcome
     - Frames
   * - Delimiter confirmed (RX_STATUS.VALID)
     - 500
   * - Header CRC good (RX_STATUS.HEADER_OK), counted as received
     - 301
   * - Header error with the timestamp within a sample of the truth
     - 178
   * - Header error with RMARKER whole symbols off (3 to 20 symbols)
     - 21

The 21 frames whose delimiter was confirmed on the wrong symbol are seeds
1030, 1033, 1053, 1087, 1091, 1102, 1107, 1137, 1164, 1202, 1215, 1231, 1308,
1314, 1323, 1325, 1329, 1431, 1434, 1437 and 1481. Header errors occur at
every offset, in 35 % to 45 % of the frames of each 10 ppm band. The script
prints all 199 misses with their seed, offset, launch and counters.

The timestamp error does not come from the noise. Twenty noiseless repeats of
the first twenty draws give 10.71 cm RMS (worst 23.30 cm), about the same as
the noisy frames, while the noiseless frame at 0 ppm gives -3.9 units
(1.8 cm). The error therefore grows with the offset. This is what the missing
fractional-timing correction and the missing clock loop would leave, but this
run does not separate the two.

The results reach the registers at the end of the receive, after the header
and the payload. With no sequence, the requirement's reference point (the last
sequence sample) falls at the end of the guard, and from there the timestamp
takes 12,925 clocks, about twice the 6,656-clock budget, because the header
alone lasts 32,768 samples. Counted from the last sample of the frame, as the
figure is read in this release, the latency is about 130 clocks.

Not measured
------------

- The multipath accuracy figure (90 % of errors within 10 cm with a first path
  up to 6 dB below the strongest) was not run.
- The interference and tampering figure was not run. The notches and the
  sequence unit are not in this release, and a receive with a non-zero
  STS_PULSES is refused with CONFIG_ERROR.
- The latency requirement counts from the last sequence sample. Because no
  sequence can be received, the table gives the latency from the end of the
  frame and from the end of the guard, where the sequence would start.
- The latency of the angle was not measured. Every frame arrives at an angle
  of zero, so RX_ANGLE never changes from its cleared value. The latency of
  the quality figures is that of RX_PEAK_POWER.
- Gain steps are absent, because the AGC is not in this release and the gain
  is fixed.
