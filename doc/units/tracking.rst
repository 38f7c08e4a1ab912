Tracking loops
==============

The tracking unit (mnr_rx_track) keeps the carrier NCO of the derotator and
the clock NCO of the labels on the received signal once acquisition has
loaded its estimate. It runs a second-order carrier loop and a second-order
clock loop. They are updated once per symbol from the engine's reference-tap
record in the preamble, once per AES block in the sequence, and once per
1,024 samples from the demodulator's decision-directed records in the header
and payload. The unit also works out the fractional-timing correction that the
first-path unit adds to the timestamp, and it reports a loss of lock from the
acquisition load to the end of the payload. The arithmetic is defined in the Menorca-UWB
specification (Receive datapath: Tracking loops, Clock NCO, labels and slips,
and First path and timestamp). This guide covers the structure, the clock
timing and the settings.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - mnr_rx_track
     - Loop states, record selection, the step count of the update, the
       loads to the front and the timestamp correction
   * - mnr_rx_track_phase
     - Reference and boundary phase histories (8 frames each, by frame
       number), the engine policy of the current frame, the phase sums S and
       N, the window of the last eight phases with their frame numbers, and
       the weighted sums S_w and N_w
   * - mnr_rx_track_detect
     - Shifts of the record into 16 bits, the sums c_I, c_Q and E through two
       shared multipliers, one term a clock, the sign flip by the decision,
       and the schedule of the shared CORDIC stage (mnr_cordic_stage), which
       forms theta_c and then theta_t
   * - mnr_rx_track_filter
     - Error scaling, the loop filters, the implied clock rate A(I_c) and the
       new rates, on the detector's multipliers and one gain shifter
   * - mnr_rx_header_track
     - In the header demodulator, the data records: the popped tap sums at
       the three reference taps, flipped by the bit's soft value, summed over
       eight payload periods, with the phase of the clock after the span
   * - mnr_rx_track_divide
     - Sequential restoring divider with rounding, one quotient bit a clock,
       shared by the template phase and the correction
   * - mnr_rx_acq_recip
     - The acquisition's RECIP[L] table, instantiated again here

An update runs as a fixed sequence of steps, each at a set value of the step
count that starts with the record. The arithmetic is shared over the steps: two 17 x 18
signed multipliers, one accumulator adder, one CORDIC stage and one 32-bit
gain shifter. Each stage holds at most one multiply or two adds. The record's
Y values are captured in its own clock. H is read in place from the register
that keeps the estimate of the last estimator record, so that register must
not change while the terms are formed (clocks r + 1 to r + 21). Estimator
records come at least 82 clocks apart and stop at the delimiter, so this holds
in normal operation, and the checker asserts it. The implied clock rate
A(I_c) is a 32 x 16 product, formed as two 16 x 16 halves on the two
multipliers in the same clock.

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
     - Configuration. The unit reads code_len, p_ref, clock_ratio,
       sts_pulses, track_enable, the four preamble gain shifts and the four
       sequence gain shifts.
   * - ctl_trk_enable
     - in
     - Receive enable level of the front end
   * - ctl_trk_timeout
     - in
     - The receive controller's delim_timeout to the sequencer, which also
       follows a loss of lock
   * - acq_trk_rate_load, acq_trk_carrier_rate, acq_trk_clock_rate
     - in
     - Acquisition's rate load, passed on to the front in the same clock
   * - front_trk_label_p0, front_trk_phase_p0
     - in
     - Labels and the reduced clock NCO phase of the same clock. The phase
       is also delayed by five clocks for the sequence records.
   * - eng_trk_frame_start, eng_trk_frame, ctl_trk_eng_mode,
       ctl_trk_eng_write
     - in
     - Engine frame start and the policy that the engine samples with it
   * - eng_trk_ref_taps
     - in
     - Reference-tap record of both engines (antenna 0 gives valid and frame)
   * - sts_trk_ref
     - in
     - Partial sequence correlation of one AES block per antenna
   * - hdr_trk_ref, hdr_trk_phase
     - in
     - Data record of one header bit or eight payload periods per antenna
       (antenna 0 gives valid), and tau16_e of the clock after its span
   * - delim_trk_event
     - in
     - Delimiter candidate, confirmation, rejection and the last frame
   * - trk_front_carrier_load, trk_front_carrier_rate
     - out
     - Carrier rate load to the derotator
   * - trk_front_clock_load, trk_front_clock_rate
     - out
     - Clock rate load to the clock NCO
   * - track_fp_correction
     - out
     - Timestamp correction C in time units, signed 16 bits, for the
       first-path unit and RX_TIMING_CORRECTION
   * - trk_result_clock_rate
     - out
     - F + I_t at the last confirmation, for RX_CLOCK_RATE
   * - trk_ctl_lock_lost
     - out
     - One-clock loss of lock, in the clock where the update's loads would
       have been presented. It can come in Track, Sequence and Data.

