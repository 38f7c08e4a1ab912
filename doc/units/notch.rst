Adaptive notch filter
=====================

The notch removes one narrowband interferer from the three lanes of one antenna
without stalling. It is a complex first-order notch with its zero on the unit
circle at the interferer's rotation per sample (theta) and its pole at radius
a = 1 - 2^-k on the same angle:

H(z) = (1 - c z^-1) / (1 - p z^-1), with c = e^(j theta) and p = a c.

The recursion y[n] = p y[n-1] + g[n] does not close in one clock, so the notch
runs it six samples ahead, y[n] = p^6 y[n-6] + f6[n], where f6 collects the six
newest zero outputs. Each lane then feeds back on itself two clocks later, and
the multiply and the add of the loop sit in separate stages. A frequency loop
finds the interferer and follows it, and a detector tells the host whether a
tone is being removed. The conditioning unit is meant to hold two notches in
cascade per antenna, in the slot between blanking and requantization.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - mnr_rx_notch
     - Unit top, the filter datapath for three lanes, the bypass and the output
       register
   * - mnr_rx_notch_coef
     - Rotation CORDIC from the frequency word to c, then p, p^2, p^3 and p^6,
       recomputed on every clock
   * - mnr_rx_notch_adapt
     - Adaptation records, search and track loops, power averages, detection
       and the frequency register
   * - mnr_rx_notch_pkg
     - Widths, sample and coefficient types, the configuration struct
       mnr_notch_cfg_t and the field ranges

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
     - Enable level of the samples of this clock
   * - cond_notch_valid_p0
     - in
     - Valid bit per lane
   * - cond_notch_sample_p0
     - in
     - Three samples, mnr_notch_iq_t with 9-bit I and Q (-256 to +255)
   * - notch_cond_valid_p10, notch_cond_sample_p10
     - out
     - The valid bits and the notched samples, 10 clocks after the input
   * - notch_host_found_q
     - out
     - A tone is being tracked and removed
   * - notch_host_frequency_q
     - out
     - Upper 16 bits of the frequency word, in 2^-16 turn per sample

The samples are 9 bits wide because the slot in the conditioning unit carries
the DC-removed values before requantization. Use NOTCH_LATENCY from the package
for the depth of any delay line that must stay aligned with the notch.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - Range
     - Recommended
     - Meaning
   * - bypass
     - 0, 1
     - 0
     - Output the input delayed by 10 clocks. Filter and adaptation keep running.
   * - adapt
     - 0, 1
     - 1
     - With 0 the frequency stays at start_frequency and the unit stays in track.
   * - pole_shift (k)
     - 3 to 8
     - 6
     - Pole radius 1 - 2^-k while tracking
   * - search_pole_shift
     - 2 to 8
     - 3
     - Pole radius while searching
   * - track_gain
     - 0 to 15
     - 2k - 3
     - Right shift of the track step
   * - search_gain
     - 0 to 15
     - 5
     - Right shift of the search step
   * - search_log2 (m)
     - 2 to 10
     - 7
     - A search lasts 2^m records, tracking gives up after 2^(m+2) records
       without a tone
   * - power_shift (s)
     - 0 to 12
     - 4
     - Time constant of the power averages, 2^s records
   * - detect_shift (d)
     - 0 to 7
     - 3
     - A tone is found when the removed power is at least 2^-d of the input power
   * - start_frequency
     - any
     - 0
     - Frequency word loaded while the notch is disabled, in 2^-16 turn

The configuration must not change while the enable is high or while samples
are still in the notch. The checker enforces the ranges and this rule. In a
cascade, give the two notches different start frequencies.

Fixed-point rules
-----------------

All shifts are arithmetic. A right shift rounds toward minus infinity, and
"round" means adding half of the dropped weight first. Coefficients are 16-bit
signed with 14 fraction bits. Intermediate samples are 16-bit signed with 5
fraction bits, and the recursion value y is 18-bit signed with 5 fraction bits.
sat16 limits to -32,768 to +32,767. A complex product P = u v is formed exactly
(P_I = u_I v_I - u_Q v_Q, P_Q = u_I v_Q + u_Q v_I). Samples n - 1, n - 2 and so on
are the earlier samples in time order across lanes and clocks.

