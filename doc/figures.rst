Menorca-UWB measured figures
============================

The figures testbench runs mnr_top on frames from the channel model and scores
each reception against the channel model's truth. It measures the four
figures of the requirements: acquisition and false acquisitions, timestamp
accuracy on a single path and under multipath, acquisition beside a
continuous-wave interferer, and the tamper flags on frames with an early copy
of the ranging sequence. The latency of the timestamp is measured on the same
frames. A lock figure of the project's own counts the losses of lock after
the delimiter on clean frames with short preambles, and every frame figure
counts its frames that ended with LOCK_LOST. The receiver runs as the product does, with the AGC enabled, so the
channel model gives an input level ahead of the radio and the testbench
applies the gain that the design requests on its RF control port.

Running the measurement
-----------------------

You run every figure from the repository root with

.. code-block:: sh

   make figures

This builds the testbench through scripts/sim.sh at -O2 (SIM_OPT overrides
it) and runs 500 frames for each frame figure and at least 10,000 whole symbol
windows of noise on four jobs. The script first prints the commit it runs on
(git rev-parse HEAD), with the number of changed files when the tree is not
clean. It prints one line per frame as it finishes. When a figure is done, it
prints the figure's target, its measured value and pass or fail, then its
misses as a list. It closes with a table of every figure and the commit again.
The line of a frame ends with the seconds spent writing its stimulus and
simulating it. A miss is listed with its draws, its result, the stream clock
of the receive start and the stream clocks in which the RF port accepted each
gain. With these you can write the ADC samples of the miss for a top-level
test (dv/py/mnr_channel.py with --gain-steps at each of those clocks plus one
and --skip-clocks at the receive start plus two), as dv/tests/prepare_top.sh
does for acc_figure_1195. Every trial is also written to trials.tsv in the
build folder.

For a quick check you can pick figures and fewer frames:

.. code-block:: sh

   make figures FIGURES="acquisition tamper" TRIALS=20 NOISE_SYMBOLS=1000

The figure names are acquisition (which also gives the timestamp accuracy),
noise, multipath, interference, tamper and lock. NOISE_SYMBOLS is the number of
whole symbol windows that the noise figure must count (10,000 by default).
The script dv/figures/run_figures.py takes the same choices as --figure,
--trials and --noise-symbols, and also --seed (first trial seed, 1,000 by default),
--snr-db, --jobs, --keep (keep the stimulus files) and --binary (use a
testbench that is already built).

A frame without a sequence takes about 39,000 clocks and one with P = 1,024
about 82,000. The run time is given with the results below.

Every draw comes from a NumPy generator seeded with the trial seed, and each
figure has its own seed range, so a run with the same arguments repeats every
number. The noise stimulus of each job holds its share of NOISE_SYMBOLS plus
100 windows, which cover the start of the receive, the reads at both ends of
a search and the delimiter wait of one false acquisition.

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

Every frame has L = 127 with the channel model's maximal-length code and
LENGTH = 0. Every figure but the lock figure has N = 64 preamble symbols. The draws common to every frame are these:

- an offset uniform within +/-40 ppm, applied to the carrier (8 GHz) and to
  the sample clock,
- a launch uniform between samples 600 and 1,600 of the stimulus,
- a carrier phase uniform over one turn,
- an input level uniform within +/-15 dB of a mean power of 2,048 (I^2 + Q^2)
  at gain index 32. The reset AGC band is 1,024 to 4,096, so the AGC must
  step by up to 15 dB in the first preamble symbols.

The acquisition and lock frames also draw an arrival angle uniform within +/-60
degrees, after every other draw, so a seed keeps the offset, launch, phase and
level it had before the angle was added. The antennas are half a wavelength
apart at 8 GHz, so antenna B receives the frame later by sin(angle)/16 ns and
its carrier phase lags that of antenna A by sin(angle)/2 turn. The other
figures keep the angle at 0.

Noise is complex white Gaussian noise at the stated SNR per sample, relative to
the mean preamble power.

