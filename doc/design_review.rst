Design review
=============

The architecture was reviewed before design work against the requirements
and the plan alone, a second set of cases was found later by reading the
plan, and the parts that changed later were reviewed again (see Review of
the changed architecture). Each case below held for the plan as it then stood. The table gives
the failing case, its severity, the fix now in the design or the reason for
none, and the test or run that covers it. A case whose part of the design is
not built yet has its rule in the specification and its test in the test plan,
and says so in the last column.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The carrier error angle(y conj H) is near pi on the four -1 delimiter
       symbols and the guard feeds noise, so a loop with BLT = 0.05 ends the
       delimiter about 1.7 rad off, a clean sequence is flagged and a header
       without a sequence locks 180 degrees off.
     - high
     - Phase and timing detectors are corrected by the sign of the symbol
       decision, and both loops hold from a delimiter candidate through the
       guard until the first sequence block, or until the header.
     - Top-level tests acc_file with acc_p0_ppm35 and acc_p4096_ppm35, and
       at +40 and -40 ppm with P = 4,096. The header decodes, the sequence
       estimate stays in phase with the preamble estimate, and the design
       equals the model bit for bit.
   * - At +/-40 ppm a slip skips a tap in about 4% of frames. In a writing
       frame the skipped tap keeps a stale acquisition word, and the first
       acquisition frame after enable reads a previous-symbol field from an
       earlier reception.
     - high
     - A skipped tap in a writing frame is written as zero through the bank
       the three lanes leave idle. The first frame after enable stores y only
       and writes D as zero. The sequence estimate follows the same rule.
     - Unit test engine_accum forces skips in writing frames on every lane
       and checks every RAM word. The top-level tests rx_dump at +40 and
       -40 ppm match the model's dump bit for bit in every round, and
       rx_file on a +40 ppm channel file does too. The sequence estimate is
       compared by sts_loopback at +40 and -40 ppm.
   * - The decision for the last delimiter symbol comes one symbol after its
       input and confirmation takes one more, so latching the current frame
       boundary puts RMARKER one or two symbols (305 m or more) off.
     - high
     - Boundary times are kept by frame number, and RMARKER is the boundary of
       the frame after the one labelled as the last delimiter symbol.
     - Unit test top_smoke: noiseless loopback at L = 31 and L = 127 and three
       delays gives receive minus transmit equal to 64 D units exactly. The
       top-level rx_loopback lines add more preamble lengths.
   * - A nonce written during frame 1 for frame 2 is overtaken by the
       end-of-frame counter advance, and a capture between the words of a key
       write takes half a new key.
     - high
     - Shadow key and nonce with a commit command. A frame captures committed
       values, a commit replaces the counter and cancels a pending advance,
       and the commit wins on the same clock.
     - Unit test host_regs commits on the clock of an advance. The top-level
       tests sts_key_change (a commit during back-to-back frames at both
       ends) and sts_commit_advance (a commit on every clock around the end
       of a frame).
   * - A launch closer than the builder's lead is not flagged as late. The
       frame leaves up to the lead late while the timestamp claims the launch
       time, or the start compare never fires until the time base wraps.
     - high
     - Late transmit when the signed difference at arming is below the lead
       plus the arming latency. The builder starts when the difference is
       within the lead.
     - Unit tests tx_frame and seq_sequencer, and the top-level test tx_late,
       at lead - 1, lead and lead + 1 clocks, across the 40-bit wrap and at
       2^39 units ahead.
   * - A forced gain step in mid-accumulation restarts H but not the delimiter
       reference, so the metric falls to 0.44 of its threshold and the frame is
       lost. A forced step during the sequence overwrites the finished H and
       mixes two gains in the sequence sum.
     - high
     - The restart also resets the delimiter reference. After the estimator
       has stopped, a forced step leaves H alone and the sequence check
       reports unverified, which the policy treats like tamper.
     - Unit tests agc_loop (forced steps and the unverified report) and
       rxctrl_policy (the restart rule). At the top level, agc_restart and
       the AGC cases of top_smoke force steps in mid-accumulation and count
       AGC_RESTART, top_smoke forces a step after the delimiter confirmation,
       and sts_gain_step forces steps during the sequence.
   * - A write response held past the bus timeout returns SLVERR later and is
       counted again or stops the next frame's transfer, and a slave that
       holds WREADY low for good blocks abort and the next receive.
     - medium
     - Transactions carry the operation that issued them, late responses of
       closed operations are dropped uncounted, and while a timed-out
       transaction is outstanding new requests fail at once.
     - Unit tests dma_timeout, dma_error and dma_abort, and the top-level test
       dma_stall.
   * - A parabola through the first lobe merges a first path 0 to 6 dB weaker
       with a stronger path within about two samples, so 50 to 96% of such
       errors exceed 10 cm.
     - high
     - A least-squares fit of the known pulse shape for one and two paths on a
       delay grid of 1/8 sample, run during the guard and the sequence.
     - Unit test fp_fit (two paths 6 dB apart on the 1/8-sample grid),
       top-level tests acc_file with two paths 1, 1.5 and 2 samples apart,
       and the multipath figure of `make figures` (484 of 500 within 10 cm
       at commit ded62ab).
   * - The notch recursion needs a multiply and two adds in one clock, about
       3.7 ns against 3.0 ns.
     - medium
     - The notch was later redesigned without a multiplier inside any
       recursion: the tone is mixed to DC by a per-notch NCO, its amplitude is
       tracked by a power-of-two low-pass and removed after remodulation.
     - `make -C syn synth DESIGN_NAME=mnr_rx_notch`: 28,981 cells, no
       negative slack between flops at the slow corner before placement.
       Unit test notch_cw and the top-level notch_file tests.
   * - The eight delimiter frames cancel in signal but add noise, a loss of
       N/(N + 8), 1 dB at N = 30 and 4 dB for a 16-symbol preamble.
     - low
     - Accepted. Noise-floor and sequence-power scaling use the accumulated
       frame count.
     - Stated in the known issues. `make figures` measures the accuracy
       figure with N = 64.
   * - The delimiter timeout counts input frames while the decision for the
       last allowed symbol arrives a symbol and a confirmation later, so a
       delimiter in the last symbol is discarded.
     - medium
     - Limits are compared with the label of the frame being decided, and a
       pending candidate finishes its confirmation.
     - Unit test rxctrl_policy (a candidate on the last allowed frame and one
       after it). The top-level test rx_delim_limit is in the test list.
   * - The receive window is compared only when acquisition decides. An
       interferer that forces a gain step every block, or an RF port that
       stalls with samples invalid, restarts every block, so no decision is
       made and the wait for a preamble never ends.
     - high
     - A hard deadline on the free-running time base at the window end plus
       the longest decision latency ends the wait, whatever the receive path
       does. The same holds for the delimiter wait, and an RF request has a
       timeout.
     - Unit test seq_sequencer with a receive stand-in that never decides, and
       the top-level test rx_deadline.
   * - An early copy injected into the sequence ahead of an intact true path
       is not flagged, because the checks look only for a later sequence path
       and for low power at the preamble path.
     - high
     - The frame is also flagged when the early tap of the sequence
       estimate lies more than EARLY_TAPS taps before the early tap of the
       preamble estimate (specification, Consistency check).
     - Top-level test sts_tamper, with copies 3, 4, 5, 20, 63 and 64 taps
       ahead flagged, copies 2 and 65 taps ahead not flagged, and the case of
       a true path on tap 300 and a copy on tap 280.
   * - One lost reply leaves the initiator's stored counter behind the
       responder's, so every later clean sequence is flagged until both hosts
       commit again.
     - high
     - Each message's counter is the round base plus 32 times its message
       index, and the stored counter advances by a fixed 32 blocks per frame
       or message whether or not the frame was received.
     - Top-level tests round_lost, which check that both stored counters stay
       in step after a lost message, and unit test seq_round.
   * - A false acquisition on noise before the real frame ends the receive
       with a delimiter timeout while the window is still open, and the real
       frame is lost (about 9% of 1 ms windows at the allowed false-alarm
       rate).
     - medium
     - A delimiter timeout or a header error inside the window is counted,
       releases the estimator and returns to acquisition, so a false
       delimiter confirmed on noise costs only the time it takes to fail. The
       operation ends only when the window closes. The refusal of the
       falsely acquired grid ends at the first decision after the return
       that sees noise alone (specification, Acquisition). A real frame
       whose peak falls on that grid (3 in 8) is still lost when its
       preamble already holds half of Z there at that decision, a weakness
       listed in Known issues.
     - Top-level acc_file lines on stray_preamble_190 to 195 (a lone
       preamble, then a whole frame at symbol 400 in noise), on noise_burst
       (noise acquired at the reset settings, then a frame at symbol 300)
       and on bad_header_grid and bad_header_off4 (a frame with a wrong
       header CRC, then a second frame), unit tests seq_sequencer,
       seq_round, rx_result, rxctrl_policy and acq_detect.
   * - After a gain step the restarted acquisition block multiplies the new
       symbol by a previous symbol taken at the old gain, so the first product
       dominates D and noise crosses a normal CFAR threshold in well over 10%
       of such blocks.
     - high
     - The first whole valid frame after a dead frame stores y only and writes
       D as zero, and the block starts on the next frame. Correlator outputs
       whose window reaches an invalid sample are themselves invalid.
     - Unit tests rxctrl_policy (dead frames by the correlator window rule)
       and engine_accum (store-only and block-start frames). No noise-only
       statistics test across gain steps is built.
   * - The timestamp correction averages the timing phase over all N + 8
       accumulated frames, although the eight delimiter frames cancel in H,
       which costs about 2 cm at N = 30 and 40 ppm.
     - medium
     - The correction weights each frame's phase by its symbol sign and
       divides by the sum of the signs.
     - Unit test track_loop against the rule in the specification's First
       path and timestamp section, and the top-level acc_file lines, which
       compare RX_TIMING_CORRECTION with the model bit for bit.

