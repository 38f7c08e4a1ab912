Menorca-UWB verification
========================

The top-level testbench drives mnr_top through its own ports only. It is one
Verilator build (dv/tb), and every top-level test is a class compiled into it
and picked at run time with +test=NAME. Expected values come from the
bit-accurate reference model (Menorca-UWB reference models) or from the rules
of the Menorca-UWB specification and the Menorca-UWB interface guide, never
from the design.

Running a test
--------------

You run a test from the repository root:

.. code-block:: sh

   BUILD_DIR=build/tb scripts/sim.sh dv/tb +test=tx_frames +seed=8

The script builds with assertions on and starts from a random initial state.
The first run builds the testbench, and later runs reuse it until a source
changes. A test prints its progress with the clock number, and it ends with
exactly one line, either ``TEST PASSED <name>`` or ``TEST FAILED <name>:
<reason>``. A failure also calls $fatal, so the exit code is non-zero. An
assertion in a design checker stops the run with Verilator's own message and a
non-zero exit code, without the TEST line.

dv/tests/top_tests.txt lists every top-level test, one run a line, as the test
name followed by its plusargs. The runner passes the name as +test=NAME. A line
that ends in ``# expected-fail: <reason>`` is a test whose part of the design
is not built or not integrated yet. It stays in the list and is reported
separately.

A header error inside the receive window returns the receive to acquisition,
and a detection just before the window closes can still wait RX_DELIM_LIMIT
symbol periods for its delimiter. A receive test therefore waits for RX_DONE
up to RX_WINDOW + RX_DELIM_LIMIT + 8 (S + 2) symbol periods. The reference
model is run on the same stream to that point unless it finishes first, and
the port reads zero past the end of a stimulus.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Meaning
   * - +test=NAME
     - Test to run. An unknown or missing name fails
   * - +seed=N
     - Seed of every random choice, 1 by default
   * - +watchdog=N
     - Clocks after which the run fails, 3,000,000 by default
   * - +frames=N
     - Random frames added to tx_frames, 2 by default, and frames of
       random_frames, 3 by default
   * - +operations=N
     - Accesses in reg_access, 400 by default
   * - +long=N
     - rx_loopback runs one L = 31 case with an N-symbol preamble
   * - +adc_power=N
     - rx_loopback sets the loopback gain so that the preamble reaches the ADC
       with a mean I^2 + Q^2 of N per sample, measured over one symbol of the
       DAC stream before the ADC range. Without it the gain is 96/64
   * - +payload=N
     - Payload bytes (the header LENGTH) of the frames of rx_loopback, rx_dump
       and rx_header_error, 0 by default
   * - +ppm=N, +rounds=N
     - Offset and number of rounds of rx_dump
   * - +all_rounds=1
     - rx_dump requires every round to end with VALID, HEADER_OK and
       PAYLOAD_OK and a good header in the model, so that every round's dump
       is compared
   * - +acq_shift=N
     - ACQ_SHIFT for rx_dump and acc_file, written to the design and the
       model, the reset value 4 by default. At 6 a clean L = 127 peak of
       these frames needs no common shift in the acquisition word
   * - +acq_block=N
     - ACQ_BLOCK for acc_file, written to the design and the model, 8 by
       default. The lock figure receives a 16-symbol preamble at 4
   * - +agc=0
     - acc_file with +figure=1 leaves OP_CTRL.AGC_ENABLE clear, in the design
       and in the model
   * - +header_phases
     - acc_file prints the model's header fields, CRC result, the phase of
       every header bit sum against H and every soft value, also on a noisy
       stimulus or a failed header, for diagnosis only
   * - +track=1
     - rx_loopback, rx_dump and rx_file run with the tracking loops on.
       Without it they write TRACK_CONFIG with TRACK_ENABLE clear, in the
       design and in the model. acc_file fails without it
   * - +unaligned=1
     - tx_frames places each payload at an address that is not 8-byte aligned
   * - +stimulus=FILE
     - ADC stimulus file for rx_file, as written by the channel model
   * - +acq_carrier_offset=N, +acq_clock_offset=N
     - Added to every acquisition rate load (2^-32 per sample), in the design
       by a one-clock force on the acquisition's rate outputs and in the model
       at its load. A clock offset alone is gone after the first preamble
       update, because every update sets F = A(I_c)
   * - +clock_ratio_offset=N
     - acc_file programs CLOCK_RATIO N units off the stimulus carrier, in the
       design and the model, so that A(I_c) leaves a clock error
   * - +compare_loads=1 or 2
     - acc_file compares every rate load at the front with the model, value
       and clock counted from the acquisition load, up to the header (1) or
       to the model's last load (2). Without it the loads are only counted
   * - +status=HEX, +header_errors=N, +delim_timeouts=N
     - acc_file also requires RX_STATUS bits 7:0 to equal HEX and HEADER_ERROR
       and DELIM_TIMEOUT to move by exactly N, as the line states from the
       specification, apart from the comparison with the model
   * - +slip=1
     - acc_file expects a loss of lock after the delimiter and checks only
       the loss clocks and, with +compare_loads, the rate loads
   * - +model_data_record=N
     - Moves the model's data record to N clocks after its span, for
       diagnosis only
   * - +rx_first_offset=N
     - Moves the model's first receive clock by N clocks, for diagnosis only
   * - +detect_latency=N
     - Detector latency given to the receive model in place of 33 clocks, for
       diagnosis only
   * - +pulses=N, +code_len=N, +pre_symbols=N
     - Sequence length P, code length L and preamble length N of
       sts_loopback, 128, 127 and 64 by default
   * - +track
     - sts_loopback leaves the tracking loops on, for diagnosis only
   * - +tamper=0 or 1, +advance=N, +p_ref=N
     - Outcome that sts_tamper expects of its stimulus, the copy's lead in
       taps (printed only) and the P_REF to program, 64 by default
   * - +inputs=DIR
     - Folder of the keystream files of sts_polarity, inputs by default
   * - +shift=N
     - sts_commit_advance commits only N clocks from the interrupt, for
       diagnosis only
   * - +peer
     - Clocks the second instance of mnr_top, which the round tests need.
       Without it that instance stays in reset with its clock stopped
   * - +ppm_a=N, +ppm_b=N, +skew_ps=N
     - Clock offsets in ppm of the first and the second instance under +peer
       (0 by default), and the delay of the second instance's first clock edge
       in ps
   * - +fraction=1
     - The round tests draw a distance with a random fraction of a sample
   * - +track=0
     - The round tests write TRACK_CONFIG with TRACK_ENABLE clear on both
       ends. A single-sided round_wrap then also compares the response's
       receive stamp with the model run on the initiator's recorded stream
   * - +double=1, +sts=N, +code=N, +rounds=N
     - Double-sided rounds, sequence length P and code length L of the round
       tests (single-sided, 0 and 31 by default), and the number of rounds of
       round_pair and random_rounds (1 by default)
   * - +lost=N
     - Message that round_lost loses on the air, 0 by default
   * - +place=NAME, +offset=N, +turns=X, +step_ppm=X, +length=N
     - Carrier step of rx_slip and round_lock: the part of the frame
       (sequence, header or payload) and the AES block, header bit or group
       of eight payload periods within it, counted from 0, from which the
       carrier turns by X turns and then drifts by X ppm of the carrier,
       and the payload bytes of the frame (16 by default)
   * - +gap=N
     - Clocks seq_bounds waits before each receive, 3,000 by default
   * - +abort_clocks=N
     - Places the ABORT of abort_search N clocks after the last sequence
       sample, and that of abort_pair and the receive abort of abort_sweep N
       clocks after the receive start, in place of the drawn clock
   * - +phase=NAME
     - Part of the receive in which abort_sweep writes its ABORT (preamble,
       delimiter, sequence, check, header, payload, end or done), drawn by
       default

The receive tests on the channel model need stimulus files. You write them
into the folder inputs/ of the build folder, from which the tests run:

.. code-block:: sh

   bash dv/tests/prepare_top.sh build/tb/tb/inputs
   cd build/tb/tb
   ./sim_tb +test=rx_file +seed=25 +stimulus=inputs/rx_clean_l31.adc

scripts/run_tests.sh does the same before the top-level tests. Every file
holds one frame with LENGTH = 0, at a fixed seed. The rx files carry no
sequence.

.. list-table::
   :header-rows: 1

   * - File
     - L, N
     - Channel
   * - rx_clean_l31.adc
     - 31, 64
     - No noise, launch at sample 600.37, angle of arrival 20 degrees
   * - rx_clean_l127.adc
     - 127, 64
     - No noise, launch at sample 1,200.75, angle of arrival -35 degrees
   * - rx_offset_l31.adc
     - 31, 64
     - 0 dB SNR per sample, +20 ppm on a 6.5 GHz carrier, ADC gain 0.5
   * - rx_drift_l127.adc
     - 127, 64
     - No noise, +40 ppm on an 8 GHz carrier
   * - sts_clean.adc, sts_noisy.adc
     - 127, 64
     - P = 128, no noise at sample 1,200, and 5 dB SNR per sample at sample
       1,300.4
   * - sts_copyA.adc, sts_copyA_strong, _weak, _faint, _trace
     - 127, 64
     - P = 128, a copy of the sequence alone A samples ahead of the frame
       (A = 2, 3, 4, 5, 20, 63, 64 and 65) at 0 dB, or +6, -2, -4 and -15 dB for
       A = 20 and -2 dB for A = 63, 64 and 65
   * - fp_two_path_l31.adc
     - 31, 64
     - No noise, launch at sample 700.3, a first path 4 dB weaker than the
       strongest path, which follows it by 2.5 samples
   * - sts_review.adc
     - 127, 64
     - P = 1,024, a copy 20 samples ahead at 0 dB, received with P_REF = 300
       so that the true path lies on tap 300 and the copy on tap 280
   * - sts_long.adc
     - 127, 64
     - P = 4,096 and LENGTH = 1,023, no noise, cut 20,000 samples into the
       payload

The sts files are written by dv/py/mnr_tamper.py, which wraps the channel
model's frame with the copy and takes the channel model's own options. All of
them use the key 3c4fcf098815f7aba6d2ae2816157e2b, the nonce
a5a5a5a500000001deadbeef and the starting counter 0x7FF0, which sts_tamper
commits before the receive. The script also writes the keystream files
sts_bits_0.txt to sts_bits_2.txt with dv/py/mnr_keystream.py: P = 4,096 from
counter 0xFFFFFFF0 (the counter wraps without a carry into the nonce), P =
4,096 from 0x0000FFF8 (a carry out of the low 16 bits) and P = 128 from
0x12345678, each under its own key and nonce.

Unit tests
----------

Each folder of dv/unit with a tb.f is a unit test that `make test` runs. The
unit guides describe their cases. These were added with the sequence, the
tracking loops, the fit and the rounds:

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - sts_accum
     - Sequence estimate of both antennas, tracking records, header start
       and the consistency check against a reference written from the
       specification, including L = 31 and 127 at P = 4,096
   * - track_loop
     - Carrier and clock loops in closed loop, every rate load in value and
       clock against a reference, hold and settling, replaced candidates,
       sequences of P = 4,096 at L = 31, 64 and 127 at +35 and -35 ppm,
       header and longest-payload data records after a clock step, the loss
       of lock after a step of the offset, and a delimiter timeout with an
       update in flight
   * - fp_fit
     - The least-squares fit, every grid point, offset, path count and
       residual against a model of the specification, a single path swept
       in steps of 1/16 sample that must land within one unit, two paths
       6 dB apart, and a first path 2 to 4 samples before the leading edge
   * - seq_round
     - Round state machine with stand-ins for the receive path and the
       transmitter: every role, a lost message in each receive position,
       failures, policy, a late reply, abort in 17 states,
       ROUND_STATUS.MESSAGE in every clock against the stepping rule, and
       LOCK_LOST in the record after a loss of lock in the header and in the
       payload
   * - rf_ctrl
     - RF request timeouts, including BUS_TIMEOUT lowered below the wait of a
       stalled request

Testbench structure
-------------------

mnr_tb_top generates the clock (1,502 ps half period) and instantiates the
design, four interfaces, the port protocol checker and a cycle watchdog. The
classes live in the package mnr_tb_pkg. They are plain classes that run as
forked processes from the environment, sample every port at the rising edge
and drive with non-blocking assignments.

.. list-table::
   :header-rows: 1

   * - Class or module
     - Job
   * - mnr_tb_env
     - Holds every component, pulses the reset, keeps the time base
       bookkeeping, and offers register access, counter snapshots and polling
   * - mnr_tb_axil_master
     - AXI4-Lite reads and writes with strobes, random valid delays and random
       BREADY and RREADY. It reports the clock in which each access took
       effect, and a reset in the middle of an access abandons it
   * - mnr_tb_axi_memory
     - AXI4 slave memory with random ready and valid timing on every channel,
       response delays, SLVERR or DECERR by address range or by chance, and a
       permanent stall per channel. It checks burst length, size, type, the
       4 KB rule and WLAST, and drops everything in flight on reset
   * - mnr_tb_adc_driver
     - Drives both ADC ports with silence, a stimulus file from the channel
       model, an endless preamble, or a DAC loopback with a delay in samples, a
       gain in 1/64, sign-inverted spans and an optional offset in ppm. It can
       compute in advance the samples it will drive, so the model can be run
       before the receive starts
   * - mnr_tb_dac_monitor
     - Records every non-zero DAC sample by its stream index (3 x clock +
       lane), groups enabled clocks into frames, and flags a non-zero Q or a
       sample outside the enable
   * - mnr_tb_rf_model
     - Answers RF control requests after a random delay, or never in the
       stalled mode, and records them
   * - mnr_tb_scoreboard
     - Compares the DAC port with the transmitter model by port time and the
       enable by clock
   * - mnr_tb_regmap
     - The register map of the interface guide, with access type, field mask
       and reset value
   * - mnr_tb_protocol_chk
     - Concurrent assertions on the ports: nothing accepted or issued until the
       synchronized reset release, AXI responses and requests held until taken,
       no unknown handshake, the RF request held while it waits, and a quiet
       DAC outside a frame
   * - mnr_tb_channel
     - The air between two instances: the other instance's DAC stream,
       delayed by a distance in samples and resampled onto this instance's ADC
       sample instants, with the carrier offset between the two clocks
   * - mnr_tb_abort_probe
     - Bound by port names into mnr_rx_viterbi and mnr_rx_sts_check of the
       main instance. It records the clocks in which a soft pair reaches the
       decoder, in which each unit starts, receives its inputs, reports done or
       an overrun, and sees its abort input rise, with the busy output of that
       clock. The abort tests read the record to place an abort and to show
       that it met the case. The gate-level testbench leaves it out

