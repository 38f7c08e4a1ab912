Receive control
===============

The receive control is made of three units. The receive controller
(mnr_rx_ctrl) decides, frame by frame, what both accumulation engines do, and
reports receive events to the sequencer. The acquisition detector
(mnr_rx_acq, with mnr_rx_acq_peak, the shared CORDIC mnr_cordic and the
table mnr_rx_acq_recip) finds the peak of the differential accumulation, decides detection and loads the carrier
rate, the clock rate and the frame jump into the front end. The delimiter unit
(mnr_rx_delim) forms one decision per frame, finds and confirms the delimiter
and looks up RMARKER. The arithmetic follows the Menorca-UWB specification
(Acquisition, Channel estimator, Delimiter). This guide gives the rules that
the specification leaves open, so that you can repeat them in the reference
model.

Frame policy
------------

The controller keeps the policy of the next frame in registers (ctl_eng_mode,
ctl_eng_write, ctl_eng_block_start, ctl_eng_stream). An engine samples them in
the clock in which eng_ctl_frame_start pulses for frame f and applies them to
frame f. The controller recomputes the policy on every clock from its state,
so a state change reaches the engine if it happens at least two clocks before
the frame start. The controller counts the frames it has handed out and
expects eng_ctl_frame to follow them.

.. list-table::
   :header-rows: 1

   * - State
     - Policy of frame g
   * - Acquisition
     - ENGINE_ACQUIRE with a block phase. Phase 0 (write, store-only) follows
       receive enable, seq_rx_reacquire and every dead frame g - 1. Phase S
       is followed by phase 1, any other phase by the next one. Phase 1 sets
       block_start, and phase S is streamed if g < RX_WINDOW. While the
       detector is armed (acq_ctl_armed), phase 2 is streamed as well,
       whatever g.
   * - Settle
     - ENGINE_IDLE until the estimator start, which is ENGINE_ESTIMATE with
       write set
   * - Estimate
     - ENGINE_ESTIMATE, with write set when frame g - 1 is dead.
       ENGINE_IDLE while a delimiter candidate is pending.
   * - Finished
     - ENGINE_READ, also after seq_rx_enable falls, until the next enable
   * - Stopped, idle
     - ENGINE_IDLE

A store-only frame is therefore needed only after enable, after a
reacquisition and after a dead frame. Blocks of S frames then follow each other
without a gap, and the first frame of each block writes D := v conj(previous).
ACQ_BLOCK = 0 acts as S = 1.

A frame that starts in the clock of seq_rx_reacquire or in the clock after it
still takes the policy formed before the return. That is ENGINE_IDLE,
ENGINE_ESTIMATE or ENGINE_READ, or a phase of the abandoned block when the
return comes during acquisition. Such a frame does not end the restart. The
controller takes the block phase only from an acquisition policy, and while a
restart is pending only from a store-only one. The restart therefore ends with
a store-only frame, which is normally the first frame whose policy is formed
after the return, and the frame after it starts the block.

The front end numbers the frames of every enable from 0. It delays the
enable with its samples, so the labels of one enable can still reach the
correlators for about 20 clocks after the next enable rises, and positions in
the correlators would leave them for up to a frame after that. Because label
valid follows the delayed enable, at least one clock without labels separates
the two streams at the correlator input. The controller flushes the label
lines of both correlators in every such clock (ctl_corr_flush). It ignores
engine frame starts after an enable until two clocks after the first flush
clock at or after the enable, and front-end labels until that flush clock, so
no position of the old enable is counted, whatever the gap between the two
receives. The new labels cannot reach the engines earlier than that.

Note that frame 0 of a normal receive is dead. The sequencer loads RF_GAIN at
receive enable, and the samples are invalid for RF_SETTLE clocks after that
request is accepted, from the clock after the RF handshake. Where that falls
depends on how fast the RF port answers, but with the default RF_SETTLE of 64
it lies inside frame 0 for every code length. Frame 1 is then the store-only
frame, and
the first block is streamed in frame S + 1. A model of the receive must push
those clocks as invalid, or its block phases and every later frame number
will be one frame early.

Dead frames
-----------

