Adaptive notch filter
=====================

The notch removes one narrowband interferer from the three lanes of one antenna
without stalling. It mixes its input down to DC with its own NCO, so that a
tone at the NCO frequency becomes a constant, and estimates that constant with
a first-order low-pass on the sum of the three mixed lanes. The estimate is
mixed back up with the same phasors and subtracted from every lane. The
low-pass coefficient is a power of two and updates once per clock, so no
multiplier sits inside a recursion. The conditioning unit holds two notches in
cascade per antenna, after requantization.

A notch first searches. Over windows of 256 clocks it sums the lag-1 product of
lanes 1 and 0 and the power of lane 1. When the magnitude of the lag sum is a
large enough fraction of the power, one tone dominates the input, and the angle
of the lag sum is its frequency. The notch then loads that frequency into its
NCO and tracks. While it tracks, the phase advance of the estimate steers the
NCO, so the notch follows a drifting tone. While it searches, its estimate is
zero and the samples pass through unchanged, bit for bit.

The exact arithmetic, the find and lose rules and the behavior under freeze
are given in the Notches section of the Menorca-UWB specification.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - mnr_rx_notch
     - Unit top: phase accumulator, phasor lookup, mixing, lane sum, the
       estimate low-pass, mantissa, remodulation, subtraction and the output
       register
   * - mnr_rx_notch_adapt
     - Search window, find and lose decisions, phase detector and frequency
       steps, state and frequency registers
   * - mnr_rx_notch_angle
     - Vectoring CORDIC for the angle of the lag sum, one iteration per clock
   * - mnr_rx_notch_pkg
     - Widths, the configuration struct mnr_notch_cfg_t and the latency
   * - mnr_rx_notch_table_pkg
     - Quarter-turn cosine and sine table, written by
       scripts/gen_phasor_table.py (notch)

The table holds the first 128 of the 512 phasors, and the lookup folds the
other three quarter turns onto it with exchanges and negations, which give the
same values as the full table.

Ports
-----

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
     - mnr_notch_cfg_t, see Configuration
   * - cond_notch_enable_p0
     - in
     - Receive enable level of the samples of this clock
   * - cond_notch_freeze_p0
     - in
     - Freeze level, taken with the samples of this clock
   * - cond_notch_find_allow
     - in
     - Level that permits a find in the decision clock
   * - cond_notch_valid_p0
     - in
     - Valid bit per lane. A record counts as valid when all three are set.
   * - cond_notch_sample_p0
     - in
     - Three samples, mnr_notch_iq_t with 8-bit I and Q (-127 to +127)
   * - notch_cond_valid_p7, notch_cond_sample_p7
     - out
     - The valid bits and the notched samples, 7 clocks after the input
   * - notch_host_found_q
     - out
     - The notch tracks a tone
   * - notch_host_frequency_q
     - out
     - Upper 16 bits of the frequency word, in 2^-16 turn per sample

In the conditioning unit, cond_notch_find_allow of notch 0 is tied high. For
notch 1 it is high when notch 0 has tracked for the last 512 clocks or is
disabled, and the conditioning unit counts those clocks.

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
     - 0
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
     - 205
     - Lag fraction, in 1/256, that finds a tone while searching
   * - lose_level
     - NOTCH_LOSE
     - 0 to 255
     - 192
     - Lag fraction, in 1/256, below which a tracked tone is lost

The configuration must not change while the enable is high or while samples
are still in the notch, and the checker enforces this rule and the range of
NOTCH_MU. Keep NOTCH_FREQ at 2 mu - 4 when you change NOTCH_MU, so that the
frequency loop stays near critical damping, and keep NOTCH_LOSE below
NOTCH_FIND.

Timing
------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Input to output (NOTCH_LATENCY)
     - 7 clocks, also when bypassed
   * - Record to the phasor that it uses
     - The NCO of the clock in which the record enters
   * - Step of record k in use
     - From record k + 10
   * - Lose decided on the window closing at record k
     - From record k + 8
   * - Find decided on the window closing at record k
     - From record k + 29
   * - First find after the enable, one dominant tone
     - 284 clocks

