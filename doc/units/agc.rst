AGC loop
========

The AGC (mnr_rx_agc) keeps the signal of both antennas inside a power band by
stepping one shared RF gain index. It takes the window statistics of the
receive front end (power and clip count per antenna), decides once per window,
asks the RF control unit (mnr_rf_ctrl) for the new gain, and then ignores
every window that the step or its settle time touches. When acquisition
detects a preamble the AGC freezes, and after that only sustained clipping
forces a step down. Each step is reported to the receive controller at the
correlator input, so that the controller can restart an accumulation that the
step corrupts. The statistics themselves are defined in the Menorca-UWB
specification (Receive datapath, Conditioning) and in the receive front end
guide (AGC statistics).

Structure
---------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Settings (c1 to c3)
     - Scales AGC_LOW, AGC_HIGH and AGC_CLIP_LEVEL to the window length and
       takes the bit lengths of the scaled levels. These registers follow the
       configuration on every clock.
   * - Window intake (p0 to p1)
     - Marks the window clean or not, and keeps the larger power and the
       larger clip count of the two antennas
   * - Compare (p2)
     - Compares the power with both levels (33 bits), tests for clipping and
       finds the bit length of the power and the clip class
   * - Step size (p3)
     - Picks the direction, the class and the step from the step table
   * - Decision (p3 to p4)
     - Applies the freeze and the clip run, computes the new gain and raises
       the request
   * - Step report
     - Delays each accept of an own request by 9 clocks to agc_ctl_step

A window is decided in the third clock after its done pulse, and the request
follows one clock later. No multiplier is used. The widest operations are the
33-bit compares in p2 and the 32-bit compare between the antennas in p1.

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
     - Configuration. The AGC reads agc_enable, agc_window, agc_clip_run,
       agc_clip_level, agc_low, agc_high, rf_gain, rf_settle and
       bus_timeout.
   * - ctl_agc_enable_p0
     - in
     - Receive enable level, the same level as ctl_front_enable_p0 of the
       front end
   * - ctl_agc_detect_p0
     - in
     - Accepted detection, one clock (the detect event of the receive
       controller). Freezes the AGC.
   * - seq_agc_reacquire_p0
     - in
     - Return to acquisition, one clock. Releases the freeze.
   * - ctl_agc_stopped_p0
     - in
     - High from the delimiter confirmation until the next receive enable
   * - front_agc_window_done_q, front_agc_window_settle_q,
       front_agc_power_q, front_agc_clip_count_q
     - in
     - Window statistics per antenna from mnr_rx_front
   * - agc_rf_request, agc_rf_gain
     - out
     - Gain request to mnr_rf_ctrl, one clock, with the new gain index.
       agc_rf_gain holds the AGC's gain index at all times.
   * - rf_all_accept, rf_all_settle, rf_all_pending
     - in
     - Status of mnr_rf_ctrl
   * - agc_ctl_step
     - out
     - One clock for each accepted AGC step, in the clock in which the first
       sample taken at the new gain reaches the correlator input
   * - agc_ctl_forced
     - out
     - Set with agc_ctl_step when the step was forced after the freeze
   * - agc_seq_unverified
     - out
     - Level. A forced step arrived while ctl_agc_stopped_p0 was high.
       Cleared when the receiver is enabled again or returns to
       acquisition.

Registers
---------

The settings come from two registers of the interface guide.

.. list-table::
   :header-rows: 1

   * - Register
     - Field (bits)
     - Reset
     - Meaning
   * - AGC_CONFIG (0x0AC)
     - AGC_WINDOW (3:0)
     - 8
     - Window of 2^AGC_WINDOW clocks
   * - AGC_CONFIG (0x0AC)
     - AGC_CLIP_RUN (11:8)
     - 4
     - Clipped windows in a row that force a step after the freeze. 0
       disables forced steps.
   * - AGC_CONFIG (0x0AC)
     - AGC_CLIP_LEVEL (23:16)
     - 8
     - Clipped samples per 256 clocks above which a window counts as clipped
   * - AGC_LEVELS (0x0B0)
     - AGC_LOW (15:0)
     - 1024
     - Lower level, mean I^2 + Q^2 per sample
   * - AGC_LEVELS (0x0B0)
     - AGC_HIGH (31:16)
     - 4096
     - Upper level, mean I^2 + Q^2 per sample

