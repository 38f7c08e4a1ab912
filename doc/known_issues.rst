Known issues
============

This list holds every feature of the requirements that is not built or not
complete, every target that is not met or not measured, every test that fails
and every weakness that is known. Each has a line and a reason. A release has
all its features and no known data corruption or hang. This tree is not a
release, because features and figures below are missing.

Features not built or not complete
----------------------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - Loss of lock in the payload
     - A loss reported in the payload does not end the receive early. The
       payload and its DMA run to their end, and the header group then
       carries LOCK_LOST with PAYLOAD_OK clear, because the sequencer leaves
       SEQ_RX_PAYLOAD only when the DMA ends.
   * - Formal proofs
     - The sequencer state bounds and the DMA transfer order are bounded
       proofs (10 and 12 clocks from reset), because induction on the 40-bit
       deadlines did not finish within 15 minutes and the DMA run grows
       steeply with depth. The DMA proof leaves out the receive-payload
       client and the transmit byte stream. The configuration is held
       constant in both sequencer proofs (Formal proofs, What is not proved).
   * - Glue layout, netlist of this tree, tracking probe on the netlist
     - make pnr lays out 28 units one after another, with the synchronized
       reset timed like a data input, and every unit passes every check,
       recovery and removal included (Synthesis and layout, Layout unit by
       unit). The glue of mnr_rx_front, mnr_rx and mnr_top is laid out only
       within the whole design, which is not laid out. make synth and both
       gate-level checks ran on the netlist of commit cb3789a, whose RTL
       lacks three receive changes of this tree (Synthesis and layout, Full
       design), and were not run again. The gate-level testbench leaves out
       the tracking probe and the abort probe, so only the tests that read
       nothing from the probes (sts_loopback among them) can run on the
       netlist.

Targets not met or not measured
-------------------------------

