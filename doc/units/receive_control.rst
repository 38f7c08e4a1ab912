Receive control
===============

The receive control is made of three units. The receive controller
(mnr_rx_ctrl) decides, frame by frame, what both accumulation engines do, and
reports receive events to the sequencer. The acquisition detector
(mnr_rx_acq, with mnr_rx_cordic and the table mnr_rx_acq_recip) finds the
peak of the differential accumulation, decides detection and loads the carrier
rate, the clock rate and the frame jump into the front end. The delimiter unit
(mnr_rx_delim) forms one decision per frame, finds and confirms the delimiter
and looks up RMARKER. The arithmetic follows the Menorca-UWB specification
(Acquisition, Channel estimator, Delimiter). This guide gives the rules that
the specification leaves open, so that you can repeat them in the reference
model.

Frame policy
------------

The controller keeps the policy of the next frame in registers (ctl_eng_mode,
ctl_eng_write, ctl_eng_stream). An engine samples them on the clock in which
eng_ctl_frame_start pulses for frame f and applies them to frame f. The
controller recomputes the policy on every clock from its state, so a state
change reaches the engine if it happens at least two clocks before the frame
start. The controller counts the frames it has handed out and expects
eng_ctl_frame to follow them.

The controller learns about disturbed frames from the labels at the front-end
output, which run about one symbol ahead of the engines. A frame is disturbed
when any of its labelled lanes has its sample-valid bit low, when it contains
the jump, or when agc_ctl_step pulses while lane 0 carries its label. The
flags of the last eight frames are kept by frame number.

.. list-table::
   :header-rows: 1

   * - State
     - Policy of frame g
   * - Acquisition
     - ENGINE_ACQUIRE. The block phase is 0 (writing) after enable, after
       seq_rx_reacquire, when frame g - 1 is disturbed, or after phase S.
       Otherwise it is the previous phase plus one. Phase S is streamed if
       g < RX_WINDOW.
   * - Settle
     - ENGINE_IDLE until the estimator start, which is ENGINE_ESTIMATE with
       write set
   * - Estimate
     - ENGINE_ESTIMATE, with write set when frame g - 1 is disturbed.
       ENGINE_IDLE while a delimiter candidate is pending.
   * - Finished
     - ENGINE_READ
   * - Stopped, idle
     - ENGINE_IDLE

A block is therefore one writing frame followed by S adding frames, and the
last adding frame is streamed. Blocks follow each other without a gap, so each
block costs S + 1 frames. ACQ_BLOCK = 0 acts as S = 1.

Acquisition
-----------

A decision is pending from the start of a streamed frame b until acq_ctl_done.
The detection counts when frame b is not disturbed (ctl_acq_accept). An
accepted detection pulses acq_front_rate_load and acq_front_jump together and
raises the detect event. A negative decision leaves the blocks running.

The receive window covers frames 0 to RX_WINDOW - 1. The window closes, with
the window_closed event, as soon as the next frame to hand out is at least
RX_WINDOW and no decision is pending. A decision pending at that point is
completed first, so a detection in the last block of the window is received.

The detector streams lanes from both engines and takes valid and tap from
antenna 0. A frame opens with a lane of tap 0 or 1 and closes with tap 8L - 1,
or with tap 8L - 2 when the next clock has no tap 8L - 1 (a skip over the last
tap). A stream joined in its middle is dropped without a decision. The peak
is the first tap in arrival order with the largest magnitude.

The detector computes, with M the peak magnitude, t_max its tap, Z the sum and
D the sum of both antennas at t_max:

.. list-table::
   :header-rows: 1

   * - Result
     - Rule
   * - Detection
     - M >= ACQ_THRESHOLD and, with CFAR enabled, 128 L M >= ACQ_ALPHA Z
   * - Angle
     - CORDIC of D below, 16 bits, read as signed for the rate
   * - Carrier rate
     - R = (angle RECIP[L]) >>> 8, sign-extended to 32 bits
   * - Clock rate
     - rho = (R CLOCK_RATIO) >>> 16, sign-extended to 32 bits
   * - Jump
     - P_REF - t_max, plus 8L when negative

