First path, estimate dump and header
====================================

Three receive units work from the results of the accumulation engines. The
first-path unit reads both preamble estimates in three streamed passes and
reports the peak, the noise floor, the first path with its sub-sample
fraction, the phase difference between the antennas and the receive
timestamp. It also hands the RAKE weights to the header demodulator. The dump
unit streams the estimates to the DMA. The header demodulator combines the
derotated samples of both antennas over eight taps, decides the 32 header bits
and checks the CRC. The fixed-point rules come from the Menorca-UWB
specification (First path and timestamp, Header and payload demodulation), and
the dump layout from the Operations section of the Menorca-UWB interface
guide. This page states the rules that those documents leave open.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - mnr_rx_fp
     - Pass sequence, peak, noise sum, levels, leading-edge search, weight
       capture, result
   * - mnr_rx_fp_power
     - Power pipeline, five stages from the accepted word to p[t], and the
       saturated RAKE weights
   * - mnr_rx_fp_fit
     - Sub-sample fraction, angle through mnr_rx_cordic, timestamp
   * - mnr_rx_dump
     - Dump sequence and a two-entry output buffer
   * - mnr_rx_header
     - Sample positions from the labels, per-bit tap sums, bit FIFO,
       decisions, CRC through mnr_crc16, result
   * - mnr_rx_header_rake
     - Weighting of the tap sums of one bit, one complex tap a clock
   * - mnr_rx_header_pkg
     - RAKE and header constants and types shared by these modules

Sharing the engine read port
----------------------------

Both engines stream their words in tap order in lockstep, so one ready serves
both. The first-path unit and the dump unit take a word only when both
engines offer it, and their ready is the AND of both valid bits with their
own readiness. The two units must never run at once. The receive controller
starts the dump only after the first-path result, and it routes the ready of
the busy unit to the engines. Each unit pulses its read-start output once per
stream and does so only after the previous stream delivered its last tap.

First-path unit
---------------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - cfg
     - in
     - Configuration. CODE_LEN, FP_SHIFT, FP_NOISE_LOG2, FP_WINDOW,
       FP_NOISE_OFFSET, FP_NOISE_FACTOR, FP_PEAK_FRACTION, RAKE_SHIFT, P_REF,
       ANGLE_OFFSET and RX_ANT_DELAY are read
   * - ctl_fp_start, ctl_fp_rmarker
     - in
     - One-clock start with the RMARKER time, taken while the unit is idle
   * - ctl_fp_abort
     - in
     - One-clock abort, back to idle at the next edge
   * - fp_eng_read_start
     - out
     - One-clock request for a stream, once per pass
   * - eng_fp_read_valid, eng_fp_read_tap, eng_fp_read_word
     - in
     - Stream of both engines, indexed by antenna
   * - fp_eng_read_ready
     - out
     - Ready for both engines
   * - fp_hdr_weight_load, fp_hdr_weight
     - out
     - One-clock load pulse and the weights, held until the next search
   * - fp_ctl_busy
     - out
     - High from the clock after the start to the clock of the result
   * - fp_ctl_result
     - out
     - mnr_fp_result_t. done is a one-clock pulse, and the other fields hold
       their values until the next done

Normal operation
~~~~~~~~~~~~~~~~

You start the unit when the estimator has stopped and the engines are in
ENGINE_READ mode. It makes three passes over the 8L taps:

#. The peak pass forms p[t], keeps the peak and its tap, and captures the
   RAKE weights. The weight load pulse follows the last tap of this pass.
#. The noise pass sums p over the noise span.
#. The edge pass compares every tap with both levels and keeps the earliest
   candidate with its neighbours and both antennas' estimates.

Between the passes the unit spends a few clocks reducing the noise start
below 8L and forming the two levels. After the edge pass the fit takes about
30 clocks, most of them in the CORDIC. With the stand-in engine port of the
unit test and no gaps in the streams, a search of L = 127 takes 3,119 clocks
from the start to the done pulse, well inside the 6,656 clocks of the latency
budget. Gaps in the streams add their own length.

Rules of the search
~~~~~~~~~~~~~~~~~~~

All shifts are arithmetic and round toward minus infinity.