.. list-table::
   :header-rows: 1

   * - Figure
     - Frames
     - Channel
   * - Acquisition, timestamp and angle
     - P = 0
     - One path, -15 dB per sample, arrival angle within +/-60 degrees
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
   * - Tamper, clean one path
     - P = 1,024, a random key, nonce and counter for each frame
     - One path, -15 dB per sample
   * - Tamper, clean multipath
     - As the clean one-path frames
     - The multipath profiles below, -15 dB per sample
   * - Tamper, early copy
     - As the clean one-path frames
     - Each sequence pulse is sent again, 4 to 48 samples earlier and 3 dB
       weaker to 6 dB stronger than the true path (both uniform, so the copy
       lies at any sub-sample position). The preamble, delimiter and header
       are untouched
   * - Lock
     - N = 24 and P = 0, N = 24 and P = 128, N = 16 and P = 0, N = 16 and
       P = 128, taken in turn, with a random key, nonce and counter for each
       frame with a sequence
     - One path, -15 dB per sample, arrival angle within +/-60 degrees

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
     - 127, the channel model's code, 64 (24 or 16 in the lock figure)
     - The frames
   * - OP_CTRL
     - DC_ENABLE, CFAR_ENABLE and AGC_ENABLE
     - The product runs with the AGC, and a CFAR detector holds its
       false-alarm rate at any level
   * - ACQ_CONFIG, ACQ_THRESHOLD
     - ACQ_BLOCK 8, ACQ_SHIFT 4, 0x400, and ACQ_BLOCK 4 for N = 16
     - Reset values. A 16-symbol preamble at ACQ_BLOCK 8 is sure to be
       received only when it reaches the ADC at least one whole frame after
       the receive enable (specification, Acquisition, E + N >= S + 9),
       which the launch of 600 to 1,600 samples does not give, so the
       specification's advice to lower ACQ_BLOCK is followed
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
     - The frame's key, nonce and counter, and 1,024 (tamper) or 128 (lock)
     - The sequence of the frame, written only for frames with P above 0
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
   * - Angle
     - RX_ANGLE plus ANGLE_OFFSET (0, its reset value), read as a phase in
       2^-16 turn, less the channel model's phase of antenna A against
       antenna B, wrapped to within half a turn, on every frame with
       RX_STATUS.VALID. The RMS and the worst error are printed in degrees
       of phase. The requirements give no target, so the figure has no
       verdict.
   * - False acquisitions
     - Moves from the preamble search to the delimiter wait on noise alone,
       divided by the whole symbol windows (1,016 samples) of the preamble
       search. A search is timed from the first to the last STATUS read that
       shows it, and only reads before the end of the stimulus count. Each
       search gives 3 x clocks / 1,016 windows rounded down, so every counted
       window lies wholly inside a search. The figure needs at least 10,000
       windows.
   * - Interference
     - As acquisition.
   * - Tamper
     - The share of frames with an early copy that end with RX_STATUS.TAMPER
       set. The false flags are counted apart on the clean one-path frames
       and on the clean multipath frames, each against the 1 % target.
   * - Lock
     - The frames that decoded the header (RX_STATUS.VALID and HEADER_OK),
       the frames that ended with LOCK_LOST and the frames that counted
       HEADER_ERROR, in all and for each pair of N and P. Every frame whose
       header was not received is listed, and so is every frame with
       LOCK_LOST.
   * - Loss of lock, every frame figure
     - A frame ended with LOCK_LOST when RX_STATUS.LOCK_LOST is set or the
       LOCK_LOST counter is above zero at the end of the receive. Each frame
       figure gives the count in a row of its own and lists those frames.
       The noise figure sums the counter over its parts. The requirements
       give no target, so the rows are reported only. The project's target
       is zero on clean frames, which are all but the frames with an early
       copy.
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

Each run below names the commit it ran on. Commit 29908e8 holds the RTL of
this tree, in which the refusal of the acquired grid ends at a decision that
finds the grid empty. Every figure was run on it at its full count, on three
jobs beside layouts and a CI run: acquisition and noise in 625 s, multipath
and interference in 844 s, and tamper and lock in 3,702 s. Each count, RMS
and worst error and angle figure equals that of the run on ded62ab (the
acquisition, multipath, interference and noise figures) or cb3789a (the
tamper and lock figures), by figure and by lock pair. Frames were not
compared one by one. Commit ded62ab holds the notch search by the spectrum
of 64-point FFT blocks and the return to acquisition after a header error
inside the window, and cb3789a the same RTL.

