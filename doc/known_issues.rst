Known issues
============

This list holds every feature of the requirements that is not built or not
complete, every target that is not met or not measured, every test that fails
and every weakness that is known. Each has a line and a reason. A release has
all its features and no known data corruption or hang. This one is not a
release, because features and figures below are missing.

Features not built or not complete
----------------------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - Clock loop during the sequence
     - The carrier loop updates once per AES block in the sequence, but the
       clock error is not formed from sequence blocks, because one block spans
       up to two thirds of a sample of drift at 40 ppm. The clock loop holds
       through the sequence and resumes on the header's data records.
   * - Formal proofs
     - make formal proves the DMA FIFO, the RF control timeout and the
       keystream owner multiplexer (doc/formal.rst). The exclusive ownership
       of the AES core is assumed at the multiplexer, not proved, because the
       sequencer guarantees it, and no sequencer state bound is proved.
   * - Layout of the whole design, gate-level test, start from X in Icarus
     - Not run. Only mnr_tx and mnr_sequencer were laid out, on an earlier
       tree. The design is far above 40,000 cells, so make pnr needs reduced
       sizes or a unit-by-unit run, which is not defined yet.
   * - Synthesis of the latest receive changes
     - The confirming acquisition, the common shift of the block words, the
       data records of the header and payload, the loss of lock and the
       first-path parabola were neither synthesized nor timed. The full
       synthesis in doc/synthesis.rst is of an earlier tree.

Targets not met or not measured
-------------------------------

The acquisition figure and the timestamp RMS error were measured on 500
frames and the multipath figure on 200 (doc/figures.rst), all on the final
RTL. The interference
and tamper figures still rest on 30 frames each, and the noise figure on an
earlier build. A full `make figures` run of every figure at the requirements'
counts was not made.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Best measured
   * - Multipath, first path up to 6 dB below the strongest
     - 90% of 500 within 10 cm
     - 193 of 200 within 10 cm (`make figures FIGURES=multipath
       TRIALS=200`). Not established at 500.
   * - Continuous-wave interferer 25 dB above the signal, acquisition at
       -12 dB
     - 99% of 500
     - 30 of 30 with the notches at their reset values, the tone found in all
       30, on an earlier tree. Not established at 500.
   * - Early copy of the sequence flagged
     - 99% of at least 500
     - 30 of 30 with the EARLY rule on its own level, before the rule was
       measured from the preamble's early tap. Not established at 500.
   * - False tamper flags on clean frames
     - At most 1% of at least 500
     - 0 of 30, on the same tree. Not established at 500.
   * - False acquisitions on noise
     - At most 1 in 10,000 windows
     - 0 in just under 10,000 windows on an earlier tree, which cannot show
       the rate at 95%.
   * - CI run time
     - Ten minutes for lint, test and elab, half an hour once every unit
       runs at the top level
     - 1,362 s (23 minutes) for the whole .ci/run on 8 shared cores, with the
       tests built for coverage, and 1,190 s to the end of `make test`. The
       last eqy proof of the mutants ends the run. On 2 cores the estimate
       is 47 to 67 minutes (doc/verification.rst, Regression run time).

Failing tests
-------------

Every test below runs in `make test`, is reported as a known issue and does
not fail CI. Each line of dv/tests/top_tests.txt marked `expected-fail`
gives its own reason, and a unit test folder with a file expected_fail
gives its reason there.

.. list-table::
   :header-rows: 1

   * - Tests
     - Failure
   * - model_loopback (unit test of the model)
     - In the entry-point case (gain 1.5) the estimate's peak lies on
       P_REF + 1 instead of P_REF. Acquisition scales each tap's block word
       by its own power of two to fit 9 bits, so that clipping keeps the
       angle. That scaling is not monotonic in magnitude, and a clipped peak
       can lose the peak search to its neighbour. RX_TS stays exact. A shift
       common to the whole block, or a direction-keeping limit that is
       monotonic, would place the peak again.
   * - round_pair +seed=87 (+/-20 ppm)
     - Rounds 0 and 1 pass. In round 2 the responder ends message 0 with
       PAYLOAD_ERROR (payload byte 0 reads 0x2b for 0xeb). Not traced.
   * - sts_tamper on sts_copy4.adc
     - EARLY is now measured from the preamble's own early tap, which lies
       about one tap before the first path, so a copy 4 taps ahead is no
       longer flagged. The model agrees with the design. A reset EARLY_TAPS
       of 3 would restore the old edge.
   * - fp_fit +seed=5 (not in make test, which runs seed 1)
     - 8 of 60 pairs of paths closer than one sample are missed against the
       test's limit of 10%. Over seeds 1 to 5, 24 of 300 are missed.

