Sequence estimate and consistency check
=======================================

The receiver turns the ranging sequence into a second channel estimate of 128
taps per antenna and compares it with the preamble estimate. Every derotated
sample of the sequence window is multiplied by the polarity of its pulse and
added into a RAM word of its tap, so a path that is present in both estimates
grows with the pulse count, while samples that do not belong to the key add
with random signs. When the window has passed, a search finds the first path
of the sequence estimate, and the check compares it and its power with the
preamble first path. The rules that a bit-accurate model must repeat are in
the Menorca-UWB specification (Sequence estimate, Consistency check and Result
timing). This guide gives the clock-level design.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - mnr_rx_sts_place
     - Window positions from the frame labels, pulse polarities from the
       keystream, the end of the window and the header start. One instance
       serves both antennas
   * - mnr_rx_sts
     - Accumulation of one antenna into four 32 x 46 banks, the reference-tap
       sums for the tracking loops and the read stream
   * - mnr_rx_engine_read
     - Read stream of one antenna with a four-entry buffer, the same module
       as the engine's, set to 128 taps, four banks and 46-bit words. The
       accumulation holds it off while a slot is in the pipeline
   * - mnr_rx_sts_check
     - Search passes over both estimates, the four search levels, sequence
       first path and the timing rules of the check
   * - mnr_rx_sts_edge
     - Leading-edge search of the second pass against a noise level and a
       fraction level. One instance finds the sequence first path and one
       the early tap
   * - mnr_rx_sts_scale
     - Non-zero code count, the products of the power rule and its comparison
   * - mnr_rx_sts_multiply
     - Shift-and-add multiplier, one multiplier bit a clock. One instance
       forms the products of the power rule and one the search levels
   * - mnr_rx_sts_pkg
     - Slot type, widths and the power shift

The check forms its powers with mnr_rx_fp_power of the first-path unit, with a
fixed shift of 4.

Normal operation
----------------

The delimiter confirmation starts the unit when STS_PULSES is not zero.
mnr_rx_sts_place then follows the labels one frame at a time from frame
f_S - 3, so a window position needs no multiply. Each clock it places the
three lanes and the tap passed over by a skip (four slots, the skipped tap
first in time), decodes pulse and tap from the position and picks the
polarity. Two polarity bits are held, for the current and the next pulse, so a
clock that crosses a pulse boundary finds both. The keystream generator
computes each AES block while the previous one is used, so the bits are
always there before their samples. The request for the next bit
(place_sts_ready) is low in every clock in which ctl_place_abort is high,
because the receiver owns the keystream only while its enable is high.

Each accumulator works in three steps after the placement:

#. A slot that adds reads its word. Tap u sits in bank u mod 4 at row u div 4,
   so the four slots of a clock use four different banks.
#. The polarity-weighted sample is added to the word, or replaces it in pulse
   0. An unusable sample or a skipped tap of pulse 0 gives a zero word.
#. The word is written back two clocks after its read.

A tap comes round again only after 127 samples (42 clocks), so the pipeline
needs no forwarding. A skipped tap is never read. In pulse 0 it is written as
zero through the bank that the three lanes leave idle.

When the last window position has passed and the last write has landed, the
check reads both estimates twice as streams. The first pass forms
q[u], keeps the peak, sums the noise span and takes q at the preamble first
path. Between the passes the four levels are formed one after another on one
shift-and-add multiplier, in 9 clocks each: FP_NOISE_FACTOR times the floor,
the early noise factor times the floor, FP_PEAK_FRACTION times the peak and
EARLY_FRACTION times the peak. The early noise factor is the larger of
FP_NOISE_FACTOR and 192 (12 floors in sixteenths), because a tap above that
one level is exactly a tap above both noise levels of the early search. The
second pass then finds the first tap above the noise level and the peak
fraction level and, in a second instance of the same search, the early tap
u_e above the early noise level and the EARLY_FRACTION level. The early distance is taken from the preamble early
tap (fp_chk_early_tap), which is placed on the sequence taps the same way as
the preamble first path while the unit waits for the accumulation. Meanwhile
mnr_rx_sts_scale has counted the non-zero code elements after the start and
formed G^2 and POWER_FRACTION m^2 p_p once the first-path result was known,
so only q_p G^2 remains after the first pass. The timestamp group is published
with TS_VALID as soon as the check ends.