A frame of the correlator output is dead when one of its outputs is invalid,
when it holds the label jump, or when a gain step spoils it. The controller
does not read validity from the correlator stream. It reads the sample-valid
bits and labels at the correlator input (front_ctl_label and
front_ctl_sample_valid must be the correlator's input of the same clock) and
applies the correlator's window rule to them.

A bad sample spoils the outputs of itself and of the 8(L - 1) samples before it.
The controller counts, per lane, the samples that carry the label frame of the
sample since the first sample of that frame, repeat lanes included. A bad
sample marks its own frame dead, and the frame before it as well when fewer than
8(L - 1) samples of its own frame came before it. A gain step (agc_ctl_step) is
treated as a bad sample on lane 0 of its clock, because the outputs whose
windows straddle it mix two gains. The jump marks the frame of lane 0 in the
jump clock. The flags of the last eight frames are kept by frame number.

The two views agree exactly, with one exception. The correlator output of
frame g - 1 can only be judged when its last samples reach the engine, which
is the clock in which frame g starts, too late for the policy register. The
front-end view sees the same bad sample K(L) + 5 clocks before its outputs
leave the correlator, and the worst case (a bad sample 8L - 9 samples into
frame g) still reaches the policy register three clocks before the engine
starts frame g. The exception is a frame shorter than 8(L - 1) samples, where
the window would reach two frames back. Only the jump can make such a frame,
and that frame and the ones before it no longer matter because acquisition has
ended. The controller reads the valid bits of antenna 0, so the AGC must mark
both antennas alike.

Acquisition
-----------

A decision is open from the start of a streamed frame b until acq_ctl_done.
With S = 1 every frame is streamed, so the controller keeps up to two open
decisions in order. The detection counts when frame b is not dead
(ctl_acq_accept). An accepted detection arms the detector and raises
acq_ctl_armed, which stays high until the next decision. That decision loads in
every case. It pulses acq_front_rate_load and acq_front_jump together, reports
detect and raises the detect event, with its own peak, angle and rates when it
detects and is accepted and not refused, and with those of the arming decision
otherwise. When the confirming peak lies within one tap of the armed one, the
CORDIC takes the mean of both peaks' D, halved with an arithmetic shift, so
that the arming block's products stay in the angle. When it lies two to four
taps away, mnr_rx_acq_peak also keeps D of the confirming frame at the armed
tap, and the CORDIC takes the mean of that D and the armed one when its
magnitude is at least a quarter of the confirming M. Two paths of nearly equal
power then keep the arming block's products although the peak moved to the
other path. acq_ctl_armed falls in the clock of that load, at ctl_acq_start and
whenever ctl_acq_enable is low. A negative decision while not armed leaves the
blocks running.

The detector latency is fixed. acq_front_rate_load pulses exactly 33 clocks
after the clock of the last stream entry (eng_acq_valid_p5) of the confirming
frame, whatever the code length and the lane of that entry. The rates and the
jump then reach the front end labels LOAD_CLOCKS = 5 clocks later.

The receive window covers frames 0 to RX_WINDOW - 1. The window closes, with
the window_closed event, as soon as the next frame to hand out is at least
RX_WINDOW, no decision is open and the detector is not armed. A decision still open at that point is
completed first, so a detection in the last block of the window is received.

The detector streams lanes from both engines and takes valid and tap from
antenna 0. A frame opens with a lane of tap 0 or 1 and closes with tap 8L - 1,
or with tap 8L - 2 when the next clock has no tap 8L - 1 (a skip over the last
tap). A stream joined in its middle is dropped without a decision. The peak
is the first tap in arrival order with the largest magnitude.

The detector computes, with M the peak magnitude, t_max its tap, Z the sum, Z_R
the sum over the refused taps (the taps t whose (t - P_REF) mod 8 is 0, 1 or 7)
and D the sum of both antennas at t_max:

.. list-table::
   :header-rows: 1

   * - Result
     - Rule
   * - Detection
     - M >= ACQ_THRESHOLD and, with CFAR enabled, 128 L M >= ACQ_ALPHA Z
   * - Angle
     - CORDIC of D below, 16 bits, read as signed for the rate
   * - Carrier rate
     - R' = R + ((angle RECIP[L]) >>> 8), modulo 2^32
   * - Clock rate
     - rho = (R' CLOCK_RATIO) >>> 16, with R' signed and CLOCK_RATIO unsigned
   * - Jump
     - P_REF - t_max, plus 8L when negative
   * - Empty grid
     - 2 Z_R < Z

R is the carrier rate of the derotator. The controller pulses ctl_acq_start
one clock after receive enable, which loads R from CARRIER_RATE. After that R
follows every load on the front end's carrier rate port (trk_acq_carrier_load
and trk_acq_carrier_rate), which carries the detector's own loads and those of
the carrier loop. A detection after a reacquisition therefore adds to the
carrier loop's last rate.

The detector refuses a detection on the acquired frame's pulse grid, and ends
that refusal, as the specification's section Acquisition states. A refused
detection neither arms nor loads. ctl_acq_start and a pulse on
trk_acq_lock_lost end the refusal, a load sets it, and otherwise a decision
with an empty grid ends it, in that order of priority. A load therefore sets
it also when its own grid is empty. The empty grid is judged at every
decision, also one without a detection and one with ctl_acq_accept low, and it
lifts the refusal for its own decision, so that decision can arm or load on
the grid. mnr_rx passes the tracking loops' loss to trk_acq_lock_lost only
while the controller has not confirmed a delimiter.

RECIP[L] = round(2^24 / (8L)) for L = 31 to 127 and 0 for other L. The table
is written by scripts/gen_acq_recip.py.
The detector uses L = 31 when CODE_LEN is below 31, in the symbol length, the
CFAR product and the table index, as the correlator and the engine do.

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
than zero.

The detector is built from two modules and the CORDIC. mnr_rx_acq_peak takes
the stream, sums the antennas, forms the magnitudes and closes the frame with
M, t_max, D at t_max, D at the armed tap, Z and Z_R. It marks the refused taps
from the low three bits of the tap and of P_REF. mnr_rx_acq forms the CFAR
compare, the empty grid, the joint angle, the rates, the arming and the loads.
The empty grid takes one shift and one compare per decision and travels to
the refusal in the CORDIC tag, so the detector latency is unchanged. Two multipliers
in mnr_rx_acq serve the ACQ_ALPHA product of the CFAR compare, the scaling of
the angle by RECIP[L] and the clock-rate product in turn. A decision passes
these stages at different clocks, and decisions are at least a frame apart, so
the loads never meet. The angle comes from mnr_cordic (see Shared CORDIC
below) set to a latency of 20 clocks, which the fixed detector latency counts
on. The CORDIC takes a new input only after the previous angle is out. The
bound checker asserts both (a_shared_single and a_cordic_free). It also
follows the refusal from the loads, the receive start, the loss of lock and the
frame's Z and Z_R, and asserts that a refused decision neither arms nor loads
its own peak (a_refused_never_arms, a_refused_loads_armed), that every other
accepted detection arms or loads its own peak (a_accepted_detection_counts) and
that Z_R never exceeds Z (a_grid_total_in_total).

Shared CORDIC
-------------

Acquisition, the notch search, the first-path angle and the tracking detector
take their angles from one vectoring CORDIC in rtl/lib, which runs the steps
above on one reused stage. mnr_cordic_stage holds the datapath. A load
normalizes and folds the input in one clock, each clock with rotate asserted
runs the iteration that the client names, and round writes the rounded angle
of the phase as it leaves that clock, so the last iteration and the rounding
can share a clock. The stage holds only data and has no reset, so the
tracking detector schedules it from the step count of its update. mnr_cordic
adds a count under reset that schedules the stage for a fixed latency, with
flush, busy and a tag that is held from the input.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Module
     - Meaning
   * - IN_WIDTH
     - both
     - Width of the signed I and Q inputs. The vector works on IN_WIDTH + 3
       bits, so no input overflows.
   * - TAG_WIDTH
     - mnr_cordic
     - Width of the tag
   * - LATENCY
     - mnr_cordic
     - Clocks from client_cordic_valid to cordic_client_valid, at least 17

.. list-table::
   :header-rows: 1

   * - Port (mnr_cordic)
     - Direction
     - Meaning
   * - client_cordic_valid, client_cordic_i, client_cordic_q,
       client_cordic_tag
     - in
     - Input vector and its tag. A valid input restarts the count, so you
       must wait until busy is low.
   * - client_cordic_flush
     - in
     - Drops the angle in flight and wins over a valid input in the same
       clock
   * - cordic_client_busy
     - out
     - High from the clock after the input until the clock before the angle
   * - cordic_client_valid, cordic_client_angle, cordic_client_tag
     - out
     - The angle, valid for one clock LATENCY clocks after the input. Angle
       and tag hold until the next angle and the next input.

The iterations run at counts 1 to 16 and the angle is rounded at count
LATENCY - 1. A latency above 17 therefore leaves the vector idle for the
clocks in between. The bound checker mnr_cordic_chk asserts that an input
comes only while busy is low and that an input which is neither flushed nor
followed by another returns its angle exactly LATENCY clocks later. The
clients use these widths and latencies:

.. list-table::
   :header-rows: 1

   * - Client
     - Module
     - Input width
     - Latency
   * - Acquisition angle of D
     - mnr_cordic
     - 24
     - 20 clocks
   * - Notch search, angle of the lag sum
     - mnr_cordic
     - 16
     - 20 clocks
   * - First-path angle of H_A conj(H_B)
     - mnr_cordic
     - 33
     - 18 clocks
   * - Tracking detector, theta_c and theta_t
     - mnr_cordic_stage, scheduled by the update's step count
     - 36
     - 17 clocks from each load

Estimator start, stop and resume
--------------------------------

After a detection, the controller waits for the jump mark in the front-end
labels. If lane 0 of the jump clock belongs to frame f_j, the estimator starts
with a writing frame at f_j + 2 (or at the next frame handed out, if that is
later). Every writing frame of the estimator sets the accumulated frame count
F (ctl_seq_frames) to 1 and restarts the delimiter unit at that frame. Each
adding frame adds one to F, which saturates at 8191. A forced gain step
(agc_ctl_forced) that arrives while the controller estimates and is not
stopped raises the agc_restart event, once for every step.

A candidate that names frame s stops the estimator after frame s, so frame
s + 1 is not accumulated. When the decision of frame s + 1 replaces the
candidate, frame s + 2 is not accumulated either. When it rejects the candidate
without a new one, the estimator resumes at frame s + 2, adding, or writing if
frame s + 1 is dead. A confirmation ends the estimate, and the policy changes
to ENGINE_READ. A read request (seq_ctl_read_request) is held until the
engines have applied ENGINE_READ, and then ctl_eng_read_start pulses once.
seq_rx_reacquire drops a held request. It also takes the controller from
ENGINE_READ back to acquisition when a header error returns the receive, in
the same way as after a delimiter timeout.

The delimiter limit is measured from the detection frame b (the streamed frame
of the detecting block). After a timeout and a reacquisition, b is the frame
of the new detection. A candidate is accepted if it names a frame s with
s - b <= RX_DELIM_LIMIT. A decision of frame s with s - b >= RX_DELIM_LIMIT
that neither confirms nor gives an accepted candidate raises delim_timeout.
A candidate on the last allowed frame is therefore confirmed by the decision
after it, even though that decision lies beyond the limit. After a timeout or
a closed window the controller holds ENGINE_IDLE until seq_rx_reacquire or the
end of enable.

Delimiter decisions
-------------------

The unit takes the records from frame ctl_delim_start_frame on and drops older
ones. The decision z, the metric M and the reference Q follow the
specification, and Q is the sum of abs(z) over the same eight decisions as M.
The rules it leaves open are these:

* The decision count restarts at every ctl_delim_start, so no frame is a
  candidate until eight decisions have been made since the last writing frame
  of the estimator.
* While a candidate is pending, the weights h of the record that became the
  candidate are used, also when a later frame replaces it. The engine holds H
  then, so these are the weights the record would carry anyway.
* A replacement is reported with candidate and reject both set, and last_frame
  names the new candidate. A rejection without a new candidate has reject
  alone, and last_frame names the rejected candidate. A confirmation has
  confirm alone.
* After a confirmation the unit takes no records until the next start.

RMARKER is the boundary time of last_frame + 1, read from the front-end
history. delim_front_lookup_frame always presents the pending candidate's
frame plus one, and the time is taken from front_delim_boundary_time in the
clock before the events. The candidate is set at least one record earlier, so
the lookup is settled by then. The events come 13 clocks after the record.

Decision arithmetic
~~~~~~~~~~~~~~~~~~~

The unit forms every value of the specification exactly, with the whole
27-bit H, but shares four 15 x 14-bit signed multipliers and a few adders over a fixed
sequence of steps. Each multiplier takes its operands from registers. The y
and H registers of the record turn one tap per product step, and the weights
go round exactly once, so they still hold the candidate's weights while a
candidate is pending.

.. list-table::
   :header-rows: 1

   * - Clock after the record
     - Work
   * - 1 to 6
     - y_I and y_Q of one tap times the high (14-bit signed) and low
       (13-bit unsigned) halves of H_I and H_Q
   * - 2 to 7
     - Sum of the high products and sum of the low products
   * - 8
     - z from the two sums. The oldest decision of the window leaves the
       reference sum of the older decisions
   * - 9
     - z enters the history, and M is formed. z is multiplied, in 14-bit
       chunks, by 256 d[7] - DELIM_BETA sign(z). The reference sum of the
       older decisions gains abs(z)
   * - 10
     - The chunk products give 256 d[7] z - DELIM_BETA abs(z)
   * - 11
     - Margin 256 M - DELIM_BETA Q, candidate and confirmation. The
       reference sum of the next window is multiplied by -DELIM_BETA
   * - 12
     - Report, and -DELIM_BETA Q of the next window is stored
   * - 13
     - Decision and events at the ports

Meanwhile, in clocks 10 to 16, the unit sums the seven older decisions of the
next window by the pattern, turning the seven-entry history once round, and
in clock 17 it adds 256 times that sum to the stored -DELIM_BETA Q. The next
decision then adds only the term of its own z. The reference sum of the older
decisions is kept as a running sum. Every sum and product is exact, so each
decision equals that of the direct rule bit for bit.

The unit is busy for 18 clocks after each record. At L = 31 a frame lasts
about 83 clocks, so about 65 clocks are left before the next record. The
constraint below on P_REF still holds, because the events keep their latency
of 13 clocks. At L = 31 with the reset P_REF of 64, the candidate reaches the
controller about 40 clocks before the engines start the next frame. At the
limit P_REF = 8L - 62 (186 at L = 31) no clock is left.

Requirements on the engine
~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine must send its reference-tap record for every frame from the
estimator start on, including the frames it does not accumulate (ENGINE_IDLE
while a candidate is pending). Such a record carries y of that frame, zero for
an invalid lane or a skipped tap, and H as it stands. Without the record of
frame s + 1 the candidate is never confirmed or rejected.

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
       delim_timeout, agc_restart, lock_lost) and F
   * - mnr_rx_ctrl
     - ctl_front_enable
     - out
     - seq_rx_enable delayed by one clock
   * - mnr_rx_ctrl, mnr_rx_corr
     - ctl_corr_flush
     - out
     - High in every clock without labels at the correlator input, clears
       the correlator label lines
   * - mnr_rx_ctrl
     - front_ctl_label, front_ctl_sample_valid, agc_ctl_step
     - in
     - Correlator input labels and sample-valid bits of the same clock, AGC
       gain-step pulse
   * - mnr_rx_ctrl
     - ctl_agc_stopped
     - out
     - Level for the AGC. High from the confirmation until the next receive
       enable.
   * - mnr_rx_ctrl
     - ctl_result_unverified
     - out
     - Level for the result collection. A step met a pending candidate and no
       writing frame followed it, or a step without agc_ctl_forced came within
       1,024 clocks after the confirmation.
   * - mnr_rx_ctrl
     - eng_ctl_frame_start, eng_ctl_frame
     - in
     - Engine frame start
   * - mnr_rx_ctrl
     - ctl_eng_mode, ctl_eng_write, ctl_eng_block_start, ctl_eng_stream,
       ctl_eng_read_start
     - out
     - Frame policy of both engines and read start
   * - mnr_rx_ctrl, mnr_rx_acq
     - ctl_acq_start, ctl_acq_enable, ctl_acq_accept, ctl_acq_frame,
       acq_ctl_done, acq_ctl_result, acq_ctl_armed
     - both
     - Receive start, decision handshake, armed level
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
     - trk_acq_carrier_load, trk_acq_carrier_rate, trk_acq_lock_lost
     - in
     - Every carrier rate load presented to the derotator, loss of lock
       before the delimiter confirmation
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