RECIP[L] = round(2^24 / (8L)) for L = 31 to 127 and 0 for other L. The table
is written by scripts/gen_acq_recip.py.

The CORDIC works on the 24-bit I and Q of D as follows. You must repeat these
steps exactly to match the angle bit for bit.

#. If I = Q = 0 the angle is 0.
#. Let u = abs(I) OR abs(Q) as a 24-bit number and k its count of leading
   zeros. Set x = I 2^k and y = Q 2^k.
#. If x < 0, negate x and y and start the phase at 2^19, otherwise at 0.
#. For i = 0 to 15, with both shifts taken from the old x and y: if y >= 0,
   x += y >>> i, y -= x >>> i and the phase gains A[i], otherwise
   x -= y >>> i, y += x >>> i and the phase loses A[i]. The phase is modulo
   2^20.
#. The angle is (phase + 8) >> 4, modulo 2^16.

A[i] = round(2^20 atan(2^-i) / (2 pi)). All shifts are arithmetic. The
result is within 2^-12 turn of the true angle of (I, Q) for every input other
than zero. The worst error seen in the unit test was 0.064 of that bound.

Estimator start, stop and resume
--------------------------------

After a detection, the controller waits for the jump mark in the front-end
labels. If lane 0 of the jump clock belongs to frame f_j, the estimator starts
with a writing frame at f_j + 2 (or at the next frame handed out, if that is
later). Every writing frame of the estimator sets the accumulated frame count
F (ctl_seq_frames) to 1 and restarts the delimiter unit at that frame. Each
adding frame adds one to F, which saturates at 8191. A restart after a
disturbed frame raises the agc_restart event once for each run of consecutive
restarts.

A candidate that names frame s stops the estimator after frame s, so frame
s + 1 is not accumulated. A rejection without a new candidate resumes the
estimator at the next frame handed out, adding, or writing if the frame before
it is disturbed. A confirmation ends the estimate, and the policy changes to
ENGINE_READ. A read request (seq_ctl_read_request) is held until the engines
have applied ENGINE_READ, and then ctl_eng_read_start pulses once.

The delimiter limit is measured from the detection frame b (the streamed frame
of the detecting block). A candidate is accepted if it names a frame s with
s - b <= RX_DELIM_LIMIT. A decision of frame s with s - b >= RX_DELIM_LIMIT
that neither confirms nor gives an accepted candidate raises delim_timeout.
A candidate on the last allowed frame is therefore confirmed by the decision
after it, even though that decision lies beyond the limit. After a timeout or
a closed window the controller holds ENGINE_IDLE until seq_rx_reacquire or the
end of enable.

Delimiter decisions
-------------------

The unit takes the records from frame ctl_delim_start_frame on and drops older
ones. The weights are h = sat16(H >>> DELIM_SHIFT) from the record, except
while a candidate is pending. Then the weights of the record that became the
candidate are used, because the estimator holds H and the engine record of a
stopped frame need not carry it. The decision z and the metric M follow the
specification. The rules it leaves open are these:

* A takes the value of the first decision after a start and is averaged from
  then on.
* No frame is a candidate until eight decisions have been made since the start.
* A rejected candidate and a new candidate can come from one decision. The
  event then has reject and candidate set and last_frame names the new
  candidate. Otherwise last_frame names the candidate that is confirmed or
  rejected.
* After a confirmation the unit takes no records until the next start.

RMARKER is the boundary time of last_frame + 1, read from the front-end
history. The frame number is presented on delim_front_lookup_frame and the
time is taken from front_delim_boundary_time one clock later. The events come
11 clocks after the record.

