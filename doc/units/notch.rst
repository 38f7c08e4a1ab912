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

A notch first searches. Over windows of 256 clocks it sums the lag-1 products
of every sample with the one before it, across all three lanes and across the
clock boundary, and the power of every sample. When the magnitude of the lag sum
is a large enough fraction of the power, one tone dominates the input, and the
angle of the lag sum is its frequency. Because every sample enters the power
once, the lag sum can reach the power only for a tone, and a pulse or a burst
of pulses in silence stays below 0.77 of it. The notch then loads that
frequency into its NCO and tracks. While it tracks, the phase advance of the
estimate steers the NCO, so the notch follows a drifting tone, and the window
falls back to the lag of lanes 1 and 0 against the power of lane 1 to decide
whether the tone is still there. While it searches, its estimate is zero and
the samples pass through unchanged, bit for bit.

A searching notch has no estimate, so its mixer and the four lag multipliers
are free. The mixer takes the earlier samples in place of the phasors and forms
the three lag products, and the lag multipliers square lanes 0 and 2. This is
why the search over all lane pairs costs no multiplier of its own.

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
       steps, state and frequency registers, settling count and restart
       request, and the angle of the lag sum through the shared CORDIC
       (mnr_cordic)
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
   * - notch_cond_restart_q
     - out
     - One-clock restart request at the end of the settling after a find under
       freeze
   * - notch_host_found_q
     - out
     - The notch tracks a tone
   * - notch_host_frequency_q
     - out
     - Upper 16 bits of the frequency word, in 2^-16 turn per sample

In the conditioning unit, cond_notch_find_allow of notch 0 is tied high. For
notch 1 it is high when notch 0 has tracked for the last 512 clocks or is
disabled, and the conditioning unit counts those clocks. The conditioning unit
ORs the restart requests of its two notches onto cond_agc_notch_restart_q, and
the AGC passes the requests of both antennas to the receive control through
the same delay line as its gain steps (FRONT_LATENCY_CLOCKS).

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
     - 224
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
     - From record k + 15
   * - Find decided on the window closing at record k
     - From record k + 35
   * - Settling after a find under freeze (NOTCH_SETTLE_RECORDS)
     - Records k + 35 to k + 1058
   * - Restart request after a find under freeze
     - In the clock of record k + 1059
   * - First find after the enable, one dominant tone
     - 290 clocks

The lane sum takes the mixing products of one clock, so the estimate loop
closes in one clock over a triple, a shift and a three-input add, as the DC
loop does. The window decision and the angle of the lag sum are needed once per
window, so both run one step per clock. The threshold NOTCH_FIND or NOTCH_LOSE
times the power is formed by shift and add over 8 clocks, and the shared
CORDIC (receive control guide, Shared CORDIC) runs the 16 iterations one per
clock and returns the angle 20 clocks after the request.

Find under freeze
-----------------

A tone that starts after the detection is found under freeze from one window's
lag sum. The design review puts the error of that frequency at about 3 MHz rms
for a tone 25 dB over a signal at -15 dB, which is more than the notch width,
and a notch held there removes only 2 to 9 dB. The notch therefore steers through the freeze for NOTCH_SETTLE_RECORDS (1,024) records
and then asks for a restart, if the freeze is still high. The receive control
treats the request as a gain step, so the estimator restarts with a writing
frame and the delimiter count restarts, and the estimate holds only frames
taken with the settled notch. The count is fixed, so keep it in mind when you
raise NOTCH_MU, because the frequency loop slows with every step.