- p[t] is the sum over both antennas of (H_I >>> FP_SHIFT)^2 +
  (H_Q >>> FP_SHIFT)^2, limited to 2^32 - 1. The peak search, the noise sum
  and the levels all use the limited value.
- The peak is the largest p[t], and the earliest tap on a tie.
- The noise span is the 2^FP_NOISE_LOG2 taps that start at
  (t_peak + FP_NOISE_OFFSET) mod 8L, wrapping past 8L - 1 to tap 0. The floor
  is the span sum shifted right by FP_NOISE_LOG2. Every FP_NOISE_OFFSET up to
  1,023 is allowed, also above 8L.
- The window holds W = min(FP_WINDOW, 8L) taps and ends at t_peak, so it
  starts at (t_peak + 1 - W) mod 8L. A tap qualifies when it lies in the
  window, 16 p[t] > FP_NOISE_FACTOR x floor and 256 p[t] > FP_PEAK_FRACTION x
  p_max. The first path t_fp is the qualifying tap nearest the window start.
- When no tap qualifies, or FP_WINDOW is zero, t_fp is t_peak.
- Weight k (k = 0 to 7) of an antenna is taken from tap (P_REF - 2 + k) mod 8L
  as sat8(H >>> RAKE_SHIFT) per component, where sat8 limits to -127 to +127.
  P_REF must be below 8L.

Sub-sample fraction
~~~~~~~~~~~~~~~~~~~

The fraction is the vertex of the parabola through the power at t_fp - 1,
t_fp and t_fp + 1, with both neighbours taken modulo 8L. It is a signed
6-bit value in 1/64 sample, from -32 to +31, so the first path lies at
t_fp + fraction / 64 and can sit on either side of the tap. With a = p[t_fp -
1], b = p[t_fp] and c = p[t_fp + 1], the unit forms N = c - a and D = 2 (2b -
a - c) and sets Q as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Q
   * - N = 0
     - 0
   * - N not 0, and D <= 0 or abs(N) >= D
     - 63
   * - Otherwise
     - floor(64 abs(N) / D), from a six-step restoring division

The fraction is min(Q, 31) when N > 0, and -min(Q, 32) when N < 0. The field
fp_ctl_result.fraction and RX_FIRST_PATH bits 21:16 hold it in two's
complement.

Angle and timestamp
~~~~~~~~~~~~~~~~~~~

Each antenna's estimate at t_fp is scaled by its own power of two so that
both components fit 16-bit signed, with the smallest shift that does so
(H >>> s). Separate shifts leave the angle of H_A conj(H_B) unchanged. The
product is formed exactly from the scaled values and passed to the vectoring
CORDIC of acquisition with a 33-bit input. The angle is its 16-bit output less
ANGLE_OFFSET, modulo 2^16. The CORDIC and the scaling are not bit-exact
against the exact angle. The unit test accepts a difference of up to 3 units
of 2^-16 turn from the rounded exact angle of the unscaled estimates.

The timestamp is RMARKER + 64 t_fp + fraction - RX_ANT_DELAY modulo 2^40,
with the fraction signed and RX_ANT_DELAY unsigned.

Estimate dump
-------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ctl_dump_start, ctl_dump_abort
     - in
     - One-clock start while idle, and one-clock abort
   * - dump_ctl_busy, dump_ctl_done
     - out
     - Busy from the clock after the start, done for one clock after the last
       word was taken
   * - dump_eng_read_start, eng_dump_read_valid, eng_dump_read_tap, eng_dump_read_word, dump_eng_read_ready
     - out, in, in, in, out
     - Engine stream, as for the first-path unit
   * - rx_dma_dump_valid, rx_dma_dump_word, dma_rx_dump_ready
     - out, in, in
     - 64-bit word stream to the DMA

The unit reads the engines twice. In the first stream it takes antenna 0's
word of each tap, and in the second antenna 1's. It then sends 256 zero words
for the two 128-tap sequence estimates, which this release does not have. A
word holds I sign-extended in bits 31:0 and Q sign-extended in bits 63:32. A
dump therefore has 16L + 256 words.

The words pass through a two-entry buffer. The engine ready depends only on
the buffer state, so dma_rx_dump_ready never reaches the engines in the same
clock. A word that is valid stays valid and unchanged until it is taken. An
abort empties the buffer at the next edge, so a word taken in the abort clock
is the last one.

