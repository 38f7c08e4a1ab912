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
     - Random frames added to tx_frames, 2 by default
   * - +operations=N
     - Accesses in reg_access, 400 by default
   * - +long=N
     - rx_loopback runs one L = 31 case with an N-symbol preamble
   * - +payload=N
     - Payload bytes (the header LENGTH) of the frames of rx_loopback, rx_dump
       and rx_header_error, 0 by default
   * - +ppm=N, +rounds=N
     - Offset and number of rounds of rx_dump
   * - +unaligned=1
     - tx_frames places each payload at an address that is not 8-byte aligned
   * - +stimulus=FILE
     - ADC stimulus file for rx_file, as written by the channel model
   * - +rx_first_offset=N
     - Moves the model's first receive clock by N clocks, for diagnosis only
   * - +detect_latency=N
     - Detector latency given to the receive model in place of 33 clocks, for
       diagnosis only

The receive tests on the channel model need stimulus files. You write them
into the folder inputs/ of the build folder, from which the tests run:

.. code-block:: sh

   bash dv/tests/prepare_top.sh build/tb/tb/inputs
   cd build/tb/tb
   ./sim_tb +test=rx_file +seed=25 +stimulus=inputs/rx_clean_l31.adc

scripts/run_tests.sh does the same before the top-level tests. Every file
holds one frame without a sequence and with LENGTH = 0, at a fixed seed.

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
payload decoder. Every line was run. No line is marked expected to fail.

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
   * - rx_loopback
     - Noiseless loopback, receive minus transmit timestamp equal to 64D
       within one unit, for L = 31 and L = 127, N = 16 and 64, and with
       +long=1024 for N = 1,024, with random delays, header fields received.
       The list runs it with LENGTH = 0 and with 2 payload bytes
     - Requirements, correctness points. Design review, RMARKER case
     - Passes on all three lines
   * - rx_dump
     - Estimate dump word for word against the model, RX_FRAMES and
       RX_CARRIER_RATE, at 0, +40 and -40 ppm over random start phases. When
       the model finds the header bad, HEADER_OK must be clear and no dump
       may be written. The list runs 0 ppm also with one payload byte
     - Specification, Accumulation engine. Design review, slip case
     - Passes on all four lines. At +40 and -40 ppm two of the three rounds
       end with HEADER_ERROR in the design and in the model, so only one
       dump per line is compared word for word
   * - rx_file
     - The same comparison on a channel-model stimulus, with the timestamp
       printed next to the channel truth
     - Specification, Receive datapath
     - Passes on all four files. rx_offset_l31 ends with HEADER_ERROR in the
       design and in the model. RX_TS equals the model's to the unit on all
       four files (-4.7, -17.0, +6.5 and -33.7 units from the truth)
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
       with one header bit inverted, HEADER_ERROR counted once and HEADER_OK
       clear. The list runs it with LENGTH = 0 and with one payload byte
     - Specification, Header. Interface guide, Event counters
     - Passes on both lines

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
     - None yet
     - A +35 ppm loopback with a phase check needs the tracking loops in the
       model
   * - Slip that skips a tap in a writing frame
     - rx_dump at +40 and -40 ppm, rx_file on rx_drift_l127
     - Passes, one dump per offset line
   * - RMARKER one or two symbols off
     - rx_loopback, rx_file
     - Passes in rx_loopback. rx_file shows RX_TS equal to the model's
   * - Key and nonce commit between frames
     - None yet
     - The sequence unit is not part of this release
   * - Launch closer than the lead, and the wrap
     - tx_late
     - Passes
   * - Gain step during accumulation or the sequence
     - top_smoke (unit folder, three AGC cases at the top level)
     - Passes. A forced step in accumulation counts AGC_RESTART once, one at
       the delimiter sets UNVERIFIED. The class-based tests do not model the
       AGC yet
   * - Late responses and a stalled slave
     - dma_stall
     - Passes
   * - First path merged with a stronger path
     - None yet
     - Needs multipath stimulus files and the accuracy figure
   * - Notch recursion timing
     - None at the top level
     - Covered by synthesis and the notch unit test
   * - Delimiter noise in short preambles
     - None at the top level
     - `make figures` measures N = 64 only. Short preambles are planned
   * - Delimiter in the last allowed symbol
     - rx_delim_limit
     - Passes
   * - Receive wait that never decides (gain steps every block, or a stalled
       RF port)
     - rx_deadline, and the unit test seq_sequencer
     - Passes. The hard deadline ends the wait on the time base
   * - Early copy injected into the sequence ahead of an intact path
     - Planned: a frame whose sequence carries a copy 20 taps early must be
       flagged, and a clean one not
     - The sequence unit is not part of this release. The rule is in the
       specification, Consistency check
   * - One lost reply puts the keystream counters out of step
     - Planned: a round whose reply is lost, then a round whose sequence must
       verify
     - Rounds and the sequence unit are not part of this release. The fixed
       step of 32 blocks is in the specification, Sequence keystream
   * - False acquisition on noise before the real frame
     - rx_delim_limit covers a delimiter timeout followed by reacquisition
       in one receive. Planned: noise that acquires falsely early in a long
       window, then the real frame
     - Passes as far as it goes
   * - Restarted acquisition block using a symbol from the old gain
     - Unit tests rxctrl_policy and engine_accum, top_smoke AGC cases.
       Planned: noise-only false-alarm statistics across gain steps
     - Passes
   * - Timestamp correction weighted over the delimiter frames
     - Planned: +40 ppm frames with N = 8 and N = 30 against the channel
       truth
     - The tracking loops and the correction are not part of this release.
       The rule is in the specification, First path and timestamp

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
- The ADC clocks h + 1 to h + RF_SETTLE are invalid after an RF handshake in
  clock h, because rf_all_settle is high for RF_SETTLE clocks from the clock
  after the handshake (host registers and sequencer guide, RF control). The RF
  model answers after 0 to 8 random clocks, so the settle of the enable
  request moves by a few clocks from one receive to the next. It stays inside
  frame 0 for L = 31 and L = 127.

Known limits
------------

- The time base cannot reach its wrap in simulation, because that takes about
  5.7 x 10^9 clocks. The wrap is covered only through launch times that are
  behind the time base or 2^39 or more ahead, which a modular compare must
  treat as late.
- Counter saturation is not tested, for the same reason.
- The ppm offset in rx_dump comes from the loopback, which moves the source
  sample by whole samples. It exercises slips and carrier tracking but is not
  a physical clock offset. Physical offsets come from rx_file.
- Ranging sequence, rounds, AGC and gain steps are not tested at the top
  level yet. Frames with a payload are received to RX_DONE, but the payload
  bytes in the receive buffer and PAYLOAD_OK are not checked, because the
  model does not decode a payload.
- The model holds the acquired carrier and clock rates, so a dump with an
  offset can match the design only while its tracking loops make no
  correction.
- rx_header_error checks the header CRC only through a whole-bit inversion.