A tone found late in the preamble settles past the delimiter. With L = 31, a
64-symbol preamble and a tone 25 dB over the signal from symbol 58, the
request comes after the confirmation, when H is final and holds about ten
frames taken while the notch was still steering. The receive controller
therefore marks the frame unverified when a request reaches it while a
delimiter candidate is pending, unless a writing frame of the estimator
follows the request before the confirmation, or within 1,024 clocks after the
confirmation, where the settle that ends in the request was running at the
confirmation (the specification's Notches section gives the rule). A tone
that starts in the sequence settles after the confirmation, H is clean, and
its request marks nothing. The mark reaches
RX_STATUS.UNVERIFIED with the timestamp group, so the sequence check is not
made and the UNVERIFIED counter counts the frame.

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
     - Depth 42.3 to 42.6 dB, found after 290 clocks
   * - Tone alone (amplitude 60), depth of the fixed-point output
     - 30 dB
     - 37.8 to 38.0 dB
   * - Wideband loss while tracking, correlation of the notched noise with
       the noise
     - Below 0.2 dB
     - 0.133 to 0.145 dB
   * - Tone drifting from 0.5 to 0.52 rad/sample in 20,000 clocks
     - 30 dB
     - 40.8 to 41.1 dB
   * - Tone switched on at clock 6,000
     - 30 dB, found within 1,200 clocks
     - Found at clock 6,178, 42.6 dB
   * - Tones at 0.8 and -1.7 rad/sample, 30 and 18 dB above the noise
     - 30 dB each, one per notch
     - 42.7 to 42.8 dB and 38.4 to 38.9 dB
   * - White noise, and clean shaped pulses every 8 samples
     - Never found, samples unchanged
     - Never found
   * - Shaped pulses every 128 samples, then silence with one pulse per 768
       samples, its peak of 63 on lane 0 and 38 on lane 1
     - Never found
     - Never found
   * - Tone switched on at clock 3,000 under freeze, 10 dB above the noise
     - Found within 1,200 clocks, one restart request 1,024 records after the
       load, 30 dB after it
     - Found at clock 3,106, request at clock 4,130, 40.6 to 42.2 dB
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

Run the test from the repository root with scripts/sim.sh dv/unit/notch_cw, and
add +seed=N for another seed. A rule on lanes 1 and 0 alone would take the
lone pulse of the sparse case for a tone (a lag of 2,394 against a power of
1,444). The model in the testbench was written together with the RTL, so it is
not independent of the design.

At the top level, notch_file on notch_switch_noisy.adc switches a tone 25 dB
over an L = 127 frame at -15 dB on at mid preamble. The notches find it under
freeze, settle and request one restart, and the frame is received with the
timestamp of the reference model (passed with seed 93).

notch_file on notch_late_settle.adc with +case=late_settle puts a tone 25 dB
over an L = 31 frame of 64 symbols from symbol 58. Notch 0 of each antenna finds it
under freeze and requests its restart in receive clock 6,247, while the
delimiter candidate of clock 6,173 is pending, and the candidate is confirmed
in clock 6,256 with 59 frames in H. Before the unverified mark the frame was
published as RX_STATUS 0x47 with UNVERIFIED clear. With the mark it reads
0x67, as the model predicts (passed with seed 94).

Synthesis
---------

One notch synthesizes to 28,981 cells (3,584.5 um\ :sup:`2`) at the slow
corner with ``make -C syn synth DESIGN_NAME=mnr_rx_notch``, which is within the
budget of 30,000 cells per notch. No path has negative slack. The worst path
between flops is the estimate low-pass (1,590.2 ps of slack), and the worst
port path runs from cfg to the estimate (801.8 ps). The 24 lane multiplies of
the mixing and the remodulation take most of the cells, so the remodulation
uses a 9-bit mantissa of the estimate and the phasors are 8-bit. The search
over all lane pairs borrows the mixer, the threshold is formed by shift and
add, and the phase accumulator adds 3F from F directly, which together keep
the notch inside the budget.

Known limits
------------

- Two tones of similar strength can keep the lag fraction below NOTCH_FIND,
  so neither is found. A tone 12 dB above the other (a power ratio of 16, and
  a lag fraction of at least 15/17) is always found first, and the other
  follows in notch 1.
- The reset NOTCH_FIND (0.875) sits above the lag fraction of clean pulses
  (0.69) and of two equal paths 2 or 3 samples apart (0.85 and 0.82), and at
  that of a tone about 8.5 dB above the rest of the input, so a weaker tone is
  not found. The testbench runs at NOTCH_FIND = 205 (0.80).
- A tracking notch still decides on lanes 1 and 0 alone, because its mixer is
  busy. An isolated pulse can therefore keep a tone that has gone for one more
  window, which costs nothing but the time of that window.
- Two strong paths 1 to 3 samples apart whose phases differ lengthen the pulse
  and turn the lag sum, and m can then reach 0.95 of the power. A noiseless
  channel of that kind can pass NOTCH_FIND. Noise at the figures' levels keeps
  the fraction far below it.
- The settling count is fixed at 1,024 records and was run at NOTCH_MU = 6
  only.
- A DC offset that the DC removal has not yet removed looks like a tone at 0
  and can be found in the first window of a reception. The notch loses it in a
  later window, unless the freeze holds it.
- Only NOTCH_MU = 6 with NOTCH_FREQ = 8 is run for depth in the testbench.