Review of the changed architecture
----------------------------------

The notch structure, the tracking loops and the timing correction, the
least-squares fit, the sequence estimate with its check and the early
publication of the timestamp, the shared AES core and the ranging rounds were
reviewed against the requirements and the specification alone, without the
RTL. The cases below are open unless the last column gives a fix and its
test, and each open case stands in the known issues with its proposed test.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Proposed fix
     - Covered by
   * - In the sequence the carrier step sized for one symbol is applied once
       per AES block (16,384 samples), so the proportional gain per update is
       16,384 / (8L 2^CARRIER_KP). At L = 31 and the reset gain the phase
       error passes half a turn within seven blocks, and a clean frame with
       P = 4,096 is flagged.
     - high
     - Fixed. The sequence step is a_c = 4 theta_c per block, so the gain
       per update is 2^-KP for every L (specification, Tracking loops).
     - Unit test track_loop at L = 31, 64 and 127 with P = 4,096 at +35 and
       -35 ppm with noise (worst phase error 0.026 turn, 0.48 turn before the
       fix at L = 31).
   * - A tone that starts after detection is found while the notch is frozen,
       from one window's lag estimate (about 3 MHz rms error at -15 dB). With
       steering off the notch stays off the tone and removes 2 to 9 dB
       instead of 30.
     - high
     - Built. A notch that finds under freeze steers through it for 1,024
       records and then requests a restart, which acts as a gain step on
       the estimator and the delimiter count (specification, Notches).
     - Unit test notch_cw, tone switched on under freeze at 10 dB over the
       noise (40.6 to 42.2 dB after the restart). Top-level notch_file on
       notch_switch_noisy.adc (L = 127, -15 dB, tone at mid preamble).
   * - With a first path before tap 0 (P_REF = 0, or FP_WINDOW reaching past
       tap 0) the first path wraps to tap 8L - 2 and the timestamp is one
       symbol late.
     - high
     - Fixed. The timestamp counts the first path from P_REF, within half a
       frame of it, so a path before tap 0 gives a negative position
       (specification, First path and timestamp). RX_FIRST_PATH still
       reports the tap.
     - Top-level fp_wrap on a two-path file at P_REF = 1 (first path before
       tap 0), 8 and 64, against the model and the channel truth, and
       rx_refuse for P_REF = 0. Unit test fp_search with random P_REF.
   * - P_REF has no upper limit. Near 8L - 1 the decision of frame s arrives
       after frame s + 1 has begun, so the estimator cannot stop at the end
       of frame s.
     - medium
     - Fixed as proposed. P_REF runs from 1 to 8L - 62, and RX_START and
       ROUND_START outside it are refused with CONFIG_ERROR (specification,
       Acquisition). P_REF = 0 is refused too, because its reference taps
       end on tap 8L - 1.
     - Top-level rx_refuse at both limits and one tap beyond them for
       L = 31 and 127.
   * - A forced gain step while a delimiter candidate is pending marks the
       frame unverified, and when the candidate is rejected the estimator
       resumes and mixes two gains in H.
     - medium
     - Fixed. A rejected candidate that saw a forced step is followed by a
       writing frame that restarts the estimator, and only steps after the
       confirmation mark the frame unverified (specification, Channel
       estimator).
     - Unit test rxctrl_policy with forced steps in frames 26 and 27. The
       sequence power rule still scales for the frames before the step, which
       the next review below lists.
   * - A candidate replaced by the next frame, or a rejected one, leaves the
       delimiter weights of the correction and the sequence power scaling off
       by up to two frames (about 1 cm at N = 30).
     - low
     - Fixed for the correction. The phase window keeps the frame numbers,
       and S_w and N_w come from the frames actually accumulated. The sequence
       power scaling still uses the frame count.
     - Unit test track_loop, candidates replaced after 8 to 27 preamble
       frames.
   * - RX_DELIM_LIMIT above 4,112 lets a long full-scale preamble-like input
       overflow the 27-bit estimate.
     - low
     - Fixed. RX_START and ROUND_START with RX_DELIM_LIMIT above 4,112 are
       refused with CONFIG_ERROR.
     - Top-level rx_refuse at 4,112 and 4,113.
   * - A single transmit with a sequence that is late, refused at arming or
       aborted does not advance the stored counter, while the peer's receive
       timeout does, so the two ends fall 32 blocks apart.
     - low
     - Advance the counter by 32 at the end of every accepted single
       operation with P > 0, whatever its outcome.
     - Fixed as proposed. A commit inside an operation whose frame never
       started drops its advance. Top-level test seq_counter.