.. list-table::
   :header-rows: 1

   * - Step
     - Rule, per component
   * - Zero
     - g[n] = (x[n] 2^14 - (c x[n-1]) + 2^8) >>> 9
   * - Three-sample term
     - f3[n] = sat16((g[n] 2^14 + 2^13 + p g[n-1] + p2 g[n-2]) >>> 14)
   * - Six-sample term
     - f6[n] = f3[n] + ((p3 f3[n-3] + 2^13) >>> 14)
   * - Recursion
     - y[n] = (p6 sat16(y[n-6]) + f6[n] 2^14 + 2^13) >>> 14
   * - Output
     - out[n] = (y[n] + 16) >>> 5, saturated to -256 to +255, or x[n] with the
       bypass

Each of these values fits its width without wrapping, so only the saturations
listed act.

Coefficients
~~~~~~~~~~~~

The frequency word F is 32 bits in 2^-32 turn per sample. c comes from a
rotation CORDIC on the upper 20 bits A of F:

- If A lies in the second or third quarter turn, the CORDIC starts from
  A - 2^19 and negates its result.
- It starts from x = 159,188, y = 0 and z = A as a signed 20-bit number
  (21-bit working width, 18 fraction bits).
- Iteration i (0 to 15) uses d = +1 when z >= 0 and -1 otherwise:
  x' = x - d (y >>> i), y' = y + d (x >>> i), z' = z - d T[i], where T[i] is
  atan(2^-i) in 2^-20 turn, rounded (131072, 77376, 40884, 20753, 10417, 5213,
  2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5).
- c = ((x + 8) >>> 4, (y + 8) >>> 4), negated if the start was folded.

Then p = c - ((c + 2^(k-1)) >>> k) per component, with k the pole shift of
the current state. The powers are p2 = round(p p), p3 = round(p2 p) and
p6 = round(p3 p3), each rounded as (P + 2^13) >>> 14 per component.

Every sample of clock t uses the coefficient set made from F and the state in
clock t - 10. The clocks after a reset have no such set, so clocks 0 to 9
after the reset use all-zero coefficients and pass the input through. The
search step uses c made from F in clock t + 3 (see Adaptation).

Adaptation
~~~~~~~~~~

Every clock yields one record from its three samples, x the input, ys = sat16(y)
and r = x - out (before the bypass):

.. list-table::
   :header-rows: 1

   * - Record field
     - Definition, summed over the three lanes
   * - Gradient G
     - ys_Q x_I - ys_I x_Q
   * - Residual lag L
     - r[n] conj(r[n-1])
   * - Residual power R
     - r_I^2 + r_Q^2
   * - Input power X
     - x_I^2 + x_Q^2

The record of clock t is used in clock t + 15. Let msb(v) be the position of
the highest set bit (0 for v = 0). The steps, in 2^-32 turn, are:

- search: Ln = sat16((L 2^14) >>> msb(R)) per component,
  step = (Ln_Q c_I - Ln_I c_Q) >>> search_gain, where c is made from F in
  clock t + 3;
- track: step = (G 2^20) >>> (msb(X) + track_gain), kept to its low 32 bits.

The averages start at zero and, for each valid record, become
A - (A >> s) + (power << (12 - s)) for both X and R. The record finds a tone
when (A_R << d) >= A_X, using the averages after this record.

The unit starts each reception in search with F = start_frequency 2^16. For
each valid record (all three lanes valid) with adapt set:

- In search, F advances by the search step unless R is zero. After 2^m search
  records the unit moves to track.
- In track, F advances by the track step unless X is zero. A record that finds
  a tone clears the miss count. After 2^(m+2) records in a row without one,
  the unit returns to search.

A record with an invalid lane changes neither F, the state, the count nor the
averages. notch_host_found_q is high in the clock after a record that finds a
tone while the unit tracks. The search pole shift applies in every clock in
which the unit is in search.