* Records reach the delimiter unit at least 12 clocks apart, so the step
  sequence of a record is free when the next one arrives (a_sequencer_free),
  and the window sums are ready before its z enters (a_window_ready).
* A candidate for frame s must reach the controller before the engines start
  frame s + 1 (a_stop_in_time). The record leaves the engine six clocks after
  the clock in which tap P_REF + 1 enters it, the delimiter adds 13 clocks and
  the controller two, and the engine samples the policy in the clock after the
  first position of a frame enters it. The first position of frame s + 1 must
  therefore enter 20 clocks or more after tap P_REF + 1, which holds with one
  clock NCO skip for P_REF up to 8L - 62 (specification, Acquisition).
* Both engines stream and report in lockstep.
* At most two detector decisions are open (a_decisions_bounded).

Tests
-----

The tests run with scripts/sim.sh from random initial state, with the bound
checkers. Expected values come from models in the testbenches, written from
the specification and this guide.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Result
   * - dv/unit/acq_detect
     - 24,113 CORDIC inputs over the whole circle, bit for bit against the
       rule above and within 2^-12 turn (worst error 0.064 of the bound).
       80 streamed frames with random D, L = 31, 127 and random, skips,
       repeats, a skipped last tap, ties and CFAR thresholds on both sides
       of the boundary, against a model of M, t_max, Z, Z_R, detection,
       refusal, arming, the joint angle, both rates and the jump. Eight
       receive starts with CARRIER_RATE near zero, near +2^31 and near
       -2^31, and chains of detections within one receive (30 rate loads, 3
       of them wrapping, 11 taking the arming decision's values, 17
       refusals ended by an empty grid). Directed confirmations by a
       refused decision, by a miss and on the armed tap, and a carrier loop
       rate as the base after a return to acquisition. Directed frames on
       the acquired grid, with the refused taps strong and the others weak
       (dense) or the reverse (empty): dense frames refused, an empty
       decision without a detection after which a dense detection arms and
       loads, an empty detection on the grid that arms, 2 Z_R = Z (refused)
       and 2 Z_R = Z - 1 (arms), dense frames that arm and load after a
       loss of lock and are refused after that load, an empty grid on a
       dead frame (ctl_acq_accept low) after which a dense detection arms,
       and a frame with Z = 0 whose peak on the grid is refused. Six noisy
       L = 31 preambles entering in the
       last frame of a block or just after it, correlated and accumulated
       in the testbench, which must load the true tap and a rotation within
       0.01 turn (3 of them arm off the peak). A disable in the middle of a
       stream.
     - Passed
   * - dv/unit/delim_detect
     - 76 channel scenarios (preamble decisions positive and growing, the
       delimiter signed by the pattern, silent guard, noise of 5 to 120% of
       the strongest tap): 16-symbol preambles with L = 127, L = 31 with
       DELIM_SHIFT 12, eight weak L = 31 frames with DELIM_SHIFT 18 to 21
       that must confirm on the last delimiter symbol, restarts 3 to 12 frames before the delimiter, random
       L, shifts and DELIM_BETA, frame numbers across the wrap, and garbage
       H in stopped frames. Directed decisions for a rejection without a new
       candidate and resumption, a replacement, M on the threshold and one
       step below it, a pattern within eight decisions of a restart, silence,
       an inverted pattern and DELIM_BETA 0 and 255. Every decision, event
       and RMARKER is compared with a model of the rule.
     - Passed. All 76 channel scenarios confirm on the true last delimiter
       symbol
   * - dv/unit/rxctrl_policy
     - Stand-in front end and engine with the correlator and engine latency
       for L = 31. Policy of every frame and every event against a model
       that finds dead frames by the correlator window rule, for invalid
       samples in a block and in the streamed frame, bad samples 8L - 9 and
       8L - 8 samples into a frame, and at taps that a skip or a repeat
       earlier in the frame moves across that boundary, gain
       steps during estimation, reject and resume, a candidate on the last
       allowed frame and one after it with reacquisition, a timeout followed
       by reacquisition and a candidate on the last allowed frame of the new
       detection, returns whose next frame starts in the clock of
       seq_rx_reacquire, one clock or two clocks later (after a timeout,
       during the estimate, after the confirmation and during acquisition),
       settle-time samples in frame 0, a closing window,
       detection in the last block of the window and S = 1. Steps without
       the forced mark (notch restart requests) during accumulation, after
       the confirmation inside and past the 1,024-clock settle window, and in
       each of frames 18 to 27 around a chain of candidates and its
       rejection, forced steps in frames 22 to 27 around a candidate that is
       confirmed, with ctl_result_unverified against the model's mark, and loss-of-lock pulses in acquisition and after the
       confirmation with the lock_lost event. Four scenarios
       run with the real delimiter unit, whose decisions are checked against
       the rule: a clean delimiter, a rejection without a new candidate and
       resumption, a replacement, and a gain-step restart
     - Passed