Header demodulator
------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - cfg
     - in
     - CODE_LEN and P_REF are read
   * - ctl_hdr_start, ctl_hdr_last_frame
     - in
     - One-clock start with the frame number of the last delimiter symbol
   * - ctl_hdr_abort
     - in
     - One-clock abort
   * - front_hdr_lanes_p0, front_hdr_label_p0
     - in
     - Derotated samples of both antennas and their labels, as the front
       delivers them
   * - fp_hdr_weight_load, fp_hdr_weight
     - in
     - Weights from the first-path unit, taken on the load pulse at any time
   * - hdr_ctl_busy
     - out
     - High from the clock after the start to the clock of the result
   * - hdr_ctl_result
     - out
     - mnr_header_result_t. done is a one-clock pulse, and crc_ok and fields
       hold until the next done
   * - hdr_ctl_fault
     - out
     - One-clock pulse with done when the header could not be demodulated
   * - hdr_ctl_soft_valid, hdr_ctl_soft
     - out
     - Soft value of each bit in order, 30-bit signed, for debug and tests

Sample positions
~~~~~~~~~~~~~~~~

The header frame F_H is ctl_hdr_last_frame + 5, the frame after the four
guard symbols. A sample whose label carries frame f and tap t has the header
position u = 8L (f - F_H) + t - (P_REF - 2), counted from labels alone. The
unit follows the frame numbers one at a time from F_H - 1, so no multiply is
needed. Only samples in the frames F_H - 1 onwards take part, and a sample
belongs to the header when 0 <= u < 32,768. From u:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bits of u
   * - Header bit j
     - u[14:10]
   * - Pulse k in its data period
     - u[6:3]
   * - Weight index w (tap P_REF - 2 + w)
     - u[2:0]

Pulse k of data period m peaks at u = 128 m + 8 k + 2, so each pulse owns the
eight samples from two before its peak to five after it. A lane flagged as
a repeat takes no position and is ignored. A skip needs no rule, because the
tap passed over has no sample and the next lane's label is already two taps
on. A sample contributes only when its label valid bit and its antenna's
sample valid bit are both set. An invalid sample still counts as a position.

Soft value and decision
~~~~~~~~~~~~~~~~~~~~~~~

For every antenna a and weight index w, the unit sums s[k] x over the usable
samples of a bit into X[a][w]. When the first sample of the next bit arrives,
the sums of the bit go into a four-entry FIFO. The RAKE module then forms

soft = sum over a and w of (W_I[a][w] X_I[a][w] + W_Q[a][w] X_Q[a][w]),

which equals the real part of conj(W) x s[k] summed over every usable sample
of the bit. The bit is 1 when the soft value is negative. The sums are exact
in 16 bits and the soft value in 30 bits, so nothing saturates.

Deferring the weighting lets the header begin before the first-path unit has
finished its peak pass. With L = 127 that pass ends roughly one symbol after
the header begins.

CRC and result
~~~~~~~~~~~~~~

All 32 decisions are shifted through the CRC-16 register, which starts at
0xFFFF. It ends at zero exactly when the received CRC bits match the CRC of
the 16 field bits, and crc_ok reports that. fields holds the 16 field bits as
decided, bit 0 first, including the reserved bits 15:14. The done pulse comes
25 clocks after the first lane past the header reaches the unit, provided the
weights were loaded.

Timing rules and faults
~~~~~~~~~~~~~~~~~~~~~~~

You must start the unit before the first header sample (tap P_REF - 2 of
frame F_H) reaches it. Starting it on the delimiter confirmation meets this,
because the confirmation arrives about two symbols before the header frame
starts. A start after the first header sample but before frame F_H + 1 is not
detected, and the first bit then misses samples. The
weights must be loaded before the fifth header bit closes, 5,120 samples after
the header starts, less the 16 clocks the RAKE module needs for one bit. The
unit ends the header with done, fault and crc_ok low in these cases:

- a label of frame F_H + 1 or later arrives before the unit has seen frame
  F_H, which means the start came too late,
- a bit closes while the FIFO holds four bits, which means the weights came
  too late.