You lint the testbench with its own waivers, each with its reason in
dv/tb/mnr_tb.vlt:

.. code-block:: sh

   verilator --lint-only -Wall --timing dv/tb/mnr_tb.vlt -f dv/tb/tb.f --top-module mnr_tb_top
   slang -f dv/tb/tb.f --top mnr_tb_top

The loopback gives the ADC sample with stream index n the DAC sample n - D,
times the gain, with rounding and saturation to 8 bits. By the specification's
Time base section the two port times then differ by exactly 64D units. An
offset rotates the carrier by ppm x 10^-6 x carrier / sample rate turns a
sample, with the ratio of sample rate to carrier taken from CLOCK_RATIO, and
advances the source index
by the same ppm, so a positive offset skips samples.

Two instances and the air channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Under +peer the testbench top runs a second mnr_top with its own clock, and
the round tests join the DAC port of each instance to both ADC ports of the
other. Each clock has an offset from the nominal 3,004.808 ps (+ppm_a and
+ppm_b), and every edge is placed from its own absolute time, rounded to the
picosecond, so that the rounding never accumulates. Clock c of an instance is
its rising edge at phase + (c + 1/2) period, and stream sample n = 3c + l
stands at phase + (n/3 + 1/2) period on the same time line.

The channel computes the ADC sample n of the receiving instance from the
real time of that sample, less the flight time (the distance in nominal
samples). It converts this time into a fractional position in the sending
instance's DAC stream and interpolates there with a Kaiser-windowed sinc
(32 taps, beta 6) over the recorded DAC samples. A position within 10^-9
sample of a whole sample takes that sample as it is, so equal clocks and a
whole-sample distance repeat the plain loopback bit for bit. The value is
then scaled by the channel gain (96/64), turned by the carrier offset
between the two clocks (2 pi f_c (e_send - e_receive) t plus a random start
phase, with f_c from CLOCK_RATIO 8179) and rounded and saturated to 8 bits.
Both antennas get the same sample.

random_rounds moves each clock to an offset of its own draw between rounds,
while both DAC ports are silent. The edge that is already scheduled keeps its
time, and the new period runs from there, so the clock never jumps.

dv/py/mnr_fractional_delay.py measures the interpolator against an exact
band-limited delay of the shaped pulse stream at amplitude 63 (24 DAC steps
rms), over 33 fractions of a sample. The error is at most 0.13 DAC steps rms
and 0.41 DAC steps peak, which lies below the ADC's own rounding. The
interpolator needs 16 recorded samples past the position, so the channel
fails a run whose distance is below about 25 samples.

