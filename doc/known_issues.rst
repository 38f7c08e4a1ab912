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
   * - Decision-directed tracking through header and payload
     - Not built. The header demodulator gives only the real part of each bit
       sum, so both loops hold through header and payload and long payloads
       rely on the rates reached in the preamble and the sequence.
   * - Clock loop during the sequence
     - The carrier loop updates once per AES block in the sequence, but the
       clock error is not formed from sequence blocks, because one block spans
       up to two thirds of a sample of drift at 40 ppm.
   * - Coverage
     - Not run. Every unit runs at the top level, so the coverage target (90%
       of lines and branches and the test plan's cover points) is due in CI,
       and no coverage target exists yet.
   * - Formal proofs
     - make formal proves the DMA FIFO, the RF control timeout and the
       keystream owner multiplexer (doc/formal.rst). The exclusive ownership
       of the AES core is assumed at the multiplexer, not proved, because the
       sequencer guarantees it, and no sequencer state bound is proved.
   * - Layout of the whole design, gate-level test, start from X in Icarus
     - Not run. Only mnr_tx and mnr_sequencer were laid out, on an earlier
       tree. The design is far above 40,000 cells, so make pnr needs reduced
       sizes or a unit-by-unit run, which is not defined yet.
   * - Loss of lock in the loops
     - Not built. The loops follow at most 1/64 turn of carrier a symbol at
       the reset gains, and a step of the transmitter's clock by 10 ppm in
       the preamble turns the carrier 0.08 turn a symbol. A lock-loss
       detector that returns to acquisition would be needed.

Targets not met or not measured
-------------------------------

A full `make figures` run (500 frames per figure, 10,000 noise windows) is
projected at about 3.9 hours on four free cores and was not run. The values
below come from runs of 30 frames per figure (`make figures FIGURES=...
TRIALS=30`, doc/figures.rst), some of them on earlier trees as the table
says, so no figure is established at the count the requirements set.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Best measured
   * - Acquisition within 32 symbols at -15 dB, +/-40 ppm
     - 99% of 500
     - 30 of 30 on an earlier tree. Not established at 500.
   * - False acquisitions on noise
     - At most 1 in 10,000 windows
     - 0 in just under 10,000 windows on an earlier tree.
   * - Timestamp RMS error at -15 dB, +/-40 ppm
     - 3 cm
     - 1.51 cm on 30 frames of an earlier tree. Not established at 500.
   * - Multipath, first path up to 6 dB below the strongest
     - 90% within 10 cm
     - 28 of 30 within 10 cm on an earlier tree. Not established at 500.
   * - Continuous-wave interferer 25 dB above the signal, acquisition at
       -12 dB
     - 99% of 500
     - 30 of 30 with the notches at their reset values, the tone found in all
       30, before the last changes to acquisition and the EARLY rule. Not
       established at 500.
   * - Early copy of the sequence flagged
     - 99% of at least 500
     - 30 of 30 with the EARLY rule on its own level, before the rule was
       measured from the preamble's early tap. Not established at 500.
   * - False tamper flags on clean frames
     - At most 1% of at least 500
     - 0 of 30, on the same tree. Not established at 500.
   * - Timestamp in the registers after the last sequence sample
     - 6,656 clocks
     - 281 to 520 clocks (top-level test sts_latency, top_smoke, figures).
   * - CI run time
     - Ten minutes for lint, test and elab, half an hour once every unit
       runs at the top level
     - Estimated at 19 to 27 minutes on 8 cores and 75 to 106 minutes on 2
       cores from per-item CPU times (doc/verification.rst, Regression run
       time). About four fifths of a top-level run is spent simulating the
       correlator.

Failing tests
-------------

Every test below runs in `make test`, is reported as a known issue and does
not fail CI. Each line of dv/tests/top_tests.txt marked `expected-fail`
gives its own reason.

.. list-table::
   :header-rows: 1

   * - Tests
     - Failure
   * - round_lost +seed=75 and +seed=79, round_pair +seed=92,
       round_reset_both
     - A clean round with a 16-symbol preamble whose receive window opens
       eight symbols early detects on the first acquisition block, which the
       preamble enters only in its last frames. The peak of that block lies
       136 taps off the true tap, so the first path is taken in the wrong
       frame, the timestamp is one symbol early or the header is lost. The
       model with the loops off gives the same result, so the acquisition
       rule of the specification is at fault. A rule that loads only on the
       next detecting block was tried and taken out, because at S = 8 it
       comes too late for a 16-symbol preamble. A short confirming block, or
       a peak search limited to taps whose windows are all preamble, are the
       candidates.
   * - round_pair +seed=87, round_wrap +seed=73 (+/-20 ppm)
     - The initiator loses the response at the header, with RX_CLOCK_RATE
       -46.4 and -31.3 ppm for a clock difference of -40 ppm. The loops at
       the reset gains do not settle within a 16-symbol preamble.
   * - round_wrap +seed=88
     - The time-base load and the reply across the wrap are exact, but the
       response stamp lies 9.92 units (4.7 cm) before the channel's arrival,
       beyond 3 cm. The model gives the same stamp, so the first-path rules
       give this error for that delay fraction.
   * - rx_dump +seed=22 (-40 ppm, loops off) and +seed=21 (+40 ppm, loops
       on)
     - A zero-length payload after a good header fails its frame check. Such
       a payload passed before only because an all-zero decode met a frame
       check that started at 0x0000. With the loops off the acquisition's
       carrier rate is about 1.2 ppm off. The +40 ppm case with the loops on
       is not traced.
   * - sts_tamper on sts_copy4.adc
     - EARLY is now measured from the preamble's own early tap, which lies
       about one tap before the first path, so a copy 4 taps ahead is no
       longer flagged. The model agrees with the design. A reset EARLY_TAPS
       of 3 would restore the old edge.
   * - acc_file on acc_ppm_m40 and acc_ppm_p40
     - The design equals the model bit for bit, but RX_CARRIER_RATE, the
       acquisition's carrier estimate, is 1.2 and 1.1 ppm off the channel's
       offset against the test plan's limit of 1 ppm, because sat9 clips a
       full-scale peak at the reset ACQ_SHIFT of 4. The tracked clock rate
       lies within 0.03 ppm.
   * - acc_file on acc_ppm_step
     - After a step of the transmitter's clock from +20 to +30 ppm in
       preamble symbol 24, the loops lose the carrier within four symbols and
       the header is lost, in design and model alike (see loss of lock
       above).

Open design review cases
------------------------

Two reviews of the changed architecture (doc/design_review.rst) left these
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
- After a delimiter timeout the second acquisition adds its estimate to the
  acquisition rate while the derotator runs at the last tracking rate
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
       rest of the enable, so another transmitter's frame that lands on those
       taps (about 3 in 8) is missed until the window closes.
     - Specification, Acquisition, and unit test acq_detect
   * - The top_smoke case with +delim_limit=20 now ends with ERROR and no
       false timestamp, but its later cases failed on the testbench's own
       follow-up and then on an assertion of the conditioning checker
       (mnr_rx_cond_chk). That run is not in the listed cases. Not traced.
     - Unit test top_smoke with +delim_limit=20
   * - With the reset ACQ_SHIFT of 4, a strong L = 127 peak and its neighbour
       both saturate, and the earliest-tap rule places the peak on
       P_REF + 1. The timestamp stays exact.
     - Unit test top_smoke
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
       arrival, and both antennas get the same sample. The model of the
       register file still treats TIME_LO and TIME_HI as read-only, and the
       host_regs unit test does not exercise the load.
     - Top-level round tests, dv/model
   * - The least-squares fit finds the earlier path down to t_e - 3 only, its
       two-path decision thresholds are fixed constants, and pairs closer
       than one sample miss in about 4% of noiseless draws.
     - Unit test fp_fit
   * - The tracking loops' timing detector slope is calibrated for the
       specification's pulse, and the correction leaves out the drift over
       P_REF samples (0.16 units at 40 ppm).
     - Unit guide of the tracking unit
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
   * - The top_smoke unit testbench still declares the top's ports and an AXI
       memory of its own. The figures and top-level testbenches share
       dv/tb/mnr_tb_harness.sv. mnr_rx.sv and mnr_top.sv are not in the
       Verible format.
     - Structure of dv/unit/top_smoke, verible-verilog-format
   * - Mutant rows 32 and 35 survive and are waived: seq_round does not read
       ROUND_STATUS.MESSAGE inside a round, and track_loop never aborts the
       timing detector in the middle of a record.
     - The mutant table