The result collection has a directed test of its own, dv/unit/rx_result. It
drives mnr_rx_result with a stand-in sequencer that drops the enable one clock
after a failed header, and compares every published group with the loss table
of the specification: a loss in the sequence that waits for the check, with a
flagging check, with a header result during the wait and with the check done
in the same clock, a loss before the first path is done, in the header, in the clock of a good and of
a failed header result, in the payload, in the clock of the payload result,
after the header group and with the enable low, and the notch mark before and
after the timestamp group. The bound checker runs with it. The test passes.
Its expected values were written with the RTL of the unit, not from an
independent model, so it does not check the design against a second reading
of the specification.

The decision weighs y by the whole estimate H. With the earlier rule,
which shifted H down to 16-bit weights by DELIM_SHIFT, the weights rounded
to zero or one early in short or weak frames. A window of a few positive
decisions on the +1 positions of the pattern and zeros elsewhere then passed
the threshold, because zeros add nothing to Q. With that rule in both the
unit and its model, this test confirmed two heavy-noise scenarios (L = 127,
noise 100% and 120%) 31 and 46 frames early, although their decisions carried
the signal.

Receive results
---------------

The receive path top (mnr_rx) collects the results for the sequencer. The
first-path search normally ends long before the header, and the register file
takes the whole result on its valid bit. You therefore get one valid pulse,
together with the fp_done event, in the later of the two clocks in which the
first-path result and the header result are done. The header fields and
header_ok are presented in the clock of header_done as well. A receive that
ends before both are done publishes no result.