Commit 097999d holds the RTL before the notch search and the return of
ded62ab, with the joint angle of acquisition over up to four taps, the
sequence loop and the loss of lock after the delimiter, and the UNVERIFIED
marking of late gain steps. The acquisition
figure was run again on it and gave the same result on every frame as on
02abfb7. The multipath figure was run again and gave 484 of 500 as on
b657944, with a different error on 29 frames. The joint angle of
acquisition is the change that acts on near-equal path pairs, but the frames
were not traced one by one. The interference figure was run on commit
645cd30, which has the same RTL as 097999d. The tamper and noise
figures were run again on commit 40eff1d, which has the same RTL as 097999d. Commit 01d0c81 changes the RTL again. The
loss of lock reads data records by the wraps of their carrier error, the
four vectoring CORDICs became one shared module with the same results and
latencies, and the record of a round message carries LOCK_LOST. Of the
figures, only the lock figure ran on it.
Commit 044f5c0 holds the RTL before them. Commit b657944 differs from it only by a pipelined CORDIC
that nothing placed and by the keystream owner checker, which then did not
restart its count on an abort. Runs on b657944 printed two changed files,
which were their own build folders. The multipath, interference and noise
figures were run on b657944 and on the RTL of commit 65fbdb8 (the noise run
there with the harness of commit a107cd1, which draws the arrival angle and
counts whole noise windows). The acquisition figure was run on 500 frames on
the RTL of 65fbdb8 with harness a107cd1 and on commit 02abfb7, which holds the
frame shift of acquisition, the RAKE weights scaled from the estimate and the
shared arithmetic of the first-path, tracking and delimiter units. Both runs
gave the same detection, error and angle on every frame, because the area
rework is bit-exact and no block word of these frames reaches the frame
shift.