Widths
------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound
     - Held in
   * - Polarity-weighted sample
     - -127 to +127
     - 9 bits
   * - E per component, P = 4,096 at full scale
     - 127 x 4,096 = 520,192 < 2^22
     - 23 bits, two bits spare
   * - q[u]
     - 4 x 32,512^2 = 4,228,120,576 < 2^32
     - 32 bits, never limited
   * - Reference-tap sum of one AES block
     - 128 x 127 = 16,256
     - 23 bits
   * - G = (F - 8) K
     - 4,104 x 127 = 521,208 < 2^19
     - 20 bits
   * - POWER_FRACTION m^2 (m = P / 128)
     - 255 x 1,024 = 261,120 < 2^18
     - 19 bits
   * - q_p G^2
     - below 2^70
     - 72-bit product

The full-scale case of the unit test drives every sample at +127 and -127 for
4,096 pulses and reads 520,192 back from every tap.

RAM
---

Each antenna has four banks of 32 words of 46 bits (23-bit I and Q), built as
mnr_ram_1r1w and mapped to fakeregfile_32x46 with MNR_ASAP7_MACROS, eight
macros in all. In a clock the accumulation reads at most three banks and
writes at most four. The read stream uses a bank read port only while no slot
is in the pipeline, and the checker asserts this. The words are kept after the
receive enable falls, so the dump reads them at the end of the frame. A new
confirmation starts a fresh estimate, whose pulse 0 overwrites every tap.

Timing of the window
--------------------

The confirmation comes about one frame after the RMARKER frame starts,
because the decision of a frame needs the correlator output one symbol later.
You must keep S_PRE at most 16L. The earliest window sample then is the
first sample of frame f_S - 2, one frame later, so the unit is always armed in
time. The checker
asserts that no label runs more than one frame ahead of the followed frame.

The header origin moves one frame closer with every frame followed. When it
first lies less than three frames ahead, it lies in the frame after next, and
the unit starts the header demodulator with that frame and the origin tap. The
header is therefore started about two frames before its first sample. Without
a sequence the header starts on the confirmation, as before.

Check rule
----------

The specification's Consistency check section gives the rule. The hardware
evaluates WEAK without a wide shift of the right-hand side. With R =
POWER_FRACTION m^2 p_p, the rule 2^16 q_p G^2 < POWER_FRACTION p_p P^2
4^FP_SHIFT becomes 4 q_p G^2 < R 4^FP_SHIFT, which for FP_SHIFT >= 1 is
exactly (q_p G^2 >> (2 FP_SHIFT - 2)) < R. FP_SHIFT = 0 compares 4 q_p G^2
with R. The shift is made two bits a clock after the last product (up to 30
clocks, 7 at FP_SHIFT = 8). It normally ends while the second search pass is
still running, and it adds to the latency only when the preamble first path
comes late. The distance d is formed in two steps (into 0 to 8L - 1, then into
-4L to 4L - 1).

Tracking records
----------------

For each AES block (128 pulses) each accumulator sums the usable
polarity-weighted samples of sequence taps S_PRE - 1, S_PRE and S_PRE + 1
(frame taps P_REF - 1 to P_REF + 1) and offers them as mnr_sts_ref_t, valid
for one clock right after the last of those taps in the block has been placed.
A tap outside the window sums to zero. The tracking unit uses the record in
place of the per-frame engine record during the sequence.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Step
     - Clocks
   * - Front end, labels to the placement
     - the front-end latency
   * - Placement and the last write
     - 6
   * - First pass (128 taps, stream and power pipeline)
     - about 136
   * - Floor and levels
     - 39
   * - Second pass
     - about 136
   * - Frame tap, distance and decision
     - up to 13
   * - Register capture
     - 1