Review of the time base load, the receive restart and the new rules
-------------------------------------------------------------------

The time base load, the clean start of every receive, the counter advance of
single operations, the payload frame check and soft-value scale, the notch
find rule and its steering under freeze, the AGC_RESTART count, the rewritten
tracking rules and the EARLY rule of the consistency check were reviewed
against the requirements and the specification alone, without the RTL and the
tests. The figures of the second and third cases come from short numerical
runs of the specification's own rules. The last column says which cases are
fixed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Proposed fix
     - Covered by
   * - Multipath with a first path 6 dB below the strongest and 6 samples
       ahead of it, P = 1,024, reset values. In the preamble the first path
       is below FP_PEAK_FRACTION, so the leading edge lands on the strong
       path, while in the sequence the first path passes EARLY_FRACTION and
       lies 7 taps before it. The clean frame is flagged TAMPER every time.
     - high
     - Fixed as proposed. EARLY is measured from the preamble's own early
       tap t_pe (specification, Consistency check).
     - Unit test sts_accum, 20 clean two-path frames 3 to 12 dB down with the
       first path 5 to 63 taps ahead, none flagged (16 of 20 with the old
       rule). A copy 4 taps ahead is flagged with the reset EARLY_TAPS of 2
       (sts_tamper on sts_copy4).
   * - Clean frames at -15 dB with P of 512 or less. The EARLY level then lies
       below four noise floors, and with about 59 window taps ahead of the
       first path about 16% of clean frames are flagged at P = 128 or 256 and
       6% at P = 512.
     - high
     - Fixed. A sequence tap must also exceed 12 noise floors to count as
       the early tap.
     - Unit test sts_accum, 200 clean noisy frames at each of P = 128, 256
       and 512, none flagged (38, 28 and 12 with the old rule).
   * - The sequence loop keeps the preamble gains per block update, so it
       follows at most 1/64 turn per block. With the acquisition 1.2 ppm off
       (the sat9 case at 40 ppm), about 30 preamble updates and P = 4,096 at
       L = 127, the phase against H reaches 0.68 turn and WEAK is set. With
       noise the phase leaves a quarter turn in 0.7%, 19% and 58% of frames
       at L = 127, 64 and 31.
     - high
     - Sequence shifts of their own, for example SEQ_KP 1 and SEQ_KI 2. A
       trial held the phase within 0.13 turn, but the last block's
       proportional kick stayed in the carrier rate held through header and
       payload (4,547 against the 3,000 lock limit of track_loop), so it was
       taken out. Fixed. The sequence has shifts of its own (TRACK_SEQUENCE,
       reset SEQ_CARRIER_KP 0 and SEQ_CARRIER_KI 3), and the update of the
       last block loads the integrators alone (specification, Sequence
       updates).
     - Unit test track_loop at +40 ppm with the acquisition 1.2 ppm off, 30
       preamble updates and 32 blocks at L = 127: 0.477 turn against H before
       the change (fails), 0.102 turn after. Top-level acc_file on
       seq_reach_n36: RX_STATUS 0x59 (TAMPER, header error) before, 0x4f
       after, equal to the model.
   * - A 25 dB tone starts at symbol 58 of a 64-symbol preamble at L = 31 and
       is found under freeze. The 1,024 records of settling end after the
       delimiter is confirmed, so H holds about 10 frames with the tone not
       removed, and the restart request after the confirmation marks
       nothing.
     - medium
     - Fixed. A gain step from the clock of a candidate to its rejection, and
       an unforced step (a notch restart request) within 1,024 clocks after
       the confirmation, mark the frame UNVERIFIED unless a writing frame
       follows before the confirmation (specification, Notches).
     - Top-level notch_file on notch_late_settle: RX_STATUS 0x47 before the
       change (fails), 0x67 with UNVERIFIED counted once after, equal to the
       model. Unit test rxctrl_policy, which fails on a copy without the
       mark.
   * - The AGC unit guide sets UNVERIFIED for a forced step while a
       candidate is pending and counts AGC_RESTART before the estimator's
       first frame, while the specification does neither.
     - medium
     - Fixed. The stopped level rises only at the confirmation, AGC_RESTART
       counts only while the estimator runs, and the unit guide follows the
       specification.
     - Unit test rxctrl_policy, which fails on the old stopped level.
   * - A delayed transmit that is late captures no counter, so a KEY_COMMIT
       written after its start cancels its advance, while the peer's receive
       that timed out advances. The two ends fall 32 blocks apart.
     - medium
     - Fixed. An operation that never starts ends in the clock it would have
       captured the counter, and the key store lets a commit in that clock
       win (specification, Sequencer).
     - Unit test seq_sequencer, late transmits with a commit 1 and 2 clocks
       after the command and an aborted delayed receive, and top-level
       seq_counter.
   * - A time base loaded with a value that is not a whole sample puts every
       port time off the sample grid, and a delayed frame leaves up to half
       a sample early.
     - medium
     - Fixed. Bits 5:0 of the loaded value are taken as zero (interface
       guide, Time base load).
     - Not covered by a test of an unaligned value. seq_wrap loads aligned
       values.
   * - After a delimiter timeout the derotator keeps the last tracking rate,
       while the second acquisition adds its estimate to the acquisition
       rate. After tracking on noise the error passed on is about 1.3 ppm
       rms at 8 GHz.
     - medium
     - Fixed. Acquisition takes the derotator's rate as its base, and the
       loops drop the update in flight at the timeout.
     - Top-level rx_delim_limit and unit test acq_detect, loop rate as base
       after a reacquisition.
   * - The P_REF upper limit of 8L - 62 holds only if the stop reaches the
       engine in the clock after the candidate report, which the
       specification does not state.
     - low
     - Stated. The stop reaches the engine's policy 21 clocks after tap
       P_REF + 1 enters the engine, which gives 8L - 62 with one skip and no
       clock of margin (specification, Acquisition).
     - Top-level rx_refuse at both limits and the receive control checker's
       stop assertion. No test of the stop clock itself.

