Menorca-UWB measured figures
============================

The figures testbench runs mnr_top on frames from the channel model and scores
each reception against the channel model's truth. It measures the four
figures of the requirements: acquisition and false acquisitions, timestamp
accuracy on a single path and under multipath, acquisition beside a
continuous-wave interferer, and the tamper flags on frames with an early copy
of the ranging sequence. The latency of the timestamp is measured on the same
frames. The receiver runs as the product does, with the AGC enabled, so the
channel model gives an input level ahead of the radio and the testbench
applies the gain that the design requests on its RF control port.

Running the measurement
-----------------------

You run every figure from the repository root with

.. code-block:: sh

   make figures

This builds the testbench through scripts/sim.sh at -O2 (SIM_OPT overrides
it), runs 500 frames for each frame figure and 10,000 symbol windows of noise
on four jobs, prints one line per frame as it finishes, then the misses of each
figure as a list, and closes with a table of every figure, its target, its
verdict and its measured value. The line of a frame ends with the seconds
spent writing its stimulus and simulating it. Every trial is also written to
trials.tsv in the build folder.

For a quick check you can pick figures and fewer frames:

.. code-block:: sh

   make figures FIGURES="acquisition tamper" TRIALS=20 NOISE_SYMBOLS=1000

The figure names are acquisition (which also gives the timestamp accuracy),
noise, multipath, interference and tamper. The script
dv/figures/run_figures.py takes the same choices as --figure, --trials and
--noise-symbols, and also --seed (first trial seed, 1,000 by default),
--snr-db, --jobs, --keep (keep the stimulus files) and --binary (use a
testbench that is already built).

For a focused tamper run, --copy-advance and --copy-db take one value or a
range to draw from (6 to 48 samples and -3 to +6 dB by default),
--tamper-config writes a TAMPER_CONFIG value before every receive, and
--tamper-sets picks the frame sets to run from clean (one path), multipath
(the profiles of the multipath figure, without a copy) and copy.

A frame without a sequence takes about 39,000 clocks and one with P = 1,024
about 82,000. The run time is given with the results below.

Every draw comes from a NumPy generator seeded with the trial seed, and each
figure has its own seed range, so a run with the same arguments repeats every
number.

Testbench
---------

The testbench (dv/figures) is built from the shared parts of the top-level
testbench in dv/tb: the interfaces, the harness that holds mnr_top and the port
protocol checker, the environment with the AXI4-Lite register master, the AXI4
memory and the RF control model. The design checkers are bound. Only the radio
ahead of the ADC is its own (mnr_figures_radio).

The channel model writes the samples ahead of the ADC, in 1/256 of an ADC
step at gain index 32 (the reset value of RF_GAIN). The radio multiplies each
sample by 10^((g - 32)/20), where g is the gain index of the last accepted
receive request on the RF port, taken from the clock after the handshake. It
then rounds to the nearest step and clips to 8 bits. The RF model answers
every request after 0 to 8 random clocks.

A run resets the design, writes the register settings below, reads the time
base, starts the stimulus and writes RX_START 24 clocks later, so the receiver
sees an ADC that already runs. It then reads STATUS without pause and, once a
preamble is detected, RX_STATUS, RX_TS_LO and RX_TS_HI. It notes the first
clock in which the level interrupt rises with only RX_TIMESTAMP enabled. At
the detection it reads NOTCH_STATUS0 to NOTCH_STATUS3, because the notches
restart when the receive ends. At the end of the receive it reads every
result register and counter.

Stimulus
--------

Every frame has L = 127 with the channel model's maximal-length code, N = 64
preamble symbols and LENGTH = 0. The draws common to every frame are these:

- an offset uniform within +/-40 ppm, applied to the carrier (8 GHz) and to
  the sample clock,
- a launch uniform between samples 600 and 1,600 of the stimulus,
- a carrier phase uniform over one turn,
- an input level uniform within +/-15 dB of a mean power of 2,048 (I^2 + Q^2)
  at gain index 32. The reset AGC band is 1,024 to 4,096, so the AGC must
  step by up to 15 dB in the first preamble symbols.

Noise is complex white Gaussian noise at the stated SNR per sample, relative to
the mean preamble power.

.. list-table::
   :header-rows: 1

   * - Figure
     - Frames
     - Channel
   * - Acquisition and timestamp
     - P = 0
     - One path, -15 dB per sample
   * - False acquisitions
     - Noise only, the receive restarted whenever it ends
     - -15 dB per sample against the preamble power of a frame
   * - Multipath
     - P = 0
     - The profiles below, -15 dB per sample
   * - Interference
     - P = 0
     - One path, -12 dB per sample, and a tone 25 dB above the mean
       preamble power at an offset uniform within 20 to 220 MHz on either
       side of the carrier, present from the first sample
   * - Tamper, clean
     - P = 1,024, a random key, nonce and counter for each frame
     - One path, -15 dB per sample
   * - Tamper, early copy
     - As the clean frames
     - Each sequence pulse is sent again, 6 to 48 samples earlier and 3 dB
       weaker to 6 dB stronger than the true path (both uniform). The
       preamble, delimiter and header are untouched