A round test converts each stamp into real time through the clock of the
instance that made it, and back into the other instance's time base. A
received stamp must lie within one unit of the sent stamp carried over the
flight when the distance is a whole number of samples and the clocks are
equal, and within 6.39 units (3 cm, the requirements' timestamp accuracy)
otherwise. The distance from the records must meet the same limits (two
units for a double-sided round on equal clocks). A single-sided round scales
the responder's reply time by the clock rate that the initiator measured on
the reply (RX_CLOCK_RATE), as a host would, because an offset of 40 ppm
between the clocks otherwise biases the distance by about 80 units.

Time base bookkeeping
---------------------

The testbench numbers clocks from the start of the simulation. When rst_n
rises in clock r, the time base is zero in clock r + 3 (three synchronizer
stages) and adds 192 a clock from there. A register read returns the value of
the clock of its AR handshake, and a write takes effect in the clock of the
later of its AW and W handshakes. Tests that need exact times first read
TIME_LO and TIME_HI and line the bookkeeping up with the value read. The
reg_side_effects test checks that no such correction is needed.

Test plan
---------

The status column gives the result of every line of the list, each run once
with its own seed on the design as integrated when this plan was last
updated. The receive tests use LENGTH = 0 frames unless their line gives
+payload, so the timestamp, header and dump checks do not depend on the
payload decoder. Every line was run. The lines marked expected to fail say so
in their status.

The model starts one clock after the receive enable, because the front end
takes its first sample in the clock after seq_rx_enable rises (the receive
control guide). Starting it on the enable clock shifts every label by three
taps and the derotation phase by 3R, which leaves the timestamp and the frame
count equal but changes the dump under a clock offset.

.. list-table::
   :header-rows: 1
   :widths: 18 42 22 18

   * - Test
     - What it checks
     - Covers
     - Status
   * - reg_reset
     - Every register's reset value, writes to read-only registers ignored
       with OKAY, write-only registers and CMD reading zero, SLVERR and zero
       data on all 933 unmapped word addresses, and nothing changed by those
       writes
     - Interface guide, Register access and Register map
     - Passes
   * - reg_access
     - Random writes with random strobes and random reads on every RW
       register under random valid and ready timing, against the field masks
     - Interface guide, Register map
     - Passes
   * - reg_side_effects
     - Time base value against the reset release, TIME_HI capture, KEY_COMMIT
       loading COUNTER, key and nonce reading zero, refused commands counting
       CONFIG_ERROR and setting ERROR, the interrupt level, write one to clear,
       ABORT while idle, COUNTER_CLEAR
     - Interface guide, Interrupt, Operations and Event counters
     - Passes
   * - reset_first_access
     - A read and a write issued 0 to 4 clocks after the reset release, with
       every port quiet until the synchronized release
     - Interface guide, Reset
     - Passes
   * - reset_axil
     - Reset in the middle of a write or a read, then registers at reset and
       a clean access
     - Interface guide, Reset
     - Passes
   * - reset_tx
     - Reset in the middle of a frame, DAC quiet at once, then a whole frame
       checked against the model
     - Interface guide, Reset
     - Passes
   * - reset_dma
     - Reset while a payload read burst is open, then a frame with payload
     - Interface guide, Reset
     - Passes
   * - reset_first_frame
     - Reset in the middle of a frame, then TX_START as the first access
       after the release. The write must take effect within two clocks of the
       synchronized release, and the frame that the reset values describe
       (an all-zero code of 127 elements, 64 symbols, an empty header and
       payload) must match the model on the DAC port, with its TX_TS
     - Interface guide, Reset. Requirements, an access in the first cycle
       after a reset
     - Passes. TX_START takes effect two clocks after the synchronized
       release in all three rounds
   * - tx_frames
     - Whole frames against the model for L = 31 and 127, N from 16 to 40 and
       0 to 24 payload bytes, memory backpressure, transmit timestamp with
       antenna delay, no counter moved. With +unaligned=1 each TX_BUF_ADDR is
       1 to 7 bytes past the payload, its low bits must read back, and the
       payload must be fetched from the address rounded down to a multiple
       of 8
     - Specification, Air format and Transmitter. Interface guide, Operations
     - Passes, also with +unaligned=1
   * - tx_lanes
     - Delayed launches on lanes 0, 1 and 2, first sample at the requested
       port time
     - Specification, Launch
     - Passes
   * - tx_late
     - Arming differences of 192 x 14 - 192, - 64, exactly 192 x 14, + 64 and
       + 192 units, a time just passed, a time before zero that wraps to near
       2^40, exactly 2^39 ahead (late), and 2^39 - 64 ahead (waits, then
       aborted)
     - Specification, Launch. Design review, late launch case
     - Passes
   * - tx_underrun
     - Payload memory answering after the bytes are needed, and a SLVERR on
       the payload fetch. The frame must match the model up to the cut and be
       zero after it, with exactly one counter, then a clean frame
     - Specification, Payload source
     - Passes
   * - seq_abort
     - ABORT while waiting for a launch and at four points in a frame, idle
       and DAC quiet within 64 clocks, ABORT counted once, ABORT_DONE and
       ERROR set, then a clean frame
     - Specification, Sequencer. Interface guide, Operations
     - Passes
   * - seq_busy
     - TX_START and RX_START while transmitting and while waiting for a
       launch, each counted as CONFIG_ERROR, the running frame unchanged
     - Interface guide, Operations
     - Passes
   * - dma_stall
     - BUS_TIMEOUT of 200 clocks with read data stalled for good: one counter
       per starved frame, DMA_TIMEOUT_PENDING set, the next frame failing at
       once, ABORT within 64 clocks, the pending state clearing when the data
       lands, a SLVERR arriving after the timeout counted nowhere, then a
       clean frame
     - Specification, Sequencer, rounds and errors. Design review, late
       response and stalled slave case
     - Passes
   * - seq_abort_rx
     - ABORT while waiting for a delayed receive, while searching silence,
       while waiting for a delimiter after an endless preamble, in the header,
       first path and dump states of a looped-back LENGTH = 0 frame, and in
       the payload state of a frame with 8 payload bytes
     - Specification, Sequencer
     - Passes
   * - abort_search
     - A frame with L = 35, N = 22, P = 128 and 20 payload bytes is sent once
       and played back noiseless. The first receive gets an ABORT 160 to 280
       clocks after the last sequence sample (drawn by seed), which must reach
       the sequence check while it searches, that is busy, with its inputs in
       and before its done. The receive must end with ABORT counted once and
       nothing else, STATUS.BUSY low within 64 clocks, no bus request and no
       DAC sample after that, IRQ_STATUS with ABORT_DONE, ERROR and
       RX_TIMESTAMP as RX_STATUS.TS_VALID, and COUNTER advanced by 32. A
       second receive of the same frame must then match the model in every
       result register, the dump, the payload bytes and the counters
     - Interface guide, Operations. Specification, State exit bounds
     - Passes on all four lines. The abort reaches the sequence check 171 to
       279 clocks after the last sequence sample, while it is busy with its
       inputs in
   * - abort_pair
     - A frame with L = 31, N = 32, P = 128 and 60 payload bytes is played
       back as in abort_search, with an ABORT written at a drawn clock of a
       drawn pair period (pair 4 to 120) of the payload. If that abort does
       not reach the decoder in a clock with a soft pair, a second receive
       writes it so that it does, from the pair clocks and the abort latency
       that the probe recorded in the first. Each abort must end the receive
       as in abort_search, the aimed one must meet a pair, and a whole
       receive must follow
     - Interface guide, Operations
     - Passes on both lines. On each the first abort reaches the decoder 6
       clocks after a pair, and the aimed one meets a pair with no overrun
       reported
   * - abort_sweep
     - A frame with L = 31 to 48, N = 24 to 32, P = 128 or 256 and 4 to 16
       payload bytes, the dump on and the notches drawn on or off. A transmit
       with these settings is aborted at a drawn clock up to its end, and the
       frame is then sent and checked against the model. A first receive must match the
       model. A second receive is aborted at a drawn clock of a drawn phase:
       the preamble, the delimiter and guard, the sequence, the search of the
       sequence check as the probe saw it in the first receive, the header,
       the payload, the end of the frame up to RX_DONE (result publication,
       payload DMA and estimate dump), or within 64 clocks of the first
       receive's RX_DONE. Every abort is checked as in abort_search, a
       transmit abort also with the DAC port against the model up to the
       cut. A receive whose RX_DONE was set by the clock in which the abort
       acted must complete without an ABORT count and match the model. A
       third receive must match the model. The dump area is filled with
       words that no estimate can give before each receive
     - Interface guide, Operations and Requests that meet
     - Passes on all nine lines. Seed 607 aborts the search of the sequence
       check, seed 635 the estimate dump, and in seed 624 RX_DONE is set in
       the clock before the abort, so the receive completes. Seeds 650 and
       678 write the ABORT 719 and 1,999 clocks into the sequence, so the
       enable falls in a clock in which the receiver asks for a keystream bit.
       Seeds 601 to 680 all pass, 16 of them with the abort in the sequence
   * - rx_timeout
     - Silent window of 40 symbols, RX_TIMEOUT counted once, the operation
       ending after the window closes and before the hard deadline
     - Specification, Sequencer
     - Passes
   * - rx_deadline
     - Endless preamble starting 1, 5 and 9 symbols before the window end,
       the operation ending by the window, the delimiter limit and 4 (S + 2)
       symbol periods, with only receive and delimiter timeouts counted
     - Specification, Sequencer. Design review, receive window never
       compared case
     - Passes
   * - acc_file on stray_preamble_190 to 195
     - A false acquisition ahead of a frame. L = 31 with the channel model's
       code, OP_CTRL with DC_ENABLE and CFAR_ENABLE and the AGC off
       (+figure=1 +agc=0), ACQ_ALPHA 128, RX_WINDOW 600 and RX_DELIM_LIMIT
       96, and noise of 12 per component on both antennas, 6 dB below the
       power of preamble and noise together. From two symbols (496 samples)
       after the first received sample a 32-symbol preamble arrives alone,
       as from a transmitter that stopped. From symbol 400 plus 4 samples,
       off that preamble's 8-sample grid, a whole frame follows with N = 64,
       P = 0 and 4 payload bytes. The six lines differ in the noise seed.
       The receive must go on searching for the rest of its window and
       receive the frame: header and PAYLOAD_OK, every payload byte in the
       receive buffer (filled with the inverted bytes beforehand), RX_TS
       within 3 cm of the frame's true arrival, and the results and dump
       equal to the model's as on the other acc_file lines. RX_STATUS and
       the counters must be as the model predicts, that is HEADER_ERROR or
       DELIM_TIMEOUT once for each abandoned acquisition, LOCK_LOST once for
       each loss of lock that ends a header, and no flag of an abandoned
       frame left in RX_STATUS
     - Specification, State exit bounds and Return to acquisition
     - Passes on all six lines. On seeds 190, 191, 192, 194 and 195 a
       delimiter is confirmed on noise after the lone preamble, its header
       fails (HEADER_ERROR counted, and LOCK_LOST on three of them) and the
       receive returns to acquisition. On seed 193 a loss of lock returns it
       first (DELIM_TIMEOUT). Every line then acquires the frame in symbol
       402 to 408, receives it with RX_STATUS 0x47 and the four payload
       bytes, and gives RX_TS on the truth, equal to the model's
   * - acc_file on noise_burst (eight lines)
     - A frame after a false acquisition on noise. Every acquisition and
       tracking register is at its reset value, so CFAR_ENABLE is clear,
       ACQ_THRESHOLD is 0x400 and the AGC is off, with L = 31 and the channel
       model's code, RX_WINDOW 600 and RX_DELIM_LIMIT 96. Noise of 32 per component on both antennas fills
       the first 40 symbol periods and is acquired, and noise of 4 per
       component follows. From symbol 300 plus k samples (k = 0 to 7, one
       line each, with its own noise seed) a frame with N = 64, P = 0 and 4
       payload bytes arrives through one path 2 samples late, at amplitude
       1.0 on antenna A and 0.9 on antenna B. The frame must be received with
       RX_STATUS 0x47 (+status=47), its payload bytes and RX_TS within 10 cm
       of the first path, and the results, dump and counters must equal the
       model's
     - Specification, Acquisition and Return to acquisition
     - Passes on all eight lines. The acquisition on the burst fails its
       header (HEADER_ERROR, with LOCK_LOST on three lines), the frame is
       detected in frame 302 to 309, and RX_TS lies on the first path. Under
       the former rule, which refused the first acquisition's grid for the
       rest of the enable, five lines failed (k = 0, 1, 3, 5 and 6). Four
       ended with RX_TIMEOUT and RX_STATUS 0, and k = 0 detected late on the
       frame's data and ended with RX_STATUS 0x41 and a second HEADER_ERROR.
       Over 96 receives with k and the seed drawn, the design received every
       frame, where the former rule lost 14. Four of the 96 differ from the
       model in the dump and RX_FRAMES (acquisition four or five frames
       apart), each after a loss of lock in the burst's header, as the known
       issue of acc_file on stray_preamble_304, 311 and 326 describes. All 48
       receives without the burst pass under both rules
   * - acc_file on bad_header_grid_610, bad_header_off4_611 and
       bad_header_grid_612
     - The protection that the refusal keeps. The settings are those of the
       noise_burst lines, with noise of 4 per component throughout. A frame
       whose header carries a wrong CRC and 24 payload bytes runs from symbol
       20 to symbol 449. A second frame of the same transmitter (N = 64, 4
       payload bytes) starts 30 symbol periods later on the first frame's
       8-sample grid plus 0.25 sample (610) or 4.25 samples off it (611), or
       20 symbol periods later on the grid less 0.375 sample (612). The
       first frame must fail its header once and return the receive, and
       acquisition must stay off its payload (+header_errors=1
       +delim_timeouts=0). The second frame must be received with RX_STATUS
       0x47 and RX_TS within 10 cm, as in the model
     - Specification, Acquisition and Return to acquisition
     - Passes on all three lines, with the second frame detected in frame
       478 to 486. Under the former rule the two lines on the grid ended
       with RX_TIMEOUT and RX_STATUS 0. A model whose refusal ended at the
       first decision after the return was run on the three files once. It
       locked onto the payload and counted three or four header errors, so
       the lines show the protection
   * - rx_loopback
     - Noiseless loopback, receive minus transmit timestamp equal to 64D
       within one unit, for L = 31 and L = 127, N = 16 and 64, and with
       +long=N for one L = 31 case of N symbols, with random delays, header
       fields and PAYLOAD_OK received, and every payload byte in the receive
       buffer, which is filled with the inverted bytes beforehand. The list
       runs it with LENGTH = 0, with 2 payload bytes, with N = 1,024, and with
       N = 4,096 and 24 payload bytes at the reset PAYLOAD_SHIFT. Four more
       lines send 24 bytes after N = 16 and N = 4,096 with +adc_power at
       1,024 and 4,096, the reset AGC_LOW and AGC_HIGH, so that the weights
       and the decoder inputs are tried at both ends of the band that the AGC
       holds
     - Requirements, correctness points. Design review, RMARKER case.
       Specification, Header and payload demodulation
     - Passes on all eight lines. The loopback gains come out at 84/64 and
       168/64 for N = 16 and 86/64 and 182/64 for N = 4,096
   * - rx_dump
     - Estimate dump word for word against the model, RX_FRAMES and
       RX_CARRIER_RATE, at 0, +40 and -40 ppm over random start phases. When
       the model finds the header bad, HEADER_OK must be clear and no dump
       may be written. After an ERROR the test waits on for RX_DONE, because
       a flag counted at the end of a receive comes before the dump. The
       list runs 0 ppm also with one payload byte. With +all_rounds=1 every
       round must also give VALID, HEADER_OK and PAYLOAD_OK and a good header
       in the model, so that every round's dump is compared. Every +40 and
       -40 ppm line runs three rounds that way, with the loops on and off,
       at the reset ACQ_SHIFT and at 6
     - Specification, Accumulation engine. Design review, slip case
     - Passes on every line. At +40 and -40 ppm each line compares all three
       rounds bit for bit, with the loops on and off and at the reset
       ACQ_SHIFT as well as at 6, since acquisition scales I and Q by one
       common shift
   * - rx_file
     - The same comparison on a channel-model stimulus, with the timestamp
       printed next to the channel truth
     - Specification, Receive datapath
     - Passes on all four files. rx_offset_l31 is received with a good
       header and counts PAYLOAD_ERROR, in the design as in the model. RX_TS
       equals the model's to the unit on all four files (+0.3, -1.0, +0.5 and
       -0.7 units from the truth for clean_l31, clean_l127, offset_l31 and
       drift_l127, with the loops on and off)
   * - rx_delim_limit
     - A fresh L = 31, N = 64 frame is looped back for each of two receives.
       The model finds the smallest RX_DELIM_LIMIT at which the first
       detection receives the delimiter. The first receive runs at that
       limit and the second one symbol below it. RX_STATUS and every counter
       must match the model's result for the limit that was run
     - Specification, Delimiter. Design review, last delimiter symbol case
     - Passes. Limit 64 receives the delimiter. At limit 63 the design and
       the model count one DELIM_TIMEOUT, reacquire on the header and
       payload, confirm a false delimiter there and count HEADER_ERROR
   * - rx_header_error
     - A clean looped-back frame received with HEADER_OK, then the same frame
       twice with one header bit inverted. With RX_WINDOW 64, which closes
       between the detection and the header, HEADER_ERROR is counted once and
       ends the receive with VALID set and HEADER_OK clear. With RX_WINDOW
       1,024 the header error returns the receive to acquisition, and the
       window then closes with HEADER_ERROR and RX_TIMEOUT counted once each
       and RX_STATUS zero. The list runs it with LENGTH = 0 and with one
       payload byte
     - Specification, Header, Return to acquisition. Interface guide, Event
       counters
     - Passes on both lines
   * - acc_file
     - A noiseless channel-model frame (L = 127, N = 64) from one of the
       acc_*.adc files of prepare_top.sh: +35 ppm with P = 0 and
       P = 4,096, +40 and -40 ppm with P = 4,096 (at the reset ACQ_SHIFT and
       at 6), -40, -20, +20 and +40 ppm, a step from +20 to +30 ppm in
       preamble symbol 24, and two paths 6 dB apart at 1, 1.5 and 2 samples
       with the weaker first. One more file (acc_figure_1195) holds the frame
       of the acquisition figure with the worst timestamp (seed 1195, -15 dB
       per sample, +36.2 ppm, before the figure drew arrival angles) as the
       figure's ADC gave it from the receive start, with the two gain steps
       its AGC took (to index 29 and 26, from the run's RF log). It runs with
       the figure's settings (+figure=1: AGC, CFAR, ACQ_ALPHA 128,
       DELIM_SHIFT 8, DELIM_BETA 160). The design's own AGC requests land
       within a few clocks of the file's steps, because the RF model answers
       after a random delay. Three more files (tamper_figure_71131,
       tamper_figure_71151 and tamper_figure_71383) hold the clean multipath
       frames (P = 1,024) that the tamper figure flagged at commit 044f5c0.
       They are rebuilt from the figure's own draws, written with the one
       gain step their AGC took, and run with the figure's RX_WINDOW of 256
       and RX_DELIM_LIMIT of 96 (+window=256 +delim_limit=96). The phases of
       single header bits are not checked on the noisy files, because noise
       moves them. The header must be received, a sequence checked and clean,
       RX_TS within 3 cm of the first path (10 cm with two paths), and the
       sequence estimate in phase with the preamble estimate within 1/8 turn
       at the first path. On the noiseless files RX_CARRIER_RATE and
       RX_CLOCK_RATE must also lie within 1 ppm of the channel's final
       offset. Under noise the acquisition's own estimate can be a few ppm
       off, so there the rates are reported and compared with the model
       alone. RX_TS, RX_TIMING_CORRECTION, RX_FIRST_PATH, RX_CARRIER_RATE,
       RX_CLOCK_RATE, RX_FRAMES and the dump must equal the model's, run with
       TRACK_ENABLE set (+track=1). Except on the slip lines, RX_STATUS apart
       from PAYLOAD_OK and every event counter must equal the model's too.
       The carrier phase across the delimiter and guard is checked twice.
       HEADER_OK with the sent fields shows it for the design, because a
       header decided half a turn off inverts every bit and fails its CRC.
       In the model every header bit sum must lie within 1/8 turn of H, read
       from its imaginary part, which the design does not form. The test
       waits for RX_DONE past a DELIM_TIMEOUT, so a loss of lock followed by
       a new acquisition is received. Every clock of trk_ctl_lock_lost must
       equal the model's. The lines from seed 160 on also compare every rate
       load and print the clock rate at the end of the sequence and of the
       frame against the channel: P = 4,096 at +40 and -40 ppm with the
       acquisition's clock load 0.5 ppm off or CLOCK_RATIO 102 units off, the
       acquisition 1.2 ppm off after a 36-symbol preamble (the design review's
       reach case), carrier steps that slip the loops in the sequence and the
       header (+slip=1), and four clean frames at -15 dB. The lines from
       seed 180 on receive a clean frame with N = 24 and P = 0 whose loops
       still pull in through the header, at +20 and -20 ppm without noise
       and at +20 ppm at -15 dB, with both acquisition rates forced 2 ppm
       further from zero (+acq_carrier_offset=68830 and
       +acq_clock_offset=8590, negated at -20 ppm). They must keep the lock
       and receive the header
     - Specification, Tracking loops, First path and timestamp. Design
       review, sign-corrected loops and merged first path cases
     - Passes on all seventeen lines, where the design equals the model bit
       for bit (dump, RX_TS, RX_TIMING_CORRECTION, RX_FIRST_PATH,
       RX_CARRIER_RATE, RX_CLOCK_RATE, RX_FRAMES). RX_TS lies within 1.0 cm of the first path
       on the single-path files and within 7.6 cm with two paths,
       RX_CARRIER_RATE within 0.02 ppm and RX_CLOCK_RATE within 0.09 ppm of
       the offset. The sequence and preamble estimates agree in phase to
       0.001 turn at P = 4,096, and the model's header bits lie within
       0.004 turn of H with P = 0 and P = 4,096. After the clock step the loss of lock counts one
       DELIM_TIMEOUT, acquisition loads again at +30 ppm and the frame is
       received. The three tamper figure files pass with one acquisition
       each, RX_STATUS 0x4f and no counter, RX_TS at +1.31, -1.86 and
       -4.98 cm. Their acquisition rates lie -1.0, +2.2 and +1.6 ppm from the
       channel, equal to the model's. The lines from seed 160 on were run
       again with the data records on the wrap rule (Loss of lock). On the
       three pull-in lines the design keeps the lock, receives the header
       and equals the model in the dump, the results and every rate load up
       to the header, where the model stops, and the -15 dB line passes. The two noiseless lines fail and are marked expected to
       fail, because the loops are still pulling in. RX_CLOCK_RATE lies 1.45
       and 1.49 ppm from the channel against 1 ppm, and the model's header
       bit 2 lies 0.19 turn from H against 1/8 turn. Under the former rule
       of three records beyond 3/16 turn all three lines lost the lock at
       header bit 2 and ended with HEADER_ERROR and LOCK_LOST, in the design
       as in the model. The carrier step in the header (slip_hdr_carrier)
       now loses the lock one data record (341 clocks) later than under
       that rule, in the design as in the model. On the three +slip=1 lines
       the header error falls inside the window and returns the receive to
       acquisition. The refusal of the acquired grid stands after a loss
       past the confirmation, the frame's own data keeps its taps above half
       of Z, and the noiseless stimulus gives no later decision that ends
       it, so nothing more is acquired, and each receive
       ends with RX_TIMEOUT when the window closes, about 347,000 clocks
       after the start, with RX_STATUS zero, HEADER_ERROR and LOCK_LOST
       counted and all 78, 81 and 117 rate loads equal to the model's.
       Before the joint-angle rule for a
       confirming peak on another path, each lost lock, counted DELIM_TIMEOUT
       and HEADER_ERROR and was flagged, in the design as in the model. The
       line on acc_figure_1195 is a known issue: the design equals the model
       (first path on tap 62 at -3/64, RX_FRAMES 53), and RX_TS lies 56.7 cm
       before the first path, where the figure's own run gave 56.2 cm. The
       two-path fit takes noise two samples before the pulse as a second path
       (G = 54,269 against E2*/128 = 50,717 and eight floors of 40,064), where
       the one-path fit lies within 0.4 cm
   * - sts_polarity
     - For the three keystream files, a frame (L = 31, N = 16) is sent under
       the file's key, nonce and counter. The peak of every sequence pulse on
       the DAC port must be +63 for a keystream bit of 0 and -63 for 1, the
       whole frame must match the model, and COUNTER must advance by 32
     - Specification, Ranging sequence and Sequence keystream
     - Passes on all three files
   * - sts_loopback
     - A frame (L = 127, N = 64) with a random key, nonce and counter is sent
       and looped back without noise, with the receiver committed to the
       transmitter's counter and the tracking loops off. RX_TS must equal the
       model's, and at 0 ppm differ from TX_TS by 64D within one unit. The
       dump (both preamble and both sequence estimates) is compared word for
       word with the model, RX_STATUS must show STS_CHECKED and TS_VALID
       without TAMPER, and RX_STS_FIRST_PATH and RX_STS_POWER must equal the
       model's. The list runs P = 128, 1,024 and 4,096 at 0 ppm, P = 1,024 at
       +40 and -40 ppm over two rounds each, P = 4,096 at +40 and -40 ppm
       over one round each, and P = 128 with L = 31 at N = 32 (without and
       with 4 payload bytes) and at N = 16 with 4 payload bytes. One more
       line inverts header bit 5 on the way back and receives under the
       inverted key (+flip_header=5 +wrong_key), with RX_WINDOW 64 so that the
       failed header ends the receive. The model's check must flag
       that sequence, and after the failed header RX_STATUS must keep the
       model's STS_CHECKED and TAMPER without HEADER_OK, with HEADER_ERROR
       the only counter that moves. The counters of every line must equal
       the model's HEADER_ERROR, DELIM_TIMEOUT and RX_TIMEOUT
     - Specification, Sequence estimate and Consistency check. Requirements,
       correctness points
     - The line with the inverted header bit and key passes with
       RX_STATUS 0x59, where the model's check finds WEAK. Every other line
       passes in the run of commit ded62ab, the four offset lines and the
       L = 31 lines with N = 32 included, except the line with N = 16 and
       4 payload bytes, which is marked expected to fail. There the model
       and the design both acquire in frame 11 of the preamble and miss the
       header, and the window then closes with RX_TIMEOUT, so no sequence
       check is left (known issues)
   * - sts_tamper
     - One channel-model file is received with the file's key. RX_STATUS.TAMPER
       and the TAMPER counter must match the outcome given on the list line,
       which follows the EARLY rule of the specification: a copy whose
       earliest tap above 1/16 of the sequence peak lies 3 to 63 taps before
       the preamble early tap is flagged (3, 4, 5, 20, 63 and 64 taps at 0 or
       -2 dB, 20 taps at +6, -2 and -4 dB, and the review case with
       P_REF = 300), while a copy 2 taps ahead at 0 dB, 65 taps ahead at
       -2 dB or 20 taps ahead at -15 dB, and the clean and noisy frames are
       not. The model must agree, and the dump, RX_STS_FIRST_PATH and
       RX_STS_POWER must equal the model's
     - Specification, Consistency check. Design review, early copy case.
       Early copy figure
     - Passes on all 15 lines with the reset EARLY_TAPS of 2. The line with
       sts_copy3.adc expected no flag while EARLY_TAPS reset to 4, and
       sts_copy2.adc now holds the case below the edge. The lines with
       sts_copy4, sts_copy64
       and sts_copy20_faint expected no flag under the former rule, which
       used FP_PEAK_FRACTION (one half) and missed copies a little below
       half the power of the true path
   * - fp_wrap
     - fp_two_path_l31.adc is received with P_REF = 1, 8 and 64 and
       FP_WINDOW = 64. With P_REF = 1 the first path lies 1.5 samples before
       tap 0 and the estimate labels it near 8L - 1. RX_FIRST_PATH and RX_TS
       must equal the model's, and RX_TS must lie within half a sample
       (32 units) of the channel truth, which a timestamp one symbol off
       misses by 15,872 units
     - Specification, First path and timestamp. Design review, first path
       before tap 0
     - Passes on all three lines. The unit test fp_search, whose random
       trials place P_REF anywhere, fails on the timestamps of the design
       that added 64 t_fp and passes on this one
   * - rx_refuse
     - With the receiver idle and the ADC silent, RX_START at P_REF = 0, 1,
       186 and 187 (L = 31) and 954 and 955 (L = 127), and at
       RX_DELIM_LIMIT = 4,112 and 4,113, and ROUND_START at P_REF = 187 and
       RX_DELIM_LIMIT = 4,113. A refused start must count one CONFIG_ERROR
       and leave STATUS.BUSY low. An accepted one must start and is aborted
     - Specification, Acquisition. Interface guide, Operations. Design
       review, P_REF and RX_DELIM_LIMIT cases
     - Passes
   * - sts_key_change
     - Three frames (L = 31, N = 32, P = 128) are sent back to back. A new key,
       nonce and counter are committed while frame 1 is on the air, so frame 1
       must carry the old key, frames 2 and 3 the new one, and COUNTER must
       hold the new counter after frame 1 (the advance is cancelled). The
       frames are looped back and received with the same commit during the
       reception of frame 1. Frames 1 and 2 must verify without TAMPER.
       Frame 3 is received after committing frame 2's counter again, and it
       must be flagged, which shows that the check sees a wrong keystream
     - Specification, Sequence keystream. Design review, key commit case
     - Passes. Every frame is sent with a random code of its own, so the
       test loads each frame's code before its receive. Before that, frames
       1 and 2 were correlated with frame 3's code and acquired 40 samples
       off their path, which was a fault of the test and not of the design
   * - sts_commit_advance
     - The clock of TX_DONE is found on a reference frame (P = 128). Then a
       commit is placed on every clock from 6 before to 6 after it, each on a
       new frame. COUNTER must always read the committed counter, because a
       commit after the capture cancels the advance and wins over an advance
       in the same clock. A last frame must use that counter
     - Specification, Sequence keystream. Interface guide, Requests that
       meet. Design review, key commit case
     - Passes, with commits 20,586 to 20,598 clocks after the command
   * - sts_gain_step
     - A looped-back frame (L = 31, N = 64, P = 1,024) with the AGC on, whose
       levels allow steps only on clipping. The loopback gain is raised to
       clip from 2,000 clocks into the sequence to 2,000 clocks before the
       header, which forces repeated steps. RX_STATUS must show UNVERIFIED
       without STS_CHECKED and TAMPER, with VALID and HEADER_OK, and only the
       UNVERIFIED counter may move, by exactly one
     - Specification, Consistency check. Design review, gain step case
     - Passes. 13 RF requests during the receive, RX_STATUS 0x67
   * - sts_latency
     - The file sts_long.adc (P = 4,096, LENGTH = 1,023) is received with only
       RX_TIMESTAMP enabled on the interrupt pin. The pin must rise within
       6,656 clocks of the ADC clock holding the last sequence sample, which
       lies 32L + 128P - 1 samples after the channel's true RMARKER, and
       RX_STATUS must show TS_VALID and STS_CHECKED without TAMPER. The file
       ends 20,000 samples into the payload, so the receive is then aborted
     - Specification, Result timing. Requirements, latency figure
     - Passes with 281 clocks
   * - round_pair
     - Two instances run whole rounds with each other through the air channel
       (Two instances and the air channel), noiseless, 80 to 300 samples
       long, with a random fraction under +fraction=1 and clock offsets under
       +ppm_a and +ppm_b, and each end has random antenna delays of 0 to
       2,047 units.
       Both ends must raise ROUND_DONE only and show COMPLETE. Every record
       must carry VALID, TRANSMIT and the receive flags of its message, and
       unused records must be clear. The poll's DAC samples and stamp match
       the model from the command clock, every reply stamp equals the launch rounded up to a sample plus the
       transmit offset, every reply's DAC samples match the model from that
       launch, and every receive stamp equals the sender's stamp plus 64D,
       less both antenna delays, within one unit (3 cm with a fraction or an
       offset). Payloads arrive at their stride offsets. The distance from the
       records must be within one unit of the truth (two for double-sided
       rounds, whose four intervals each carry one stamp error, and 3 cm with
       a fraction or an offset). With +sts=128 both stored counters must
       advance by 32 for each message
     - Specification, Ranging rounds and Antenna delays. Interface guide,
       Operations
     - Every line passes. Seeds 87, 151 and 152 run three rounds with the
       clocks at +20 and -20 ppm, seed 153 at +40 and 0 ppm and seed 154 at 0
       and -40 ppm, so each difference is the specification's 40 ppm. Seeds
       155 and 156 run at +40 and -40 ppm, twice that difference. Over the
       twelve lines every stamp lies within 1.9 units of the channel's
       arrival, the measured clock rates within 1.06 ppm of the true
       difference, and the distances within 5.4 mm. Seed 87 ended message 0
       of round 2 with PAYLOAD_ERROR while RAKE_SHIFT was a fixed shift of
       12, because that shift left every weight of its 16-symbol preamble at
       0 or -1. The weight scale E was then 0, so the decoder inputs were 0
       or +/-1, and the RAKE summed the taps in no relation to the phase of
       H. As the residual carrier phase turned, the soft values fell from
       about 490 to 130 from payload period 10 on and rounded to zero, and
       the decoder delivered byte 0 with three wrong bits. With the weights
       scaled from the estimate the round passes
   * - round_lost
     - The channel into the receiving end of message +lost is silenced for
       that message. The receiving end must fail in that message with cause
       RX_TIMEOUT, its peer in the next message (or complete if none is
       left), each counting RX_TIMEOUT once and raising ROUND_DONE and ERROR.
       Records up to the failure follow the round_pair rules, the failed
       message's record has VALID clear, and later records are clear. Both
       stored counters must advance by 32 times the message count, and a
       clean round must follow with both counters equal
     - Specification, Round end and Sequence keystream. Design review, lost
       reply case
     - Passes on all five lines in the run of commit ded62ab
   * - round_lock
     - A round at L = 31 and N = 32 with the tracking loops on, in which the
       response (message 1) turns its carrier on the way to the initiator as
       +place and the step plusargs give. The step is placed from the clock
       in which the responder's DAC enable rises. The model runs the
       initiator's receive on the stream that was driven, and its losses of
       lock must fall in the clocks of trk_ctl_lock_lost. Record 1 of the
       initiator must carry the model's record_flags (interface guide,
       Operations, record word 1), its stamp, quality, angle and tap when the
       timestamp group was published, and LOCK_LOST equal to
       RX_STATUS.LOCK_LOST, and RX_STATUS must match the model. A loss before
       the header result fails the initiator in message 1 with HEADER_ERROR,
       and in a double-sided round the responder then times out in message 2.
       A loss in the payload, which the model does not run, is taken from
       trk_ctl_lock_lost, and the round completes with LOCK_LOST and
       PAYLOAD_ERROR counted. Every other record, ROUND_STATUS and the
       counters of both ends are checked, and a clean round must follow
     - Specification, Loss of lock after the delimiter and Round end
     - Passes on all three lines (a half-turn step in sequence block 1, a
       10 ppm step from header bit 8 in a double-sided round, and a 10 ppm
       step from payload group 2 in a double-sided round) with the record
       change of commit 5f0b23f merged. The losses fall in the model's
       clocks, and bits 15:8 of the response record read 0x90 (LOCK_LOST and
       STS_CHECKED) on the sequence and header lines and 0x95 (VALID,
       HEADER_OK, STS_CHECKED and LOCK_LOST) on the payload line. On the RTL
       of commit 7f4f6a5, before that change, the sequence line fails with
       0x10 in the record against RX_STATUS.LOCK_LOST set
   * - round_reset
     - In a double-sided round, the responder is reset in message 1, the
       initiator in message 1 and the responder in message 0. The instance
       that was reset must answer an ID read in the first clock its port
       allows, restart its time base from zero, and show STATUS, ROUND_STATUS,
       the records and the counters at zero with the DAC enable low. The other
       end must end its round with ROUND_DONE, counting at most one
       RX_TIMEOUT. A clean round follows
     - Interface guide, Reset
     - Passes. Every check of the three resets passes, and the clean round
       after them receives every payload
   * - round_wrap
     - The responder's time base is loaded (TIME_LO, then TIME_HI) so that it
       wraps halfway between the poll's arrival and the reply's launch. The
       value must read back exactly against the load clock, the round must
       pass every round_pair check, and the responder's records must show the
       poll before and the reply after the wrap
     - Requirements, the time base wrapping between a delayed-transmit
       request and its launch. Interface guide, Time base load
     - Passes on both lines. The loaded value is kept on a sample, because
       the load clears bits 5:0. With the loops off (seed 88) the response
       stamp lies 0.08 units from the channel's arrival and equals the
       model's, after the first-path fit took the specification's templates
       and sub-grid offset. At +20 and -20 ppm (seed 73) the round passes
   * - round_delim
     - A single-sided round at 0 ppm with a fractional distance and the
       tracking loops off on both ends runs three times. The first round
       finds, with the model on the initiator's own recorded stream, the
       smallest RX_DELIM_LIMIT at which the response's delimiter is received
       from the first detection. The second round runs at that limit and
       must complete, and the model must give the same limit on its stream.
       The third runs one symbol below, and the initiator's ROUND_STATUS and
       counters must follow the model's outcome. In the first two rounds the
       response's stamp and HEADER_OK must equal the model's
     - Requirements, a delimiter in the last symbol before the receive
       timeout. Specification, Delimiter
     - Passes. Limit 23 receives the response with the model's stamp, and at
       limit 22 the round fails in message 1 with DELIM_TIMEOUT, as the model
       says
   * - round_reset_both
     - Both instances are reset together in message 0 and in message 1 of a
       double-sided round. Each must answer an ID read in the first clock its
       port allows, restart its time base from zero and show STATUS,
       ROUND_STATUS, IRQ_STATUS, the records and the counters at zero with
       the DAC enable low. A clean round follows
     - Interface guide, Reset
     - Passes in the run of commit ded62ab
   * - counters
     - One event at a time, each moving its own counter by exactly one and no
       other: a STS_PULSES of 100 (CONFIG_ERROR), a launch in the past
       (LATE_TX), an abort (ABORT), a silent window (RX_TIMEOUT), SLVERR on
       the payload fetch (DMA_ERROR), RF ready held low (DMA_TIMEOUT), slow
       payload memory (TX_UNDERRUN), LENGTH over RX_BUF_LEN in a window of
       64 symbols that closes before the header (HEADER_ERROR),
       half the coded payload inverted on the air (PAYLOAD_ERROR), a preamble
       without a delimiter past the window (DELIM_TIMEOUT), and an RF stall
       lifted in the delimiter wait (DELIM_TIMEOUT alone, because a restart
       from settle time counts no AGC_RESTART). Then a
       transmit refused at arming for CODE_LEN = 20 meets a refused TX_START
       1 to 6 clocks later, which must count CONFIG_ERROR twice in every
       case. TAMPER and UNVERIFIED are counted in sts_tamper and
       sts_gain_step, and RX_OVERRUN is not produced at the top level
     - Interface guide, Event counters. Specification, Counting
     - Passes
   * - seq_bounds
     - STATUS.STATE is read back to back while the sequencer meets silence,
       white noise, an endless preamble, RF ready held low in a receive and a
       transmit, read data that never returns, a write address that is never
       taken in the payload and in the dump, and ABORT in the preamble search
       and the delimiter wait, each receive starting 3,000 clocks after the
       last operation ended. No state may still be seen more than three
       clocks past its bound from the state exit bound table, and SEQ_ABORT
       must be left within 33 clocks of the command
     - Specification, State exit bounds. Requirements, correctness points
     - Passes with 23 state visits inside their bounds, and with +gap=0,
       where each receive starts a few clocks after the operation before it
       ended, also after an abort inside the old receive's frame 0
   * - seq_wrap
     - The time base is loaded through TIME_LO and TIME_HI and must read the
       loaded value from the second clock after the TIME_HI write edge, and a
       load while a delayed receive waits must be dropped. From loads just
       below 2^40 follow a delayed transmit whose launch lies past the wrap,
       the late rule with the launch past the wrap at arming differences of
       192 x 14 - 192, 192 x 14 - 64 and exactly 192 x 14 units, a launch
       just before the wrap commanded after it, and a launch 2^39 units ahead
       across the wrap. DAC samples and TX_TS must match the model, and a late
       command counts LATE_TX with the DAC quiet. A looped-back frame sent
       past the wrap is received by a delayed receive whose RX_TIME is past
       the wrap. STATUS.RX_ACTIVE must rise in the first clock at or past
       RX_TIME (to the two-clock spacing of the STATUS reads), and RX_TS minus
       TX_TS must equal the loop delay within one unit. A delayed receive
       whose RX_TIME passed just before the wrap must enable three clocks
       after its command clock
     - Interface guide, Time base load. Specification, Time base, Launch and
       Sequencer. Requirements, corner case of the wrap
     - Passes
   * - seq_counter
     - With P = 128, a late transmit, a transmit aborted before its launch, a
       delayed receive aborted before its enable, a receive that times out,
       a transmit refused at arming (PRE_SYMBOLS = 8) and a receive that meets
       a refused TX_START must each advance COUNTER by exactly 32. A
       KEY_COMMIT while a transmit waits for its launch, followed by ABORT,
       and a KEY_COMMIT directly behind a late TX_START must leave COUNTER at
       COUNTER_BASE
     - Specification, Sequence keystream. Design review, single transmit
       counter case
     - Passes
   * - agc_steps
     - A looped-back frame (L = 96, N = 64) with the AGC on and DC removal
       off, received from its third preamble symbol. The testbench radio
       scales the loopback by 1 dB a gain index (unity at index 51) from the
       second clock after each RF handshake. With AGC_WINDOW 8 a window holds
       exactly one symbol, so every window of the preamble has the same power
       and clip count, and the testbench predicts each step from the AGC
       guide's rules. AGC_LOW and AGC_HIGH are half and twice the level at
       unity. Four receives start 12 dB high (clipping), 21 dB low, and at
       the highest and lowest index that the rules leave alone, where no step
       may be made. The accepted steps must equal the prediction, consecutive
       steps must lie between RF_SETTLE + 2^W and RF_SETTLE + 2^(W+1) + 29
       clocks apart, the frame must be received with the timestamp within one
       unit of the loop delay and equal to the model's, RX_FRAMES must match
       the model, and no counter may move. The list runs it with RF_SETTLE 16
       and 300
     - AGC guide, Normal operation, Settle time, Freeze and forced steps.
       Requirements, AGC
     - Passes with both settle values. From 63 the steps are 57 and 51, from
       30 they are 45 and 48 (seed 80), and the timestamps equal the loop
       delay and the model
   * - agc_restart
     - The same frame, received at unity gain, with the channel raised 12 dB
       in preamble symbol 40 (AGC_CLIP_RUN 2), then in a second reception
       24 dB with AGC_WINDOW 6 and AGC_CLIP_RUN 1. Every step must come after
       the jump and go down. RX_FRAMES and RX_TS must equal the model run on
       the driven stream with the settle clocks of every handshake, the
       timestamp must lie within one unit of the loop delay, UNVERIFIED must
       stay clear, and AGC_RESTART must move by the model's count of forced
       steps in the accumulation, one for each step, and nothing else may
       move
     - AGC guide, In the receive path. Receive control guide, Estimator
       start, stop and resume. Design review, gain step case
     - Passes. The 12 dB jump forces steps to 45 and 39, and the 24 dB jump
       steps to 42, 33 and 27 in adjacent frames. The model counts every one
       of them (two and three), and AGC_RESTART moves by the same
   * - agc_rf_stall
     - The RF port holds ready low from the receive start, and then from the
       AGC's first request on a frame that arrives 12 dB high. Each receive
       must end within BUS_TIMEOUT (2,000) plus 400 clocks plus two windows
       and the settle, count only DMA_TIMEOUT, and accept no request while
       stalled. A third receive uses RF_SETTLE 65,535 with a 16-symbol
       window, so every sample stays invalid. It must end by the window plus
       40 symbol periods and count only RX_TIMEOUT
     - Specification, Counting and State exit bounds. AGC guide, State
       bounds
     - Passes
   * - notch_file
     - A stimulus from dv/py/mnr_interference.py (L = 31, N = 64, LENGTH 8,
       noiseless) with a continuous-wave tone 25 dB above the frame's mean
       power, the tone at 90 ADC steps: at 1.5 MHz (next to the carrier), at
       150 MHz and at -240 MHz (next to the band edge), at 150 MHz switched on
       in preamble symbol 32, at 80 MHz together with a second tone at -170
       MHz 13 dB above the frame, and at 100 MHz drifting by 3 MHz over the
       file. The detector runs with CFAR and ACQ_ALPHA 128, as for the
       figures, and NOTCH_LEVEL holds its reset values (NOTCH_FIND 80,
       NOTCH_LOSE 32). NOTCH_STATUS0 to 3 are read every 500 clocks. Every
       tone must be found on both antennas within 575 clocks of its start
       and the poll interval, which is the first decision of a run (428
       clocks) plus one block, the hand-over to notch 0 and its tuning. The
       tone found second waits 256 clocks for notch 0 and then the first
       decision of a run for notch 1 and its tuning (757 clocks more).
       Every tone must be held to the end of the frame, with
       FREQUENCY within the notch's 3 dB half-width (163 units at NOTCH_MU 6)
       of the tone. Nothing may be found before a tone starts. Each reading
       inside the receive is compared with the notch model of the
       specification (dv/model/mnr_model_notch.svh) where the model keeps its
       FOUND for 300 clocks on both sides: FOUND must agree, and FREQUENCY
       must lie within the same tolerance of the model's for tones that the
       model found before its freeze, or once a notch that found under the
       freeze has settled (1,024 records). The model freezes at the rate load
       of the notch-free receive model run on its own notched output, which
       is close to the design's detect clock but not exact. A restart request
       of the notch model reaches the receive model as one invalid clock,
       which kills the same correlator windows as a gain step in that clock.
       The frame must be received with the timestamp within 32 units of the
       channel truth and no counter moving. The line with seed 93 plays
       notch_switch_noisy.adc (L = 127, -15 dB per sample, the 150 MHz tone
       25 dB above the signal switched on at sample 33,112, after the
       detection), so the tone is found under the freeze
     - Specification, Notches. Notch guide, Configuration and Timing.
       Requirements, interference figure and the interferer that starts
       halfway through the preamble
     - All seven lines pass, every reading agrees with the model, and RX_TS
       lies within 2 units of the truth. In notch_two the tones are found by
       clocks 696 and 1,716, ahead of the detection at receive clock 2,442.
       The line with +case=late_settle (seed 94) passes as well. Its tone is
       found under the freeze by clock 5,274, the model requests the restart
       in receive clock 6,297, after the true delimiter's candidate (6,173),
       and RX_STATUS reads 0x67 with UNVERIFIED counted and RX_TS 1 unit early
   * - notch_file +case=clean
     - notch_clean_two_path.adc, a noiseless L = 31 frame (N = 20, no
       payload) that arrives 3,000 samples after the first received sample
       through two paths on each antenna. The strongest path is 8 samples
       late with amplitude 1.0 (phase 0 on antenna A and a quarter turn on
       antenna B), and the first path lies 2.047 samples earlier at 0.70
       with 0.137 turn more phase. OP_CTRL is 0 apart from the RX_DELAYED bit
       that starts the receive, the notch registers and the tracking loops
       keep their reset values, and the RF port accepts each request in the
       clock after it. NOTCH_STATUS is read every 200 clocks, which is
       shorter than a find followed by a lose. No reading may show FOUND,
       and the notch model must find nothing either. The frame must be
       received with a good header, RX_TS within 10 cm (21.3 units) of the
       first path and no counter moving. The lines with seeds 98 and 99 play
       notch_clean_drawn_98.adc and notch_clean_drawn_99.adc, the same frame
       through two paths that prepare_top.sh draws from the seed (the first
       path 0 to 6 dB down and 1 to 4 samples ahead of the strongest, every
       phase and the phase of antenna B drawn). Seed 98 gives a first path
       5.1 dB down and 3.83 samples ahead, and seed 99 one 3.4 dB down and
       2.52 samples ahead
     - Specification, Notches (a notch that finds nothing). Requirements,
       multipath figure
     - All three lines pass. None of the 81 readings of any line shows FOUND,
       RX_STATUS reads 0x47, and RX_TS lies 0.0, -0.8 and -0.8 units from
       the truth of the first path
   * - notch_file with two tones
     - notch_two_equal.adc holds an L = 63 frame (N = 48, no payload) through
       one path of amplitude 0.3 that arrives four symbols after the first
       received sample, white noise of 2 per component, and from the receive
       enable two tones of amplitude 89 at +0.11 and -0.14 of the sample
       rate, each 20 dB above the preamble power per sample. Together the
       tones clip 15% of the ADC components. OP_CTRL holds DC_ENABLE and
       CFAR_ENABLE, ACQ_ALPHA is 384, RX_WINDOW 100, and the notch registers
       and the tracking loops keep their reset values. The checks of
       notch_file apply, so each notch of each antenna must hold one of the
       two tones at the end of the frame. notch_two_17db.adc puts the second
       tone 17 dB below the first
     - Specification, Notches. Requirements, two notches per antenna
     - Both lines pass. Notch 0 of each antenna takes the tone at +0.11 of
       the sample rate by clock 686 and notch 1 the tone at -0.14 by clock
       1,706 (688 and 1,708 at 17 dB), and RX_TS lies within one unit of
       the truth
   * - notch_file +case=bypass
     - The 150 MHz file with NOTCH_ENABLE 0, a window of 200 symbols and
       RX_DELIM_LIMIT 100. Every NOTCH_STATUS must read zero and the receive
       must behave exactly as the notch-free model predicts (RX_STATUS,
       counters, and RX_TS and RX_FRAMES when the header is good)
     - Specification, Notches (bypass)
     - Passes
   * - notch_file +case=bypass +cfar=0
     - The same bypass case with CFAR off, so that only ACQ_THRESHOLD gates a
       detection and the unnotched tone acquires falsely. The design must
       still behave exactly as the notch-free model predicts
     - Specification, Notches (bypass), Acquisition
     - Passes
   * - notch_file +case=noise
     - 20,000 clocks of complex white noise at the power of a frame at unity
       channel gain, with the notches on, a window of 200 symbols and
       RX_DELIM_LIMIT 100. Every NOTCH_STATUS must read zero, only RX_TIMEOUT
       may move, and the notch-free model, which is exact while no notch
       finds a tone, must not acquire either
     - Specification, Notches (NOTCH_FIND on a clean signal). Requirements,
       false acquisitions
     - Passes
   * - random_frames
     - Each frame draws its settings at random: L of 31, 127 or in between,
       N from 16 to 200, P of 0 or 128 to 1,024 in steps of 128, 0 to 64
       payload bytes, an immediate or a delayed transmit (TX_TIME 1,500 to
       20,000 clocks ahead on a random lane), a delayed receive that opens
       from 2,500 clocks before the frame to two symbols into its preamble,
       P_REF from 1 to 8L - 62, RAKE_SHIFT from 0 to 2 with a payload and
       from 0 to 31 (mostly 0 to 3) without one, the AGC and the notches each
       on or off, and a random key, nonce and counter committed with
       KEY_COMMIT. The frame is looped back without noise at 0 ppm with the
       tracking loops off. TX_TS and the DAC port must match the model, and
       COUNTER must advance by 32 after the transmission and after the
       receive when P is not zero. For a frame the model receives,
       receive minus transmit timestamp must equal 64D within one unit, and
       RX_TS, RX_FIRST_PATH, RX_PEAK_POWER, RX_NOISE_POWER, RX_FRAMES,
       RX_ANGLE, RX_CARRIER_RATE, RX_FP_POWER, RX_FIT_RESIDUAL,
       RX_TIMING_CORRECTION, RX_CLOCK_RATE, RX_STS_FIRST_PATH, RX_STS_POWER
       and RX_HEADER must equal the model's. RX_STATUS must equal the model's
       flags with PAYLOAD_OK equal to HEADER_OK, the payload bytes must equal
       the sent ones when the header arrives as sent, the dump must match
       word for word, no notch may report FOUND and the counters must move as
       the model says, with HEADER_ERROR alone for a bad header that the
       sequence check also flags. Every frame's settings are printed as it
       starts. The settings stay inside what the model covers today: no clock
       offset, TX_TIME on a sample (the transmit model keeps the low six bits
       that the transmitter clears), no interferer, and with the AGC on a band
       that holds the gain (AGC_LOW 0, AGC_HIGH 65,535, AGC_CLIP_LEVEL 255),
       because the loopback level does not follow RF_GAIN
     - Requirements, correctness points. Specification, Time base, Header and
       payload demodulation, First path and timestamp, Sequence estimate.
       Interface guide, Operations and Event counters
     - Passes on all five lines (15 frames, every frame received and
       compared). The earlier failures (RX_CLOCK_RATE reading 0 with
       TRACK_ENABLE clear, where the specification's Track enable section
       gives the acquisition's clock rate) no longer occur with the current
       design and model. The frame of seed 201 whose sequence words differed
       (N = 28, P = 384) is now drawn as N = 27, P = 128, so that case was
       not run again. A line takes 2 to 5 minutes on a loaded machine
   * - random_rounds
     - Each line draws one round: the instance that initiates, single- or
       double-sided, L of 31, 127 or in between, N from 24 to 64, P of 0, 128
       or 256, 0 to 6 payload bytes, a reply delay of the frame plus 6,000 to
       12,000 samples, RX_WINDOW and ROUND_RX_WINDOW of 16 to 48 symbols,
       RX_DELIM_LIMIT of N + 12 to N + 48, antenna delays of 0 to 4,095 units
       on each end, a distance of 80 to 300 samples with or without a
       fraction, a clock offset from -20 to +20 ppm on each end with the
       peer's edges delayed by up to 1,000 ps, P_REF from 8 to 8L - 62, the
       tracking loops, the AGC (on a band that holds the gain) and the
       notches each on or off, and a random key, nonce and counter base. The
       poll is a delayed transmit on a random lane, and the responder's first
       receive is a delayed receive. Every window opens a quarter symbol to
       two symbols before the preamble arrives (ROUND_RX_DELAY is computed
       from the channel's truth), and the air samples of a round are bounded
       so that a line runs in about 90 s. The draw leaves out the 16-symbol
       preamble and the window that opens eight symbols early, whose failures
       the known issues list. Every round_pair check applies. In
       addition the model runs on each receiver's ADC stream from its enable
       clock, and every received record (flags, stamp, quality, angle and
       first-path tap) and, for the last receive of each end, RX_STATUS and
       every result register must equal the model's
     - Requirements, correctness points and timestamp accuracy.
       Specification, Ranging rounds, Antenna delays and Round end. Interface
       guide, Operations
     - Passes on all five lines (seeds 401, 402, 403, 406 and 407, 14 to
       31 s of CPU each). They cover both roles on each instance, single- and
       double-sided rounds, L of 31, 46, 69 and 127, P of 0 and 256, the loops,
       the AGC and the notches on and off, and clock differences up to 25
       ppm. Seeds 401 and 402 failed on RX_CARRIER_RATE and the powers until
       the model took the armed acquisition load. The constraint on the air
       samples still favours P = 0 and short payloads

The receive tests predict after the receive has run, because the settle time
depends on when the RF model accepts each request. The model is given the
stream that was driven and, for every RF handshake that the RF model recorded,
the settle clocks of the rule below. Receive start makes frame 0 dead, so
frame 1 is the first store-only frame. The detector latency is the
33 clocks of the receive control guide (Acquisition).

Design review cases
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Design review case
     - Test
     - State
   * - Sign-corrected loops across the delimiter
     - acc_file on acc_p0_ppm35 and acc_p4096_ppm35, and at +40 and -40 ppm
       with P = 4,096, with the loops on
     - Passes. The header decodes with P = 0 and P = 4,096, the sequence
       estimate lies within 0.001 turn of the preamble estimate, and the
       model's header bits within 0.004 turn of H
   * - Slip that skips a tap in a writing frame
     - rx_dump at +40 and -40 ppm, rx_file on rx_drift_l127, and sts_loopback
       at +40 and -40 ppm for the sequence estimate
     - Passes in rx_dump, every round of every offset line, in rx_file and
       in sts_loopback at +40 and -40 ppm
   * - RMARKER one or two symbols off
     - rx_loopback, rx_file
     - Passes in rx_loopback. rx_file shows RX_TS equal to the model's
   * - Key and nonce commit between frames
     - sts_key_change, sts_commit_advance
     - Both pass
   * - Launch closer than the lead, and the wrap
     - tx_late, and seq_wrap with the time base loaded just below 2^40.
       round_wrap for a reply launched across the responder's wrap
     - Passes in tx_late and seq_wrap. round_wrap, see its row
   * - Gain step during accumulation or the sequence
     - top_smoke (unit folder, three AGC cases at the top level), and
       sts_gain_step for forced steps in the sequence
     - Passes in top_smoke. A forced step in accumulation counts AGC_RESTART
       once, one at the delimiter sets UNVERIFIED. sts_gain_step passes, UNVERIFIED counted once
   * - Late responses and a stalled slave
     - dma_stall
     - Passes
   * - First path merged with a stronger path
     - acc_file on acc_two_path_1, acc_two_path_1p5 and acc_two_path_2, and
       the multipath figure of `make figures`
     - Passes. The multipath figure gives 484 of 500 within 10 cm at commit
       ded62ab
   * - Notch recursion timing
     - None at the top level
     - Covered by synthesis and the notch unit test
   * - Delimiter noise in short preambles
     - None at the top level
     - The lock figure of `make figures` runs N = 24 and 16 and counts the
       headers and losses of lock. The delimiter is not scored apart
   * - Delimiter in the last allowed symbol
     - rx_delim_limit, and round_delim inside a round
     - Passes
   * - Receive wait that never decides (gain steps every block, or a stalled
       RF port)
     - rx_deadline, and the unit test seq_sequencer
     - Passes. The hard deadline ends the wait on the time base
   * - Early copy injected into the sequence ahead of an intact path
     - sts_tamper, including the review case of a true path on tap 300 and a
       copy on tap 280
     - The review case and every other line pass (see sts_tamper)
   * - One lost reply puts the keystream counters out of step
     - round_lost with P = 128, losing message 0, 1 or 2 of a double-sided
       round, then a clean round whose sequence must verify
     - Passes. The stored counters stay in step after a loss in every
       position, and the clean round after it verifies
   * - False acquisition on noise before the real frame
     - acc_file on stray_preamble_190 to 195 and on noise_burst (noise
       acquired falsely at the reset settings, then the real frame), and
       rx_delim_limit
     - Passes. A real frame whose preamble already holds half of Z on the
       refused taps at the first decision after the return is lost, as the
       specification's section Acquisition states, and no top-level test
       runs that case
   * - Restarted acquisition block using a symbol from the old gain
     - Unit tests rxctrl_policy and engine_accum, top_smoke AGC cases.
       Planned: noise-only false-alarm statistics across gain steps
     - Passes
   * - Timestamp correction weighted over the delimiter frames
     - Planned: +40 ppm frames with N = 8 and N = 30 against the channel
       truth
     - acc_file compares RX_TIMING_CORRECTION with the model bit for bit
       on N = 64 frames from -40 to +40 ppm, and it passes. The short
       preambles are not run yet

Cover points
~~~~~~~~~~~~

The cover points are cover properties placed at the end of the bound
checkers, so every test that compiles a checker also counts its points.
`make coverage` names each point as checker.label and adds up its hits over
every instance and every run. A point with no hit is a missed target (see
Coverage). The faults that end a sequencer state (late transmit, underrun,
delimiter timeout, header error, DMA faults) are covered through their
counter events.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Checker
     - Cover points
     - Event
   * - mnr_sequencer_chk
     - c_idle_to_tx_wait, c_idle_to_rx_wait, c_idle_to_rx_preamble
     - A transmit, a delayed receive and an immediate receive accepted in
       idle
   * - mnr_sequencer_chk
     - c_tx_wait_to_tx_run, c_tx_run_done
     - A launch, and a transmission that ends without a fault
   * - mnr_sequencer_chk
     - c_rx_wait_to_rx_preamble
     - The window of a delayed receive opens
   * - mnr_sequencer_chk
     - c_rx_preamble_to_rx_delimiter, c_rx_preamble_timeout
     - A detection, and a preamble search that ends with RX_TIMEOUT
   * - mnr_sequencer_chk
     - c_rx_delimiter_to_rx_header, c_rx_delimiter_to_rx_preamble
     - A confirmed delimiter, and a delimiter timeout inside the window that
       returns to the preamble search
   * - mnr_sequencer_chk
     - c_rx_header_to_rx_preamble
     - A header error inside the window that returns to the preamble search
   * - mnr_sequencer_chk
     - c_rx_header_to_rx_payload, c_rx_payload_to_rx_first_path
     - A good header, and a payload written to memory
   * - mnr_sequencer_chk
     - c_rx_first_path_to_dump, c_rx_first_path_done,
       c_rx_first_path_policy_stop
     - After the first path: a dump, an end without a dump, and a round
       ended by the tamper policy
   * - mnr_sequencer_chk
     - c_dump_done
     - An estimate dump that completes
   * - mnr_sequencer_chk
     - c_round_next_to_tx_wait, c_round_next_to_rx_wait
     - The next message of a round, sent or received
   * - mnr_sequencer_chk
     - c_tx_abort, c_rx_abort, c_abort_to_idle
     - ABORT in a transmit state, ABORT in a receive or dump state, and the
       return to idle
   * - mnr_regs_chk
     - c_event_rx_timeout, c_event_delim_timeout, c_event_header_error,
       c_event_payload_error, c_event_tamper, c_event_unverified,
       c_event_late_tx, c_event_tx_underrun, c_event_rx_overrun,
       c_event_dma_error, c_event_dma_timeout, c_event_agc_restart,
       c_event_abort, c_event_config_error
     - An increment of each event counter
   * - mnr_regs_chk
     - c_commit_while_busy, c_commit_with_advance
     - KEY_COMMIT while an operation runs, and in the clock of the counter
       advance
   * - mnr_timebase_chk
     - c_wrap
     - The time base wraps past 2^40 - 1
   * - mnr_tx_chk
     - c_launch_across_wrap
     - A launch after the time base wrapped since arming
   * - mnr_rx_ctrl_chk
     - c_gain_step_restart
     - A forced gain step restarts the estimator in mid-accumulation
   * - mnr_rx_ctrl_chk
     - c_candidate_at_limit
     - A delimiter candidate on the last symbol that RX_DELIM_LIMIT allows
   * - mnr_rx_delim_chk
     - c_candidate_rejected
     - The confirmation window rejects a candidate
   * - mnr_rx_agc_chk
     - c_forced_step
     - A gain step forced by clipping after the freeze
   * - mnr_rx_label_chk
     - c_slip_skip, c_slip_repeat
     - A slip that skips a tap, and one that repeats a tap
   * - mnr_rx_engine_chk
     - c_skip_zero_write
     - A zero written to a tap skipped in a writing frame
   * - mnr_rx_notch_adapt_chk
     - c_tune, c_track, c_lose
     - A searching notch starts to tune on a find, a tuned notch starts to
       track, and a tracking window closes without its tone
   * - mnr_rx_notch_adapt_chk
     - c_restart_request
     - A notch that found a tone under the freeze requests a restart (an
       interferer that starts during the preamble)
   * - mnr_rx_notch_search_chk
     - c_find, c_abort
     - A decision of the search engine with a tone, and a run that ends
       because its target changed or a block record was not valid
   * - mnr_rx_notch_pair_chk
     - c_both_found
     - Both notches of an antenna report FOUND
   * - mnr_rx_result_chk
     - c_lock_ends_header, c_lock_in_payload, c_lock_held
     - A loss of lock after the delimiter that ends the header, one that
       falls in the payload after a good header, and one that waits for the
       timestamp group before the header ends
   * - mnr_sequencer_chk
     - c_record_lock_valid, c_record_lock_failed
     - A round record written with LOCK_LOST, with VALID set and with VALID
       clear
   * - mnr_rx_fp_chk
     - c_abort_busy
     - An abort while the first-path unit is busy
   * - mnr_rf_ctrl_chk
     - c_timeout
     - A stalled RF request reported as a timeout

Rules the testbench applies
---------------------------

The documents leave these points open. The tests check them as stated.

- A write takes effect at the edge that completes its AW and W handshakes, so
  "the clock in which a command takes effect" is the clock after the
  handshake clock. A register read returns the value of the clock of its AR
  handshake.
- The top field of CODE7 (bits 31:30) would hold element 127, which no code
  has, so it reads as zero.
- DUMP_ADDR, RX_BUF_ADDR and TX_BUF_ADDR hold 64 bits, so both halves are
  fully writable, and their low three bits read back as written.
- CMD reads as zero.
- The enable of a frame must be high from the clock holding the launch sample
  to at least the clock holding the last non-zero sample, and at most to the
  clock holding the last sample of the last data period.
- An error response or a bus timeout on the payload fetch must move exactly
  one counter, either DMA_ERROR (or DMA_TIMEOUT) or TX_UNDERRUN.
- IRQ_STATUS after a late transmit or an abort is checked with TX_DONE and
  RX_DONE masked, because the documents do not say whether they rise.
- An aborted transmission raises ABORT_DONE and ERROR and counts only ABORT.
- A delayed receive takes its first sample (tap 0 of frame 0) from the clock
  in which the time base equals RX_TIME, which the tests keep on a clock
  boundary, and the model starts from that clock. +rx_first_offset=N moves the
  model's first clock by N clocks to diagnose a disagreement.
- A delimiter timeout at the end of the window may also count a receive
  timeout, so the deadline test accepts one or both.
- The documents give no clock for the counter advance at the end of a frame,
  so sts_commit_advance centres its sweep on the rise of the interrupt pin for
  TX_DONE. Every commit from 6 clocks before to 6 clocks after it falls after
  the capture, so each one must leave COUNTER at the committed value.
- The sequence tests run with TRACK_ENABLE clear, so that their sequence
  estimates do not depend on the loops. acc_file covers the loops with a
  sequence.
- The ADC clocks h + 1 to h + RF_SETTLE are invalid after an RF handshake in
  clock h, because rf_all_settle is high for RF_SETTLE clocks from the clock
  after the handshake (host registers and sequencer guide, RF control). The RF
  model answers after 0 to 8 random clocks, so the settle of the enable
  request moves by a few clocks from one receive to the next. It stays inside
  frame 0 for L = 31 and L = 127.

Gate-level simulation
---------------------

``make gls`` runs two checks on the netlist of mnr_top that ``make synth``
writes (build/flow/results/asap7/mnr_top/base/1_2_yosys.v). It runs outside CI,
and GLS_NETLIST points it at another netlist. The register-file macros are
simulated with the project's own models in dv/gls, because the PDK's model
does not have their two clocks and two addresses.

.. list-table::
   :header-rows: 1

   * - Step
     - Simulator
     - Check
   * - reset
     - Icarus Verilog, with the PDK's cell models
     - The netlist starts from X. rst_n is held low for 16 clocks with every
       input idle, then released for 256 clocks. Every control output
       (valid, ready, last, enable, RF mode and interrupt) must be 0 or 1 on
       every clock from the third on. The unknown bits of the data outputs
       are counted and printed.
   * - loopback
     - Verilator, one build per module of the netlist, with cell models that
       Yosys writes from the PDK's liberty files
     - The top-level test ``sts_loopback +seed=81 +code_len=31
       +pre_symbols=32 +pulses=128 +payload=4`` on the testbench of
       dv/tb, with the netlist in place of the RTL. It checks the timestamp
       against the delay and the model, the sequence check and the four
       payload bytes in the receive buffer.

The loopback step uses 32 preamble symbols rather than the shortest 16,
because with 16 the RTL and the model both miss the header of that frame (a
known failure of the same test line with +pre_symbols=16). The same line with
32 symbols passes on the RTL in ``make test``.

GLS_STEPS picks the steps, GLS_JOBS the compile jobs, and GLS_MEMORY_GB caps
the memory of each tool (12 GB by default). Verilator cannot read the UDP
tables of the PDK's Verilog models, which is why the loopback step uses models
written from the liberty files. The design checkers are not bound to the
netlist, and the testbench leaves out its tracking probe there (MNR_GLS,
defined in dv/gls/tb.f). The probe reads and forces nets inside the tracking
and acquisition units, which a hierarchical block does not let another module
reach. sts_loopback reads nothing from the probe, but the tests that compare
the tracking loads or offset the acquisition rates cannot run on the netlist.

Building the netlist in Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator elaborates a whole design before it splits it into hierarchical
blocks, and on the netlist of mnr_top that step alone took more than 7 GB. The
loopback step therefore plans the split on a small copy of the netlist and
verilates every module on its own:

#. The netlist is split into one file per module. Yosys names each copy of a
   module ``\name$mnr_top.path``, which Verilator cannot carry into the name
   of a block, so the names are rewritten as name_path in word characters.
#. Every module below mnr_top is made a hierarchical block (``hier_block`` in
   a configuration file in the build folder).
#. Verilator plans the build on stubs of the modules that keep only their
   ports and their module instances. ``-MAKEFLAGS -n`` stops it from
   verilating the blocks itself.
#. The commands of the plan are pointed at the full module files. The command
   of a block loses the testbench files, ``--main`` and ``--timing``, because
   a block holds no testbench code and ``--lib-create`` refuses
   ``--timing`` with the delays of the testbench.
#. make verilates and compiles every block and then the testbench, on
   GLS_JOBS jobs and at -O0. Every process of the build runs under an
   address-space cap of GLS_BUILD_MEMORY_GB (6 GB by default), so a build
   that needs more fails instead of taking the machine.

The netlist verilates to several hundred MB of C++, so the build runs at -O0
to shorten the compile, at the cost of a slower run.

Results
~~~~~~~

Both steps passed on the netlist of ``make synth`` at commit cb3789a. The RTL
of this tree differs from that commit in three places. In the notch pair one
AND gate per antenna keeps a find of the engine from the first notch for
NOTCH_LATENCY clocks after a low enable. The receive control keeps the
store-only restart for a frame that starts in the second clock after a return
to acquisition. Acquisition sums the refused taps into Z_R and ends the
refusal of the acquired grid on an empty grid, which adds about 100 flops,
three adders and one compare to mnr_rx_acq. The netlist has 505,876 cell instances in its module bodies.
Each step ran on its own (GLS_STEPS), the loopback with GLS_JOBS=2, beside two
layouts, test builds and a figure run, and the times and peaks come from GNU
time. The earlier rows are kept for comparison. They ran on the netlist of
commit 7f4f6a5, whose RTL is that of commit 097999d, before the notch search
engine and the return after a header error, and before that on the netlists
of commits 5fb2321, 097999d and 65fbdb8.

.. list-table::
   :header-rows: 1

   * - Step
     - Netlist
     - Result
     - Cost
   * - reset
     - cb3789a
     - Passed. Every control output was 0 or 1 on every clock of the 272
       checked, in reset and after it, and 64 of the 290 data output bits
       were unknown after reset.
     - Icarus compile 80 s with 8.8 GB peak, run of 272 clocks 138 s with
       3.4 GB, 3.6 minutes in all
   * - loopback
     - cb3789a
     - Passed. Receive minus transmit equalled the programmed delay
       (5,333,632 units), the first path and the sequence first path were
       tap 64 as in the model, the sequence check was clean and the four
       payload bytes matched. RX_STATUS (0x4f) and RX_STS_POWER (1,143,072)
       were the same as on the netlist of 7f4f6a5.
     - Build of 49 blocks and the testbench 1,639 s, largest process
       1.39 GB. Run 303 s with 64 MB. 32.5 minutes in all
   * - reset
     - 7f4f6a5
     - Passed. Every control output was 0 or 1 on every clock from the third
       on, in reset and after it, and 64 of the 290 data output bits were
       unknown after reset.
     - Icarus compile 674 s with 8.3 GB peak, run of 272 clocks 187 s with
       3.2 GB, 14.3 minutes in all
   * - loopback
     - 7f4f6a5
     - Passed. Receive minus transmit equalled the programmed delay
       (5,333,632 units), the first path and the sequence first path were
       tap 64 as in the model, the sequence check was clean and the four
       payload bytes matched. RX_STATUS (0x4f) and RX_STS_POWER (1,143,072)
       were those of the same line on the RTL. The test passed at clock
       54,121.
     - Split and plan 7 s. Build of 44 blocks and the testbench 1,428 s,
       largest process 1.39 GB. Run 1,063 s with 60 MB. 41.6 minutes in all
   * - reset
     - 097999d
     - Passed. Every control output was 0 or 1 after reset, and 64 of the
       290 data output bits were unknown after reset. The netlist shares one
       module among identical instances (484,623 cell instances in its
       module bodies).
     - 4.5 minutes in all, at most 8.4 GB resident
   * - reset
     - 65fbdb8
     - Passed. Every control output was 0 or 1 on each of the 270 clocks
       checked, and every valid output was 0 after reset. 64 of the 290 data
       output bits were unknown after reset.
     - Icarus compile 190 s and 10.5 GB peak, run of 272 clocks about
       3.5 minutes with at least 3.5 GB resident
   * - loopback
     - 5fb2321
     - Passed. Receive minus transmit equalled the programmed delay
       (5,333,632 units), the first path and the sequence first path were
       tap 64 as in the model, the sequence check was clean and the four
       payload bytes matched. The test ended at clock 54,125.
     - Split and plan 14 s. Build of 67 blocks and the testbench 3,100 s,
       largest process 1.39 GB, all processes together at most 1.9 GB. Run
       462 s with 94 MB
   * - loopback
     - 65fbdb8
     - Not run. The block-by-block build was stopped after about 20 minutes,
       with 44 of its 60 blocks verilated, when the netlist of 5fb2321 was
       ready.
     - At most 1.8 GB for all processes of the build together while it ran

Verilator's own hierarchical mode on the whole netlist of 65fbdb8 stopped
with std::bad_alloc in its planning step, at 6.5 GB resident under a 7 GB
cap, which is why the plan is made on stubs. The build memory above is the
largest single process as GNU time reports it, and the total was sampled
every 5 s. The build ran on two jobs on a machine with a load of 20 to 30
from other work, so its time is an upper figure.

On commit 7f4f6a5 the whole netlist shares one module among identical
instances, so the build has 44 blocks instead of 67 and took less than half
the time. The total memory of the build was not sampled in that run. The
machine's load was 10 to 19 from two layouts and other builds. A first
attempt of ``make gls`` on that netlist failed in both steps. The Icarus
compile was ended by the kernel's out-of-memory killer at 7.1 GB, when the
other jobs held most of the machine's 23 GB, and the loopback plan stopped at
the tracking probe's references into the blocks, which is why the probe is
now left out of the netlist build. The reset step then ran again once memory
was free.


Known limits
------------

- The time base would take about 5.7 x 10^9 clocks to reach its wrap, so the
  tests that need the wrap load the time base just below 2^40 (round_wrap).
- Counter saturation is not tested, for the same reason.
- The ppm offset in rx_dump comes from the loopback, which moves the source
  sample by whole samples. It exercises slips and carrier tracking but is not
  a physical clock offset. Physical offsets come from rx_file.
- The round channel has no noise, no multipath and no angle of arrival, and
  both antennas of an instance get the same sample.
- The model stops at the header result and does not decode a payload, so
  the payload bytes and PAYLOAD_OK are checked against the sent bytes and
  not against the model.
- rx_header_error checks the header CRC only through a whole-bit inversion.

Coverage
--------

Coverage is collected in the runs of `make test`, so CI runs every test
once. With COVERAGE=1, scripts/sim.sh builds each unit test and the
top-level testbench with Verilator's line coverage and the cover properties
of the checkers (--coverage-line and --coverage-user), and every run that
ends with $finish writes its own data file. `make coverage` then merges the
files with verilator_coverage and checks the result.

.. code-block:: sh

   make test COVERAGE=1
   make coverage

The data files are placed in results/coverage/ of the build folder
(build/test unless you set BUILD_DIR), one for each unit test and top-level
line. A run that stops on $fatal or on an assertion writes no data, so a
failing test adds no coverage, known failures included. For a single test you
set COVERAGE=1 on scripts/sim.sh, and the run writes coverage.dat into its
build folder, or the file that SIM_COVERAGE_FILE names.

Figures and target
~~~~~~~~~~~~~~~~~~

Only files under rtl/ count. A line is a source line of a block that
Verilator instruments, and it is hit when the block ran. A branch is one arm
of an if, else if, case item or ?: operator, including the implicit else of
an if without one. Verilator files some arms as line points and others as
branch points, and `make coverage` counts all of them as branches. A line or
branch is hit when any instance hit it in any run, so a unit test and a
top-level test of the same module add up.

The target is 90% of the lines and 90% of the branches of the whole RTL, and
every cover point of the test plan (Cover points) hit at least once. The
report also gives every file and folder, which have no target of their own.

Exclusions
~~~~~~~~~~

Whole files leave the figures through dv/coverage/exclusions.vlt, a
Verilator configuration file that only coverage builds read. Code inside a
design file is left out with a `// verilator coverage_off` and
`// verilator coverage_on` pair around it in the source, with the reason above
the pair, so that the exclusion moves with the code. No exclusion names a
line range. Cover properties are counted wherever they sit.

.. list-table::
   :header-rows: 1

   * - Excluded
     - Reason
   * - Every file under dv/
     - Testbenches, models and unit test tops are verification code
   * - Every file under rtl/checkers/
     - The bound checkers hold assertions and their own bookkeeping, which
       is verification code placed beside the design
   * - The delay line of mnr_rx_corr (generate block g_line, by a
       coverage_off and coverage_on pair in the source)
     - It repeats one register in about 1,000 slots for each antenna. Its
       counters would more than double the coverage points of the design and
       run in every clock of every receive, while the slots differ only in
       their index

Checks
~~~~~~

`make coverage` fails when the data cannot be trusted, and it reports a
missed target by name. A missed target passes only when
dv/coverage/known_misses.txt lists it, one name a line followed by # and the
reason, as `# expected-fail` does for tests. The file lists no miss on this
tree.

.. list-table::
   :header-rows: 1

   * - Condition
     - Result
   * - No coverage folder, no data file, or a file that does not start with
       Verilator's coverage header
     - Fails
   * - A test that passed without leaving a data file
     - Fails
   * - verilator_coverage cannot merge or annotate the files, or no RTL file
       is in the data
     - Fails
   * - A file of rtl/mnr_top.f with an always block that no run compiled
     - Fails, because the figures would leave it out
   * - A cover property in rtl/checkers without a label
     - Fails
   * - An entry of the known misses without a reason
     - Fails
   * - Lines or branches of the whole RTL below 90% (lines_total,
       branches_total), or a cover point with no hit
     - Missed target, printed as MISSED. Passes only when listed
   * - A listed miss that is now met
     - Printed, so that you can remove its line

The report is placed in results/coverage_report/ of the build folder.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - merged.dat
     - All runs merged, for verilator_coverage
   * - annotated/
     - Every source with the count of each point (verilator_coverage
       --annotate)
   * - rtl.txt
     - Lines and branches of every RTL file, every folder and the total
   * - cover_points.txt, cover_hits.txt
     - Every labelled cover property of rtl/checkers, and the hits of each

Measured cost
~~~~~~~~~~~~~

The costs below were timed with /usr/bin/time and Verilator's own CPU
report while the shared machine ran at a load of 12 to 26 on its 8 cores.
Coverage builds pass --output-split-cfuncs 2000 to Verilator, because gcc
otherwise spends more than 25 minutes of one compiler on the single function
that registers every coverage point of the top-level testbench. Splitting
alone also shortens the runs of a plain build, so each item was timed in
three builds. The logs of each run are identical in all three.

.. list-table::
   :header-rows: 1

   * - Item
     - Plain build as `make test` makes it
     - Plain build with split functions
     - Coverage build
   * - engine_accum build (CPU s)
     - 55
     - 55
     - 57
   * - engine_accum run, seed 1 (CPU s)
     - 10.0
     - 0.93
     - 1.39
   * - Top-level testbench build (CPU s)
     - 532 (Regression run time)
     - 459
     - 767
   * - Top-level line rx_loopback +seed=18 (CPU s)
     - 34.3
     - 23.5
     - 33.6
   * - `make coverage` on 38 data files
     -
     -
     - 2.1 CPU s, 2.5 s wall

Against a plain build with split functions, coverage adds 4% to the unit
build, 50% to the unit run, 67% to the top-level build and 43% to the
top-level line. Against `make test` as it runs today, the unit test runs
faster with coverage because of the split, the top-level line takes the same
time, and the top-level build takes 235 CPU s more. The first column's unit
test was built with ccache off, and its top-level line ran on a build of the
same flags from a tree about 50 minutes older.

Scaled to the CPU totals of Regression run time, `make test COVERAGE=1`
costs about 300 CPU s (4%) more than `make test` does today, most of it in the
top-level build, and `make coverage` adds a few seconds after the tests. This
estimate rests on one unit test and one top-level line, and it counts no
saving from the shorter unit runs.

Results
~~~~~~~

The figures below come from `make coverage` after `make test COVERAGE=1` in
a run of .ci/run on a clean clone of commit ded62ab, on the coverage files of
the passing tests. A test that fails writes no data, so the four listed known
issues of that run added none. The correlator delay line (g_line) is left out
by a coverage_off and coverage_on pair in its source.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Lines of the RTL
     - 90%
     - 7,057 of 7,170 (98.4%)
   * - Branches of the RTL
     - 90%
     - 3,157 of 3,244 (97.3%)
   * - Cover points hit
     - All 61
     - 61

Three files lie below 90% of lines. mnr_rx_acq_recip.sv (56 of 100 lines) is
a constant table over the code length, and the tests use only some lengths.
mnr_dma.sv (12 of 18 lines) holds abort and error paths that the DMA unit
tests drive on the client modules rather than through this wrapper.
mnr_rx_notch_fft.sv (0 of 8 lines) holds only two constant functions, which
elaboration evaluates and Verilator counts as lines that never run.
Continuous assignments outside generate loops carry no coverage point in
Verilator, so they count neither as hit nor as missed.

Regression run time
-------------------

`make test` runs scripts/run_tests.sh. It builds and runs the unit tests on
TEST_JOBS parallel jobs (every core by default). Beside them it writes the
top-level inputs while it builds the top-level testbench, and then runs the
top-level lines on another TEST_JOBS jobs. The Python model self-test runs
beside everything. Tests start longest first, in the order of
dv/tests/run_times.txt, so that no long test is left to run alone at the end.
A test that the table does not list starts first, because it may be a long
one. The progress line of each test gives its verdict and its wall seconds,
and every run writes a new table of the same form to run_times.txt in its
results folder. You copy it over dv/tests/run_times.txt after a change that
moves the run times much.

scripts/sim.sh compiles the evaluation code of a test at -O2 when its run in
the table took over 60 s (the top-level testbench, listed as tb with the sum
of its lines, and top_smoke), and at -O1 otherwise. Code that runs once, such
as static initialization and the initial processes of a testbench, stays at
-O1. SIM_OPT forces a level. A unit test whose build took over 200 s gets four
compilers. The level does not change a result, because the C++ is compiled
for plain x86-64 without -ffast-math. The logs of three top-level lines built
at -O1 and at -O2, and of four unit tests built at -O0 and at -O1, are
identical apart from the run time.

Where ccache is installed, every build compiles through it, so the Verilator
runtime library (about 14 CPU seconds at -O1) is compiled once for each level
instead of once for each build. A mutant shares little else with its unit
test, because Verilator flattens a unit into a few large files. .ci/run
installs ccache, starts each run from an empty cache in build/ccache, and runs
`make mutants` at nice 10 beside `make test`, so that the tests keep their
cores and the mutants take what is left.

The run of .ci/run on a clean clone of commit 54fdeb8, with an empty HOME,
held to four cores by taskset, took 2,779 s: formal to 242 s, the tests to
2,768 s, coverage to 2,776 s and the mutants to 2,776 s. A layout and a
figure run shared the machine with it. Its tests gave 245 passed and 0
failed, and the 11 listed known issues failed as listed. The CI service ran
commit 27a0ca6 in 1,053 s. The clean run of commit 02a40df with no other job
took 1,757 s for 208 tests on 8 cores.

Simulation speed
~~~~~~~~~~~~~~~~

The top-level testbench simulates about 6,300 clocks a second on one core,
where it managed 2,500 before the correlator was changed (rx_loopback
+seed=18 built at -O1, 203,000 clocks). A perf record profile of rx_dump
+seed=20 +ppm=0 still puts about half of a run in the two correlators. Much
of that is spent scheduling the run flags of the delay line, because each
slot has its own flop with an asynchronous reset, which Verilator runs as a
process of its own. The rest goes to the other receive units, the checkers
and the testbench processes.

The correlator used to take about four fifths of a run, for two reasons.
Verilator evaluates a call to a function that holds a loop on every clock,
even when every argument is a constant, so the shape decode and the step
selection of the label delay ran tens of thousands of loop iterations, each
with a division, per correlator and clock. The label delay line was an unpacked
array shifted one element at a time, which Verilator queues element by
element. The correlator now reads the insertion group of each code length
from the constant table INSERTION_GROUP in mnr_rx_corr_pkg, keeps the other
shape constants in localparams of its generate blocks, shifts the label line
as one packed array, and holds the delay line and the windows as unpacked
arrays of samples. Its flops, adder trees and pipeline are unchanged. The
change was checked as follows:

- corr_random and the four front_* unit tests pass.
- The logs of rx_loopback +seed=18, sts_loopback +seed=42 +pulses=1024,
  rx_dump +seed=20 +ppm=0 and round_pair +seed=70 +peer are identical
  before and after, apart from Verilator's closing report.
- A Yosys equivalence check (read_slang, then equiv_make and equiv_induct)
  proves the old and new mnr_rx_corr_label equal at every output and flop.
  The old label line is flattened in the opposite element order, so the
  check names the new line's elements to match it.
- On the whole mnr_rx_corr, an earlier step of the change (the same apart
  from the leaves of the adder tree, then still a procedural loop) was
  proved equal at every delay-line flop, window and adder-tree sum with
  equiv_simple. A check of the final version on the whole correlator ran for
  over 40 minutes without finishing.

scripts/sim.sh passes --output-split-cfuncs 2000 to every build, because gcc
optimizes the largest generated functions poorly. With it the unit test
engine_accum runs ten times faster, and rx_loopback +seed=18 on a top-level
build at -O2 takes 23.5 CPU s instead of 34.3, with identical logs in both
cases. That top-level build took 459 CPU s. --x-assign fast and --x-initial
fast would give up the random initial state that every test starts from, and
--threads gains nothing while every core runs a test of its own, so neither
is used.

top_smoke runs on the shared harness (dv/tb/mnr_tb_harness.sv) with the
register master and the memory model of the top-level testbench, and the
memory is kept always ready. It keeps every case and check it had, and its
run fell from 445 s to 63 s of wall time.

Measured cost
~~~~~~~~~~~~~

Every build and run below was timed with /usr/bin/time (user plus system CPU
seconds) on the shared 8-core machine, which ran 11 to 23 other jobs at the
time. The earlier column repeats the earlier measurement with the settings
above and the old correlator. The four top-level lines named above took 234
CPU s before the change and 96 CPU s after it, both built at -O1, so the
other top-level lines are scaled by 0.41, and by a further 0.69 for the split
functions (rx_loopback +seed=18 at -O2). The unit tests and the mutant rows
are counted without the gain of the split functions. The inputs, lint,
elaboration, the other unit tests and the mutant rows were not timed again.

.. list-table::
   :header-rows: 1

   * - Part of `make ci`
     - Earlier (CPU s)
     - Now (CPU s)
     - Source of the figures
   * - Lint
     - 20
     - 20
     - Earlier
   * - Elaboration
     - 37
     - 37
     - Earlier
   * - 36 unit tests, build and run
     - 2,270
     - 2,000
     - top_smoke timed (570 s build at -O2 and 59 s run), the other
       35 earlier
   * - Top-level build
     - 532
     - 459
     - Timed at -O2 with split functions
   * - Top-level inputs
     - 105
     - 105
     - Earlier
   * - 100 top-level lines
     - 4,160
     - 1,160
     - Earlier figure scaled by 0.41 and 0.69
   * - Python model self-test
     - 6
     - 6
     - Earlier
   * - 38 mutant rows
     - 1,840
     - 1,840
     - Each row taken as the build and run of its unit test
   * - Total
     - 8,970
     - 5,630
     -

CI time
~~~~~~~

The run of commit 02a40df used 192 minutes of CPU time for 208 tests, so a
run on 2 cores takes at least 96 minutes, past the aim of half an hour and
close to the two-hour limit of CI. This tree runs 245 tests, and no run on 2
cores was measured. On 8 cores the longest chain is the top_smoke build
(about 570 CPU seconds on four compilers) and its run, beside the top-level
build and its longest lines.

A clean run of .ci/run with the new correlator and the tests built for
coverage, on the shared 8-core machine, took 1,190 s to the end of
`make test` and 1,362 s in all. The last eqy proof of the mutant rows
(row 36) ended the run. An earlier clean run took 1,761 s to
the end of `make test` and 1,809 s in all, with the old correlator. In that run seven mutant rows ran past the former limit of 600 s
per row, because their builds waited for cores beside the tests, and counted
as survivors. Each row now has an hour, and a row that runs past it is
stopped with its compilers.
