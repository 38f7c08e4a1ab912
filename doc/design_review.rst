Design review
=============

The architecture was reviewed before design work against the requirements
and the plan alone, and a second set of cases was found later by reading the
plan. Each case below held for the plan as it then stood. The table gives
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
     - Not built yet (tracking loops). Planned top-level test at +35 ppm
       checking NCO phase continuity across the delimiter with P = 0 and
       P = 4,096.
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
       header in the design and the model alike.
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
     - Unit test host_regs commits on the clock of an advance. Back-to-back
       frames with a new key wait for the sequence unit's integration (the
       keystream generator is built and tested as a unit).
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
       top-level tests are planned.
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
     - Not built yet (first path). Planned multipath accuracy figure with
       spacing down to half a sample, misses listed.
   * - The notch recursion needs a multiply and two adds in one clock, about
       3.7 ns against 3.0 ns.
     - medium
     - A six-sample look-ahead, so the loop spans two clocks with the multiply
       and the add in separate stages.
     - Unit test notch_cw compares the look-ahead output bit for bit with a
       direct recursion. `make -C syn synth DESIGN_NAME=mnr_rx_notch` met
       the clock at the slow corner before placement. The notch is not yet
       wired into the conditioning unit.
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
     - Not built yet (sequence unit). Rule in the specification's Consistency
       check section. Planned tamper test with an early copy.
   * - One lost reply leaves the initiator's stored counter behind the
       responder's, so every later clean sequence is flagged until both hosts
       commit again.
     - high
     - Each message's counter is the round base plus 32 times its message
       index, and the stored counter advances by a fixed 32 blocks per frame
       or message whether or not the frame was received.
     - Not built yet (rounds and sequence unit). Rule in the specification's
       Sequence keystream section.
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
     - Not built yet (tracking loops). Rule in the specification's First path
       and timestamp section.