RF_GAIN gives the gain at receive enable, RF_SETTLE the settle time, and
OP_CTRL.AGC_ENABLE allows steps. BUS_TIMEOUT bounds the settle wait.

Normal operation
----------------

While the receiver is disabled, the AGC is idle and its gain index follows
RF_GAIN. You enable it together with the front end. In the first enabled
clock it loads RF_GAIN and starts tracking. It never asks for the first gain
itself, because the sequencer's receive request already loads RF_GAIN into the
RF control unit.

The front end closes a window every 2^W clocks (W = AGC_WINDOW), and the AGC
decides on every clean window. Let P be the larger window power of the two
antennas, C the larger clip count, and S = 3 x 2^W the number of samples in
a window. The decision follows these rules exactly.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rule
   * - Scaled levels
     - H = 3 x AGC_HIGH x 2^W and L = 3 x AGC_LOW x 2^W
   * - Clipped
     - 256 C > AGC_CLIP_LEVEL x 2^W
   * - Direction
     - Down when P > H or the window is clipped. Up when P < L and the
       window is not clipped. Otherwise no step.
   * - Power class
     - With len(x) the number of significant bits of x (0 for 0), down uses
       len(P) - len(H) and up uses len(L) - len(P), each limited to 0 to 7
   * - Clip class
     - For a clipped window: 7 when C >= S - floor(S / 8), else 4 when
       C >= floor(S / 2), else 3 when C >= floor(S / 4), else 2 when
       C >= floor(S / 16), else 1
   * - Class
     - Down uses the larger of the power class and the clip class. Up uses
       the power class.
   * - Step
     - 1, 3, 6, 9, 12, 15, 18, 21 gain indexes for classes 0 to 7
   * - New gain
     - Down: the gain less the step, at least 0. Up: the gain plus the step,
       at most 63.

A step is requested when the new gain differs from the current one and
AGC_ENABLE is set. With AGC_ENABLE clear the AGC still tracks its windows but
never requests a step, so the gain stays at RF_GAIN and agc_ctl_step never
pulses.

The table assumes that one gain index is 1 dB. A power class of k means that
P lies between k - 1 and k + 1 octaves beyond the level, and 3k dB brings it
back to within one octave, so a step never crosses a band whose levels are at
least a factor 2 apart. Saturated samples understate the power, so the clip
class takes over when much of the window is clipped. Its thresholds suit a
noise-like signal, where a clipped share of one half, one quarter and one
sixteenth means roughly 12, 9 and 6 dB of overload.

Settle time
-----------

The AGC counts the RF port as busy in every clock in which it raises
agc_rf_request or mnr_rf_ctrl shows rf_all_pending, rf_all_accept or
rf_all_settle. Requests from the sequencer count too. A window is clean when
the port was not busy in any of its ADC clocks and both settle bits of the
window are clear. The ADC clocks of a window end 7 clocks before its done
pulse, so the AGC delays the busy level by 7 clocks before it marks windows.

After a step request the AGC waits in its settle state. Windows that finish
during this wait are ignored, even clean ones, because they may have been
measured before the request. The wait ends when the port has not been busy
for 8 clocks in a row (the current clock and the 7 before). A window that is
in the decision pipeline when a step is requested is dropped, which can only
happen for AGC_WINDOW of 0 or 1. In normal operation one step therefore costs
the window that holds the request and the settle time, and the next whole
window decides again.

Freeze and forced steps
-----------------------

ctl_agc_detect_p0 freezes the AGC, and seq_agc_reacquire_p0 or the end of the
enable releases it. A detect or a release in the clock of a decision already
applies to that decision, and a release in the same clock as a detect wins.