The weights are kept until the header ends or is aborted, so a load before the
start is used.

Payload periods
~~~~~~~~~~~~~~~

In the receive path the header demodulator is built with the parameter
PAYLOAD set, and it then also demodulates the payload for the payload decoder
(Menorca-UWB payload decoder guide). Built with PAYLOAD clear, as in its own
unit test, it behaves exactly as described above.

With PAYLOAD set, the unit keeps collecting after the last header bit. Every
data period of 128 samples after the header becomes one more bit of the same
bit count, so header position u at or past 32,768 belongs to bit
32 + (u - 32,768) div 128, with pulse and weight taken from the same bits of u
as in the header. Its soft value is formed by the same RAKE module and appears
on hdr_pay_soft_valid and hdr_pay_soft instead of hdr_ctl_soft_valid. Only the
32 header decisions enter the header CRC.

When the last header decision is made, the unit reports the header result as
usual. It continues only when the CRC is good and LENGTH is at most
RX_BUF_LEN, which is the receive path's own header_ok rule, and it then stops
collecting after bit 16 LENGTH + 75, the last of the 2 (8 LENGTH + 22) payload
periods. Otherwise it returns to idle with the result. With PAYLOAD set,
hdr_ctl_busy stays high until the soft value of the last payload period has
left, and the weights are kept until then.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - hdr_pay_soft_valid, hdr_pay_soft
     - out
     - Soft value of each payload period in order, 30-bit signed
   * - hdr_pay_fault
     - out
     - One-clock pulse when a payload period found the bit FIFO full. The unit
       then returns to idle. The checker asserts that this never happens

Checks
------

The checkers mnr_rx_fp_chk, mnr_rx_dump_chk and mnr_rx_header_chk are bound
to their units. They assert the read-port rules (ready only with both valid
bits, equal taps from both engines, taps in order, a new stream only after the
last tap), the reduced noise and window starts, the bound of the reduction,
that the edge pass always finds a candidate, the DMA word held until taken,
the dump word count at done, the buffer order, one lane per tap sum in a
clock, lanes only in the current or the next bit, the FIFO fill, the number
of decisions, one-clock done pulses, and that a fault reports a bad CRC.

Verification
------------

Each test has its own model written from the specification and from the
rules above, starts from random initial state with assertions on, and takes
+seed=N (default 1). Run one from the repository root, for example
scripts/sim.sh dv/unit/fp_search.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Result
   * - fp_search
     - 49 searches against a stand-in engine port with random gaps: all-zero
       estimate, peaks on tap 0 and tap 8L - 1 with heavy neighbours, an empty
       window, a window over the whole estimate with a noise offset of 1,023
       at L = 31, saturated power with ties, one component of 2^16, and 36
       random trials with one or two planted paths over random L, shifts,
       levels, offsets and P_REF including 0 and 1. Peak, floor, first path,
       fraction and timestamp exactly, angle within 3 units, weights at every
       load pulse, latency without gaps, abort in each pass, reset in a search
       and a start in the first clock after it
     - Passed for seeds 1 to 3
   * - fp_dump
     - Word order and format for L = 31, 64 and 127, with engine gaps and DMA
       stalls up to 95%, an abort in antenna 0, a reset during the dump and a
       start in the first clock after it
     - Passed for seeds 1 to 3
   * - header_demod
     - A header through a random channel of eight taps per antenna, with
       noise and random fields, every soft value exactly and the result:
       clean, a skip and a repeat mid-header with P_REF = 0 and late weights,
       a corrupted CRC bit with slips on a bit edge and the frame number
       wrapping, a settle gap with dropped lanes, weights too late, a late
       start, an abort, and a reset with a start in the first clock after it
     - Passed for seeds 1 to 3

Known limits
------------

- The fraction is signed, while the specification gives it in 1/64 sample
  without a sign. The register description must follow.
- The angle is not bit-exact against a reference model, because the
  specification does not fix the CORDIC.
- An abort stops the unit, but the engine's read stream stays active until it
  has delivered its last word. The receive controller keeps the engines in
  ENGINE_READ until the next receive enable, which ends the stream.
- The least-squares fit of the pulse shape and the sequence check are not part
  of this release.
- Synthesis and timing of these units have not been run.