The lock figure and the LOCK_LOST rows of every figure were run at commit
ab377c8, whose RTL and top-level testbench are those of 097999d. The other
figures were checked there on 10 frames each (make figures
FIGURES="acquisition noise multipath interference tamper" TRIALS=10
NOISE_SYMBOLS=1000 JOBS=2). All 60 frames of that check acquired, decoded
their header and ended without LOCK_LOST. The acquisition frames were stamped
within 1.5 cm and the multipath frames within 10 cm, the ten early copies
were flagged and no clean frame was, and the noise parts made no false
acquisition in 1,198 windows, which are too few for the noise figure. One
interference frame (seed 41002, three gain steps) counted PAYLOAD_ERROR on
its empty payload, which no figure scores. Only the LOCK_LOST counts of the
check are listed below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Command
     - Measured
     - Verdict
   * - Acquisition within 32 symbols
     - At least 99 % of 500 trials
     - make figures FIGURES=acquisition TRIALS=500 (29908e8, ded62ab,
       097999d, 02abfb7, and the RTL of 65fbdb8 with harness a107cd1)
     - 500 of 500 (95 % interval 99.3 % to 100 %), loads 11.7 to 25.0
       symbol periods after the first preamble sample
     - Met
   * - Timestamp RMS error
     - At most 3 cm
     - The same run
     - 1.86 cm over 500 frames, mean -0.18 cm, worst -20.4 cm (seed 1343).
       Nine frames lie more than 3 cm off, every one early. Every frame had
       a good header
     - Met
   * - Angle of arrival, RX_ANGLE against the channel's phase difference
     - None
     - The same run, arrival angles uniform within +/-60 degrees
     - RMS 2.29 degrees of phase, worst +6.93 degrees (seed 1117)
     - Reported only
   * - Multipath errors within 10 cm
     - At least 90 % of 500
     - make figures FIGURES=multipath TRIALS=500 (29908e8, ded62ab,
       097999d, b657944, and 65fbdb8)
     - 484 of 500 on each, 16 misses, all late but one (-14.2 cm), the worst
       +204.5 cm (seed 21145)
     - Met
   * - Acquisition at -12 dB with a tone 25 dB above the signal
     - At least 99 % of 500
     - make figures FIGURES=interference TRIALS=500 (29908e8, ded62ab,
       645cd30, b657944, and 65fbdb8)
     - 500 of 500 on each, and a notch reported FOUND in all 500. On
       29908e8 and ded62ab no frame ended with LOCK_LOST
     - Met
   * - False acquisitions on noise alone
     - At most 1 in 10,000 symbol windows
     - make figures FIGURES=noise NOISE_SYMBOLS=10000 on 29908e8, ded62ab,
       40eff1d (the RTL of 097999d), b657944, and the RTL of 65fbdb8 with
       harness a107cd1
     - 0 in 10,299 whole windows on 29908e8 and ded62ab, 0 in 10,198 on 40eff1d and on
       b657944 (0 in 10,299 on the earliest RTL), 95 % upper bound 2.9 in
       10,000
     - Met as counted, but about 10,000 windows cannot show the rate at 95 %
   * - Timestamp latency after the guard, P = 0
     - At most 6,656 clocks
     - The acquisition and multipath runs
     - 5,714 to 5,726 clocks
     - Met
   * - Early copies flagged, false flags on clean one-path and multipath
       frames
     - At least 99 % of at least 500, at most 1 % of at least 500 of each
     - make figures FIGURES=tamper TRIALS=500 JOBS=2 (29908e8 with JOBS=3,
       cb3789a, 40eff1d with the RTL of 097999d, and 044f5c0 before the
       joint angle of acquisition)
     - On 29908e8 and on cb3789a 500 of 500 copies flagged, 0 of 500 clean one-path and 0
       of 500 clean multipath frames flagged, no frame with LOCK_LOST,
       latency 317 to 328 clocks over 1,499 frames. With the lock figure
       the run took 85.6 minutes on two jobs. On 40eff1d the same counts, and one clean multipath frame (seed
       71101) ended without a result. On 044f5c0: 500, 0 and 3 of 500,
       latency 317 to 1,334 clocks
     - Met
   * - Frames that ended with LOCK_LOST, clean frames of the acquisition,
       multipath, interference and tamper figures
     - None in the requirements. The project's target is zero
     - make figures FIGURES="acquisition noise multipath interference
       tamper" TRIALS=10 NOISE_SYMBOLS=1000 JOBS=2 (ab377c8)
     - 0 of 10 in each, 0 of 10 early-copy frames, and no count in the
       noise parts
     - Reported only, not run at 500 frames
   * - Lock figure, clean frames with N = 24 or 16 and P = 0 or 128
     - None in the requirements. The project's target is zero frames with
       LOCK_LOST
     - make figures FIGURES=lock TRIALS=500 JOBS=2 (29908e8 with JOBS=3,
       e412d07 and cb3789a, and 01d0c81 with the wrap rule of the data
       records)
     - On 29908e8 the counts below, by pair as well. On e412d07 and
       cb3789a, with the same result on every frame: 468 of
       500 headers decoded, 5 frames with LOCK_LOST, 32 with HEADER_ERROR,
       every failed frame without a timestamp at its end, and four frames at
       N = 16 with a good header and RX_TS 13.5 to 134.8 m off. By pair:
       N = 24, P = 0: 120 of 125 headers, 1 loss; N = 24, P = 128: 121, 2;
       N = 16, P = 0: 116, 1; N = 16, P = 128: 111, 1. The same counts on
       01d0c81, where every loss fell on a frame whose acquisition loaded
       late and whose timestamp was 1.5 to 19.8 km late
     - Reported only, the project's target not met
   * - The same figure before the wrap rule
     - The same
     - make figures FIGURES=lock TRIALS=500 JOBS=2 (ab377c8), and
       TRIALS=100 with the same result on its 100 frames
     - 459 of 500 headers decoded, 23 frames with LOCK_LOST, 41 with
       HEADER_ERROR. 14 of the losses fell on frames acquired in time, 12 of
       them at N = 16 and P = 128
     - Reported only

The AGC made 0 to 3 gain steps in each frame.

