Menorca-UWB reference models
============================

Two models judge the design. The transaction-level model in SystemVerilog
classes (package mnr_model_pkg in dv/model) repeats the fixed-point rules of the
Menorca-UWB specification bit for bit and predicts DAC samples, timestamps,
channel estimates and register values. The floating-point channel model in
Python (dv/py) builds the transmitted waveform independently, passes it through
a radio channel and writes ADC stimulus files together with the true arrival
times. Both are written from the specification and the interface guide, never
from the RTL.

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
     - Conditioning, derotation, labels with slips, correlation, both engine
       modes, detection, delimiter, first path and receive timestamp
     - push_clock(adc), finished(), result, predict_estimate(stream, frame)
   * - mnr_model_rx_result
     - Everything the receive model predicts
     - estimate[a][t], frames, timestamp, registers(), dump_words(words)
   * - mnr_model_regs
     - Register map, reset values, access types and side effects
     - write, read, clock_edge, cfg(), code(), capture(), irq()
   * - mnr_model_crc, mnr_model_encoder
     - Header CRC, frame check and the K = 7 encoder
     - header(fields), payload(bytes), encode(bits, coded)
   * - mnr_model_aes, mnr_model_keystream
     - AES-128 and the sequence polarities of a frame
     - encrypt(key, block), polarities(key, nonce, C0, P, polarity)
   * - mnr_model_adc_file
     - Reader of the ADC stimulus files below
     - load(path), clocks, number(key), real_value(key, index), code(q)

The smaller classes (mnr_model_conditioner, mnr_model_derotator,
mnr_model_labeller, mnr_model_correlator, mnr_model_engine,
mnr_model_detector, mnr_model_delimiter, mnr_model_first_path) hold one step
each and can be driven alone by a unit testbench.

A transmit prediction needs the time base value of the clock in which TX_START
takes effect, because 2^40 is not a multiple of 192 and the lane of a launch
time depends on the clock it falls in. predict_tx_samples returns nothing for
a late launch and otherwise one entry per clock from the first clock that
holds a frame sample. mnr_dac_enable is predicted high in every clock that
holds one of the S frame samples, where S runs from the launch sample to the
end of the last data period and already contains the filter tail of the last
pulse.

A receive prediction starts at receive enable. Give push_clock the ADC clocks
in order, starting with the clock whose lane 0 is tap 0 of frame 0, and stop
when finished() is true. The result holds the detection, the rates, the
accumulated frame count F, both preamble estimates, the decisions and metrics
of every frame, RMARKER, the first path, the angle and the timestamp.

Receive model settings
~~~~~~~~~~~~~~~~~~~~~~

The specification does not fix the clock at which the acquired rates and the
re-phase take effect, so the model takes it as a setting. Set it to the
design's value before you compare estimates bit for bit.

.. list-table::
   :header-rows: 1

   * - Setting
     - Default
     - Meaning
   * - update_delay_clocks
     - 32
     - The rates and the tap jump take effect at lane 0 of the ADC clock this
       many clocks after the clock in which the correlator window of the
       detecting block's last sample completes. It must be at least 2.
   * - acq_zero_each_block
     - 0
     - With 1, every acquisition block is preceded by a D := 0 frame instead
       of only the first one after enable.

Rules the model adds
~~~~~~~~~~~~~~~~~~~~

Where the specification is silent the model uses the rules below. They are
the most natural reading and may change when the specification decides.

- The first clock after enable labels taps 0 to 2 of frame 0 with tau zero and
  no slip. tau advances from the second clock on, and rho starts at
  CLOCK_RATE.
- The DC estimate saturates to its 24-bit range and the boundary entry of a
  frame takes the latest tap 0 of that frame, as in the receive front guide.
- Acquisition blocks follow each other without a gap. The first frame of a
  later block writes D := v conj(previous), and a tap skipped in it is written
  as zero.
- The detector scans the stored D of all 8L taps after the block's last
  frame, and the earliest tap wins a tie. The acquisition angle is signed.
- The CORDIC is replaced by the exact angle rounded to the nearest 2^-16 turn.
  A design CORDIC can differ in the last bits, and then R, rho and every later
  value differ too.
- The estimator's first frame is the jump frame plus 2.
- A frame decision uses H after that frame's update, or the stored H when the
  frame is not accumulated. y of a reference tap that was skipped or invalid
  in that frame counts as zero. Decisions before the estimator's first frame
  count as zero in the metric.
- A starts at the first decision. The candidate test uses A from before the
  frame, and only frames that are not candidates update A. When a pending
  candidate is neither confirmed nor replaced, accumulation resumes with the
  next frame.
- The delimiter times out after the decision of frame s when no candidate is
  pending and s minus the detecting frame is at least RX_DELIM_LIMIT. A block
  whose last frame label is at least RX_WINDOW ends with a receive timeout.
- sat16 limits to +/-32,767. The first-path comparisons are strict and exact
  (16 p > FP_NOISE_FACTOR x floor and 256 p > FP_PEAK_FRACTION x p_max). When
  no tap of the window passes, the peak tap is the first path.
- RX_PEAK_POWER and RX_NOISE_POWER saturate at 2^32 - 1.
- The transmitter sends the reserved header bits as zero and takes the
  payload length from the LENGTH field of TX_HEADER.
- RW registers keep only their defined field bits, a misaligned address gets
  SLVERR and CMD reads as zero.

Python channel model
--------------------

The channel model needs NumPy, SciPy and the cryptography package. It builds
the pulse positions and polarities of a frame from the air format
(mnr_air.py), places a raised-cosine pulse (roll-off 0.5, 63 at its peak, seven
samples wide) at every pulse in continuous time and applies the channel
(mnr_channel.py):