Timing
------

Count the clocks from the clock r in which the engine presents an accepted
record.

.. list-table::
   :header-rows: 1

   * - Clock
     - Step
   * - r
     - Record accepted and its Y values captured, weights formed, phase sums
       updated at the clock edge
   * - r + 1
     - Divider starts on S and N, the shifts k_y and k_h are found
   * - r + 2 to r + 24
     - Twenty terms, one a clock: operands scaled, two products, the pair sum
       and the accumulation. The carrier terms come first, so c_I and c_Q are
       complete at r + 17 and E at r + 25.
   * - r + 17 to r + 33
     - Carrier vector flipped, normalized and rotated, theta_c ready at r + 34
   * - r + 32
     - Template phase tau_H ready
   * - r + 34 to r + 50
     - Timing vector flipped, normalized and rotated, theta_t ready at r + 51
   * - r + 34 to r + 40
     - Carrier rate step, I_c, R and A(I_c)
   * - r + 51 to r + 58
     - Clock error, clock rate step, I_t and rho
   * - r + 64
     - Carrier and clock loads presented to the front

Every update therefore takes 64 clocks, and the unit takes the next record
from clock r + 64 on. At the shortest code (L = 31) a frame of 248 samples
lasts 82 or 83 clocks, so the next preamble record arrives at least 18 clocks
after the loads. Sequence and data records come much further apart. The
checker asserts that no record of a kind the state takes arrives while an
update is in flight.

A sequence record arrives 5 clocks after the front output clock that carries
the block's last sample at window tap S_PRE + 1, so the unit keeps the phase
of the last five clocks and reads the oldest one with the record.

The front applies a load in clock n from its output clock n + 5, as its guide
states for rate loads. The hold load is presented in the clock after the
candidate event, and an acquisition load passes through in its own clock.
The weighted sums need three clocks after the confirmation event to follow
its last frame, so the correction is ready 35 clocks after that event.

Normal operation
----------------

You enable the receiver as usual. The unit stays off until acquisition loads
its rates, which also pass straight through to the front. From then on every
estimator frame gives one update of both loops, loaded 64 clocks after its
record. The carrier loop moves the derotator rate, and the clock loop moves
the clock rate around the rate that the carrier integrator implies through
CLOCK_RATIO. Because the carrier loop measures frequency far more finely than
the early-late detector can, the clock loop mainly corrects timing phase.

A delimiter candidate puts both loops on hold. In the next clock the unit
loads the integrators alone (R = I_c and rho = F + I_t), so no proportional
kick stays in the rates through the guard. A rejected candidate resumes
tracking. At the confirmation the unit forms the correction from the phase
sums of the accumulated frames and the boundary phase of the RMARKER frame.

With a sequence, each AES block record then updates both loops. A block spans
16,384 samples, so the rate steps are 4 theta_c and 4 eps in place of the
symbol steps, and the loops use the sequence shifts, because with the
preamble ones they would keep only 1/16 of their bandwidth. The block's phase
is referred to its middle, 8,128 samples before its last sample, and compared
with the weighted mean phase of the correction, as for a data record. The
update of the last block loads the integrators alone, like the hold load, so
no proportional kick stays in the rates through the gap before the first data
record. Without a sequence the loops stay on hold until the first header
record.

Through the header and payload the loops follow data records. The header
demodulator forms a record for every header bit and for every eight payload
periods, from the same tap sums its RAKE uses, each flipped by the sign of its
soft value. The record goes through the preamble detectors against the H of
the last estimator record. Its phase is referred to the middle of its span and
compared with the weighted mean phase of the correction, where the pulse of H
sits. Both loops then step with the preamble shifts, with a rate step of 64
times the error angle. A record spans 1,024 samples, close to one symbol at
L = 127, so the loop bandwidths in time match the preamble ones there and are
8L/1,024 of them at shorter codes. Records come every 341 clocks, so none is
passed over for an update in flight.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Field
     - Reset
     - Meaning
   * - TRACK_ENABLE
     - 1
     - Loads the loop rates into the NCOs
   * - CARRIER_KP, CARRIER_KI
     - 4, 8
     - Right shifts of the carrier rate step in the proportional and
       integral paths
   * - CLOCK_KP, CLOCK_KI
     - 6, 14
     - Right shifts of the clock rate step in the proportional and integral
       paths
   * - SEQ_CARRIER_KP, SEQ_CARRIER_KI
     - 0, 3
     - The carrier shifts in the Sequence state
   * - SEQ_CLOCK_KP, SEQ_CLOCK_KI
     - 4, 10
     - The clock shifts in the Sequence state