The unit test sts_accum measures 318 to 323 clocks from the last window
sample to the result. The window ends S_PRE samples before the last sequence
sample, and the front end adds its own latency. The timestamp group also
waits for the preamble first path, which can end after the window when the
sequence is short. The checker allows 640 clocks for the passes and the
decision.

The top-level loopback cases of dv/unit/top_smoke (run with +sequence_only)
measure the latency from the last sequence sample at the ADC port to the clock
in which the timestamp group reaches the registers.

.. list-table::
   :header-rows: 1

   * - Case
     - Latency
     - Limited by
   * - L = 127, P = 128
     - 520 clocks
     - the preamble first path, done 242 clocks after the window
   * - L = 31, P = 4,096
     - 281 clocks
     - the sequence check

Both were measured before the search levels were moved onto one multiplier,
which adds 36 clocks to the check, so the second case now needs about 317
clocks. Both are far inside the specification's limit of 6,656 clocks.

Ports
-----

mnr_rx_sts_place
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ctl_place_start, ctl_place_last_frame
     - in
     - Delimiter confirmation and the frame of the last delimiter symbol
   * - ctl_place_abort
     - in
     - Ends the placement (receive enable low)
   * - front_place_label_p0
     - in
     - Labels of the derotated samples
   * - place_sts_ready, sts_place_valid, sts_place_bit, sts_place_pulse
     - out, in, in, in
     - Keystream port, one bit per pulse in order
   * - place_acc_slots_p3, place_acc_done_p3
     - out
     - Four slots a clock, and a pulse when the last window position passed
   * - place_hdr_start, place_hdr_last_frame, place_hdr_offset
     - out
     - Header start, the frame that the header takes as its last delimiter
       frame, and the origin offset from P_REF - 2
   * - place_ctl_busy
     - out
     - High from the start to the end of the window and the header start

mnr_rx_sts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ctl_acc_start, ctl_acc_abort
     - in
     - Start of a frame (clears the records and any stream), and the host
       abort
   * - front_acc_lanes_p0
     - in
     - Derotated samples of the antenna, three clocks ahead of the slots
   * - place_acc_slots_p3, place_acc_done_p3
     - in
     - From mnr_rx_sts_place
   * - acc_trk_ref_p5
     - out
     - Reference-tap record of each AES block
   * - acc_chk_done_p6
     - out
     - The last write of the window has landed
   * - ctl_acc_read_start, acc_read_valid, acc_read_tap, acc_read_word, rd_acc_ready
     - in, out, out, out, in
     - Read stream of the 128 taps in order

mnr_rx_sts_check
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ctl_chk_start, ctl_chk_abort, ctl_chk_frames
     - in
     - Confirmation, abort, and the accumulated frame count F
   * - fp_chk_known, fp_chk_tap, fp_chk_early_tap, fp_chk_power
     - in
     - Preamble first path t_p, preamble early tap t_pe and p[t_p], valid
       while fp_chk_known is high
   * - acc_chk_done
     - in
     - End of the accumulation
   * - chk_acc_read_start, acc_chk_read_valid, acc_chk_read_tap, acc_chk_read_word, chk_acc_read_ready
     - out, in, in, in, out
     - Streams of both accumulators, one ready for both
   * - chk_ctl_busy, chk_ctl_done
     - out
     - Busy from the start, and a one-clock done
   * - chk_ctl_late, chk_ctl_early, chk_ctl_weak, chk_ctl_tap, chk_ctl_power
     - out
     - LATE, EARLY, WEAK, t_s and q_p, held until the next done

The receive path shares the accumulator streams between the check and the
dump (check first) and the engine stream as before. The dump sends the two
sequence estimates after the preamble estimates when the frame had a sequence
and its check ended, and zeros otherwise.

Publication
-----------

mnr_rx publishes the timestamp group with ts_valid when the first-path result
is known and, for a frame with a sequence, the check has ended. It samples
the AGC's unverified flag in that clock, so that RX_STATUS and the
UNVERIFIED counter always agree. The header group follows with valid once
the header and any payload are done, never before the timestamp group, and
the sequencer takes TAMPER and UNVERIFIED for its counters with that second
pulse.