- integer and fractional launch delays, one or several frames,
- a common offset in ppm that stretches the transmit clock and rotates the
  carrier by ppm x carrier / 998.4 MHz turns per sample,
- multipath given as delay, power and phase per path after the first path,
- complex white noise at a given SNR per sample, relative to the mean preamble
  power,
- a continuous-wave interferer with a level relative to the signal, a
  frequency and a start sample,
- two antennas half a wavelength apart, with the delay and carrier phase of a
  given angle of arrival,
- 8-bit quantization with rounding, clipping and a linear gain.

Noise and the interferer are drawn from a NumPy generator seeded with --seed,
so a file is reproduced exactly. The true RMARKER time of a frame at an antenna
is the ADC port time of the peak of the first path of the pulse on RMARKER, in
time units modulo 2^40. With a whole-sample delay, no offset and no noise, the
I samples equal the DAC samples of the specification exactly.

Run it as::

   python3 dv/py/mnr_channel.py --out FILE --code-len 31 --pre-symbols 32 \
       --launch 300.37 --snr-db -15 --ppm 40 --carrier-hz 8e9 \
       --paths 0:-6:0,0.5:0:0.25 --angle-deg 20 --cw-db 25 --gain 0.3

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
     - N, P and the payload length of the frames
   * - frames, launch
     - Frame count and the launch sample of each frame
   * - rmarker_a, rmarker_b
     - True RMARKER time of each frame at each antenna in time units, comma
       separated
   * - seed, snr_db, ppm, carrier_hz, paths, angle_deg, angle_turns, cw_db, gain
     - Channel settings (angle_turns is the expected angle of A conj(B))

Sequence keystream check
~~~~~~~~~~~~~~~~~~~~~~~~

mnr_keystream.py computes the keystream bits of a key, nonce and starting
counter with the cryptography package, in pulse order. It forms each counter
block itself, because the specification's counter is 32 bits wide and wraps
without a carry into the nonce. It writes an expected-bits file (a "#" line with
key, nonce, counter and pulse count, then 128 bits per line as 0 and 1) and,
with --include, the same bits as a SystemVerilog include. The committed pair in
dv/tests/cases uses a starting counter of 0xFFFFFFFE, so the wrap is covered.

Self-tests
----------

Run the tests from the repository root. The channel test reads files that
mnr_cases.py writes, and it fails when +cases is missing.

::

   BUILD_DIR=build/model scripts/sim.sh dv/unit/model_kat
   BUILD_DIR=build/model scripts/sim.sh dv/unit/model_loopback
   python3 dv/py/mnr_cases.py build/model/cases
   BUILD_DIR=build/model scripts/sim.sh dv/unit/model_channel +cases=$PWD/build/model/cases
   python3 dv/py/mnr_model_selftest.py

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Result
   * - model_kat
     - Package constants against the specification tables, CRC values from
       polynomial division, the encoder's impulse response, the FIR of one
       impulse, the delimiter metric peak of 8 and sidelobes of at most 2, the
       AES-128 known answer, 512 keystream bits from the cryptography package,
       DC removal, blanking, requantization, derotation, launch and lateness
       at 2,687 and 2,688 units and across the wrap, the transmit timestamp,
       header placement, every register side effect, the engine's write rules
       and slip counts (114 checks)
     - Passed
   * - model_loopback
     - Transmit model into receive model without noise for L = 31 and 127,
       several delays, P_REF values and a time base wrap. The timestamps
       differ by exactly the delay less both antenna delays, the first path is
       P_REF and H at P_REF is (F - 8) times the correlation peak.
     - Passed
   * - model_channel
     - The transmit model against the Python frame builder over a whole frame
       with header and payload, and the receive model on four channel files.
       The timestamp is within 64 units of the truth without noise and within
       128 units at 0 dB and -10 dB SNR per sample and at +40 ppm with three
       skips, R at +40 ppm is within 1 %, and the angle is within 400 units.
     - Passed
   * - mnr_model_selftest.py
     - The Python tables, CRC and encoder, the AES known answer and counter
       wrap, the committed keystream file, DAC equality at a whole-sample
       delay, fractional delay and angle recovery, noise level, carrier
       rotation, interferer level and start, multipath truth, and the file
       round trip (32 checks)
     - 32 passed, 0 failed

Known limits of the models
--------------------------

- The tracking loops are not modeled, because the specification does not
  define them. R and rho keep their acquired values, so estimates match the
  design bit for bit only while its loops make no correction.
- Sub-sample interpolation is not defined, so the fraction is 0. With the reset
  FP_PEAK_FRACTION of 32 the tap one sample before the peak of a clean pulse
  already passes (38^2 / 63^2 of the peak), and the timestamp is one sample
  early. The loopback test uses 128.
- With the specified delimiter reference, early decisions are small against
  later ones. With the reset DELIM_SHIFT of 12 and L = 31, h is quantized to
  zero in the first frames, A starts at zero and a false delimiter is
  confirmed after six frames. With fewer than about 16 accumulated frames
  before the delimiter, the first delimiter symbol is confirmed instead of the
  last. The model repeats this behaviour, and the tests use DELIM_SHIFT 4
  (L = 31) or 6 (L = 127) and at least 24 preamble symbols.
- CLOCK_RATIO is described as chip rate over carrier frequency, but
  rho = (R CLOCK_RATIO) >>> 16 needs sample rate over carrier frequency. The
  channel test programs 65,536 x 998.4 MHz / carrier.
- The AGC, the notches, the sequence estimate, the tamper check, header and
  payload demodulation, the Viterbi decoder, the sequencer, DMA and transmit
  underrun are not modeled yet.
- The fractional-timing correction of the timestamp is not in the
  specification's formula and is not modeled.