The worst acquisition frame (seed 1195, +36.2 ppm) was stamped 56.2 cm
early. Its ADC samples, with the two gain steps its AGC took, are kept as the
top-level case acc_figure_1195 of acc_file. There the design equals the model,
the first path is tap 62 at -3/64, about two samples ahead of the true path,
and RX_TS lies 56.7 cm early. The same frame at the gain where the AGC settled,
played without the steps, is stamped 0.35 cm early in acc_file and 0.1 cm
late in the figures testbench without AGC. The miss therefore comes with the
gain steps, which delay the detection by five symbol periods and leave 53
frames in the estimate instead of 58. The two-path fit took noise two
samples ahead of the pulse as a second path, which the rule One path or two
allows in about 1 of 1,000 single-path frames at this SNR. H holds one gain,
and the steps only change its noise and its position on the grid. The other misses of that run lie 3.2 to 17.5 cm early,
where noise lifts a tap ahead of the first path over the leading-edge
threshold. Since the arrival angle is drawn, seed 1195 arrives at -41.9
degrees, and one trial of it was stamped 1.8 cm early.

The 16 multipath misses of the 500-frame run have a first path 0 to 6 dB
below the strongest and 0.55 to 3.2 samples ahead of it, and 15 of them are
late. The worst (seed 21145, +204.5 cm) has a first path 0.02 dB below a
path 0.6 samples later and further paths 6.7 to 18.4 samples later. The script
lists every miss with its profile.

The three clean multipath frames that were flagged (seeds 71131, 71151 and
71383) have a first path within 0.6 dB of the strongest, 1.8 to 3.2 samples
ahead of it. Each counted a delimiter timeout and a header error in its
window, and one was stamped 915 m off. In both acquisitions of each frame the
arming and the confirming peaks fell on the two paths of the near-equal pair,
2 to 4 taps apart, so the load took the carrier angle of two frame products,
5.5 to 6.3 ppm off. The loops lost lock, and after the second acquisition the
header failed and WEAK was set. Acquisition now joins the armed tap with a
confirming peak up to four taps away (specification, Acquisition). The three
frames are the top-level lines acc_file +seed=115 to 117 and now end with
RX_STATUS 0x4f and no counter, within 5 cm. The tamper figure run again on
the RTL of 097999d (commit 40eff1d) flagged none of its 500 clean multipath
frames, the three seeds above among them. In that run the clean multipath
frame of seed 71101 (-25.2 ppm, five gain steps, detected 16.6 symbol periods
after the first preamble sample) ended with RX_STATUS 0 and no timestamp, so
it was neither flagged nor scored. The harness of that commit records no
counters, and the frame was not traced. Its latency is missing from the
latency row, which covers the other 1,499 frames.

The EARLY_TAPS setting was chosen on shorter runs that used options of the
harness of commit d738c45 that fix the copy distance and power (--copy-advance, --copy-db) and write
TAMPER_CONFIG (--tamper-config). Those options were not carried into the
current harness, which draws the copies from 4 to 48 samples and -3 to +6 dB.
With EARLY_TAPS at 3, copies exactly 4 samples ahead and 3 dB below the true
path were flagged in only 40 of 60 frames, because the copy's edge at the
early level moves one tap later at some sub-sample positions. With 2, a copy
is flagged from 3.25 samples ahead at every sub-sample position in a
noiseless sweep, at 3.0 samples at some positions only, and not at 2.0
samples, as the specification states under Consistency check.

Loss of lock on short preambles
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lock figure was run on 100 frames and then on 500 frames at commit
ab377c8 (make figures FIGURES=lock TRIALS=100 JOBS=2, then TRIALS=500). The
first 100 frames of the longer run gave the same result on every frame as the
shorter run, whose counts are 96 headers decoded, 3 frames with LOCK_LOST and
4 with HEADER_ERROR. Each pair of N and P had 125 frames in the longer run,
and a 16-symbol preamble ran at ACQ_BLOCK 4. A frame counts as acquired in
time below when its RX_TS lies within 1 m of the truth. The 476 frames that
did lay within 11.7 cm.

.. list-table::
   :header-rows: 1

   * - N
     - P
     - Headers decoded
     - LOCK_LOST
     - HEADER_ERROR
     - LOCK_LOST on frames acquired in time
   * - 24
     - 0
     - 120 of 125
     - 3
     - 5
     - 0 of 120
   * - 24
     - 128
     - 120 of 125
     - 3
     - 5
     - 1 of 121
   * - 16
     - 0
     - 115 of 125
     - 4
     - 10
     - 1 of 114
   * - 16
     - 128
     - 104 of 125
     - 13
     - 21
     - 12 of 121