Note that, as specified, a rejection always comes with a new candidate. The
reference A does not change during a candidate and the new metric is at least
the old one, so it passes the threshold again. The resume path is tested with
a stand-in delimiter.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Port
     - Direction
     - Meaning
   * - mnr_rx_ctrl
     - seq_rx_enable, seq_rx_reacquire, seq_ctl_read_request
     - in
     - Enable level, return to acquisition, read request
   * - mnr_rx_ctrl
     - ctl_seq_event, ctl_seq_frames
     - out
     - mnr_rx_event_t pulses (detect, window_closed, delim_confirm,
       delim_timeout, agc_restart) and F
   * - mnr_rx_ctrl
     - ctl_front_enable
     - out
     - seq_rx_enable delayed by one clock
   * - mnr_rx_ctrl
     - front_ctl_label, front_ctl_sample_valid, agc_ctl_step
     - in
     - Front-end labels and sample-valid bits, AGC gain-step pulse
   * - mnr_rx_ctrl
     - eng_ctl_frame_start, eng_ctl_frame
     - in
     - Engine frame start
   * - mnr_rx_ctrl
     - ctl_eng_mode, ctl_eng_write, ctl_eng_stream, ctl_eng_read_start
     - out
     - Frame policy and read start
   * - mnr_rx_ctrl, mnr_rx_acq
     - ctl_acq_enable, ctl_acq_accept, ctl_acq_frame, acq_ctl_done,
       acq_ctl_result
     - both
     - Decision handshake
   * - mnr_rx_ctrl, mnr_rx_delim
     - ctl_delim_enable, ctl_delim_start, ctl_delim_start_frame,
       delim_ctl_decision, delim_ctl_decision_frame, delim_ctl_event
     - both
     - Start, decisions and mnr_delim_event_t
   * - mnr_rx_acq
     - eng_acq_valid, eng_acq_tap, eng_acq_d
     - in
     - Per antenna and lane, D with I in bits 45:23 and Q in bits 22:0
   * - mnr_rx_acq
     - acq_front_rate_load, acq_front_carrier_rate, acq_front_clock_rate,
       acq_front_jump, acq_front_jump_offset
     - out
     - Rate and jump loads, one pulse
   * - mnr_rx_delim
     - eng_delim_ref
     - in
     - mnr_ref_taps_t of both antennas
   * - mnr_rx_delim
     - delim_front_lookup_frame, front_delim_boundary_time
     - out, in
     - Boundary-time lookup

Constraints
-----------

You must keep these, and the bound checkers flag a violation:

* Records reach the delimiter unit at least 12 clocks apart.
* A candidate for frame s must reach the controller before the engines start
  frame s + 1 (a_stop_in_time). With the 11-clock delimiter latency and the
  two clocks of the controller, P_REF must stay about 40 taps plus three times
  the engine record latency below 8L.
* Both engines stream and report in lockstep.

Tests
-----

The tests run with scripts/sim.sh from random initial state, with the bound
checkers.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Result
   * - dv/unit/acq_detect
     - 24,113 CORDIC inputs over the whole circle, bit for bit against the
       rule above and within 2^-12 turn. 80 streamed frames with random D,
       L = 31, 127 and random, skips, repeats, a skipped last tap, ties and
       CFAR thresholds on both sides of the boundary, against a model of M,
       t_max, detection, angle, both rates and the jump. A disable in the
       middle of a stream.
     - Passed
   * - dv/unit/delim_detect
     - 40 scenarios of preamble, delimiter and silence with noise, saturating
       weights, random DELIM_BETA, restarts, frame numbers across the wrap,
       garbage H in stopped frames and a rejected candidate, against a model
       of the decision rule and RMARKER
     - Passed
   * - dv/unit/rxctrl_policy
     - Stand-in front end and engine. Policy of every frame and every event
       against a model, for a clean frame, invalid samples in a block and in
       the streamed frame, gain steps during estimation, reject and resume,
       a candidate on the last allowed frame and one after it with
       reacquisition, a closing window, detection in the last block of the
       window and S = 1
     - Passed

Units have not yet been run together with the real front end and engines, and
no synthesis or timing run has been made.