A shift of k takes 2^-k of the step that would remove the error within one
symbol, within one block in the sequence, or within one data record. The
damping factor of a loop is 2^(KI/2 - KP - 1), so keep KI at least 2 KP. The
clock reset values are deliberately weak. The clock rate follows the carrier
integrator through CLOCK_RATIO, and at -15 dB the early-late error of one
symbol has a spread of about a third of a sample, so a stronger clock loop
only moves the timing phase with noise. Raise CLOCK_KI towards 2 CLOCK_KP only
when CLOCK_RATIO is not known exactly.

The sequence shifts are larger because a block is 16 symbols long at
L = 127 and the preamble can leave part of the acquisition error in the
carrier integrator. At SEQ_CARRIER_KP = 0 the proportional path takes out the
whole phase error of one block over the next, which is what keeps the phase
within 1/8 turn when the preamble leaves 0.06 turn a block. The sequence
clock shifts follow the KI = 2 KP rule for a damping of 1.

Special cases
-------------

- An acquisition load, a delimiter event, a delimiter timeout or receive
  enable low drops the update in flight, integrators included. Every step of
  the update runs at a set value of the step count, and the event clears the
  count. A delimiter timeout also puts the unit in Off, so nothing loads after
  a return to acquisition.
- A record that arrives while an update is in flight is not used for the
  loops. Records come once per symbol, at least 82 clocks apart, so this
  happens only around a label jump, which falls outside the estimator frames.
- A replaced or rejected candidate can leave one or two delimiter frames out
  of H. The weights of the correction follow the frame numbers in the phase
  window, so only the accumulated frames count. When the weight sum N_w is
  below one, the correction is zero.
- With TRACK_ENABLE clear, the rates stay as acquisition loaded them, while
  the phase sums and the correction still run.
- Six preamble records out of the last eight with a decision below zero mean
  that the carrier loop has slipped by half a turn. The update that finds this
  loads nothing, the unit goes to Off and pulses trk_ctl_lock_lost. The
  receive controller turns the pulse into a delimiter timeout, so inside an
  open window the sequencer counts DELIM_TIMEOUT and acquisition starts again,
  and its load puts the unit back in Track.
- After the confirmation the flag history starts again, and three flags out
  of the last eight sequence records mean a loss of lock. A sequence record
  is flagged by a decision below zero or a carrier error beyond 3/16 turn.
- Data records are read modulo half a turn, so a loop still pulling in after
  a short preamble can carry up to about 0.2 turn into the header without
  having slipped. The unit therefore watches the jumps of the data error
  instead of its size. It keeps theta_c of the last data update that stood
  and a signed wrap count. A change of more than a quarter turn between two
  data records counts one wrap, up or down by its sign, and a count of two
  either way means a loss of lock. A noise excursion past the quarter turn
  and back cancels itself. The unit reacts as in the preamble, and the
  receive controller ends the frame.

Verification
------------