While frozen, the AGC makes no ordinary steps. It counts clean clipped windows
in a row instead. A clean window that is not clipped clears the count, and
ignored windows leave it unchanged. When a clipped window brings the count to
AGC_CLIP_RUN, the AGC steps down by the class rule above and clears the
count. The count is also cleared when the gain is already 0 and nothing can
be requested, so that the next attempt again needs a full run.

Step report and unverified frames
---------------------------------

The AGC owns the next accept of mnr_rf_ctrl after each of its requests.
Because it never requests while the port is busy, that accept always answers
it. The new gain applies to the ADC samples from the clock of the accept
pulse, and these samples leave the front end 9 clocks later. agc_ctl_step
pulses in that clock, so the receive controller treats it as a bad sample on
lane 0 at the right place. Every step is reported, not only forced ones,
because any step inside an accumulation mixes two gains. agc_ctl_forced marks
the forced ones.

A forced step whose report arrives while ctl_agc_stopped_p0 is high sets
agc_seq_unverified. It stays set until the next receive enable or
seq_agc_reacquire_p0, so you can take it into the receive result at the end
of the frame (RX_STATUS.UNVERIFIED and the UNVERIFIED counter). The return
clears it because the mark belongs to the abandoned frame. A report in the
clock of seq_agc_reacquire_p0 belongs to that frame as well, so the return
wins and the level is clear in the next clock.

In the receive path
-------------------

mnr_rx holds the AGC next to the receive controller, and mnr_top connects
its request and the status of mnr_rf_ctrl. The receive controller raises
ctl_agc_stopped when the delimiter is confirmed and holds it until the next
receive enable. A forced step reported while it is high marks the frame
unverified (RX_STATUS.UNVERIFIED and the UNVERIFIED counter).

A forced step during accumulation restarts the estimator and counts
AGC_RESTART once. Accumulation begins with the estimator's first frame and
ends when a delimiter candidate is pending, so a forced step before the first
frame restarts nothing and is not counted. The controller counts from
agc_ctl_forced, so two forced steps in adjacent frames count two, although the
estimator restarts only once for the frames they spoil.

A forced step while a candidate is pending leaves H alone. If the candidate
is rejected, the estimator resumes with a writing frame, and if it is
confirmed, the estimate is final and holds one gain while the sequence is
taken at the new gain, so the receive controller marks the frame unverified
(ctl_result_unverified). The frame never gets both a restart count and the
unverified mark for one step, except for a step in the clock of the candidate
event itself, which counts as during accumulation and also meets the
candidate.

The restart requests of the notches (cond_agc_notch_restart_q of each
antenna) enter the same delay line as the steps and come out on agc_ctl_step
without agc_ctl_forced. The controller then restarts the estimator as for a
step, and AGC_RESTART does not move. A request that meets a pending
delimiter candidate, or comes within 1,024 clocks after the confirmation,
marks the frame unverified through the receive controller
(ctl_result_unverified), not through agc_seq_unverified.

With AGC_ENABLE clear the AGC never requests a gain, never reports a step and
never sets unverified, so the receive path behaves exactly as without it.

Timing
------

.. list-table::
   :header-rows: 1

   * - Event
     - Clocks
   * - Done pulse to agc_rf_request
     - 4
   * - Accept pulse to agc_ctl_step
     - 9
   * - First enabled clock to the gain index equal to RF_GAIN
     - 1
   * - Quiet port that ends the settle wait
     - 8

State bounds
------------

.. list-table::
   :header-rows: 1

   * - State
     - Leaves
     - Bound
   * - Idle
     - In the first clock with ctl_agc_enable_p0 high
     - None, the sequencer enables the receiver
   * - Tracking
     - After a step request, or when the enable falls
     - Each window is decided 3 clocks after its done pulse
   * - Settle wait
     - After 8 quiet clocks, or when the enable falls
     - BUS_TIMEOUT + RF_SETTLE + 15 clocks
   * - Frozen
     - At seq_agc_reacquire_p0, or when the enable falls
     - The sequencer's delimiter and receive bounds

