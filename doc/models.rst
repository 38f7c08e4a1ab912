Menorca-UWB reference models
============================

Two models judge the design. The transaction-level model in SystemVerilog
classes (package mnr_model_pkg in dv/model) repeats the fixed-point rules of the
Menorca-UWB specification and of the unit guides bit for bit. It predicts DAC
samples, timestamps, channel estimates, the header and register values. The
floating-point channel model in Python (dv/py) builds the transmitted waveform
independently, passes it through a radio channel and writes ADC stimulus files
together with the true arrival times. Both are written from the documents,
never from the RTL.

Using the SystemVerilog model
-----------------------------

Add the model to a test's tb.f after the shared package::

   rtl/pkg/mnr_pkg.sv
   +incdir+dv/model
   dv/model/mnr_model_pkg.sv

The classes are plain classes without randomization. Each class file starts
with a short list of its entry points, and that list is kept stable.

.. list-table::
   :header-rows: 1

   * - Class
     - Concern
     - Main entry points
   * - mnr_model_frame
     - One frame: cfg (mnr_cfg_t), code, payload bytes, key, nonce and C0
     - new() loads the register reset values
   * - mnr_model_tx
     - Frame builder, pulse shaping, launch rule and transmit timestamp
     - predict_tx_samples(frame, now, clocks), is_late(now, launch),
       tx_timestamp(frame, launch)
   * - mnr_model_rx
     - Conditioning, derotation, labels with slips, correlation, the frame
       policy of the receive controller, detection, delimiter, first path and
       header
     - push_clock(adc, valid), finished(), result, predict_estimate(stream,
       frame)
   * - mnr_model_rx_result
     - Everything the receive model predicts
     - estimate[a][t], frames, timestamp, header_fields, registers(),
       record_flags(payload_loss),
       dump_words(words)
   * - mnr_model_loopback
     - Noiseless loopback of a transmitted frame into the receive model
     - predict(frame, tx_now, delay, gain_64, rx_first, clocks),
       rx_first_time(command_time, cfg)
   * - mnr_model_regs
     - Register map, reset values, access types and side effects
     - write, read, clock_edge, cfg(), code(), capture(), irq(), irq_pin
   * - mnr_model_crc, mnr_model_encoder
     - Header CRC, frame check and the K = 7 encoder
     - header(fields), payload(bytes), encode(bits, coded)
   * - mnr_model_aes, mnr_model_keystream
     - AES-128 and the sequence polarities of a frame
     - encrypt(key, block), polarities(key, nonce, C0, P, polarity)
   * - mnr_model_sts
     - Sequence estimate, its leading-edge search and the consistency check
       of the specification (Sequence estimate, Consistency check), run by
       mnr_model_rx after the delimiter confirmation
     - push(label, x, valid), check(cfg, F, t_p, p[t_p]), estimate[a][u],
       frame_tap, sequence_power, early, late, low_power, tamper
   * - mnr_model_adc_file
     - Reader of the ADC stimulus files below
     - load(path), clocks, number(key), real_value(key, index), code(q)

The smaller classes hold one step each and can be driven alone by a unit
testbench: mnr_model_conditioner, mnr_model_derotator, mnr_model_labeller,
mnr_model_correlator, mnr_model_engine, mnr_model_detector (stream, CORDIC and
rates), mnr_model_track (tracking loops, phase sums and the fractional-timing
correction), mnr_model_delimiter, mnr_model_first_path (search, least-squares
fit, angle and RAKE weights) and mnr_model_header. The exact CORDIC of the receive
control guide is mnr_model_math::cordic_angle(i, q, width).

Transmit prediction
~~~~~~~~~~~~~~~~~~~

A transmit prediction needs the time base value of the clock in which TX_START
takes effect, because 2^40 is not a multiple of 192 and the lane of a launch
time depends on the clock it falls in. predict_tx_samples returns nothing for
a late launch and otherwise one entry per clock from the first clock that
holds a frame sample. mnr_dac_enable is predicted high in every clock that
holds one of the S frame samples, where S runs from the launch sample to the
end of the last data period and already contains the filter tail of the last
pulse.