The search loop is a frequency-locked loop on the removed signal r, which the
wide search notch keeps close to the nearest strong tone. The track loop
descends the output power along the gradient Im(y conj x), which is free of
bias from white noise. Near lock it moves F by about
1.5 2 pi 2^(k - 7 - track_gain) times the frequency error per clock, so keep
track_gain at 2k - 3 to hold the loop gain as k changes.

Timing
------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Input to output (NOTCH_LATENCY)
     - 10 clocks
   * - Frequency word to coefficients in use
     - 10 clocks
   * - Input clock to its record
     - 15 clocks
   * - Record to the frequency word and notch_host_found_q
     - 1 clock
   * - Convergence to 30 dB, recommended settings
     - 500 to 2,100 clocks (1.5 to 6.3 us)

The loop multiply (p6 times the saturated y of two clocks earlier) is one stage
and the three-operand add with f6 is the next. The other stages hold one
16 x 16 multiply or at most two adds.

Restart and reset
-----------------

A clock with the enable low clears the sample histories, so the first samples
after the enable rises see zeros before them, and outputs zero with the valid
bits low. Its record restarts the adaptation (search, or track when adapt is
0, F = start_frequency 2^16, averages and count zero). A single low clock is
enough. After rst_n, the frequency word is zero for one clock and then follows
the restart rule. You can raise the enable in the first clock after reset.

Verification
------------

The testbench dv/unit/notch_cw drives two notches in cascade and checks both
against a sample-by-sample model of the rules above, bit for bit, in every
clock and every scenario (173,422 clocks). The model knows no lanes or
pipeline stages. A floating-point direct recursion y = x - c x[n-1] + p y[n-1]
with the same c and p replays each tone, the wideband remainder and the whole
input, which gives the tone depth and the distance of the look-ahead output
from the direct recursion. The signal is complex white Gaussian noise, the
tone amplitude is 120, and the window for depth is clocks 5,000 to 8,000.
Bound checkers (mnr_rx_notch_chk, mnr_rx_notch_adapt_chk) run with assertions
on.

.. list-table::
   :header-rows: 1

   * - Case
     - Target
     - Result (seeds 1 to 4)
   * - One tone at 0.3, 1.5, -2.5 and 3.0 rad/sample, 25, 30 and 35 dB above
       the signal
     - 30 dB depth, convergence within 4,000 clocks
     - Worst depth 55.7 dB, slowest convergence 2,100 clocks
   * - Look-ahead output against the direct recursion
     - Mean square difference below 0.5 LSB^2
     - 0.17 to 0.18 LSB^2 (the output rounding alone gives 0.17)
   * - Tone drifting from 0.5 to 0.52 rad/sample in 20,000 clocks (53 kHz/us)
     - 30 dB
     - 41.8 dB
   * - Tone switched on at clock 6,000
     - 30 dB within 4,000 clocks
     - 1,500 clocks, 53.7 dB
   * - Tones at 0.8 and -1.7 rad/sample (30 and 27 dB) through two notches
     - 30 dB each
     - 56.7 dB and 55.2 dB
   * - No tone
     - Correlation loss below 0.3 dB, found in under 1% of clocks
     - 0.09 to 0.10 dB, found in at most 0.11%
   * - Bypass, fixed frequency with every pole shift, full-scale random input,
       random valid bits and enable gaps, reset in mid-traffic with the enable
       in the first clock after it
     - Bit for bit
     - Passed

Run the test from the repository root with scripts/sim.sh dv/unit/notch_cw.

Known limits
------------

- Two tones closer than about 0.5 rad/sample and of similar power pull each
  other's notch, and the depth falls to about 27 dB at 0.4 rad/sample spacing
  (floating-point estimate, not in the testbench).
- The detector compares powers, so a tone below about -9 dB of the total input
  (detect_shift 3) is removed but not reported.
- Without a tone, the unit alternates between search and track, and the wide
  search notch costs about 0.1 dB of correlation.
- Adaptive runs use k = 6 with track_gain 9 only. Other pole shifts are
  checked bit for bit with a fixed frequency, not for depth.
- Synthesis and timing have not been run.
