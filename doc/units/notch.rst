Adaptive notch filter
=====================

The notch removes one narrowband interferer from the three lanes of one antenna
without stalling. It mixes its input down to DC with its own NCO, so that a
tone at the NCO frequency becomes a constant, and estimates that constant with
a first-order low-pass on the sum of the three mixed lanes. The estimate is
mixed back up with the same phasors and subtracted from every lane. The
low-pass coefficient is a power of two and updates once per clock, so no
multiplier sits inside a recursion. The conditioning unit holds two notches in
cascade per antenna, after requantization, together with one search engine
that finds tones for both.

The search engine takes a block of 64 samples every 67 records from the input
of the second notch. It transforms each block with a 64-point FFT, adds the bin
powers into leaky sums that lose 1/8 per block, and after every block from the
fifth on compares the largest pair of adjacent bins with the total power. A
tone puts 0.81 to 1.0 of its power into one pair, while a pulse train spreads
its power over the band, so the rule tells a tone from a clean frame even when
two tones share the input. The engine serves the first notch while that one
searches. Once the first notch has tracked for 256 clocks, the engine serves
the second, which then sees the input with the first tone removed.

When the engine finds a tone, the notch that it served tunes. Its NCO jumps to
the bin frequency, and for 32 records the notch sums its own mixed lanes in
groups of 8 records. The angle of the lag product of successive group sums
gives the offset from the bin, which the notch adds before it starts to track.
While it tracks, the phase advance of the estimate steers the NCO, so the notch
follows a drifting tone. Every 256 valid records it compares the power of its
estimate with the power of its input and loses the tone when the estimate holds
less than NOTCH_LOSE / 256 of it. While a notch searches or tunes, its estimate
is zero and the samples pass through unchanged, bit for bit.

The exact arithmetic, the find, tune and lose rules and the behavior under
freeze are given in the Notches section of the Menorca-UWB specification.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - mnr_rx_notch_pair
     - Both notches, the search engine, the enable delay of the second notch,
       the count of the clocks for which the first notch has tracked, and the
       choice of the notch that the engine serves
   * - mnr_rx_notch
     - One notch: phase accumulator, phasor lookup, mixing, lane sum, the
       estimate low-pass, mantissa, remodulation, subtraction and the output
       register
   * - mnr_rx_notch_adapt
     - State, tuning sums and lag, the angle through the shared CORDIC
       (mnr_cordic), phase detector and frequency steps, the tracking window
       and lose test, settling count and restart request
   * - mnr_rx_notch_search
     - Block capture, runs and their schedule, leaky bin sums, the pair
       search and the decision, with the capture buffer and the bin sums in
       five register-file RAMs (mnr_ram_1r1w, 32 words of 46 bits)
   * - mnr_rx_notch_fft, mnr_rx_notch_fft_stage
     - Single-path delay-feedback FFT, one butterfly and one rotation per stage
       and clock, fed one sample per clock. The delay lines of stages 0 and 1
       are register-file RAMs, and stages 3 to 5 rotate by eighth turns with
       constant products
   * - mnr_rx_notch_pkg
     - Widths, the state type, the configuration struct mnr_notch_cfg_t, the
       phasor lookup and the timing constants
   * - mnr_rx_notch_table_pkg
     - Quarter-turn cosine and sine table, written by
       scripts/gen_phasor_table.py (notch)

The table holds the first 128 of the 512 phasors, and the lookup folds the
other three quarter turns onto it with exchanges and negations, which give the
same values as the full table. The FFT stages take their twiddles from the same
table (index t 2^(s+3) in stage s).

The FFT advances only in the clocks in which the engine feeds it, so the three
clocks between blocks leave it unchanged. A block is fed one word per clock
from the clock after its first record, while the rest of it is still being
captured, and its outputs leave while the next two blocks are fed. The bins
leave in bit-reversed order, so the even bins of a block are final before the
odd ones. The engine updates each bin sum in place, and every odd bin reads its
two even neighbours and closes the pairs on both sides, which finds the largest
pair without a scan. The even sums are written to two RAMs, so that an odd bin
reads both neighbours in one clock, and the odd sums to a third. Each RAM read
is issued in the clock in which the transform output is taken, one clock ahead
of its use. The capture buffer keeps lanes 0 and 1 of a record in one RAM and
lane 2 in another, and lane 0 of the first record of a block is also held in
flops, because its RAM read is issued in the clock in which it is written. The
decision comes once per block, so the engine shares one butterfly per stage and
a shift-and-add for the threshold instead of holding a multiplier per term.

Ports
-----