Every figure that make figures measures was run at its full count on the RTL
of this tree and met its target (Menorca-UWB measured figures). The targets
below were not met or not measured.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Best measured
   * - First-path unit area
     - At most 35,000 cells (`make -C syn synth DESIGN_NAME=mnr_rx_fp
       PNR_PARAMS_mnr_rx_fp=`)
     - 71,220 cells after two attempts (127,832 before), without the RAKE
       weight scaler of 7,715 cells added later, and 75,754 with it at commit
       5fb2321. Testing one fit candidate a
       clock within the fit's 2,400 clocks keeps seven multipliers busy, and
       the power pipeline and the 15-tap window add about 21,000 cells.
   * - Tracking unit area
     - At most 20,000 cells (`make -C syn synth DESIGN_NAME=mnr_rx_track`)
     - 26,343 cells after two attempts (69,606 before), and 26,861 with the
       clock loop of the sequence added on this tree. The detector's two
       multipliers and CORDIC and the phase unit, which was not reworked,
       hold most of it.
   * - Delimiter area
     - At most 15,000 cells (`make -C syn synth DESIGN_NAME=mnr_rx_delim`)
     - 16,119 cells after two attempts (60,075 before). The 13-clock event
       latency that the P_REF limit relies on needs four multipliers.
   * - CI run time
     - Half an hour once every unit runs at the top level
     - Not met on four cores: 2,779 s for commit 54fdeb8 on a clean clone
       with an empty HOME, held to four cores by taskset while a layout and
       a figure run shared the machine. The CI service ran commit 27a0ca6 in
       1,053 s. A run on 2 cores was not measured. The run of commit 02a40df
       used 192 minutes of CPU time with 208 tests, and this tree runs 245,
       so on 2 cores a run would take well over 96 minutes, past the half
       hour and close to the two-hour limit of CI.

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
   * - acc_file on acc_figure_1195.adc
     - The worst frame of the acquisition figure on an earlier tree (seed
       1195, +36.2 ppm, two AGC steps). The two-path fit of One path or two
       takes noise two samples ahead of the pulse as a second path (G of
       54,269 against E2*/128 of 50,717 and eight floors of 40,064), so the
       first path is tap 62 at -3/64 and RX_TS is 56.7 cm early, while the
       one-path fit gives tap 64 at -11/64, within 0.4 cm. H holds one gain,
       and a noiseless replay keeps one path. The gain steps only change the
       noise in H and move the pulse 0.18 sample on the grid. The model
       agrees with the design. It is a noise event of the rule (see
       Weaknesses).
   * - sts_loopback +seed=81 with a 16-symbol preamble and a payload
     - The model and the design both acquire in frame 11 of the 16-symbol
       preamble and miss the header. The header error returns the receive to
       acquisition, and the window then closes with RX_TIMEOUT, so no
       timestamp or sequence check is left. A short preamble needs
       E + N >= S + 9 frames (see Weaknesses).
   * - acc_file on pull_n24_p20.adc and pull_n24_m20.adc
     - Clean frames with L = 127, N = 24 and P = 0 at +20 and -20 ppm, with
       both acquisition rates forced 2 ppm further from zero. The design
       keeps the lock, receives the header and equals the model in the
       dump, the results and every rate load up to the header. The loops are still pulling in, so
       RX_CLOCK_RATE (F + I_t at the confirmation) lies 1.45 and 1.49 ppm
       from the channel against the test's limit of 1 ppm, and the model's
       header bit 2 lies 0.192 and 0.190 turn from H against the test's
       1/8 turn, which is meant to catch a half-turn step across the
       delimiter. The same frame at -15 dB, where neither limit applies,
       passes.
   * - notch_file on notch_two_equal_1207.adc
     - Two tones of equal power 20 dB above the preamble, at -0.322 and
       -0.053 of the sample rate, with the settings of case B. Both notches
       of both antennas find and hold their tones and the frame is received,
       but RX_TS is 59 units (27.7 cm) early, because the first path is
       placed on tap 63, which holds 0.16 of the peak power, ahead of the
       peak on tap 64. The two tones clip the ADC, and the same frequencies
       without clipping give 0 cm. The fit residual is 1,722 against about
       160 on passing frames, so the two-path fit most likely takes the
       clipped pulse for two paths, as in acc_figure_1195. This was read
       from a probe build that printed the result registers and is not
       confirmed inside the fit. 23 other two-tone draws (seeds 1200 to
       1223) and 128 clean two-path draws (seeds 1000 to 1127) were within
       10 cm with no false find.
   * - acc_file on stray_preamble_304, 311 and 326
     - A false delimiter on a stray preamble is followed by a loss of lock
       in the header before the timestamp group is published, which comes
       3,357 clocks after the confirmation at L = 31 and P = 0. The design
       ends the header in the clock in which the group is published, as
       Loss of lock after the delimiter states, and returns to acquisition
       in the clock after. The model ends the header in the clock after the
       loss, because the specification bounds the timestamp group only by
       Result timing and gives no clock that a model could follow. The
       return then restarts acquisition 312 to 996 clocks apart, the block
       grids differ by four frames, and the frame at symbol 400, which the
       design receives exactly, is acquired four frames later than in the
       model. Four of 96 noise_burst receives drawn with other seeds and
       offsets (not in the test list) showed the same difference, a frame
       received exactly by the design and acquired four or five frames
       later in the model, each after a loss of lock in the header of the
       acquisition on the burst. Their timing against the timestamp group
       was not traced.
   * - acc_file on stray_preamble_320
     - The return leaves the clock NCO running, and its phase stands at
       0.495 sample (32,416 in 2^-16 sample) when the estimate of the frame
       at symbol 400 starts. A tap skip after 17 of its 65 frames moves the
       pulse by one sample in label space, so H adds 17 frames at a phase
       near +1/2 sample and 48 near -1/2 sample. The phase sums follow the
       rule of Phase sums and the correction C is 18 units, but the first
       path is placed at 14/64 on tap 64 and RX_TS is 32 units (15.0 cm)
       early. The model gives the same values, so the design follows the
       specification. A pulse split by a slip into two unequal copies is
       not placed at the mean that the correction assumes.
   * - acc_file on reset_noise_340.adc
     - At the reset acquisition settings (CFAR_ENABLE clear, ACQ_THRESHOLD
       0x400), noise of 2,048 per sample, in the middle of the band that the
       AGC holds, is detected at nearly every decision. Four false
       acquisitions, each with a false delimiter and a header error, two of
       them with LOCK_LOST, fill the window, one of them covers the preamble
       of the frame at symbol 400, and the frame is lost as Return to
       acquisition allows. The model agrees in every rate load and both
       losses of lock. Before the refusal ended on an empty grid, 16 such
       receives (seeds 340 to 355) received no frame, and at 1,058 per
       sample one of 16. They were not run again. The interface guide states that the reset
       settings do not meet the false-acquisition figure on noise inside the
       AGC band, and the figures use CFAR_ENABLE with ACQ_ALPHA 128.
   * - Unit test rxctrl_policy in the coverage build
     - The case return_after_timeout_lead_2 labels its window_closed event
       one frame later than the model (frame 44 against 43). The testbench
       records events and frame starts in two always blocks on the same
       clock edge, and their order decides the label. The build without
       coverage passes.
   * - fp_fit +seed=5 (not in make test, which runs seed 1)
     - 8 of 60 pairs of paths closer than one sample are missed against the
       test's limit of 10%. Over seeds 1 to 5, 24 of 300 are missed.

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
       builder by copy.
     - dv/unit/header_demod, payload_demod
   * - A copy 2 to 3 samples (0.6 to 0.9 m) ahead of the true path is
       flagged only at some sub-sample positions, and a copy 2 samples ahead
       is not flagged, as the specification states.
     - Specification, Consistency check
   * - After a detection, acquisition refuses later detections on the
       acquired frame's 8-sample pulse grid until a decision finds the grid
       empty. A frame from another transmitter, or the real frame after an
       acquisition on noise, whose peak lands on those taps (about 3 in 8)
       is missed when its preamble already holds half of Z there at the
       first decision after a return. So is such a frame that follows the
       abandoned frame so closely that no decision sees noise alone between
       the two. This follows from the rule, and no top-level test runs it.
     - Specification, Acquisition
   * - Every acquisition loads about two symbols after its detecting block,
       because a detection only arms and frame 2 of the next block confirms.
       A short preamble needs E + N >= S + 9 frames (E frames of lead before
       the receive), so a receive opened late on a 16-symbol preamble at
       ACQ_BLOCK 8 misses it.
     - Specification, Acquisition
   * - Acquisition scales a block word by the larger of the frame shift and
       its own shift. A sample that grew beyond the frame before takes its
       own larger shift, so within such a frame the scaling is monotonic
       only up to the frame shift.
     - Specification, Acquisition, Frame shift
   * - The rxctrl_policy testbench ties the armed input and the loss of lock
       low, so the controller's confirming stream, its window hold while
       armed and its end on a loss of lock run only in top-level tests.
     - Unit tests rxctrl_policy and acq_detect
   * - The delimiter test has no level against noise, so an acquisition on
       noise, or one that outlives its preamble, can still confirm a false
       delimiter on an estimate that holds only noise. Inside the window
       the header error returns the receive to acquisition, but the guard,
       any sequence and the header (about 136 symbol periods at L = 31 and
       P = 0) are lost to the search first. A frame that starts in that
       time is received only when enough of its preamble is left after the
       return.
     - Specification, Return to acquisition, and the top-level acc_file
       lines on stray_preamble stimuli
   * - After a header error the abandoned frame's header and payload can
       still be on the air. Acquisition refuses them only within one sample
       of the acquired grid (jump 0, 1 or 7 modulo 8), and only while those
       taps hold half of Z. A frame whose pulses have drifted further since
       its acquisition, or whose payload a dense channel spreads over every
       phase of the grid, can be acquired again on its own data and fail
       its header once more. This follows from the rules and was not seen
       in a test.
     - Specification, Return to acquisition
   * - The eight delimiter frames add noise but no signal to H, a loss of
       N/(N + 8): 1 dB at N = 30 and 4 dB for a 16-symbol preamble.
     - The design review
   * - With N = 16 the carrier integrator does not settle at the reset gains
       (RX_CLOCK_RATE up to 1.06 ppm off the true clock difference in
       round_pair seeds 151 to 156).
     - Round tests with 16-symbol preambles
   * - The payload decoder inputs follow the signal level at the ADC, because
       the weight scale E is 6 for every estimate of 64 or more. In
       payload_demod a channel at 12% of the test's amplitude rounded every
       input to zero in one draw of six (PAYLOAD_OK clear, header good). At
       AGC_LOW (mean power 1,024) the 16- and 4,096-symbol loopbacks decode.
     - Unit test payload_demod, rx_loopback with +adc_power
   * - A header fault that reaches the payload decoder after its last pair has
       gone to the Viterbi decoder aborts the Viterbi decoder but leaves the
       payload decoder in its flush, so no result is given and pay_ctl_busy
       stays high. The header demodulator raises the fault only at a period
       boundary before its last payload period is demodulated, so the receive
       path cannot produce it. With the fault in the clock in which the last
       pair reaches the Viterbi decoder, the run stopped on a_flush_bounded.
     - Unit test payload_demod, run once with its fault sweep moved to the
       last pair, a change that is not part of the suite
   * - The ADC range of the rx_loopback lines with +adc_power is taken as the
       band that the AGC holds at reset (mean power 1,024 to 4,096), because
       the specification states no other.
     - Top-level rx_loopback +adc_power
   * - The tracking detectors read H in place, so an estimator record within
       20 clocks after a used record would corrupt that update. Records come
       at least 82 clocks apart, and the tracking checker asserts the rule.
     - Unit guide of the tracking unit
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
   * - A short preamble whose acquisition loads late, after one to four
       gain steps of the AGC, near or past the rule E + N >= S + 9, can
       confirm a delimiter well after the true one, and the header then
       fails. In the lock figure on commit e412d07, 32 of 500 headers failed
       (5 at N = 24 with P = 0, 4 at N = 24 with P = 128, 9 at N = 16 with
       P = 0 and 14 at N = 16 with P = 128, ACQ_BLOCK 4 at N = 16) and 5
       frames counted LOCK_LOST. Every failed frame ended with no
       timestamp. Four more frames at N = 16 decoded their
       header with RX_TS 13.5 to 134.8 m off.
     - Lock figure, measured figures
   * - With P = 128 the only sequence block is also the last, so its update
       loads the integrators alone. No proportional term then turns the
       carrier phase back between the hold load at the delimiter candidate
       and the first header bit, about 28 symbol periods later. After a
       16-symbol preamble the carrier rate is still about 1 ppm off, and the
       phase reaches the header 0.23 to 0.31 turn from H. The data loop
       removes only 1/16 of the error a bit, so the first header bits come
       out near zero or inverted and the CRC fails. In the lock figure at
       commit 01d0c81 this failed 12 of the 125 frames with N = 16 and
       P = 128, all acquired in time with RX_TS within 6.4 cm and no
       LOCK_LOST. The same 12 seeds decoded every header with P = 256, 11
       with P = 512 (one LOCK_LOST) and 10 with P = 0. On seeds 91031, 91155
       and 91407 the model equals the design in every rate load (46, 46 and
       47), puts the sequence block at -0.149, +0.174 and +0.204 turn from H
       and reads the same bad headers (0x0004, 0xFFFF and 0xFFFF), so the
       loss follows from the specification's rule. You should send P = 256
       or more, or a longer preamble, when N is 16. Not changed. In a
       partial replay of the figure's N = 16 seeds at P = 128 and 256 (75
       seeds each), clean frames were flagged TAMPER once at P = 128 and five
       times at P = 256. Those flags were not traced.
     - Specification, Sequence updates. Lock figure, top-level acc_file with
       +acq_block=4 +header_phases on those frames
   * - The loss of lock compares each preamble record with H, which lags the
       signal. A half-turn slip early in the accumulation, which H follows
       after as many frames again, can set the flag on those frames and end
       a frame that would have been received.
     - Specification, Tracking loops, Loss of lock
   * - Data records of the header and payload are flipped by hard decisions
       before the Viterbi decoder has corrected them, a record whose span
       holds a slip can be off by up to half a sample in its clock error, and
       a last group of fewer than eight payload periods gives no record. A
       sequence block that holds a skip or repeat gives a clock error up to
       half a sample off too, in about two blocks of three at 40 ppm, which
       moves the pulse by at most 0.03 sample at the reset shifts.
     - Unit guide of the tracking unit, track_loop, specification, Sequence
       updates
   * - The two-path rule of One path or two takes a false second path, about
       two samples early, in about 1 of 1,000 single-path frames at -15 dB
       (a Monte Carlo of the specified fit, 3 or 4 of 3,000 frames at peak to
       floor ratios of 300 and 700). A noise term of 16 floors removed it in
       2,000 frames but lost close pairs at low SNR (192 instead of 240 of
       300 for a path 3 dB down, one sample ahead). Not changed.
     - Top-level acc_file on acc_figure_1195
   * - At the reset SEQ_CLOCK_KP 4 and SEQ_CLOCK_KI 10 the sequence clock loop
       is weak, like the preamble's, because the clock rate follows the
       carrier integrator through CLOCK_RATIO. With CLOCK_RATIO 102 units
       (1.25%) off, clock errors of +0.47 and -0.49 ppm at the confirmation
       are +0.35 and -0.37 ppm at the end of a P = 4,096 sequence (seeds 162
       and 163). After a forced 0.5 ppm error of the acquisition's clock load
       alone, F + I_t lies within 0.02 ppm of the channel at the confirmation
       (seeds 160 and 161). Measured at commit 7f4f6a5.
     - Top-level acc_file +seed=160 to 163
   * - RX_CLOCK_RATE reports F + I_t in the clock of the confirmation, as the
       specification states, so it carries the preamble loop's clock error
       at that clock and none of the sequence and data updates. It read
       +0.47 and -0.49 ppm off the channel with CLOCK_RATIO 102 units off
       (seeds 162 and 163) and +0.07 ppm on the -15 dB frame of seed 174,
       equal to the model each time. A single-sided round that scales the
       reply time by it takes that error into the distance. The last clock
       rate presented to the front includes the data loop's proportional
       term and ends these frames 1.6 to 1.8 ppm off the channel, but no
       register reports it. Measured at commit 7f4f6a5.
     - Top-level acc_file +seed=162, 163 and 174
   * - A data loop that has slipped by exactly half a turn is not seen by the
       loss of lock, because its decisions turn with it. Neither is the single
       slip after a step of the offset worth less than about 0.03 turn a data
       record, nor a pull-in that truly passes a quarter turn.
       The header CRC or the frame check fails instead. Near 1/4 turn a
       record the read error aliases and the loss can take tens of records.
     - Specification, Loss of lock
   * - The loss of lock on data records was checked for false losses on
       clean frames at -15 dB on four top-level lines only (acc_file +seed=174
       to 177), not at the scale of the figures.
     - Top-level acc_file +seed=174 to 177
   * - The sequence power rule overstates the preamble power by up to
       20 log10((F - 4)/(F - 8)) dB after left-out delimiter frames (1.9 dB
       at F = 24), and at F = 8 WEAK always holds, so a frame needs a
       preamble that keeps F well above 8.
     - Specification, Consistency check
   * - acc_file holds the loop rates to the channel's offset only on
       noiseless stimuli. On noisy ones the rates are printed and compared
       with the model alone, because the acquisition's own load can be a few
       ppm off at -15 dB (4.4 ppm on acc_file +seed=177 at L = 31).
     - Top-level acc_file
   * - The receive model does not time TS_VALID or the header result. It
       places the header result 24 clocks after the last header sample and
       the timestamp group at the end of the sequence (P > 0) or at the
       confirmation (P = 0), and data records as on a steady stream. A loss
       or notch request close to those clocks can be predicted on the wrong
       side, and so can a header error close to the end of the window. The
       model stops at a good header result, so rx_slip with a slip in the
       payload takes the loss from the tracking unit's report and checks
       only the stated end of the frame.
     - dv/model, top-level rx_slip
   * - The expected values of the rx_result unit test were written with the
       design, not from an independent model. Only the directed frames of
       acq_detect reach the joint angle over two to four taps, and no
       top-level line has a tone that starts in the sequence.
     - Unit tests rx_result and acq_detect
   * - make synth maps identical instances once through slang's instance
       caching, which its authors call experimental. The elaborated modules
       with and without it were compared once on the whole design and were
       identical. The netlist then holds one module for identical instances,
       named after one instance's path.
     - make synth, Synthesis and layout (Run time)
   * - make -C syn synth DESIGN_NAME=mnr_rx_fp gives the reduced layout size
       of the first-path unit, because the synthesis takes the unit's layout
       parameters. Its full size needs PNR_PARAMS_mnr_rx_fp= on the command
       line, which the first-path area figure uses.
     - syn/Makefile
   * - A tone is found when its pair of FFT bins holds NOTCH_FIND / 256 of
       the power (0.31 at reset), so a tone more than about 2 dB below the
       rest of the input, other tones included, waits until a stronger one
       is removed. Noiseless two-path pulse trains reached 0.29 (75.4/256)
       in the draws that set the level, so a stronger comb has less margin.
       A tone that starts during a run passes unnotched for up to about 310
       records, and how much of that the delimiter tolerates was not
       measured. A DC offset
       not yet removed can be found as a tone in bin 0. Notch 0 that searches
       again while notch 1 tracks sees the tone of notch 1 and can take it
       too. The settle count of 1,024 records was run only at NOTCH_MU 6.
     - Unit test notch_cw, Notches section of the specification
   * - The correlator's label delay is rated for 8 irregular events (skip,
       repeat, jump, enable) per correlator latency.
     - Unit test corr_random
   * - Coverage counts what Verilator instruments: statements and the arms
       of if and case. Continuous assignments at module level carry no
       points, and a run that ends on an assertion writes no data. The
       correlator's delay line (g_line) is left out by a coverage_off and
       coverage_on pair in its source. The counter cover points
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
   * - The split register file was not proved equivalent to the one before
       the split. eqy left the configuration-register partitions undecided
       at depth 10, so the split rests on lint, the register tests and the
       register port proof. The split sequencer was proved equivalent.
     - eqy runs of the split
   * - random_rounds draws no 16-symbol preamble and opens every window a
       quarter to two symbols early. An immediate receive of the responder's
       first message is not compared with the model, and UNVERIFIED is not
       predicted.
     - Top-level random_rounds
   * - The immediate receive after a round that ended in a receive opened
       its window with ROUND_RX_WINDOW before this tree. The fix is proved by
       the sequencer proof within its depth, and no simulation test issues
       that command sequence.
     - Formal proof of the sequencer
   * - Mutant row 45 survives and is waived. It marks every entry of the
       phase unit's window valid when an accumulation starts, which counts a
       stale entry only when the estimate restarts within eight frames of
       the last delimiter frame, and no test restarts it there.
     - The mutant table
   * - The result collection of the receive path (mnr_rx_result.sv) belongs
       to no unit of the mutant draw and has no row.
     - scripts/mutants.py
   * - The abort tests hold the interface guide's idle bound to STATUS.BUSY,
       the DAC port and new AXI bursts alone. A unit inside the block that
       went on working past the 64 clocks without touching a port (the
       sequence check, the decoder or the keystream generator, for example)
       would pass, because the next receive flushes it and is then exact.
     - Top-level abort_search, abort_pair and abort_sweep
   * - a_search_in_bound takes a flush from the clock after the launch on.
       A return to acquisition in the launch clock itself raises the flush
       for that clock only, so the obligation would stay open and fire 640
       clocks later on a check that is idle. The header ends long after the
       search, so no test reaches that clock.
     - mnr_rx_sts_check_chk
   * - a_pair_taken_or_reported, a_abort_not_reported and
       a_no_request_at_abort repeat the expression of the RTL line they
       check, so they catch a change of that line and nothing else. At the
       top level no pair is ever dropped, so the first has a reached
       antecedent only in the unit test viterbi_decode.
     - mnr_rx_viterbi_chk, mnr_rx_sts_place_chk
   * - The keystream ownership proof leaves the receiver's request free
       apart from the first clock of the enable, so the rule that the
       receiver asks for a bit only while it owns the keystream
       (rx_ready_owned of mnr_sts_owner_chk) is checked in simulation alone.
     - Formal proof mnr_sts_ownership
   * - acc_file compares RX_TS_LO, RX_TIMING_CORRECTION, RX_FIRST_PATH, the
       rates, RX_FRAMES, RX_STATUS, the counters and the dump with the model,
       but not RX_TS_HI, RX_PEAK_POWER, RX_NOISE_POWER, RX_ANGLE,
       RX_FP_POWER or RX_FIT_RESIDUAL. Without +compare_loads a rate load
       that differs from the model's fails nothing, and at every level the
       design may make more loads than the model (171 against 157 on
       stray_preamble_190).
     - Top-level acc_file
   * - The clean notch lines see FOUND only in their polls, one every 200
       clocks plus five register reads. FOUND stays high for at least 271
       clocks (a tracking window and the 15 records to the lose), so a find
       while the receive runs is seen, but one in the last poll interval
       before the receive path is disabled is not. check_clean also limits
       the poll wait alone to a window and 15 clocks, without the reads.
       The lines hold RX_TS to the channel truth within 10 cm and do not
       compare the receive with the notch-free model, although a notch that
       finds nothing passes its input unchanged.
     - Top-level notch_file +case=clean
   * - The notch adaptation checker bounds only the shortest tracking time
       before a loss (a full window of 256 records and the lose delay). No
       case of the notch unit test loses a tone that soon, so a fault that
       shortens the tracking window was caught by the model comparison and
       not by this property.
     - mnr_rx_notch_adapt_chk (track_to_search), unit test notch_cw
   * - make lint reads the design list only, so the bound checkers are
       linted by the simulation builds and not by Verilator -Wall and slang.
       With the checker list added, Verilator -Wall reports four warnings in
       the AGC, result and conditioning checkers.
     - Makefile (lint)