The unverified bit of the result is the AGC level agc_seq_unverified or the
controller level ctl_result_unverified, taken when the timestamp group is
published. agc_seq_unverified is set by a forced gain step reported while
ctl_agc_stopped is high (see the AGC loop guide), and a forced step reported
before that point only restarts the estimator. ctl_result_unverified is set
by any step that reaches the controller in the clock of a candidate event or
while the candidate holds the estimator (stopped), and by a step without
agc_ctl_forced, normally a notch restart request, in the 1,024 clocks after
the confirmation event, which a counter from the confirmation measures. A
writing frame of the estimator clears it, and a step in the same clock wins.
It is cleared at receive enable and at seq_rx_reacquire.

A loss of lock (trk_ctl_lock_lost) while the controller is finished raises
the lock_lost event in the next clock, and the result collection ends the
frame from it as the specification's section Loss of lock after the delimiter
states. Before the header result it holds the loss until the timestamp group
is published, so a finished sequence check keeps its verdict, and then
presents header_done with header_ok low and publishes the header group with
lock_lost set in that clock. The sequencer then ends the receive with
HEADER_ERROR, or returns it to acquisition inside the window. After a good
header it
clears payload_ok and sets lock_lost in the header group, which comes at the
end of the payload. lock_lost_event of the result counts LOCK_LOST in the
register file. The bound checker mnr_rx_result_chk asserts the published
header group with the header end, the fall of the enable or seq_rx_reacquire
one clock later, no timestamp group after that, and a header group within
86 (8 LENGTH + 22) + 1,024 clocks of a loss in the payload.

seq_rx_reacquire restarts the result collection as a receive enable does, and
no group, header end or lock_lost_event is presented in its clock. A header
error inside the window therefore leaves nothing of the abandoned frame for
the next frame of the same receive. The sequencer clears the registers and
the record itself (specification, Return to acquisition).

The dump unit is aborted by seq_dma_abort, which the sequencer pulses for a
failed or aborted operation, so a dump cut by a bus timeout or an ABORT leaves
the unit idle for the next one. The first-path unit, the sequence placement
and check, the header demodulator and the payload decoder are aborted when
seq_rx_enable falls and at seq_rx_reacquire. The tracking loops take
seq_rx_reacquire like the controller's delim_timeout and go to Off.

Whole receive path
------------------

The units have been run together at the top level by dv/unit/top_smoke, a
noiseless DAC to ADC loopback of L = 31 and L = 127 frames with N = 64 and
P = 0. It measured the detector latency given above. Its AGC cases, described
in the AGC loop guide, run the AGC in the loop and include a forced gain step
during accumulation, which restarts the estimator and raises agc_restart once.
No synthesis or timing run has been made.