Review of the confirming acquisition, the data updates and the loss of lock
---------------------------------------------------------------------------

The confirming acquisition, the decision-directed updates of the loops
through header and payload, the loss of lock in the preamble and the new
first-path templates were reviewed against the requirements and the
specification only, without the RTL. The first-path changes gave no case.

.. list-table::
   :header-rows: 1

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - A loss of lock restarts acquisition on the same preamble, whose peak
       still lies within one tap of the acquired one. The jump is 0, 1 or 7
       modulo 8, so every later detection is refused and the frame is lost.
     - high
     - Fixed. A loss of lock clears the refusal (specification,
       Acquisition).
     - Unit test acq_detect, top-level acc_file on acc_ppm_step, which
       reacquires at +30 ppm and decodes its header.
   * - The confirming decision loads an angle from two frame products
       instead of the eight of the arming block. At -15 dB the spread of
       the rate error grows from 0.0041 to 0.0149 turn a symbol, and about
       0.2 to 0.6% of frames would exceed the pull-in of the loops.
     - medium
     - Fixed. When the confirming peak lies within one tap of the armed
       one, the angle comes from the sum of both blocks' products.
     - Unit test acq_detect, joint angle case.
   * - With N = 16, ACQ_BLOCK 8 and the receive enabled as the preamble
       arrives, the estimator starts two frames later, H holds one preamble
       frame and the candidate passes narrowly.
     - low
     - Stated. The preamble must give E + N >= S + 9 frames, with E frames
       of lead, and a smaller ACQ_BLOCK is advised for short preambles.
     - Not covered by a test of the limit itself. The round tests open
       their windows eight symbols early.
   * - "Detection" now names both the arming and the loading decision, and
       the notch and AGC freezes and the sequencer do not say which.
     - low
     - Fixed. Detection elsewhere means the loading decision.
     - Top-level notch_file and agc lines, which follow the model.
   * - A loss of lock declared in the same record as a true delimiter
       candidate is not ordered. The delimiter alone sets four flags, so one
       wrong decision makes five.
     - low
     - Fixed. The limit is six of eight, and a loss belongs to its update,
       which a candidate drops.
     - Unit test track_loop.
   * - A delimiter timeout leaves the update in flight, which can report a
       second loss 52 clocks later or load rates during the new acquisition.
     - low
     - Fixed. The timeout is an event of the loops, which go to Off and drop
       the update in flight.
     - Unit test track_loop, timeout 30 clocks after a used record.
   * - Data updates take the clock error against the plain mean of the
       frame phases, while H sits at the weighted mean, 0.14 to 0.16 sample
       apart at 40 ppm and L = 127.
     - low
     - Fixed. Data records use the weighted mean.
     - Unit test track_loop and top-level acc_file, against the model.
   * - The interface guide defines DELIM_TIMEOUT as a timeout only and does
       not cover an armed search that confirms after RX_WINDOW.
     - low
     - Fixed in the counter table and in the receive control guide.
     - Top-level acc_file on acc_ppm_step counts one DELIM_TIMEOUT.