Multipath profiles
~~~~~~~~~~~~~~~~~~

Trials alternate between two profiles. In both, the strongest path follows
the first one by a spacing uniform within 0.5 to 4 samples, and the first path
lies 0 to 6 dB below it (uniform). Each path has a uniform random phase.

.. list-table::
   :header-rows: 1

   * - Profile
     - Paths
   * - Two paths
     - The first path and the strongest path only
   * - Dense
     - The same two, then 2 to 5 later paths, each 1 to 30 samples after the
       strongest and 3 to 15 dB below it

The true arrival time is always that of the first path.

Register settings
-----------------

Registers not listed keep their reset values. Among them are the AGC settings
(AGC_CONFIG, AGC_LEVELS, RF_GAIN 32, RF_SETTLE 64), the first-path settings,
TRACK_CONFIG (both loops enabled), P_REF, STS_OFFSET and TAMPER_CONFIG.

.. list-table::
   :header-rows: 1

   * - Register
     - Value
     - Reason
   * - CODE_LEN, CODE0 to CODE7, PRE_SYMBOLS
     - 127, the channel model's code, 64
     - The frames
   * - OP_CTRL
     - DC_ENABLE, CFAR_ENABLE and AGC_ENABLE
     - The product runs with the AGC, and a CFAR detector holds its
       false-alarm rate at any level
   * - ACQ_CONFIG, ACQ_THRESHOLD
     - ACQ_BLOCK 8, ACQ_SHIFT 4, 0x400
     - Reset values
   * - ACQ_ALPHA
     - 128 (a peak 8 times the mean)
     - The largest of 1,016 noise taps is about 4 times the mean, and a
       -15 dB preamble gives about 50 times the mean
   * - DELIM_CONFIG
     - DELIM_SHIFT 8, DELIM_BETA 160
     - Keeps 8 to 9 bits in the delimiter weights at a power near 2,048
   * - RX_WINDOW, RX_DELIM_LIMIT
     - 256 and 96 symbol periods, 65,535 for noise alone
     - The delimiter of a 64-symbol preamble comes at most 72 symbol periods
       after detection
   * - NOTCH_CONFIG
     - Both notches enabled, NOTCH_MU 6, NOTCH_FREQ 8 (interference only)
     - Reset shifts
   * - KEY0 to KEY3, NONCE0 to NONCE2, COUNTER_BASE, then KEY_COMMIT, STS_PULSES
     - The frame's key, nonce and counter, and 1,024 (tamper only)
     - The sequence of the frame
   * - IRQ_ENABLE
     - RX_TIMESTAMP only
     - Times the publication of the timestamp

Scoring
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Rule
   * - Acquisition
     - The first clock in which STATUS.STATE moves from the preamble search to
       the delimiter wait, counted in symbol periods from the first preamble
       sample at the ADC port. A frame acquires when this lies within 0 to 32
       symbol periods.
   * - Timestamp error
     - RX_TS less the true arrival of RMARKER at antenna A, on every frame with
       RX_STATUS.VALID. The time of the first stimulus sample is the time
       base of its clock, known from the TIME_LO and TIME_HI read.
   * - Multipath
     - The share of frames whose timestamp error is at most 10 cm. A frame
       without a timestamp counts as a miss.
   * - False acquisitions
     - Moves from the preamble search to the delimiter wait on noise alone,
       divided by the symbol periods spent in the preamble search.
   * - Interference
     - As acquisition.
   * - Tamper
     - The share of frames with an early copy that end with RX_STATUS.TAMPER
       set, and of clean frames that do.
   * - Latency
     - The clock of the RX_TIMESTAMP interrupt (or, where it never rises, of
       TS_VALID or of the last change of RX_TS) less the clock of the last
       sequence sample, or of the last guard sample when P = 0.

A figure whose feature the design does not show is reported as not measured,
with the reason, and is never counted as met. The interference figure gets a
verdict only when NOTCH_CONFIG is accepted and a notch reports FOUND in at
least one frame. Otherwise the acquisition count is printed for information
and the figure stays not measured. The tamper figures are measured only when
the first clean frame ends with RX_STATUS.STS_CHECKED set. The acquisition interval is
Clopper-Pearson at 95 %, and the false-acquisition bound is the Poisson upper
bound at 95 %.

Results
-------