The losses of lock on frames that were acquired in time cluster at N = 16
with P = 128: seeds 91031, 91135, 91171, 91211, 91215, 91291, 91351, 91379,
91415, 91419, 91435 and 91499, at offsets from -33.6 to +39.4 ppm. Each
checked its sequence and was stamped within 4.1 cm, and the loss then ended
the header (RX_STATUS 0xc9). The other two are seed 91113 (N = 24, P = 128,
-26.8 ppm) and seed 91462 (N = 16, P = 0, -24.0 ppm). Seven more frames at
N = 16 and P = 128 were acquired in time and failed the header CRC without a
loss (RX_STATUS 0x49, seeds 91155, 91195, 91223, 91251, 91331, 91367 and
91407). So 19 of the 121 frames of that pair that were acquired in time lost
their header, against 1 of 114 at N = 16 and P = 0. Whether the 14 frames
with a loss would have decoded their header without it was not tested. The
seven CRC failures at the same N and P suggest that some of them slipped in
earnest.

Twenty frames loaded acquisition late in the preamble, after one to four gain
steps of the AGC (21.9 to 25.3 symbol periods after the first preamble sample
at N = 24, 13.4 to 16.6 at N = 16), near or past the rule E + N >= S + 9 of
the specification (Acquisition). Each published a timestamp group with VALID
set and RX_TS 1.5 to 19.8 km late, so a delimiter was confirmed well after
the true one, and each ended with HEADER_ERROR, nine of them after a loss of
lock. Every frame acquired in time had loaded acquisition within 20.5 symbol
periods at N = 24 and within 12.7 at N = 16.

Four frames at N = 16 decoded their header with RX_TS off by more than 1 m.
Seeds 91214 and 91490 (P = 0) were stamped 97.8 m and 13.5 m early. Seeds
91255 and 91423 (P = 128) were stamped 128.7 m and 134.8 m late and flagged
TAMPER on a clean frame. All four loaded acquisition 12.65 to 13.71 symbol
periods after the first preamble sample, after one to three gain steps.

The figure was run again at commit 01d0c81, which flags a data record on a
wrap of its carrier error instead of on its size (specification, Loss of
lock), with the same seeds (make figures FIGURES=lock TRIALS=500 JOBS=2). No
frame acquired in time lost the lock. The five losses (seeds 91096, 91105,
91247, 91290 and 91365) fell on frames whose acquisition loaded late and
whose RX_TS was 1.5 to 5.3 km late. 468 headers were decoded, and the 32
frames without one were 20 late acquisitions and 12 frames at N = 16 and
P = 128 that were acquired in time and failed the header CRC without a loss
(RX_STATUS 0x49, seeds 91031, 91155, 91195, 91223, 91251, 91291, 91331,
91351, 91367, 91407, 91415 and 91419). The four frames stamped more than 1 m
off with a good header are the same four as before.

The latency of the late frames, timed from the true end of the guard or
sequence, reached 22,647 clocks. Because those frames are stamped against a
later delimiter, the lock figure is kept out of the latency figure and prints
its own latency row. The frames acquired in time published within 5,715
clocks.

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
by a factor of about two. The tamper figure has since grown to 1,500 frames of
P = 1,024 (the clean multipath frames were added), which adds about 16,000 CPU
seconds at the rate above. A lock frame takes about 0.3 s of stimulus and
3.3 s of simulation, and the 500-frame lock run took 922 s on two jobs. Use
TRIALS for a quicker look.

Not measured
------------

- The latency of the quality figures and of the angle was not scored apart.
  The RX_TIMESTAMP interrupt marks the publication of the timestamp group.
- Short preambles were run only in the lock figure, which scores the header
  and the loss of lock and not the acquisition or timestamp targets. Other
  code lengths and other SNRs were not run. The eight delimiter frames cost
  N/(N + 8) of the SNR, which matters most for a 16-symbol preamble.
- The LOCK_LOST rows of the figures other than the lock figure were run on
  10 frames each, not at their count of 500.