The checker mnr_rx_track_chk asserts one update at a time, an update that
ends before the next record the state takes, an estimate register that holds
still while the terms are formed, a free divider at every start, commits only in the state that took the record, no commit while
off or on hold, the hold load of the integrators, a load only after a hold or
a commit, a quiet unit while the receiver is off, a correction within 40
clocks of the confirmation and within its range, the integrators alone after
the last sequence block, and a loss of lock only in Track, Sequence or Data,
followed by Off and no load. For the data records it asserts a loss only on a
wrap, a wrap count within one either way while in Data, a window of eight
that data updates leave alone, and a wrap count that other updates leave
alone.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - track_loop
     - A closed loop between the unit and a testbench signal model at
       +35 ppm and -35 ppm with the specification's pulse, two antennas and
       noise. Every load is compared, value and clock, with a reference
       written from the specification, and the correction and RX_CLOCK_RATE
       after each confirmation. The receptions cover two sets of gains, a
       rejected candidate, candidates replaced one symbol early after 8 to
       40 preamble frames, the delimiter's -1 symbols, the data state and
       TRACK_ENABLE clear. The carrier rate, clock rate and pulse position
       must settle within stated bounds. Sequences of 32 blocks (P = 4,096)
       run at L = 31, 64 and 127 at both offsets with the reset gains, each
       block advancing the signal by 16,384 samples, and the carrier phase
       against H must stay within 1/8 turn in every block and the rates and
       the pulse must settle at the end of the sequence. A reception at
       +40 ppm with the acquisition 33,500 units off (1.2 ppm on the
       testbench's 6.5 GHz carrier), 30 preamble updates and 32 blocks at
       L = 127 holds the sequence to the same bounds, with no bound on the
       preamble's rates. Three receptions
       (L = 127 at +35 and -35 ppm, one with a sequence, and L = 31) step the
       transmitter clock by 8,000 (2^-32 per sample, 1.9 ppm) at the header
       and run 2,052 data records, as many as the longest payload gives. The
       carrier phase must stay within 1/8 turn and the pulse within 1/4 sample
       in every record, and the rates must settle as in the preamble. A step
       from +20 to +30 ppm after 24 preamble frames must give exactly one loss
       of lock within 12 frames. The same step at the start of a 32-block
       sequence must lose the lock within 16 blocks, and at the start of the
       data within 40 records, as must a step from +20 to +10 ppm there,
       which wraps the other way. Two receptions at +20 ppm with the
       acquisition's carrier load 75,000 units off (2.2 ppm of an 8 GHz
       carrier), 10 preamble frames and the delimiter before 100 data records
       at L = 127 carry almost 0.2 turn into the header and must keep the
       lock. No reception without a step may give a loss. Two receptions
       (L = 31 and L = 127) meet an acquisition load, a candidate and a delimiter timeout in the middle of the timing detector,
       20 clocks after a record while E is summed and 45 clocks after one
       while its CORDIC runs. The dropped update must load nothing, the
       candidate's hold load must hold the integrators without it, and the
       next updates must match the reference from the rates the event left.
   * - header_demod
     - Besides the soft values and the CRC, every data record of the header
       is compared with the testbench's sign-corrected tap sums and with the
       phase of the clock that carries the first sample of the next bit.

Limitations
-----------

- A data record whose span holds a slip mixes pulses on both sides of the
  half-sample wrap, so its clock error can be off by up to half a sample. At
  40 ppm about one record in 24 holds a slip, and at the reset clock gains
  such a record moves the timing by less than 0.01 sample. A sequence block
  has the same fault, and at 40 ppm about two blocks in three hold a slip.
  At the reset sequence clock shifts such a block moves the timing by up to
  0.03 sample.
- Data records are decided by the demodulator's hard decisions. Decision
  errors near the noise limit weaken the detectors, and the payload groups
  are flipped period by period before the Viterbi decoder has corrected them.
- A payload's last group of fewer than eight periods gives no record.
- The reference phase is taken at tap P_REF and the boundary phase at tap 0,
  so the correction leaves out the drift over P_REF samples, 0.16 units at
  40 ppm with the reset P_REF of 64.
- The 129/16 slope of the timing angle holds for the specification's pulse.
  Multipath changes it by a few percent, which the proportional path
  tolerates.
- The carrier detector is sign corrected, so it tells a phase error apart
  only within a quarter turn. Until the integrator catches up, a sudden change
  of the offset that turns the phase by delta a symbol leaves a phase error
  of about delta 2^CARRIER_KP, so a change of more than 1/64 turn a symbol at
  the reset gains slips the loop by half turns. A step from +20 to +30 ppm on
  an 8 GHz carrier turns it by 0.08 turn a symbol. The loss of lock then
  returns the receiver to acquisition, which needs enough preamble left to
  detect again and accumulate a new estimate.
- A data loop that has slipped by exactly half a turn and locked again is
  not seen by the loss of lock, because its decisions turn with it. Nor is a
  step of the offset worth less than about 0.03 turn a data record (4 ppm on
  an 8 GHz carrier), after which the loop slips once at most before its
  integrator catches up. The header CRC or the frame check catches both. A
  step worth 0.035 turn a record is caught after about 27 records and one of
  0.08 turn after about 9, and
  near 1/4 turn a record the read error aliases and the loss can take tens of
  records. These figures come from the loop equations at the reset gains.
  Of them only the 10 ppm step of track_loop was simulated (0.067 turn a
  record on the testbench's 6.5 GHz carrier), which loses the lock after 13
  records (`make test`, unit test track_loop, at commit 106d3d0).
- A pull-in of a data loop that truly passes a quarter turn is a slip of
  half a turn, so it is not seen either.
- The unit test checks the loss of lock after the delimiter on records far
  less noisy than those of a -15 dB frame. Its false rate on clean frames at
  -15 dB rests on the top-level lines that were run.