The conditioning unit instantiates mnr_rx_notch_pair.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - clk, rst_n
     - in
     - Clock and active-low asynchronous reset
   * - cfg
     - in
     - Two mnr_notch_cfg_t, one per notch, see Configuration
   * - cond_pair_enable_p0
     - in
     - Receive enable level of the samples of this clock
   * - cond_pair_freeze
     - in
     - Freeze level, which each notch takes with the record that enters it
   * - cond_pair_valid_p0
     - in
     - Valid bit per lane. A record counts as valid when all three are set.
   * - cond_pair_sample_p0
     - in
     - Three samples, mnr_notch_iq_t with 8-bit I and Q (-127 to +127)
   * - pair_cond_valid_p14, pair_cond_sample_p14
     - out
     - The valid bits and the samples after both notches, 14 clocks after the
       input
   * - pair_cond_restart_q
     - out
     - OR of the one-clock restart requests of both notches
   * - pair_host_found_q
     - out
     - One bit per notch, set while it tracks
   * - pair_host_frequency_q
     - out
     - Upper 16 bits of each frequency word, in 2^-16 turn per sample

Each notch (mnr_rx_notch) has the ports below.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - cond_notch_enable_p0, cond_notch_freeze_p0
     - in
     - Enable and freeze levels of the record that enters in this clock
   * - cond_notch_valid_p0, cond_notch_sample_p0
     - in
     - Valid bits and samples of that record
   * - search_notch_find_q, search_notch_bin_q
     - in
     - A tone in bin search_notch_bin_q, reported in the decision clock. The
       notch tunes from the next record.
   * - notch_cond_valid_p7, notch_cond_sample_p7
     - out
     - The valid bits and the notched samples, 7 clocks after the input
   * - notch_search_open_p7
     - out
     - The record of notch_cond_sample_p7 was taken while the notch searched
   * - notch_search_open_q
     - out
     - The notch is enabled and searches in this clock
   * - notch_cond_restart_q
     - out
     - One-clock restart request at the end of the settling after a find under
       freeze
   * - notch_host_found_q, notch_host_frequency_q
     - out
     - The notch tracks, and the upper 16 bits of its frequency word

The AGC passes the restart requests of both antennas to the receive control
through the same delay line as its gain steps (FRONT_LATENCY_CLOCKS).

Configuration
-------------

The conditioning unit fills mnr_notch_cfg_t from NOTCH_CONFIG and NOTCH_LEVEL.

.. list-table::
   :header-rows: 1

   * - Field
     - Register field
     - Range
     - Reset
     - Meaning
   * - enable
     - NOTCH_ENABLE, one bit per notch
     - 0, 1
     - 1
     - With 0 the notch is bypassed and held in restart
   * - mu_shift
     - NOTCH_MU
     - 2 to 12
     - 6
     - Low-pass shift mu. The notch is 3 2^-mu radians per clock wide on each
       side of the tone.
   * - freq_shift
     - NOTCH_FREQ
     - 0 to 15
     - 8
     - Right shift of the frequency step
   * - find_level
     - NOTCH_FIND
     - 0 to 255
     - 80
     - Share of the power sum, in 1/256, that the largest bin pair must
       reach to find a tone
   * - lose_level
     - NOTCH_LOSE
     - 0 to 255
     - 32
     - Share of the input power, in 1/256, below which the power of the
       estimate loses its tone

The configuration must not change while the enable is high or while samples
are still in the notch, and the checker enforces this rule and the range of
NOTCH_MU. Keep NOTCH_FREQ at 2 mu - 4 when you change NOTCH_MU, so that the
frequency loop stays near critical damping, and keep NOTCH_LOSE below
NOTCH_FIND, because a tone found at the find level holds at least that share
of the power.

Timing
------

Records of the second notch and of the search engine are numbered as in the
specification. A run starts at record w and takes block b from record w + 67b.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Input to output of one notch (NOTCH_LATENCY)
     - 7 clocks, also when bypassed
   * - Record to the phasor that it uses
     - The NCO of the clock in which the record enters
   * - Step of record k in use
     - From record k + 10
   * - Decision on block b (from block 4 on)
     - The clock in which record d = w + 67b + 160 enters the second notch
   * - First tuning record j
     - d + 8 for the first notch, d + 1 for the second
   * - Tuning groups
     - Records j to j + 31, four groups of 8
   * - Tracking from
     - Record j + 72
   * - Lose decided on the window closing at record k
     - From record k + 15
   * - Settling after a find under freeze (NOTCH_SETTLE_RECORDS)
     - Records j + 72 to j + 1095
   * - Restart request after a find under freeze
     - In the clock of record j + 1096
   * - First notch tracking a tone present from the enable
     - Record 508