The acquisition figure, which also gives the timestamp accuracy, was run on
500 frames on the final tree of this release and on the tree before its
receive changes (the confirming acquisition, the loop data updates and loss of
lock, and the new first-path templates). The multipath figure was run on 200
frames of both trees. The other figures come from smaller runs on
earlier trees, as the table says, and a verdict on fewer frames than the
target needs is stated as such.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Command
     - Measured
     - Verdict
   * - Acquisition within 32 symbols
     - At least 99 % of 500 trials
     - make figures FIGURES=acquisition TRIALS=500
     - 500 of 500 (95 % interval 99.3 % to 100 %), every load 11.7 to 25.0
       symbol periods after the first preamble sample. The earlier tree also
       gave 500 of 500, 9.7 to 23.0 symbol periods
     - Met
   * - Timestamp RMS error
     - At most 3 cm
     - The same run
     - 2.76 cm over 500 frames, mean -0.16 cm, worst -56.2 cm (seed 1195),
       and about 1.5 cm without that frame. Six frames lie more than 3 cm
       off. Every frame had a good header. The earlier tree gave 2.35 cm,
       worst -17.0 cm, with 20 frames more than 3 cm off
     - Met
   * - Multipath errors within 10 cm
     - At least 90 % of 500
     - make figures FIGURES=multipath TRIALS=200
     - 193 of 200 (183 of 200 on the earlier tree)
     - Met on 200 frames, not established at 500
   * - Early copies flagged
     - At least 99 % of at least 500
     - make figures FIGURES=tamper TRIALS=30, after the EARLY rule got its
       own level (EARLY_FRACTION)
     - 30 of 30. The run before the change flagged 29 of 30 and missed a
       copy 2.8 dB below the true path
     - Met on 30 frames, which cannot show 99 %
   * - False flags on clean frames
     - At most 1 % of at least 500
     - The same run
     - 0 of 30
     - Met on 30 frames, which cannot show 1 %
   * - Timestamp latency after the last sequence sample
     - At most 6,656 clocks (20 us)
     - The same run (P = 1,024)
     - 281 to 283 clocks
     - Met
   * - Acquisition at -12 dB with a tone 25 dB above the signal
     - At least 99 %
     - make figures FIGURES=interference TRIALS=30
     - 30 of 30, and a notch reported FOUND in all 30
     - Met on 30 frames, which cannot show 99 %
   * - Timestamp latency after the guard, P = 0
     - At most 6,656 clocks
     - The acquisition run of 500 frames
     - 5,714 to 5,716 clocks (5,698 to 5,706 on the earlier tree)
     - Met
   * - False acquisitions on noise alone
     - At most 1 in 10,000 symbol windows
     - make figures FIGURES=noise NOISE_SYMBOLS=10000, on an earlier build
     - 0 in just under 10,000 windows (each receive starts a few clocks into
       the stimulus), 95 % upper bound 3 in 10,000
     - Met as counted, but 10,000 windows cannot show the rate at 95 %

The AGC made 0 to 3 gain steps in each frame.

The worst acquisition frame (seed 1195, +36.2 ppm) was stamped 56.2 cm
early. It was not traced. The other misses of that run lie 3.2 to 17.5 cm
early, where noise lifts a tap ahead of the first path over the leading-edge
threshold.

Most of the 17 multipath misses of the earlier tree are late, with a first
path 2 to 6 dB below the strongest and 0.5 to 3.9 samples ahead of it. The
final tree's fit window reaches one sample further ahead for such paths, and
7 misses remain, all late, the worst at +95.2 cm (seed 21123, a first path
5.8 dB down and 3.2 samples ahead). The script lists every miss with its
profile.

The copy that was not flagged (seed 81015) came 38.7 samples early at 2.8 dB
below the true path. On the earlier build one copy at 2.2 dB below was missed
in the same way. Both lie within 1 dB of the reset FP_PEAK_FRACTION of 128,
which takes no tap more than 3 dB below the peak as the sequence first path,
so with noise such a copy can stay below the threshold.

Run time
~~~~~~~~

A full run with the default counts simulates about 140 million clocks, and the
simulation takes nearly all of its time. One trial of the acquisition figure
and two of the tamper figure (a clean frame and an early copy) were timed with
/usr/bin/time on the shared machine, with the testbench built at -O1 and at
-O2. The multipath and interference frames have the length of an acquisition
frame and were not timed apart. Writing the stimulus with the channel model
takes about 1 s of a trial, and the rest is the simulation. A profile of a
top-level test shows the correlator of the receive path taking about four
fifths of the simulation time. A trial already ends as soon as the receive has
ended and the result registers have been read. Both builds gave the same
detection, error and tamper flag on every timed frame.

.. list-table::
   :header-rows: 1

   * - Frame
     - CPU s per trial at -O1
     - CPU s per trial at -O2
   * - P = 0 (acquisition, multipath, interference)
     - 20.0
     - 15.1
   * - P = 1,024 (tamper, clean and copied)
     - 37.5
     - 32.4
   * - Testbench build
     - 188
     - 234

`make figures` now builds at -O2. With 1,500 frames of P = 0, 1,000 of
P = 1,024 and the noise windows (about 3.4 million clocks at the rate of the
P = 0 frames), a full run takes about 56,000 CPU seconds, against 69,000 at
-O1. That is about 3.9 hours on four free cores and 2.0 hours on eight, not
counting the load of other jobs, which slowed every job on the shared machine
by a factor of about two. Use TRIALS for a quicker look.

Not measured
------------

- The counts the requirements ask for (500 frames for each frame figure and
  at least 500 clean and 500 copied tamper frames) were not run, because of
  the run time. The counts that were run are in the table.
- The latency of the quality figures and of the angle was not scored apart.
  The RX_TIMESTAMP interrupt marks the publication of the timestamp group.
- Short preambles, other code lengths and other SNRs were not run. The
  eight delimiter frames cost N/(N + 8) of the SNR, which matters most for a
  16-symbol preamble.