Open design review cases
------------------------

The reviews of the changed architecture (doc/design_review.rst) left these
cases open:

- The sequence loop keeps the preamble gains, so it follows at most 1/64 turn
  a block, and with the acquisition 1.2 ppm off the phase can slip by half
  turns and set WEAK (high). Separate sequence gains (SEQ_KP 1, SEQ_KI 2)
  held the phase within 0.13 turn but left the last block's proportional
  kick in the carrier rate held through header and payload, beyond the
  3,000-unit lock limit of the track_loop test, so they were taken out.
- A notch whose settling after a late find ends after the delimiter
  candidate marks nothing, while H holds frames with the tone not removed
  (medium).
- The P_REF upper limit of 8L - 62 rests on a stop clock that the
  specification does not state (low).
- The sequence power rule still scales by the frame count, which is off by up
  to two frames after a replaced or rejected candidate, and by the gain of
  the frames before a forced step while a candidate was pending (low).

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Seen in
   * - A first path about 12 dB below the strongest sits on EARLY_FRACTION,
       so noise can lift it over the level in the sequence while it stays
       under in the preamble and flag a clean frame. Not tested. With the
       level at 12 noise floors a copy more than about 5 dB below the true
       path is not flagged at P = 128 and -15 dB, as the specification
       states.
     - Unit guide of the sequence estimate
   * - The header and payload demodulator testbenches share a stimulus
       builder by copy, and the first-path and early-tap searches of the
       sequence check are two blocks of the same shape.
     - dv/unit/header_demod, payload_demod, mnr_rx_sts_check
   * - After a detection, acquisition refuses every later detection on the
       acquired frame's 8-sample pulse grid (jump 0, 1 or 7 modulo 8) for the
       rest of the enable, unless the loops lose lock, so another
       transmitter's frame that lands on those taps (about 3 in 8) is missed
       until the window closes.
     - Specification, Acquisition, and unit test acq_detect
   * - Every acquisition loads about two symbols later than before, because
       a detection only arms and frame 2 of the next block confirms. A short
       preamble needs E + N >= S + 9 frames (E frames of lead before the
       receive), so a receive opened late on a 16-symbol preamble at
       ACQ_BLOCK 8 misses it. With ACQ_BLOCK 1 the confirming decision is a
       single frame, and the fault of a block that the preamble enters late
       can remain there.
     - Specification, Acquisition
   * - The rxctrl_policy testbench ties the armed input and the loss of lock
       low, so the controller's confirming stream, its window hold while
       armed and its end on a loss of lock run only in top-level tests
       (round_lost, round_pair, acc_file on acc_ppm_step). The two new
       assertions of the acquisition checker ran in acq_detect only.
     - Unit tests rxctrl_policy and acq_detect
   * - The top_smoke case with +delim_limit=20 now ends with ERROR and no
       false timestamp, but its later cases failed on the testbench's own
       follow-up and then on an assertion of the conditioning checker
       (mnr_rx_cond_chk). That run is not in the listed cases. Not traced.
     - Unit test top_smoke with +delim_limit=20
   * - The eight delimiter frames add noise but no signal to H, a loss of
       N/(N + 8): 1 dB at N = 30 and 4 dB for a 16-symbol preamble.
     - The design review
   * - With N = 16 the carrier integrator does not settle at the reset gains
       (RX_CLOCK_RATE -0.2 ppm at 0 ppm).
     - Round tests with 16-symbol preambles
   * - RAKE weights saturate at +/-127 from about 100 frames of a strong
       signal at RAKE_SHIFT 12, which flattens the RAKE for long preambles,
       and a short preamble leaves weights of a few units. A RAKE_SHIFT that
       clears every weight is never drawn by random_frames, and a negative
       component shifted that far gives -1, not 0.
     - Unit tests payload_demod and header_demod, random_frames
   * - The delimiter decision uses the whole 27-bit H, so its datapath holds
       adds of about 47 bits and a compare of about 60 bits. It met timing in
       the full synthesis, but the delimiter, the first-path unit and the
       tracking unit are several times larger than their work of one
       decision per frame needs (doc/synthesis.rst).
     - make synth
   * - A write data channel that stalls for good holds back the other write
       client of the DMA until BUS_TIMEOUT, as the specification states,
       because AXI4 has no write interleaving.
     - Specification, Sequencer
   * - A reply in a round can launch only after the poll's header, payload
       and both result groups are in, so ROUND_REPLY_DELAY must cover them.
     - Unit test seq_round
   * - The two-instance channel has no noise, no multipath and no angle of
       arrival, and both antennas get the same sample. The host_regs unit
       test does not exercise the time-base load.
     - Top-level round tests, dv/model
   * - The fit's two-path decision thresholds are fixed constants, and no
       test measures their margin at a real receive's ADC levels. Pairs of
       paths closer than one sample miss in about 8% of noiseless draws with
       the channel's pulse. On some two-path fits the sub-grid parabola adds
       about one unit, and acc_file on acc_two_path_1 (a one-sample pair in
       anti-phase) reads 7.51 cm, within the 10 cm of the multipath figure.
     - Unit test fp_fit, top-level acc_file
   * - The tracking loops' timing detector slope is calibrated for the
       specification's pulse, and the correction leaves out the drift over
       P_REF samples (0.16 units at 40 ppm).
     - Unit guide of the tracking unit
   * - The loss of lock compares each preamble record with H, which lags the
       signal. A half-turn slip early in the accumulation, which H follows
       after as many frames again, can set the flag on those frames and end
       a frame that would have been received. The loss is watched only in
       the preamble, not through the sequence, header or payload.
     - Specification, Tracking loops, Loss of lock
   * - Data records of the header and payload are flipped by hard decisions
       before the Viterbi decoder has corrected them, a record whose span
       holds a slip can be off by up to half a sample in its clock error, and
       a last group of fewer than eight payload periods gives no record.
     - Unit guide of the tracking unit, track_loop
   * - A tone must stand about 8.5 dB above the rest of the window to be
       found (NOTCH_FIND 224). Two strong paths 1 to 3 samples apart with
       different phases in a noiseless channel can pass NOTCH_FIND, a DC
       offset not yet removed can be found as a tone, the lose rule still
       uses lanes 1 and 0 only, and the settle count of 1,024 records was run
       only at NOTCH_MU 6. The notch model's freeze timing is an
       approximation.
     - Unit test notch_cw, top-level notch_file, Notches section of the
       specification
   * - The correlator's label delay is rated for 8 irregular events (skip,
       repeat, jump, enable) per correlator latency.
     - Unit test corr_random
   * - mnr_rx.sv and mnr_top.sv are not in the Verible format, and several
       model files begin with a summary of their functions.
     - verible-verilog-format, dv/model
   * - Coverage counts what Verilator instruments: statements and the arms
       of if and case. Continuous assignments at module level carry no
       points, a run that ends on an assertion writes no data, and the
       correlator's delay line is excluded by a line range that must move
       with the code (dv/coverage/exclusions.vlt). The counter cover points
       sit in the register checker, where host_regs drives the events
       directly, and RX_OVERRUN is not produced at the top level.
     - make coverage
   * - The correlator was restructured for simulation speed. Its label line
       was proved equal to the old one with Yosys, and an earlier version of
       the whole correlator too, but the proof of the final version was
       stopped after 48 minutes. corr_random, the front-end unit tests and
       the logs of four top-level lines, identical before and after, support
       it.
     - Unit test corr_random, equivalence runs of the correlator
   * - random_rounds draws no 16-symbol preamble and opens every window a
       quarter to two symbols early. An immediate receive of the responder's
       first message is not compared with the model, and UNVERIFIED is not
       predicted.
     - Top-level random_rounds
   * - Mutant rows 32 and 35 survive and are waived: seq_round does not read
       ROUND_STATUS.MESSAGE inside a round, and track_loop never aborts the
       timing detector in the middle of a record.
     - The mutant table