The lane sum takes the mixing products of one clock, so the estimate loop
closes in one clock over a triple, a shift and a three-input add, as the DC
loop does. The angle of the lag sum is needed once per window, so
mnr_rx_notch_angle runs the 16 CORDIC iterations one per clock and returns the
angle 20 clocks after the request.

Restart and reset
-----------------

A clock with the enable low restarts the notch: the state returns to search,
the NCO, the estimate and the window clear, and an angle or a step still in
flight is dropped. A single low clock is enough, and you can raise the enable
in the first clock after rst_n.

Verification
------------

The testbench dv/unit/notch_cw drives two notches in cascade, wired as the
conditioning unit wires them, and checks both against a clock-level model of
the specification's rules, bit for bit, in every clock: samples, valid bits,
FOUND and FREQUENCY. A floating-point replay runs each tone and the wideband
remainder through the same phasors, states and low-pass, which gives the tone
depth and the loss of the wideband signal. The signal is complex white
Gaussian noise, and a tone at L dB above the noise has an amplitude of
60 in the level cases. Bound checkers
(mnr_rx_notch_chk, mnr_rx_notch_adapt_chk) run with assertions on.

.. list-table::
   :header-rows: 1

   * - Case
     - Target
     - Result (seeds 1 to 4)
   * - One tone at 0.3, 1.5, -2.5 and 3.0 rad/sample, 25, 30 and 35 dB above
       the noise
     - 30 dB depth, found within 1,200 clocks
     - Depth 42.4 to 42.7 dB, found after 284 clocks
   * - Tone alone (amplitude 60), depth of the fixed-point output
     - 30 dB
     - 37.8 to 38.4 dB
   * - Wideband loss while tracking, correlation of the notched noise with
       the noise
     - Below 0.2 dB
     - 0.131 to 0.145 dB
   * - Tone drifting from 0.5 to 0.52 rad/sample in 20,000 clocks
     - 30 dB
     - 40.7 to 40.9 dB
   * - Tone switched on at clock 6,000
     - 30 dB, found within 1,200 clocks
     - Found at clock 6,172, 42.6 to 42.7 dB
   * - Tones at 0.8 and -1.7 rad/sample, 30 and 18 dB above the noise
     - 30 dB each, one per notch
     - 42.6 to 42.8 dB and 38.7 to 39.1 dB
   * - White noise, and clean shaped pulses every 8 samples
     - Never found, samples unchanged
     - Never found
   * - Freeze with the tone switched off
     - Frequency held, tone kept, lost after the release
     - Passed
   * - First notch bypassed
     - Second notch takes the tone
     - Passed
   * - Full-scale random input, random valid bits, enable gaps and freeze,
       reset in mid-traffic with the enable in the first clock after it
     - Bit for bit
     - Passed

Run the test from the repository root with scripts/sim.sh dv/unit/notch_cw.
The model in the testbench was written together with the RTL, so it is not
independent of the design.

Synthesis
---------

One notch synthesizes to 29,457 cells (3,664.7 um\ :sup:`2`) at the slow
corner with ``make -C syn synth DESIGN_NAME=mnr_rx_notch``, which is within the
budget of 30,000 cells per notch. No path has negative slack. The worst path
between flops is the estimate low-pass (1,700.2 ps of slack), and the worst
port path runs from cfg to the window threshold (976.6 ps). The 24 lane
multiplies of the mixing and the remodulation take most of the cells, so the
remodulation uses a 9-bit mantissa of the estimate and the phasors are 8-bit.
doc/synthesis.rst lists the file list used for the run.

Known limits
------------

- Two tones within about 6 dB of each other keep the lag fraction below
  NOTCH_FIND, so neither is found. A tone 12 dB above the other is found first
  and the other follows in notch 1.
- The find threshold sits between the lag fraction of clean pulses (0.69) and
  that of a tone about 6 dB above the rest of the input, so a weaker tone is not
  found.
- A DC offset that the DC removal has not yet removed looks like a tone at 0
  and can be found in the first window of a reception. The notch loses it in a
  later window, unless the freeze holds it.
- Only NOTCH_MU = 6 with NOTCH_FREQ = 8 is run for depth in the testbench.