The last output of block b leaves the transform at offset 10 of block b + 2,
its bin sum is written at offset 12, the pair search closes at offset 13, the
threshold is formed at offsets 14 to 21 and the tone register is set at offset
22, four clocks before the decision clock at offset 26. A strong tone that
starts during a run is found at the decision of the first block that holds it,
and it is tracked up to about 310 records after it starts. In the tuning notch
the lag of the last group is complete 9 clocks after record j + 31, the CORDIC
(receive control guide, Shared CORDIC) returns the angle 20 clocks later, and
the scaled frequency is ready 32 clocks after record j + 31, 8 clocks before
the load.

Find under freeze
-----------------

A tone that starts after the detection is found under freeze. The tuning puts
the NCO close to the tone, but the notch still steers through the freeze for
NOTCH_SETTLE_RECORDS (1,024) records and then asks for a restart, if the freeze
is still high. The receive control treats the request as a gain step, so the
estimator restarts with a writing frame and the delimiter count restarts, and
the estimate holds only frames taken with the settled notch. The count is
fixed, so keep it in mind when you raise NOTCH_MU, because the frequency loop
slows with every step.

A tone found late in the preamble settles past the delimiter. The receive
controller therefore marks the frame unverified when a request reaches it while
a delimiter candidate is pending, unless a writing frame of the estimator
follows the request before the confirmation, or within 1,024 clocks after the
confirmation, where the settle that ends in the request was running at the
confirmation (the specification's Notches section gives the rule). A tone that
starts in the sequence settles after the confirmation, H is clean, and its
request marks nothing. The mark reaches RX_STATUS.UNVERIFIED with the
timestamp group, so the sequence check is not made and the UNVERIFIED counter
counts the frame.

Restart and reset
-----------------

A clock with the enable low restarts the notches and the engine: the state
returns to search, the NCO, the estimate, the tuning sums, the run and the
tracking window clear, and an angle, a step or a decision still in flight is
dropped. The engine takes the enable NOTCH_LATENCY clocks after the first
notch, so for that long after a low clock it still decides on records of the
previous reception. The first notch therefore drops a find when its own enable
was low in the decision clock or in any of the 6 clocks before it. The second
notch takes the enable together with the engine and needs no such rule. A
single low clock is enough, and you can raise the enable in the first clock
after rst_n. The FFT delay lines have no reset. A run restarts the stage
counters at its first record, and the engine takes no output of a block fed
before that.

Verification
------------

The testbench dv/unit/notch_cw drives mnr_rx_notch_pair with the reset levels
and checks it against a clock-level model of the specification's rules, bit
for bit, in every clock: the samples and valid bits after each notch, FOUND,
FREQUENCY and the restart requests. A floating-point replay runs each tone and
the wideband remainder through the same phasors, states and low-pass, which
gives the tone depth and the loss of the wideband signal. The signal is complex
white Gaussian noise, and a tone at L dB above the noise has an amplitude of
60 in the level cases. Bound checkers (mnr_rx_notch_chk,
mnr_rx_notch_adapt_chk, mnr_rx_notch_search_chk, mnr_rx_notch_fft_stage_chk,
mnr_rx_notch_pair_chk) run with assertions on.

.. list-table::
   :header-rows: 1

   * - Case
     - Target
     - Result (seeds 1 to 4)
   * - Full-scale DC (127 on I and Q of every lane) as the first input after
       power-up, while the power sum register still holds its random initial
       value
     - Found within 1,200 clocks, 30 dB, bin sums and window power inside
       their bound
     - Found after 508 clocks at frequency 0, nothing left in the replay
   * - One tone at 0.3, 1.5, -2.5 and 3.0 rad/sample, 25, 30 and 35 dB above
       the noise
     - 30 dB depth, found within 1,200 clocks
     - Depth 42.4 to 42.7 dB, found after 508 clocks
   * - Tone alone (amplitude 60), depth of the fixed-point output
     - 30 dB
     - 37.9 to 38.1 dB
   * - Wideband loss while tracking, correlation of the notched noise with
       the noise
     - Below 0.2 dB
     - 0.133 to 0.145 dB
   * - Tone drifting from 0.5 to 0.52 rad/sample in 20,000 clocks
     - 30 dB
     - 40.8 to 41.1 dB
   * - Tone switched on at clock 6,000
     - 30 dB, found within 1,200 clocks
     - Found at clock 6,270, 42.6 to 42.7 dB
   * - Tones at 0.8 and -1.7 rad/sample, 30 and 18 dB above the noise
     - 30 dB each, one per notch
     - Found at 508 and 1,265, 42.4 to 42.8 dB and 38.3 to 39.0 dB
   * - Two equal tones at +0.11 and -0.14 of the sample rate, 30 dB above the
       noise
     - Both found, one per notch, 30 dB each
     - Found at 508 and 1,265, one per notch, 37.7 to 42.6 dB
   * - White noise, clean shaped pulses every 8 samples, and a noiseless
       L = 31 preamble through two paths 2 samples apart (the earlier at 0.7
       and 0.137 turn)
     - Never found, samples unchanged
     - Never found
   * - Shaped pulses every 128 samples, then silence with one pulse per 768
       samples
     - Never found
     - Never found
   * - Tone switched on at clock 3,000 under freeze, 10 dB above the noise
     - Found within 1,200 clocks, one restart request 1,024 records after the
       load, 30 dB after it
     - Found at clock 3,255, request at clock 4,279, 31.5 to 42.6 dB
   * - Freeze with the tone switched off
     - Frequency held, tone kept, lost after the release
     - Passed
   * - Tone 30 dB above the noise with the enable low for one clock at clock
       430, five clocks before the engine decides for the first notch on the
       records taken before the gap
     - That find dropped, the tone found anew from the next enable
     - One find dropped, found at clock 939
   * - First notch bypassed
     - Second notch takes the tone
     - Passed, found at 508
   * - Enable low for 1 to 7 clocks, the last low clock reaching the target
       0 to 8 clocks before it would start to tune on its first find, then a
       reception without a tone. The target is the first notch, and then the
       second notch behind a bypassed first notch.
     - No find of the previous reception taken, FOUND low and FREQUENCY zero
       in the second reception, bit for bit
     - Passed. In 34 of the 63 gaps of the first notch the find came from the
       previous reception and was dropped.
   * - Full-scale random input, random valid bits, enable gaps and freeze,
       reset in mid-traffic with the enable in the first clock after it
     - Bit for bit
     - Passed

Run the test from the repository root with scripts/sim.sh dv/unit/notch_cw, and
add +seed=N for another seed.

Synthesis
---------

``make -C syn synth DESIGN_NAME=mnr_rx_cond`` builds the conditioning unit with
one notch (its layout size) and the search engine. The results at the slow
corner are given below. The areas include the seven register-file macros of
the engine (82.4 um\ :sup:`2` each).

.. list-table::
   :header-rows: 1

   * - Design
     - Cells
     - Area
     - Worst setup slack
   * - mnr_rx_cond
     - 59,733
     - 7,966.2 um\ :sup:`2`
     - 886.7 ps
   * - mnr_rx_notch_search (``DESIGN_NAME=mnr_rx_notch_search``)
     - 18,865
     - 2,902.9 um\ :sup:`2`
     - 981.6 ps

Inside mnr_rx_cond the engine takes 19,108 cells, of which the FFT stages take
13,077, and the notch with its adaptation takes 33,067. The engine is shared by
both notches of an antenna, so the design holds two engines.

Known limits
------------

- A tone is found when its bin pair holds NOTCH_FIND / 256 of the power. At
  the reset level that takes about 0.39 of the input power for a tone halfway
  between two bins and 0.31 for one on a bin, other tones included, so a tone
  more than about 2 dB below the rest of the input is not found until a
  stronger one is removed.
- Noiseless two-path pulse trains reached 75.4/256 (0.29) of the power in one
  bin pair in the draws of the specification's measurement, against a find
  level of 80/256. A channel with a stronger comb than those draws, or a code
  with long runs of equal chips, has less margin. Decisions before block 4 of
  a run would have even less, so none is made.
- The first find takes 508 records from the enable, against 290 for the
  former lag rule, because no decision is made before the fifth block of a
  run.
- A strong tone that starts during a run passes unchanged for up to about 310
  records (to the decision of the first block that holds it, then 8 records
  and the 72 of the tuning), and the delimiter decisions of those frames see
  it. In the top-level line notch_late_settle the tone passes for about 280
  records and the true delimiter is confirmed. How much longer it can pass
  before a delimiter is confirmed early was not measured.
- While notch 1 tracks a tone and notch 0 searches again after a loss, the
  engine sees the input of notch 0, which still holds the tone of notch 1, and
  can give notch 0 the same tone.
- A DC offset that the DC removal has not yet removed looks like a tone in bin
  0 and can be found. The notch loses it in a later window once the DC removal
  settles, unless the freeze holds it.
- The settling count is fixed at 1,024 records and was run at NOTCH_MU = 6
  only, and only NOTCH_MU = 6 with NOTCH_FREQ = 8 is run for depth in the
  testbench.