Past its bound the settle wait returns to tracking even if the port never
accepted. By then mnr_rf_ctrl has reported its timeout, and the sequencer ends
the operation. While the request still waits, every window stays unclean, so
no second request is made.

Configuration and hazards
-------------------------

- The AGC fields of cfg must not change while the receiver is enabled. The scaled levels take 3 clocks to follow a change.
- Keep AGC_HIGH at least twice AGC_LOW, and preferably four times. A narrower
  band lets one step cross it, and the loop hunts.
- Windows shorter than 64 clocks (AGC_WINDOW below 6) give a noisy power
  estimate, and with AGC_WINDOW below 4 a single clipped sample can make a
  window clipped. The loop then steps often.
- The step table assumes 1 dB a gain index. A radio with another step needs a
  new table.
- A sequencer request during a receive would reload RF_GAIN in mnr_rf_ctrl
  while the AGC keeps its own index. The sequencer makes no such request in
  normal operation.
- The AGC holds the statistics latency (7 clocks) and the front end latency
  (9 clocks) as its own constants. They must follow the front end when the
  notches add pipeline stages.
- With more than two antennas the antenna maximum becomes a chain of compares
  in one stage, and it should then be split into a tree over two stages.

Connections
-----------

.. list-table::
   :header-rows: 1

   * - AGC port
     - Source or destination
   * - ctl_agc_enable_p0
     - ctl_front_enable of mnr_rx_ctrl
   * - ctl_agc_detect_p0
     - The detect event of mnr_rx_ctrl (ctl_seq_event.detect)
   * - seq_agc_reacquire_p0
     - seq_rx_reacquire
   * - ctl_agc_stopped_p0
     - ctl_agc_stopped of mnr_rx_ctrl
   * - front_agc_*
     - mnr_rx_front outputs of the same names, front_agc_notch_restart_q
       included
   * - agc_rf_request, agc_rf_gain, rf_all_accept, rf_all_settle,
       rf_all_pending
     - mnr_rf_ctrl
   * - agc_ctl_step
     - agc_ctl_step of mnr_rx_ctrl
   * - agc_seq_unverified
     - The unverified bit of the receive result (rx_seq_result.unverified)
   * - agc_ctl_forced
     - agc_ctl_forced of mnr_rx_ctrl, which counts AGC_RESTART from it

Verification
------------

The bound checker mnr_rx_agc_chk checks that a request lasts one clock, comes
only while enabled with AGC_ENABLE set and only from tracking, never before
the previous request was accepted, always changes the gain, and is a forced
step whenever the freeze is on. It also checks that the gain changes only with
a request or at enable, that the gain equals RF_GAIN after enable, the settle
wait bound, the antenna window alignment, and that every step report follows
an accept or a notch restart request by FRONT_LATENCY_CLOCKS.

The test dv/unit/agc_loop runs the real front end and the real mnr_rf_ctrl
with a radio stand-in. The stand-in accepts requests after a random delay and
applies the new gain from the clock after the accept. The signal model gives
each antenna complex Gaussian samples whose power follows the gain in dB (the
reference gain 30 gives a mean I^2 + Q^2 of 2048 on antenna 0, antenna 1 is
4 dB weaker), and the 8-bit ADC range clips them. A reference model in the
testbench, written from the rules above, sums the windows from the samples it
generated, checks every window result of the front end, predicts every
request and its gain, every step report and the unverified level, and
compares them in every clock. Run it with
scripts/sim.sh dv/unit/agc_loop [+seed=N].