Receive prediction
~~~~~~~~~~~~~~~~~~

A receive prediction starts at receive enable. You give push_clock the ADC
clocks in order, starting with the clock whose lane 0 becomes tap 0 of frame
0, and stop when finished() is true. A clock pushed with valid low stands for
samples marked invalid by the settle time. finished() becomes true when the
header has been decided, or when the receive ends with a timeout. The
detection, rates, F, both estimates, the decision, metric and reference of
every frame, RMARKER, the first path and the timestamp are set at the
delimiter confirmation, so they are usable even when the stream ends before
the header does.

The model runs the frame policy of the receive control guide on the
correlator output frames. A store-only frame follows receive enable, a
reacquisition and every dead frame, blocks of S frames follow each other, and
the first frame of each block writes D := v conj(previous). A frame is dead
when one of its correlator outputs is invalid by the window rule or when it
holds the label jump. result.acq_phases and result.dead_frames record the
block phase and the dead flag of every acquisition frame.

A detection arms acquisition and loads nothing. While armed, the model also
streams phase 2 of a block and keeps the window open, and the next decision
loads, with its own peak, angle and rates when it detects on a live frame and
is not refused, and with those of the arming decision otherwise.
result.detect_frame is the frame of that confirming decision, result.armed_frame
the frame of the arming one, and result.confirmed_own tells which of the two
was loaded.

The acquired rates and the jump take effect at the ADC clock

  k_close + K(L) + 15 + detect_latency_clocks,

where k_close is the ADC clock of the sample that closes the confirming
frame's stream and K(L) = ceil(8(L - 1) / 3). The constant 15 is the sum of the
latencies below, less the front latency that the load travels back through.

.. list-table::
   :header-rows: 1

   * - Step
     - Clocks
     - Source
   * - ADC port to the correlator input
     - 9
     - Receive front end, Timing
   * - Correlator
     - K(L) + 5
     - Correlator and accumulation engine, Latency
   * - Engine input to the acquisition stream
     - 5
     - Correlator and accumulation engine, Pipeline
   * - Last stream entry to acq_front_rate_load
     - detect_latency_clocks
     - Not given by the documents
   * - Load to the first output that uses it
     - 5, acting on the output of ADC clock n - 4
     - Receive front end, Timing

