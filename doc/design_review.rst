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
     - Top-level tests acc_file with acc_p0_ppm35 and acc_p4096_ppm35. The
       design holds its rates across the delimiter and guard, but both lines
       are known issues because the model's loops do not yet match the
       design.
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
       -40 ppm and rx_file on a +40 ppm channel file match the model's dump
       bit for bit, one dump per line, because the other rounds fail their
       header in the design and the model alike. The sequence estimate is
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
     - The AGC is built and tested as a unit (agc_loop, forced steps and the
       unverified report) but not yet wired to the receive path. The
       receive controller's restart rule is tested in rxctrl_policy. The
       top-level test sts_gain_step forces steps during the sequence.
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
       and the multipath figure of `make figures` (run on 30 trials only).
   * - The notch recursion needs a multiply and two adds in one clock, about
       3.7 ns against 3.0 ns.
     - medium
     - The notch was later redesigned without a multiplier inside any
       recursion: the tone is mixed to DC by a per-notch NCO, its amplitude is
       tracked by a power-of-two low-pass and removed after remodulation.
     - `make -C syn synth DESIGN_NAME=mnr_rx_notch`: 29,457 cells, no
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
     - The frame is also flagged when the sequence first path is more than
       EARLY_TAPS taps before the preamble first path.
     - Top-level test sts_tamper, with copies 4, 5, 20, 63 and 64 taps
       ahead and the case of a true path on tap 300 and a copy on tap 280.
   * - One lost reply leaves the initiator's stored counter behind the
       responder's, so every later clean sequence is flagged until both hosts
       commit again.
     - high
     - Each message's counter is the round base plus 32 times its message
       index, and the stored counter advances by a fixed 32 blocks per frame
       or message whether or not the frame was received.
     - Top-level tests round_lost, which check that both stored counters stay
       in step after a lost message (known issues while the round payload and
       late-receive faults stand), and unit test seq_round.
   * - A false acquisition on noise before the real frame ends the receive
       with a delimiter timeout while the window is still open, and the real
       frame is lost (about 9% of 1 ms windows at the allowed false-alarm
       rate).
     - medium
     - A delimiter timeout inside the window is counted, releases the
       estimator and returns to acquisition. The operation ends only when the
       window closes.
     - Unit tests seq_sequencer and rxctrl_policy. A weakness remains: after a
       timeout the receiver can acquire on the delimiter itself and confirm a
       false one in the header, as the known issues state.
   * - After a gain step the restarted acquisition block multiplies the new
       symbol by a previous symbol taken at the old gain, so the first product
       dominates D and noise crosses a normal CFAR threshold in well over 10%
       of such blocks.
     - high
     - The first whole valid frame after a dead frame stores y only and writes
       D as zero, and the block starts on the next frame. Correlator outputs
       whose window reaches an invalid sample are themselves invalid.
     - Unit tests rxctrl_policy (dead frames by the correlator window rule)
       and engine_accum (store-only and block-start frames). The gain-step
       statistics test waits for the AGC's integration.
   * - The timestamp correction averages the timing phase over all N + 8
       accumulated frames, although the eight delimiter frames cancel in H,
       which costs about 2 cm at N = 30 and 40 ppm.
     - medium
     - The correction weights each frame's phase by its symbol sign and
       divides by the sum of the signs.
     - Unit test track_loop against the rule in the specification's First
       path and timestamp section. The model's version does not yet match the
       design, which the acc_file known issues show.

Review of the changed architecture
----------------------------------

The notch structure, the tracking loops and the timing correction, the
least-squares fit, the sequence estimate with its check and the early
publication of the timestamp, the shared AES core and the ranging rounds were
reviewed against the requirements and the specification alone, without the
RTL. The cases below are open. None of them has a fix in the design yet, and
each stands in the known issues with its proposed test.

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
     - Scale the sequence-state step to the block length so that the gain is
       2^-KP for every L.
     - Not covered. Proposed: track_loop at L = 31, 64 and 127 with
       P = 4,096 at +35 and -35 ppm with noise.
   * - A tone that starts after detection is found while the notch is frozen,
       from one window's lag estimate (about 3 MHz rms error at -15 dB). With
       steering off the notch stays off the tone and removes 2 to 9 dB
       instead of 30.
     - high
     - Let a notch that finds under freeze steer until its step settles, then
       restart the estimator and the delimiter count as after a gain step.
     - Not covered. notch_file switches a tone on at mid preamble only
       without noise. Proposed: the same at -15 dB.
   * - With a first path before tap 0 (P_REF = 0, or FP_WINDOW reaching past
       tap 0) the first path wraps to tap 8L - 2 and the timestamp is one
       symbol late.
     - high
     - Report the first path as a signed offset from P_REF, or refuse
       FP_WINDOW + 3 > P_REF.
     - Not covered. Proposed: two-path loopback at P_REF = 0, 8 and 64.
   * - P_REF has no upper limit. Near 8L - 1 the decision of frame s arrives
       after frame s + 1 has begun, so the estimator cannot stop at the end
       of frame s.
     - medium
     - State the P_REF range and refuse RX_START outside it with
       CONFIG_ERROR.
     - Not covered.
   * - A forced gain step while a delimiter candidate is pending marks the
       frame unverified, and when the candidate is rejected the estimator
       resumes and mixes two gains in H.
     - medium
     - Restart the estimator when a candidate that saw a step is rejected,
       and mark unverified only for steps after confirmation.
     - Not covered.
   * - A candidate replaced by the next frame, or a rejected one, leaves the
       delimiter weights of the correction and the sequence power scaling off
       by up to two frames (about 1 cm at N = 30).
     - low
     - Form the weights from the frames actually accumulated.
     - Not covered.
   * - RX_DELIM_LIMIT above 4,112 lets a long full-scale preamble-like input
       overflow the 27-bit estimate.
     - low
     - Refuse RX_DELIM_LIMIT above 4,112, or stop accumulating at 4,112
       frames.
     - Not covered.
   * - A single transmit with a sequence that is late, refused at arming or
       aborted does not advance the stored counter, while the peer's receive
       timeout does, so the two ends fall 32 blocks apart.
     - low
     - Advance the counter by 32 at the end of every accepted single
       operation with P > 0, whatever its outcome.
     - Not covered.
