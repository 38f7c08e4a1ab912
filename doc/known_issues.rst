Known issues
============

This list holds every feature of the requirements that is not built or not
complete, every target that is not met or not measured, every test that fails
and every weakness that is known. Each has a line and a reason. A release has
all its features and no known data corruption or hang, so this one is not a
release: the round payload fault below is a data corruption.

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
   * - AGC_RESTART for every forced step
     - Not built. The counter counts a run of restarted frames once, as the
       interface guide states, so two forced steps in adjacent frames count
       once (top-level test agc_restart).
   * - Coverage, formal proofs
     - Not run. Every unit now runs at the top level, so both are due in CI
       together with the half-hour aim, and neither target exists yet.
   * - Layout of the whole design, gate-level test, start from X in Icarus
     - Not run. Only mnr_tx and mnr_sequencer were laid out, on an earlier
       tree. The design is far above 40,000 cells, so make pnr needs reduced
       sizes or a unit-by-unit run, which is not defined yet.
   * - Notches on by default
     - The notches are built, wired and tested, but NOTCH_ENABLE resets to 0.
       With both notches on, the noiseless loopback of top_smoke with L = 31
       and P = 4,096 makes notch 0 of each antenna find a tone at the start of
       the sequence, and the sequence estimate at tap 96 falls from 258,048 to
       250,559. The find rule uses only the lag product of lanes 1 and 0 and
       the power of lane 1, and a window holding the silent guard and one
       sequence pulse passes it (R = 63 x 38 = 2,394 against 205 x E / 256
       with E = 1,444). A rule over all three lane pairs is proposed but not
       built. The top_smoke test now fails on any notch find in a clean
       loopback.

Targets not met or not measured
-------------------------------

`make figures` now runs with the AGC on. A full run (500 frames per figure,
10,000 noise windows) takes 5 to 8 hours on four jobs on the shared machine
and was not run. The values below come from runs of 30 frames per figure
(`make figures FIGURES=... TRIALS=30`, doc/figures.rst), so no figure is
established at the count the requirements set.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Best measured
   * - Acquisition within 32 symbols at -15 dB, +/-40 ppm
     - 99% of 500
     - 30 of 30. Not established at 500.
   * - False acquisitions on noise
     - At most 1 in 10,000 windows
     - 0 in just under 10,000 windows on an earlier build.
   * - Timestamp RMS error at -15 dB, +/-40 ppm
     - 3 cm
     - 1.51 cm on 30 frames. Not established at 500.
   * - Multipath, first path up to 6 dB below the strongest
     - 90% within 10 cm
     - 28 of 30 within 10 cm. Not established at 500.
   * - Continuous-wave interferer 25 dB above the signal, acquisition at
       -12 dB
     - 99% of 500
     - 30 of 30 with the notches enabled, the tone found in all 30. Not
       established at 500.
   * - Early copy of the sequence flagged
     - 99% of at least 500
     - 29 of 30, missed. The missed copy lay 2.8 dB below the true path, within
       1 dB of the FP_PEAK_FRACTION threshold of the sequence search.
   * - False tamper flags on clean frames
     - At most 1% of at least 500
     - 0 of 30. Not established at 500.
   * - Timestamp in the registers after the last sequence sample
     - 6,656 clocks
     - 281 to 520 clocks (top-level test sts_latency, top_smoke, figures).

Failing tests
-------------

Every test below runs in `make test`, is reported as a known issue and does
not fail CI. Each line of dv/tests/top_tests.txt marked `expected-fail`
gives its own reason.

.. list-table::
   :header-rows: 1

   * - Tests
     - Failure
   * - round_pair with a sequence, round_lost (five lines), round_reset
     - The responder writes the received payload as zero bytes with
       PAYLOAD_OK set. The payload soft values of a frame with few preamble
       frames (11 in these tests) are too small for the reset PAYLOAD_SHIFT of
       14, so every decoder input rounds to 0, the decoder puts out zeros, and
       zeros pass a frame check that starts at 0x0000. This is a data
       corruption. It needs a rule in the specification (a shift that follows
       the frame count, a non-zero check start, or no PAYLOAD_OK on an
       all-zero input). After a lost message the next clean round receives
       message 1 one symbol late (delimiter confirmed at frame 34), and after
       a lost poll with a sequence messages 1 and 2 are flagged TAMPER; both
       are not yet explained.
   * - counters
     - A payload whose first half is inverted on the air is not counted as
       PAYLOAD_ERROR. The line passed before the delimiter decision changed
       to the whole estimate, and the likely cause is the payload rounding
       fault of the rounds above. Not traced.
   * - seq_bounds with +gap=0
     - A receive started about 50 clocks after an abort inside the old
       receive's first frame takes a leftover frame 0 from the correlator, and
       the assertion a_frame_in_order of the receive control checker fires.
       Leftover frames after a receive timeout are now skipped.
   * - sts_key_change
     - Back-to-back frames with L = 31, N = 32 and P = 128 are received 40
       samples from the model's timestamp, without HEADER_OK and flagged
       TAMPER. The confirmation clock of receives 1 and 2 sits about 14
       clocks from that of receive 3, whose result matches the model, which
       points at the acquisition jump or the frame-boundary times.
       RX_STS_POWER of receive 2 differed between two runs of the same seed,
       which suggests state that is not reset.
   * - random_frames (five seeds)
     - RX_CLOCK_RATE read 0 where the model gives F + I_t when the test was
       written, and one frame (seed 201) had its sequence estimate 6% low
       with the notches on. The field has been wired since, and the lines
       still fail; their current failures were not traced.
   * - acc_file (ten lines)
     - The model's tracking loops do not yet match the design's: the design
       meets the channel truth (clock rate within 0.1 ppm, timestamp within
       2.4 cm) while the model's integrator drifts. At +/-40 ppm
       RX_CARRIER_RATE from acquisition is 1.1 to 1.2 ppm off against the
       test's own 1 ppm limit. After a step of the transmitter's clock from
       +20 to +30 ppm in the preamble the clock loop stays near +20 ppm and a
       false delimiter is confirmed.
   * - rx_dump at +/-40 ppm and rx_file with the drifting stimulus, each with
       +track=1
     - The same model mismatch with the loops on. The lines without +track=1
       run with the loops off and compare bit for bit.