The estimator starts at the jump frame plus 2. Every writing frame sets F to
1 and restarts the delimiter. The caller marks the clock that holds the first
samples at a new gain (push_clock's gain_step, which the AGC tests set on the
clock after each forced step's handshake), and the model counts one
agc_restart for each such clock whose lane 0 label lies at or after the
estimator's first frame while no candidate is pending or confirmed. A restart
after settle time alone counts nothing. While a candidate is pending the
engines hold, the frame still gives a decision, and a rejection resumes the
estimator in the next frame.

The tracking loops follow the specification (Tracking loops). The model
counts clocks in front output clocks, so an engine record lies K(L) + 11
clocks after the front output clock of its last reference tap, and its rates
take effect 69 clocks after the record. The hold load of a candidate takes
effect 19 clocks after the record that raised it. A sequence record lies 5
clocks after the front output clock of the block's last sample at window tap
S_PRE + 1, and its rates also take effect 69 clocks later. Its tau16_b is the
tau16 of that front output clock. Both loops run on it with the sequence
shifts, and the record of block P/128 - 1 loads the integrators alone.

Through the header the model forms one data record per bit when the first
position of the next bit arrives, signed by the bit's own soft value, and
runs both loops on it with the tau16 of that clock as tau16_e and the
weighted mean phase of the confirmation as tau_D. The record is taken to lie
24 clocks after that clock, as the specification gives it for a steady stream
(Tracking loops, Update timing), so its rates take effect 93 clocks after it.
The model does not follow a RAKE start that waits for the weight load, and
the plusarg +model_data_record=N moves the record for diagnosis. The model
stops after the header, so it forms no payload records.

Each used preamble record whose update stands keeps its c_I < 0 flag. When
six of the last eight are set after an update, the model drops the update,
turns the loops off and counts a delimiter timeout, and the first frame that
starts at least 68 clocks after the record is the store-only frame of the new
acquisition. The window test of that return uses the clock of the loss report.
A decision at the delimiter limit drops the update of its own record and turns
the loops off.

The confirmation clears a second window of eight flags, which the used
sequence records fill. A sequence record is flagged when c_I < 0 or
abs(theta_c) > 12,288. When three are set after an update, the model drops the
update, turns the loops off and notes the clock of the report (record plus 64)
in lock_loss_clocks. What the receiver does after such a loss is not modelled
here.

Data records set no flag and leave the window alone. Instead the model keeps
theta_p, the theta_c of the last data record whose update stood, and a wrap
count W. Both are cleared by the acquisition load and the confirmation, and
the first data record after a clear finds no theta_p and leaves W as it is.
For every later used data record, W grows by one when theta_c - theta_p is
below -16,384 and falls by one when it is above +16,384. When W then equals
2 or -2, the model drops the update and turns the loops off as for a
sequence loss. Otherwise the update stands, theta_p takes the record's
theta_c and W keeps its new value. Because the model stops after the header,
it predicts no loss in the payload.

The result also lists every rate load presented to the front (load_clocks,
load_carrier_rates, load_clock_rates and load_kinds, in the model's clock
count) and the angle of every sequence block record against H before the
sign correction (sequence_turns). The plusargs +acq_carrier_offset=N and
+acq_clock_offset=N add N to every acquisition rate load, as the testbench
does on the design.

The model refuses detections on the acquired grid and ends the refusal as
the specification's section Acquisition states. mnr_model_detector sums the
magnitude of every stream entry into Z, and of the entries on the refused taps
into Z_R. end_acquisition_frame ends the refusal before it judges the
decision, so that decision can arm or load on the grid, and it does so on a
dead frame as well. result.refusal_ends counts the ends. lose_lock ends the
refusal on a loss before the delimiter confirmation. Every decision adds its
angle to the rate that the derotator runs at when the decision is made, which
after a return to acquisition is the carrier loop's last rate.

Receive model setting
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Setting
     - Default
     - Meaning
   * - detect_latency_clocks
     - 28
     - Clocks from the clock in which the closing stream entry of the
       detecting frame leaves the engine to the clock of acq_front_rate_load.
       The default is a placeholder and no document fixes the value. You must
       set it to the design's value before you compare estimates, F or the
       timestamp bit for bit, because the frame in which the jump lands
       decides where the estimator starts.

Loopback prediction
~~~~~~~~~~~~~~~~~~~

mnr_model_loopback predicts a noiseless loopback with an integer delay of D
samples. The ADC sample with port time t on both antennas is the DAC sample
with port time t - 64D, times gain_64 / 64, rounded half up and saturated to
8 bits, with Q zero. This is the rule of the testbench's loopback driver.

#. Call rx_first_time(command_time, cfg) with the time base of the command
   clock of RX_START. It returns the time base of the first ADC clock, which
   is two clocks after the command for an immediate receive. With
   RX_DELAYED set it is one clock after the first clock at or past RX_TIME,
   and never before the command clock plus 4.
#. Call predict(frame, tx_now, D, gain_64, rx_first, clocks), where tx_now is
   the time base of the command clock of TX_START and clocks covers the frame
   up to the end of its header.
#. Read RX_TS_LO and RX_TS_HI from registers().timestamp, RX_FRAMES from
   frames and the dump from dump_words(words). expected_gap(frame, D) is the
   receive minus transmit timestamp, 64D less both antenna delays.

With gain_64 above 64, the -1 symbols round one step weaker than the +1
symbols, so the eight delimiter frames leave a small residue in H. The model
repeats this, and the loopback test expects it.

Rules the model adds
~~~~~~~~~~~~~~~~~~~~

Where the documents are silent or can be read two ways, the model uses the
readings below. They may change when the documents decide.

- The first clock after enable labels taps 0 to 2 of frame 0 with tau zero
  and no slip. Both rates start from CARRIER_RATE and CLOCK_RATE.
- Repeat lanes give no acquisition stream entry. An invalid repeat lane
  still makes its frame dead.
- Each engine takes its frame shift where the model starts a frame, which is
  the first sample, invalid or skipped position with a new frame label. The
  OR of the complemented components is gathered over the valid samples of
  every frame, whatever the engine does with them, so the first frame after
  a return to acquisition takes its shift from an estimator or header frame.
- After a loading decision the later decisions of the same receive are
  ignored, which matters only with S = 1, where two decisions can be open.
- With S = 1 the confirming decision is the next frame's, and the model
  streams it also when that frame lies at or past RX_WINDOW, because the
  search must not end before it.
- sat16 of the delimiter weights limits to -32,768 and +32,767. The
  specification gives the symmetric ranges of sat8 and sat9 but not this one.
- A pending candidate holds the engines even when the frame before is dead,
  and the resumption after a rejection writes when the rejecting frame is
  dead.
- After a delimiter timeout the store-only frame is the frame after the
  timed-out decision. The window counts as open when the decision reaches the
  sequencer before the receiver enable time plus RX_WINDOW symbol periods,
  taken to within a clock or two.
- A header error (a CRC error, LENGTH above RX_BUF_LEN or a loss of lock
  that ends the header) counts in header_errors. When the model's header
  result clock k lies inside the window (3k below RX_WINDOW x 8L), the model
  returns to acquisition and counts the return in header_returns. It clears
  the frame's results as RX_START does (clear_frame), keeps the counts and
  the refused grid, turns the loops off, drops the loads in flight, restarts
  the sequence, header and first-path state and drops the notch marks. The
  store-only frame is the first frame whose policy the engine samples in
  clock k + 3 or later, one clock after its first position enters the
  engine. The model sees a position when its correlator output is ready,
  five clocks before it enters the engine, so a frame whose first positions
  it has already seen can still be that frame, and the model then replays
  them as the store-only frame. An earlier frame in progress is left out of
  acquisition. After the window the header error ends the receive.
  LOCK_LOST counts every loss that ends a header (lock_lost_count).
- A loss of lock in the header ends the header in the clock after the loss,
  also when the timestamp group is still due, because the specification
  gives no clock for that group. The design ends it when the group is
  published, so a return after such a loss can restart acquisition on
  another block grid than the model.
- The first-path angle runs the CORDIC steps on the 33-bit product with the
  leading zeros counted over 33 bits and no truncation inside the steps. The
  first-path guide allows the design 3 units of difference, so compare
  result.angle with that tolerance. result.exact_angle holds the rounded
  exact angle of the unscaled estimates.
- The model takes the engine's record in the clock of its last reference
  tap, not at the end of the frame, because its loads land before the frame
  ends. A record that meets no delimiter event commits its update at once,
  since the next record comes at least 83 clocks later, and a record that
  raises an event never reaches the integrators. The sequence records are
  summed from the derotated samples that the sequence estimate uses.
  header_ok is the CRC result, with LENGTH at most RX_BUF_LEN and the header
  start made in time. Late weights are not modeled.
- RX_STATUS.VALID is predicted as the delimiter confirmation. PAYLOAD_OK
  and UNVERIFIED are not predicted and read zero in registers().
  STS_CHECKED, TAMPER, RX_STS_FIRST_PATH and RX_STS_POWER are predicted, and
  the dump holds the sequence estimates of a frame with P > 0.
- record_flags(payload_loss) gives bits 15:8 of record word 1 for a received
  round message, by the rule of the specification's Round end section. VALID
  is set for a confirmed frame with a good header, PAYLOAD_OK for a good
  header without a loss of lock, and LOCK_LOST for a loss after the
  delimiter. STS_CHECKED, TAMPER and UNVERIFIED are taken as in registers().
  The model stops at the header result, so you give a loss in the payload
  yourself (payload_loss), which sets LOCK_LOST and clears PAYLOAD_OK when
  the header is good. A receive that ends before its header group leaves
  LOCK_LOST clear.
- The sequence check takes t_p and p[t_p] from the model's own preamble
  first path. The sample valid flag is one for both antennas.
- A CODE_LEN below 31 is not modeled. The correlator guide uses it as 31.
- The boundary history keeps every frame. The design keeps 16, which gives
  the same RMARKER because the lookup is always recent.
- The DC estimate saturates to its 24-bit range, and the boundary entry of a
  frame takes the latest tap 0 of that frame, as in the receive front guide.
- The transmitter sends the reserved header bits as zero and takes the
  payload length from the LENGTH field of TX_HEADER.
- The register model ignores address bits 1:0, reads CODE7 bits 31:30 as
  zero, sets mnr_host_irq one clock after IRQ_STATUS AND IRQ_ENABLE changes,
  and serves a read before a write accepted at the same edge, so you call
  read() before clock_edge() for that edge.

Python models
-------------

The channel model needs NumPy, SciPy and the cryptography package. It builds
the pulse positions and polarities of a frame from the air format
(mnr_air.py), places a raised-cosine pulse (roll-off 0.5, 63 at its peak, seven
samples wide) at every pulse in continuous time and applies the channel
(mnr_channel.py):

- integer and fractional launch delays, one or several frames,
- a common offset in ppm that stretches the transmit clock and rotates the
  carrier by ppm x carrier / 998.4 MHz turns per sample, with an optional
  step of both to a second offset at a given receive sample,
- multipath given as delay, power and phase per path after the first path,
- complex white noise at a given SNR per sample, relative to the mean preamble
  power, or at a given level per component in ADC steps (--noise-sigma),
- preambles alone of the same code, with no delimiter, at given receive
  samples (--stray-preamble LAUNCH:SYMBOLS), as from a transmitter that
  stopped. They carry no truth,
- a continuous-wave interferer with a level relative to the signal, a
  frequency and a start sample,
- two antennas half a wavelength apart, with the delay and carrier phase of a
  given angle of arrival,
- 8-bit quantization with rounding, clipping and a linear gain, or, with
  --analog, the samples ahead of the ADC in 1/256 of a step (the figures
  testbench applies the RF gain and quantizes them),
- multipath profiles drawn for the figures (multipath_profile) and an early
  copy of the ranging sequence (early_copy).

Noise and the interferer are drawn from a NumPy generator seeded with --seed,
so a file is reproduced exactly. The true RMARKER time of a frame at an antenna
is the ADC port time of the peak of the first path of the pulse on RMARKER, in
time units modulo 2^40. With a whole-sample delay, no offset and no noise, the
I samples equal the DAC samples of the specification exactly.

Run it as::

   python3 dv/py/mnr_channel.py --out FILE --code-len 31 --pre-symbols 32 \
       --launch 300.37 --snr-db -15 --ppm 40 --carrier-hz 8e9 \
       --paths 0:-6:0,0.5:0:0.25 --angle-deg 20 --cw-db 25 --gain 0.3

CLOCK_RATIO is the sample rate over the carrier frequency in units of 2^-16,
so a receive of a channel file programs round(65,536 x 998.4 MHz / carrier).

dv/py/mnr_tamper.py takes the same options and two more, --advance (samples
ahead of the first path) and --copy-db (power of the copy against the first
path). It adds a copy of the ranging sequence alone, with the same polarities,
and leaves the preamble, delimiter, header and payload as they are.

ADC stimulus file
~~~~~~~~~~~~~~~~~

The first line starts with "# mnr_adc" and holds key=value fields separated by
spaces. Every further line is one clock, written as the 96-bit value of the
adc_mnr_sample port in 24 hex digits. The leftmost pair is the I of antenna 1,
lane 2, then its Q, down to antenna 0, lane 0 at the right. The first line
after the header is the first clock after receive enable.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - version
     - File format version, 1
   * - clocks
     - Number of clock lines
   * - time0
     - Time base of the first clock, hex
   * - code_len, code
     - L and the code as + - 0 characters
   * - pre_symbols, sts_pulses, payload
     - N, P and the payload length of the frames, which is also the header
       field value (MESSAGE is zero)
   * - frames, launch
     - Frame count and the launch sample of each frame
   * - rmarker_a, rmarker_b
     - True RMARKER time of each frame at each antenna in time units, comma
       separated
   * - payload_data
     - The payload bytes in hex, or none
   * - seed, snr_db, noise_sigma, strays, ppm, carrier_hz, paths, angle_deg,
       angle_turns, cw_db, gain
     - Channel settings (angle_turns is the expected angle of A conj(B))

Keystream and rule tables
~~~~~~~~~~~~~~~~~~~~~~~~~

mnr_keystream.py computes the keystream bits of a key, nonce and starting
counter with the cryptography package, in pulse order. It forms each counter
block itself, because the specification's counter is 32 bits wide and wraps
without a carry into the nonce. It writes an expected-bits file and, with
--include, the same bits as a SystemVerilog include. The committed pair in
dv/tests/cases uses a starting counter of 0xFFFFFFFE, so the wrap is covered.

mnr_rules.py is a second implementation of the CORDIC steps, RECIP[L], the
rate update and the parabola fraction, written in Python from the same
guides. It writes dv/tests/cases/model_rules_expected.svh, which the
model_rules test compares with the SystemVerilog model. You regenerate it
with::

   python3 dv/py/mnr_rules.py --include dv/tests/cases/model_rules_expected.svh

Self-tests
----------

Run the tests from the repository root. model_channel writes its inputs
through its prepare.sh, and it fails when they are missing.

::

   BUILD_DIR=build/model scripts/sim.sh dv/unit/model_kat
   BUILD_DIR=build/model scripts/sim.sh dv/unit/model_rules
   BUILD_DIR=build/model scripts/sim.sh dv/unit/model_loopback
   BUILD_DIR=build/model scripts/sim.sh dv/unit/model_channel
   python3 dv/py/mnr_model_selftest.py

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Result
   * - model_kat
     - Package constants against the specification tables, CRC values from
       polynomial division, the encoder's impulse response, the FIR of one
       impulse, the delimiter pattern's peak of 8 and sidelobes of at most 2,
       the AES-128 known answer, 512 keystream bits from the cryptography
       package, DC removal, blanking, requantization, derotation, launch and
       lateness at 2,687 and 2,688 units and across the wrap, the transmit
       timestamp, header placement, register side effects, the engine's write
       rules, its frame shift (e_f of 0, 1 and 6 from the frame before, 0 in
       the first frame and after a frame without samples, a sample's own
       larger shift of 1 and 6, and the limit of -255) and slip counts
       (124 checks)
     - Passed
   * - model_rules
     - 204 CORDIC known answers for 24-bit and 33-bit inputs and 20,000
       random inputs within 2^-12 turn (worst 1 unit), RECIP[L], R' and rho
       for 20 cases including wraps and L outside 31 to 127, the detector's
       peak, tie, sum and jump offset, the CFAR boundary, the refused taps
       and Z_R across the wrap of 8L, the end of the grid refusal at
       2 Z_R < Z (also on a dead frame, and not at 2 Z_R = Z or Z = 0), a
       load on an empty grid that sets it, a loss of lock before and after
       the confirmation, 42 fraction cases,
       the delimiter's eighth-decision rule, threshold boundary, confirmation,
       replacement, rejection, held weights, limit and sat16, the first-path
       peak tie, wrapped noise span and window, power limit, the RAKE weight
       shift from the largest component (M of 63, 128, 300, 1,000 and 2^26,
       truncation toward zero, RAKE_SHIFT 4 and 7, taps outside the eight),
       header positions, despreading, soft value and CRC, and the register
       rules above with the RAKE_SHIFT reset value (105 checks)
     - Passed
   * - model_loopback
     - Transmit model into receive model without noise for L = 31 and 127,
       S = 1, 4 and 8, several delays and P_REF values and a time base wrap.
       Per case the block phases, the load clock from the latency table, the
       jump frame, the estimator start, F, the timestamp difference of exactly
       the delay less both antenna delays, a fraction of 0 on P_REF, H at
       P_REF of (F - 8) times the correlation peak and the header fields and
       CRC. Invalid samples in acquisition (dead frames and store-only
       frames against the window rule) and in estimation (one restart),
       a delimiter on the last allowed frame and one frame past it, with the
       window open and closed, an inverted header field bit and CRC bit,
       each returning to acquisition inside the window and ending the
       receive after it, and
       the loopback entry point at a gain of 1.5 across the time base wrap,
       and a 16-symbol preamble with every other setting at its reset value
       for L = 31 and 127 (201 checks, the entry point on P_REF since the
       frame shift)
     - Passed
   * - model_channel
     - The transmit model against the Python frame builder over a whole frame
       with header and payload, and the receive model on four channel files.
       The timestamp is within 64 units of the truth without noise and within
       128 units at 0 dB and -10 dB SNR per sample and at +40 ppm with three
       skips. At +40 ppm R is within 1 % and rho within 2 % of the offset, the
       angle is within 400 units, and the header of the 0 dB file decodes
       with a good CRC (18 checks)
     - Passed
   * - mnr_model_selftest.py
     - The Python tables, CRC and encoder, the AES known answer and counter
       wrap, the committed keystream file, DAC equality at a whole-sample
       delay, fractional delay and angle recovery, noise level, carrier
       rotation, interferer level and start, multipath truth, the early copy
       of the sequence (placement, polarity and level, true path intact), and
       the file round trip (35 checks)
     - 35 passed, 0 failed

Known limits of the models
--------------------------

- detect_latency_clocks is not fixed by any document, so a bit-for-bit
  comparison of F, the estimates and the timestamp holds only once it is set
  to the design's value.
- mnr_model_frame leaves TRACK_ENABLE clear and sets the four loop shifts
  to their reset values, so a test models the loops only when it sets
  cfg.track_enable as the design's reset value does. The top-level tests do
  this with +track=1.
- The AGC decisions are not modeled. A clock pushed with valid low stands
  for settle time, and push_clock's gain_step marks the first samples of a
  forced step for the AGC_RESTART count, but the unverified flag is not
  predicted.
- The notch model (mnr_model_notch, mnr_model_notch_search and
  mnr_model_notch_pair) runs apart from the receive model, in notch_file. It
  follows the Notches section clock by clock, with notch 1 and the search
  engine seven clocks behind notch 0, but it takes its freeze from the
  receive model's rate load, which is close to the design's detect clock
  without being exact. A restart request reaches the receive model as one
  invalid clock.
- Payload demodulation, the Viterbi decoder, the sequencer, the DMA and
  transmit underrun are not modeled yet. A forced gain step in the sequence,
  which makes a frame unverified, is not modeled either.
- The loopback cases run DELIM_SHIFT 4 (L = 31) and 6 (L = 127), and only the
  two reset-value cases run 12. The delimiter at DELIM_SHIFT 12 has not been
  run with noise.