Checks
------

The checkers mnr_rx_sts_place_chk, mnr_rx_sts_chk and mnr_rx_sts_check_chk
assert: no label more than one frame ahead, keystream bits taken in pulse
order and present before their samples, no keystream request while the
placement is stopped, the slots of a clock on distinct banks, one window end
and one header start per frame, stream reads only while the accumulation is
idle, taps streamed in order and held until taken,
one-clock records and done pulses, both accumulators in lockstep, the
reductions within 10 clocks and the passes and decision within 640 clocks.
An abort or a new start ends each of these obligations early. It empties the
stream, so a word not yet taken is dropped, and it returns the check to idle
or wait without a result (the flush of mnr_rx_sts_check).

Verification
------------

The unit test sts_accum drives the placement, both accumulators and the check
with labels, samples and keystream bits, and compares every tap of both
estimates, every tracking record, the header start and the check outputs with
a reference written from the specification. Run it with
BUILD_DIR=build/NAME scripts/sim.sh dv/unit/sts_accum.

.. list-table::
   :header-rows: 1

   * - Case
     - What it covers
   * - clean
     - L = 127, P = 128, one path on P_REF with noise
   * - slips
     - L = 31, skips and repeats, a skip in pulse 0, invalid samples, a late
       first-path result
   * - early copy
     - A copy 20 taps early and stronger than the true path (EARLY)
   * - early copy 3.4 dB down, early copy 14 dB down
     - A copy 20 taps early just below half the power of the true path, which
       the peak fraction misses and the early level must flag, and one below
       the early level, which must pass. Both outcomes are checked against
       the specification as well as against the reference
   * - late, wrong key
     - t_p ten taps early (LATE), and random polarities (WEAK)
   * - window edges, far window, late reference taps
     - P_REF = 0 and S_PRE = 0 with FP_SHIFT = 0 and a frame-number wrap,
       S_PRE = 16L, reference taps partly outside the window, FP_WINDOW = 0
   * - abort, reset
     - An abort and a reset in mid-sequence, each followed by a frame, the
       second one started in the first clock after the reset
   * - abort on a keystream request, after the request abort
     - L = 32, P = 256. An abort in the first clock from clock 700 of the
       placement in which it requests a keystream bit. The request must be
       low in that clock. A clean frame follows
   * - abort in the check, abort in a stalled read
     - L = 35, P = 128. An abort 200 clocks after the first pass of the check
       starts, after which no result may come for 700 clocks and the check
       must be idle. An abort while the estimate stream offers a word that the
       reader does not take, after which the stream must offer nothing. A
       clean frame follows both
   * - long, short code
     - L = 31, P = 4,096, the pulse shape on P_REF with a little noise
   * - full scale
     - P = 4,096 with every sample at full scale
   * - first path N dB down A taps ahead
     - Clean two-path frames, L = 31, P = 256, the weaker path 3, 6, 9 and
       12 dB below the stronger one and 5, 6, 20, 40 and 63 taps ahead of it,
       with t_p on the stronger path and t_pe on the weaker one. None may be
       flagged EARLY
   * - noisy P 128, 256 and 512
     - 200 clean frames each (+noisy_frames=N changes the count), L = 31, one
       path of amplitude 8 with uniform noise, the true path about 15.7 dB
       (P = 128 and 256) and 18.7 dB (P = 512) above the noise mean of q. At
       most 1% of each set may be flagged TAMPER

The test passes for seeds 1 to 9. In dv/unit/top_smoke two noiseless
loopback cases carry a sequence. L = 127 with P = 128 gives the exact
timestamp, STS_CHECKED without TAMPER and the exact pulse shape times 128 in
the dumped sequence estimate. L = 31 with P = 4,096 gives the same results.
Both run with the notches enabled at their reset values, and the test fails
if any notch finds a tone in the clean loopback.