.. list-table::
   :header-rows: 1

   * - Scenario
     - Check
     - Result (seed 1)
   * - Convergence from RF_GAIN 60 (30 dB high) and 0 (30 dB low), 60
       windows of 128 clocks
     - Band reached within 12 windows, no direction change, at most 2 steps
       after reaching the band, last window in band
     - Band in window 6 from both sides (60, 39, 30 and 0, 21, 27, 28)
   * - Hysteresis, level 2.5 dB below AGC_HIGH and 2.5 dB above AGC_LOW, 250
       windows each
     - No direction change, at most 2 steps
     - One step each
   * - Freeze, 12 dB drop after the detect, then release
     - No step while frozen, steps resume after the release, none forced
     - Passed
   * - Forced steps, 15 dB and then 25 dB rise after the detect
     - Forced step within AGC_CLIP_RUN + 3 windows, only forced steps down,
       one report per step, unverified only while ctl_agc_stopped_p0 is
       high, cleared at the next enable and at a return to acquisition
     - Passed
   * - AGC_ENABLE clear, start 30 dB high, detect
     - No request, no report, gain stays
     - Passed
   * - Settle of 300 clocks with full-scale samples during it, settle of 0
       with a port that answers after 40 to 200 clocks
     - Model match, windows ignored around each step, band reached
     - Passed
   * - Port stalled after the first request for three times the settle bound
     - No second request during the stall, loop resumes
     - Passed
   * - Restart at enable with a new RF_GAIN
     - Gain reloaded one clock after enable, first step starts from it
     - Passed
   * - Reset in the middle of a receive
     - No request or report during reset, normal convergence afterwards
     - Passed
   * - 120 random receives (AGC_WINDOW 0 to 8, settle 0 to 300, random
       levels, clip settings, gains, channel jumps, detects, releases, stop
       levels and sequencer requests)
     - Model match in every clock
     - Passed

The test passes with seeds 1 to 40 and runs in about one second. Eight
hand-made one-line faults in mnr_rx_agc (statistics latency, the clean
marking, the freeze, the settle exit, the clip run compare, one step table
entry, the report delay and the AGC_ENABLE gate) were each run against the
test on a copy, and each was caught.

dv/unit/top_smoke runs the whole block in a DAC to ADC loopback of L = 127
frames (N = 64, P = 0). In its AGC cases the loopback scales every sample by
1 dB a gain index, with unity at index 51, rounds and saturates it to 8 bits,
and applies a new index from the clock after the RF port handshake. RF_GAIN
is 63, so the preamble arrives 12 dB too high and clips. The cases use
AGC_WINDOW 7, AGC_CLIP_RUN 4, AGC_CLIP_LEVEL 8, AGC_LOW 256, AGC_HIGH 1024
and RF_SETTLE 16. The clean preamble gives a mean power of 873 per sample at
unity. Each case checks the timestamp against the loop delay within one unit,
the header and payload, RX_STATUS.UNVERIFIED and every event counter.

.. list-table::
   :header-rows: 1

   * - Case
     - Check
     - Result
   * - Start 12 dB high
     - Steps before the detection and none after, no counter moves
     - Steps to 57 and 51, both before the detection, timestamp exact
   * - Start 12 dB high, channel 12 dB higher four frames into the
       accumulation
     - A forced step during accumulation, AGC_RESTART moves by the number of
       such steps, nothing else moves
     - Steps to 54 and 51 before the detection, one forced step to 42, AGC_RESTART moved by 1, RX_FRAMES 53,
       timestamp exact
   * - Start 12 dB high, channel 12 dB higher at the delimiter confirmation
     - A forced step after the stop, RX_STATUS.UNVERIFIED set, UNVERIFIED
       moves by 1, nothing else moves
     - One forced step to 42 during the header, RX_STATUS 0x27, UNVERIFIED
       moved by 1, timestamp exact

The six cases with AGC_ENABLE clear give the same timestamps, headers,
frame counts and first paths as before the AGC was connected. The whole test
runs in about 67 seconds.

Known limits
------------

- The convergence results come from a noise-like signal. A preamble of sparse
  pulses has a higher crest factor, so it clips at a lower mean power and the
  clip class gives smaller steps.
- The unit is synthesized within the full design and laid out on its own
  (synthesis and layout guide).