Review of the sequence clock loop, the loss of lock after the delimiter and the joint angle
-------------------------------------------------------------------------------------------

The sequence shifts and clock loop, the loss of lock watched through the
sequence and the header, the end of a frame on such a loss, the notch and
gain-step marking of UNVERIFIED and the joint angle of acquisition over up to
four taps were reviewed against the requirements and the specification only,
without the RTL. The loop figures of the review were worked out from the stated loop equations, not
simulated.

.. list-table::
   :header-rows: 1

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - A loop still pulling in after a short accumulation carries more than
       1/8 turn into the header. With L = 127, N = 24, P = 0, +20 ppm and the
       acquisition 2 ppm off, the header bits reach 0.15 to 0.19 turn and a
       flag at 1/8 turn ends a frame that decodes.
     - medium
     - Fixed. Data records no longer flag on size. A jump of the read error
       by more than a quarter turn between two data records counts a wrap, up
       or down, and the lock is lost at a net count of two (specification,
       Loss of lock). The review's pair of records beyond 1/8 turn with
       opposite signs was not taken as it stands, because by the loop
       equations it misses steady slips of 0.18 to 0.3 turn a record. In the
       window of eight a slip of 0.067 turn a record wraps about once, so
       only a limit of one would catch it, and that limit also loses the
       lock on one noise excursion past the quarter turn and back. Sequence
       records keep the 3/16 rule.
     - Unit test track_loop, +20 ppm with the acquisition's carrier load
       75,000 units off (2.2 ppm of an 8 GHz carrier) and 10 preamble frames
       at both signs, almost 0.2 turn in the header. It lost the lock at
       header bit 3 on the 3/16 rule and keeps it now (commit 106d3d0). The
       data slip of track_loop loses the lock after 13 records. The top-level
       rx_slip +seed=161 and 163 and acc_file +seed=173 still end with
       LOCK_LOST. The top-level acc_file lines on pull_n24_p20,
       pull_n24_m20 (noiseless) and pull_n24_p20_n15 (-15 dB), with
       L = 127, N = 24, P = 0, +/-20 ppm and both acquisition rates forced
       2 ppm further off, lost the lock on the 3/16 rule and now keep it and
       decode the header. The two noiseless lines still fail the test's own
       1 ppm limit on RX_CLOCK_RATE (known issues).
   * - A loss in the sequence ends the header before the timestamp group, so
       a carrier jump made by an attacker hides the TAMPER verdict of the
       frame.
     - medium
     - Fixed. A loss before any header result waits for the timestamp group,
       which carries STS_CHECKED and TAMPER as checked, and the header then
       ends (specification, Loss of lock after the delimiter).
     - Top-level rx_slip +seed=160 and acc_file on slip_seq_phase, against
       the model.
   * - A forced gain step while a candidate is pending marks nothing, and a
       12-step change then sets WEAK on a clean frame, which is reported and
       counted as TAMPER.
     - medium
     - Fixed. Every gain step from the clock of the candidate to its
       rejection marks the frame UNVERIFIED unless a writing frame follows
       before the confirmation.
     - Unit test rxctrl_policy, forced-step scenarios.
   * - A notch request after the confirmation marks the frame even when the
       tone started in the sequence, so a tone switched on there withholds
       every check.
     - medium
     - Fixed. Only an unforced step within 1,024 clocks after the
       confirmation marks the frame, which covers a settle running at the
       confirmation.
     - Unit test rxctrl_policy. No top-level line with a tone that starts in
       the sequence.
   * - The joint angle of acquisition at any distance can average in a false
       arming peak of a block that the preamble entered late.
     - medium
     - Fixed. The armed tap is joined only within four taps (modulo 8L) and
       at a quarter of the confirming peak.
     - Unit test acq_detect, directed pairs three taps off at one half and
       one eighth of the peak and five taps off.
   * - The sequence power rule G = (F - 8) K overstates the preamble power
       after left-out delimiter frames, 9.5 dB at F = 10 with a 16-symbol
       preamble, and at F = 8 WEAK always holds.
     - low
     - Stated with its bound 20 log10((F - 4)/(F - 8)) dB (specification,
       Consistency check). G = N_w K would remove it and was not built.
     - Not covered. In the known issues.
   * - A skip or repeat inside a sequence block puts its clock error up to
       half a sample off, in about two blocks of three at 40 ppm.
     - low
     - Stated (specification, Sequence updates). At the reset shifts it moves
       the pulse by at most 0.03 sample.
     - Not covered.
   * - The message record of a round does not carry LOCK_LOST.
     - low
     - Fixed. Record word 1 carries LOCK_LOST in bit 15, taken from the header
       group of the message (specification, Round end).
     - Unit test seq_round, lock_header, lock_header_poll,
       lock_header_dma_error and lock_payload, with the record check of
       mnr_sequencer_chk, and the top-level round_lock lines +seed=181 to
       183 (a loss in the sequence, the header and the payload of the
       response) against the model.
   * - A step whose first sample reaches the correlator in the clock of the
       candidate falls between the accumulation rule and the pending rule.
     - low
     - Fixed. Pending starts in the clock of the candidate event.
     - Not covered by a test of that clock.
   * - The tracking guide gave the offset of the reach test as 1.2 ppm and
       33,500 units, which is 1.2 ppm only near 6.5 GHz.
     - low
     - Fixed. The guide names the testbench's 6.5 GHz carrier.
     - Unit test track_loop.
   * - The loss table does not say whether the header bound and the loss in
       one clock count HEADER_ERROR once or twice.
     - low
     - Fixed. The sequencer counts one HEADER_ERROR.
     - Top-level rx_slip lines, which count the counters.