Open design review cases
------------------------

The review of the changed architecture (doc/design_review.rst, Review of the
changed architecture) found eight cases that have no fix yet: the carrier
step in the sequence is too large for short codes (high), a tone found while
the notch is frozen is never steered onto (high), a first path before tap 0
puts the timestamp a symbol late (high), P_REF has no upper limit (medium), a
forced gain step while a candidate is pending mixes two gains (medium), a
replaced delimiter candidate skews the correction weights (low),
RX_DELIM_LIMIT above 4,112 can overflow H (low), and a single transmit that
never goes out does not advance the stored counter (low).

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Seen in
   * - After a delimiter timeout inside an open window the receiver can
       acquire on the delimiter itself and confirm a false delimiter: with
       +delim_limit=20 the timestamp comes out 7 symbols late with a wrong
       header. A rule in acquisition (refuse a later detection whose angle is
       a quarter turn or more) is proposed but not built.
     - Unit test top_smoke with +delim_limit=20, and the reference model
   * - A preamble that arrives in the middle of an acquisition block can be
       acquired on a wrong tap, which loses the header (design and model
       alike).
     - Top-level tests of the sequence and random_frames
   * - A RAKE_SHIFT that clears the weights decodes an all-zero header and
       payload that pass their checks. The single-receive test rx_loopback
       with a payload decodes with soft values of only +/-1, and no listed
       single-receive test checks the received payload bytes.
     - random_frames, rx_loopback, design and model alike
   * - The delimiter decision now uses the whole 27-bit H, so its datapath
       holds adds of about 47 bits and a compare of about 60 bits. Its timing
       was not synthesized after the change.
     - Reading of mnr_rx_delim
   * - With the reset ACQ_SHIFT of 4, a strong L = 127 peak and its neighbour
       both saturate, and the earliest-tap rule places the peak on
       P_REF + 1. The timestamp stays exact.
     - Unit test top_smoke
   * - The eight delimiter frames add noise but no signal to H, a loss of
       N/(N + 8): 1 dB at N = 30 and 4 dB for a 16-symbol preamble.
     - The design review
   * - A write data channel that stalls for good holds back the other write
       client of the DMA until BUS_TIMEOUT, as the specification states,
       because AXI4 has no write interleaving.
     - Specification, Sequencer
   * - A reply in a round can launch only after the poll's header, payload
       and both result groups are in, so ROUND_REPLY_DELAY must cover them.
     - Unit test seq_round
   * - The two-instance round tests share one clock, so both ends run at
       0 ppm with an integer-sample distance. The time-base wrap between a
       delayed-transmit request and its launch is not tested inside a round,
       because the time base cannot be loaded.
     - Top-level tests round_pair and round_lost
   * - The least-squares fit finds the earlier path down to t_e - 3 only, its
       two-path decision thresholds are fixed constants, and pairs closer
       than one sample miss in about 4% of noiseless draws.
     - Unit test fp_fit
   * - The tracking loops' timing detector slope is calibrated for the
       specification's pulse, and the correction leaves out the drift over
       P_REF samples (0.16 units at 40 ppm).
     - Unit guide of the tracking unit
   * - The notch area margin is about 540 cells of the 30,000 budget. Two
       tones within about 6 dB of each other block each other's find, a DC
       offset not yet removed can be found as a tone, and notch 1 found a
       false frequency on a drifting tone.
     - Unit test notch_cw, top-level notch_file
   * - The correlator's label delay is rated for 8 irregular events (skip,
       repeat, jump, enable) per correlator latency.
     - Unit test corr_random
   * - The top_smoke unit testbench still declares the top's ports and an AXI
       memory of its own. The figures and top-level testbenches share
       dv/tb/mnr_tb_harness.sv.
     - Structure of dv/unit/top_smoke
   * - Mutant rows 32 and 35 survive and are waived: seq_round does not read
       ROUND_STATUS.MESSAGE inside a round, and track_loop never aborts the
       timing detector in the middle of a record.
     - The mutant table
   * - CI now runs about 95 top-level lines and 38 mutant rows. On two cores
       the run would take well over the half hour the requirements aim at.
     - .ci/run
