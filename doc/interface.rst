Menorca-UWB interface guide
===========================

You connect Menorca-UWB through its ADC, DAC and RF control ports on the radio
side, and through a 32-bit AXI4-Lite register slave, a 64-bit AXI4 master and
one level interrupt on the host side. The whole block runs on one clock (clk,
332.8 MHz) and has one active-low asynchronous reset (rst_n). The air format,
the time base and the fixed-point rules are given in the Menorca-UWB
specification.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - clk
     - in
     - 1
     - Clock, 332.8 MHz
   * - rst_n
     - in
     - 1
     - Asynchronous reset, active low
   * - adc_mnr_sample
     - in
     - NUM_ANTENNAS x 3 x (8 + 8)
     - Antenna a, lane l: signed I in bits 15:8, signed Q in bits 7:0. Lane 0 is the earliest sample
   * - mnr_dac_sample
     - out
     - 3 x (8 + 8)
     - Shaped transmit samples, same layout, Q always zero
   * - mnr_dac_enable
     - out
     - 1
     - High while a frame is on the DAC port
   * - mnr_rf_valid, rf_mnr_ready
     - out, in
     - 1, 1
     - RF control request handshake
   * - mnr_rf_gain
     - out
     - 6
     - Gain index of the request (both receive chains)
   * - mnr_rf_mode
     - out
     - 2
     - Mode of the request: 0 off, 1 receive, 2 transmit
   * - s_axil_*
     - in/out
     - address 12, data 32
     - AXI4-Lite slave (AW, W, B, AR, R channels, standard names)
   * - m_axi_*
     - in/out
     - address AXI_ADDR_WIDTH, data 64, ID 4
     - AXI4 master (AW, W, B, AR, R channels, standard names)
   * - mnr_host_irq
     - out
     - 1
     - Level interrupt

The top module is mnr_top with the parameter AXI_ADDR_WIDTH (40). The antenna
count is NUM_ANTENNAS in the package mnr_pkg (2).

The ADC ports have no valid signal, because the converters deliver three
samples on every clock. An RF control request holds mnr_rf_gain and
mnr_rf_mode stable while mnr_rf_valid is high, until rf_mnr_ready is seen.
After each accepted request the receive samples are marked invalid for
RF_SETTLE clocks.

Reset
-----

rst_n resets the whole block. Its assertion takes effect at once, and its
release reaches the logic through a three-stage synchronizer. Until the
synchronized release, no port accepts a transfer: s_axil_awready,
s_axil_wready and s_axil_arready are low, every AXI4 master valid is low, the
DAC port drives zero with mnr_dac_enable low, mnr_rf_valid is low and
mnr_host_irq is low. After the release every register holds its reset value,
the time base is zero, and the first AXI4-Lite access is accepted in the first
clock in which the slave's ready is seen high.

A reset in the middle of an AXI4 burst abandons it. The interconnect must be
reset with the block.

Register access
---------------

The slave accepts one write and one read at a time. A write takes effect at
the clock edge at which both its AW and W handshakes have completed, and its B
response follows. WSTRB selects the bytes written. A write to a read-only
register is ignored with an OKAY response. An access to an address that is not
in the map gets SLVERR, and a read of it returns zero. A read returns the value
at the clock edge of its AR handshake.

Configuration registers can be written at any time. A change while an
operation is running takes effect at once, and the result of that operation is
then undefined, so you should write them while STATUS.BUSY is low.

Register map
------------

Access types are RW (read and write), RO (read only), WO (write only, reads as
zero), W1C (write one to clear), CMD (write only, each set bit is a one-clock
command) and TL (reads as given, and a write goes to the time base load).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (bits), reset value
   * - 0x000
     - ID
     - RO
     - 0x4D4E5255
   * - 0x004
     - CMD
     - CMD
     - TX_START (0), RX_START (1), ABORT (3), COUNTER_CLEAR (4), KEY_COMMIT (5), ROUND_START (6)
   * - 0x008
     - STATUS
     - RO
     - STATE (3:0), BUSY (4), DMA_TIMEOUT_PENDING (5), TX_ACTIVE (6), RX_ACTIVE (7)
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - TX_DONE (0), RX_DONE (1), RX_TIMESTAMP (2), ERROR (3), DUMP_DONE (4), ABORT_DONE (5), ROUND_DONE (6), 0
   * - 0x010
     - IRQ_ENABLE
     - RW
     - Same bits as IRQ_STATUS, 0
   * - 0x014
     - TIME_LO
     - TL
     - Time base bits 31:0. The read captures bits 39:32 into TIME_HI
   * - 0x018
     - TIME_HI
     - TL
     - Time base bits 39:32 captured by the last TIME_LO read (7:0), 0
   * - 0x01C
     - OP_CTRL
     - RW
     - TX_DELAYED (0), RX_DELAYED (1), DUMP_ENABLE (2), TAMPER_POLICY (3), DC_ENABLE (4), CFAR_ENABLE (5), AGC_ENABLE (6), 0x10
   * - 0x020
     - CODE_LEN
     - RW
     - L (6:0), 127
   * - 0x024
     - PRE_SYMBOLS
     - RW
     - N (12:0), 64
   * - 0x028
     - STS_PULSES
     - RW
     - P (12:0), 0
   * - 0x02C
     - TX_HEADER
     - RW
     - Header fields LENGTH (9:0) and MESSAGE (13:10) of the next transmission, 0
   * - 0x030
     - TX_TIME_LO
     - RW
     - Launch time bits 31:0, 0
   * - 0x034
     - TX_TIME_HI
     - RW
     - Launch time bits 39:32 (7:0), 0
   * - 0x038
     - RX_TIME_LO
     - RW
     - Receive start time bits 31:0, 0
   * - 0x03C
     - RX_TIME_HI
     - RW
     - Receive start time bits 39:32 (7:0), 0
   * - 0x040
     - TX_ANT_DELAY
     - RW
     - Units (15:0), 0
   * - 0x044
     - RX_ANT_DELAY
     - RW
     - Units (15:0), 0
   * - 0x048
     - RX_WINDOW
     - RW
     - Symbol periods (15:0), 1024
   * - 0x04C
     - RX_DELIM_LIMIT
     - RW
     - Symbol periods (12:0), 4112
   * - 0x050
     - RX_BUF_LEN
     - RW
     - Receive buffer length in bytes (10:0), 1023
   * - 0x060
     - RF_GAIN
     - RW
     - Gain index (5:0), 32
   * - 0x064
     - RF_SETTLE
     - RW
     - Clocks (15:0), 64
   * - 0x068
     - DC_SHIFT
     - RW
     - k (3:0), 10
   * - 0x06C
     - BLANK
     - RW
     - BLANK_LEVEL (8:0), 0, and BLANK_HOLD (23:16), 8
   * - 0x070
     - ACQ_CONFIG
     - RW
     - ACQ_BLOCK S (5:0), 8, and ACQ_SHIFT (10:8), 4
   * - 0x074
     - ACQ_THRESHOLD
     - RW
     - Magnitude (24:0), 0x400
   * - 0x078
     - ACQ_ALPHA
     - RW
     - alpha in 1/16 (15:0), 0x0400
   * - 0x07C
     - CARRIER_RATE
     - RW
     - Initial carrier rate R (31:0), 0
   * - 0x080
     - CLOCK_RATIO
     - RW
     - Sample rate over carrier frequency in 2^-16 (15:0), 8179 (8 GHz)
   * - 0x084
     - CLOCK_RATE
     - RW
     - Initial clock rate rho (31:0), 0
   * - 0x088
     - P_REF
     - RW
     - Reference tap (9:0), 64
   * - 0x08C
     - STS_OFFSET
     - RW
     - S_PRE (9:0), 96
   * - 0x090
     - DELIM_CONFIG
     - RW
     - DELIM_SHIFT (4:0), 12, which is stored but no longer used, and
       DELIM_BETA in 1/256 (15:8), 160
   * - 0x094
     - RAKE_SHIFT
     - RW
     - RAKE_SHIFT (4:0), 0, and PAYLOAD_SHIFT (12:8), 9. RAKE_SHIFT is
       added to the weight shift that follows the estimate, and 7 or more
       clears every weight. PAYLOAD_SHIFT is added to the scale of the RAKE
       weights, so the reset value serves every preamble length from 16 to
       4,096 symbols
   * - 0x098
     - FP_CONFIG
     - RW
     - FP_SHIFT (4:0), 8, FP_NOISE_LOG2 (10:8), 5, and FP_WINDOW (25:16), 64
   * - 0x09C
     - FP_NOISE_OFFSET
     - RW
     - Taps (9:0), 256
   * - 0x0A0
     - FP_THRESHOLD
     - RW
     - FP_NOISE_FACTOR in 1/16 (7:0), 64, and FP_PEAK_FRACTION in 1/256 (15:8), 128
   * - 0x0A4
     - ANGLE_OFFSET
     - RW
     - 2^-16 turn (15:0), 0
   * - 0x0A8
     - TAMPER_CONFIG
     - RW
     - LATE_TAPS (7:0), 4, EARLY_TAPS (15:8), 2, POWER_FRACTION in 1/256
       (23:16), 64, and EARLY_FRACTION in 1/256 (31:24), 16
   * - 0x0AC
     - AGC_CONFIG
     - RW
     - AGC_WINDOW (3:0), 8, AGC_CLIP_RUN (11:8), 4, and AGC_CLIP_LEVEL in 1/256 (23:16), 8
   * - 0x0B0
     - AGC_LEVELS
     - RW
     - AGC_LOW (15:0), 1024, and AGC_HIGH (31:16), 4096, mean I^2 + Q^2 per sample
   * - 0x0B4
     - TRACK_CONFIG
     - RW
     - CARRIER_KP (4:0), 4, CARRIER_KI (12:8), 8, CLOCK_KP (20:16), 6, CLOCK_KI (28:24), 14, as right shifts of the loop gains, and TRACK_ENABLE (31), 1
   * - 0x0B8
     - NOTCH_CONFIG
     - RW
     - NOTCH_ENABLE, one bit per notch (1:0), 3, NOTCH_MU (11:8), 6, the low-pass shift, and NOTCH_FREQ (15:12), 8, the right shift of the frequency step
   * - 0x0BC
     - NOTCH_LEVEL
     - RW
     - NOTCH_FIND (7:0), 224, and NOTCH_LOSE (23:16), 192, lag fractions in units of 1/256
   * - 0x0C0, 0x0C4
     - DUMP_ADDR_LO, _HI
     - RW
     - Estimate dump address, 0
   * - 0x0C8, 0x0CC
     - RX_BUF_ADDR_LO, _HI
     - RW
     - Receive payload buffer address, 0
   * - 0x0D0, 0x0D4
     - TX_BUF_ADDR_LO, _HI
     - RW
     - Transmit payload address, 0
   * - 0x0D8
     - BUS_TIMEOUT
     - RW
     - Clocks (15:0), 4096
   * - 0x0DC
     - TRACK_SEQUENCE
     - RW
     - SEQ_CARRIER_KP (4:0), 0, SEQ_CARRIER_KI (12:8), 3, SEQ_CLOCK_KP (20:16), 4, SEQ_CLOCK_KI (28:24), 10, as right shifts of the loop gains in the Sequence state
   * - 0x0E0
     - ROUND_CTRL
     - RW
     - RESPONDER (0), 0, and DOUBLE_SIDED (1), 0
   * - 0x0E4
     - ROUND_REPLY_DELAY
     - RW
     - Delay from the timestamp of a received round message to the transmit timestamp of the reply, in units (31:0), 0
   * - 0x0E8
     - ROUND_RX_DELAY
     - RW
     - Delay from the timestamp of a round message to the receiver enable of the next message, in units (31:0), 0
   * - 0x0EC
     - ROUND_RX_WINDOW
     - RW
     - Receive window of every round message after message 0, in symbol periods (15:0), 16
   * - 0x0F0
     - ROUND_BUF_STRIDE
     - RW
     - Byte distance between the payload buffers of successive round messages, a multiple of 8 (15:0), 0
   * - 0x100 to 0x10C
     - KEY0 to KEY3
     - WO
     - Shadow key, KEY0 bits 31:24 hold key byte 0
   * - 0x110 to 0x118
     - NONCE0 to NONCE2
     - WO
     - Shadow nonce, NONCE0 bits 31:24 hold nonce byte 0
   * - 0x11C
     - COUNTER_BASE
     - RW
     - Counter loaded by KEY_COMMIT, 0
   * - 0x120
     - COUNTER
     - RO
     - Stored counter, 0
   * - 0x140 to 0x15C
     - CODE0 to CODE7
     - RW
     - Code elements 16w to 16w + 15, element 16w + j in bits 2j + 1:2j (0 zero, 1 plus, 3 minus, 2 zero), 0
   * - 0x180
     - RX_STATUS
     - RO
     - VALID (0), HEADER_OK (1), PAYLOAD_OK (2), STS_CHECKED (3), TAMPER (4), UNVERIFIED (5), TS_VALID (6), LOCK_LOST (7), 0
   * - 0x184, 0x188
     - RX_TS_LO, _HI
     - RO
     - Receive timestamp, 0
   * - 0x18C
     - RX_HEADER
     - RO
     - Received header fields (15:0), 0
   * - 0x190
     - RX_FIRST_PATH
     - RO
     - Tap (9:0) and signed fraction in 1/64 sample (21:16), 0
   * - 0x194
     - RX_PEAK_POWER
     - RO
     - p_max, 0
   * - 0x198
     - RX_NOISE_POWER
     - RO
     - Noise floor, 0
   * - 0x19C
     - RX_FRAMES
     - RO
     - Accumulated frame count F (12:0), 0
   * - 0x1A0
     - RX_ANGLE
     - RO
     - Phase difference in 2^-16 turn (15:0), 0
   * - 0x1A4
     - RX_CARRIER_RATE
     - RO
     - Carrier rate R after acquisition, 0
   * - 0x1A8
     - RX_STS_FIRST_PATH
     - RO
     - Sequence first path as a frame tap (9:0), 0
   * - 0x1AC
     - RX_STS_POWER
     - RO
     - Sequence power at the preamble first path, 0
   * - 0x1B0
     - RX_FP_POWER
     - RO
     - p at the first path tap, 0
   * - 0x1B4
     - RX_FIT_RESIDUAL
     - RO
     - Residual of the first-path fit, 0
   * - 0x1B8
     - RX_TIMING_CORRECTION
     - RO
     - Fractional-timing correction in units, signed (31:0), 0
   * - 0x1BC
     - RX_CLOCK_RATE
     - RO
     - Clock rate of the tracking loops at the delimiter confirmation, 0
   * - 0x1C0, 0x1C4
     - TX_TS_LO, _HI
     - RO
     - Transmit timestamp, 0
   * - 0x1D0 to 0x1DC
     - NOTCH_STATUS0 to NOTCH_STATUS3
     - RO
     - Notch n of antenna a at 0x1D0 + 8a + 4n: FREQUENCY in 2^-16 of the sample rate (15:0) and FOUND (31), 0
   * - 0x1E0
     - ROUND_STATUS
     - RO
     - ACTIVE (0), COMPLETE (1), FAILED (2), MESSAGE (5:4), CAUSE (11:8), 0
   * - 0x200 to 0x23C
     - RECORD0 to RECORD3
     - RO
     - Record of message m at 0x200 + 16m, four words each, 0
   * - 0x300 to 0x338
     - Event counters
     - RO
     - See below, 0

RX_STATUS and the receive results are cleared when a receive starts and when
a header error returns it to acquisition, and the transmit timestamp is
written when a transmission starts.

Sequencer state
~~~~~~~~~~~~~~~

STATUS.STATE shows the state of the sequencer. The exit and the bound of every
state are given in the specification's Sequencer section.

.. list-table::
   :header-rows: 1

   * - STATE
     - State
   * - 0
     - SEQ_IDLE
   * - 1
     - SEQ_TX_WAIT
   * - 2
     - SEQ_TX_RUN
   * - 3
     - SEQ_RX_WAIT
   * - 4
     - SEQ_RX_PREAMBLE
   * - 5
     - SEQ_RX_DELIMITER
   * - 6
     - SEQ_RX_HEADER
   * - 7
     - SEQ_RX_PAYLOAD
   * - 8
     - SEQ_RX_FIRST_PATH
   * - 9
     - SEQ_DUMP
   * - 10
     - SEQ_ABORT
   * - 11
     - SEQ_ROUND_NEXT

Event counters
~~~~~~~~~~~~~~

Each counter is 32 bits, saturates at 0xFFFFFFFF and is cleared by
COUNTER_CLEAR. Every rejected or aborted frame increments exactly one of them.
A delimiter timeout or a header error inside an open receive window counts
DELIM_TIMEOUT or HEADER_ERROR for the abandoned acquisition, and the receive
returns to acquisition and goes on, so the frame it finally ends with can count
a reason of its own. The specification's section Return to acquisition gives
the rules. A loss of lock of the tracking loops in the
preamble counts as a delimiter timeout, so DELIM_TIMEOUT can count while the
preamble is still on the air, long before RX_DELIM_LIMIT has passed. A loss of
lock after the delimiter confirmation counts LOCK_LOST besides the frame's own
reason, which is HEADER_ERROR when the loss ends the header and PAYLOAD_ERROR
when it falls in the payload. The specification's section Loss of lock after
the delimiter gives the rules.

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
     - Event
   * - 0x300
     - RX_TIMEOUT
     - No preamble in the receive window
   * - 0x304
     - DELIM_TIMEOUT
     - Preamble but no delimiter within RX_DELIM_LIMIT, or a loss of lock in
       the preamble
   * - 0x308
     - HEADER_ERROR
     - Header CRC error, or length over RX_BUF_LEN
   * - 0x30C
     - PAYLOAD_ERROR
     - Payload frame-check error
   * - 0x310
     - TAMPER
     - Sequence consistency failure
   * - 0x314
     - UNVERIFIED
     - Forced gain step after the delimiter confirmation, or a gain step or
       notch restart request that marks the frame
   * - 0x318
     - LATE_TX
     - Launch time already passed at arming
   * - 0x31C
     - TX_UNDERRUN
     - Transmit FIFO empty when a byte was needed
   * - 0x320
     - RX_OVERRUN
     - Receive DMA FIFO full
   * - 0x324
     - DMA_ERROR
     - AXI error response
   * - 0x328
     - DMA_TIMEOUT
     - Bus timeout, or a request while a timed-out transaction is outstanding
   * - 0x32C
     - AGC_RESTART
     - Forced gain step during accumulation, one count per step
   * - 0x330
     - ABORT
     - Operation ended by the ABORT command
   * - 0x334
     - CONFIG_ERROR
     - Command refused (busy, or a configuration outside the air format)
   * - 0x338
     - LOCK_LOST
     - Loss of lock after the delimiter confirmation, counted on its own

A counter counts every event, so two events for one counter in the same clock
count two (for example a command refused while busy in the clock in which the
transmitter refuses the running frame).

Operations
----------

TX_START transmits one frame. With OP_CTRL.TX_DELAYED clear the launch time
is the time base at the command plus 192 (TX_LEAD_CLOCKS + TX_ARM_CLOCKS),
and with it set the launch time is TX_TIME. The late-transmit rule and the
launch lane are given in the specification's Launch section. The command takes
effect in the clock in which its write takes effect.

RX_START opens a receive window. With OP_CTRL.RX_DELAYED set the receiver is
enabled in the first clock whose time base is at or past RX_TIME, and without
it in the clock after the command clock. The first received sample, tap 0 of
frame 0, is lane 0 of the ADC port in the clock after the enable. The receiver then searches for a
preamble for RX_WINDOW symbol periods, waits at most RX_DELIM_LIMIT symbol
periods for the delimiter, receives the header and the payload, runs the first
path search and, with OP_CTRL.DUMP_ENABLE set, dumps the estimates. RX_DONE is
raised at the end, after the dump. A delimiter timeout or a header error
inside the window returns the receiver to the preamble search, so a receive
can raise RX_TIMESTAMP for a frame whose header then fails, and only the
results that remain at RX_DONE belong to the received frame.

DUMP_ADDR, RX_BUF_ADDR and TX_BUF_ADDR must be multiples of 8. Their low three
bits are stored and read back, but the DMA master ignores them and starts at the
address rounded down to a multiple of 8.

The dump writes 64-bit words to DUMP_ADDR: antenna 0's preamble estimate (8L
taps), antenna 1's preamble estimate, then antenna 0's and antenna 1's
sequence estimates (128 taps each, zero for a frame without a sequence). Each
word holds I sign-extended in bits 31:0 and Q sign-extended in bits 63:32.

A command while STATUS.BUSY is high is refused and counts CONFIG_ERROR. So is
a TX_START, RX_START or ROUND_START whose STS_PULSES is not a multiple of 128
or is above 4,096, and an RX_START or ROUND_START whose P_REF is 0 or above
8 CODE_LEN - 62 or whose RX_DELIM_LIMIT is above 4,112. The specification's
Acquisition section gives the reasons. A transmission whose CODE_LEN is below 31 or whose
PRE_SYMBOLS is outside 16 to 4,096 is refused when the transmitter is armed,
sends nothing and counts CONFIG_ERROR as well.

ROUND_START runs a two-way ranging round as ROUND_CTRL describes, and the
host is not needed until ROUND_DONE. The message plan, the reply launch, the
window timing and the round policy are given in the specification's Sequencer
section. Message 0 uses the operation registers like TX_START or RX_START, and
every transmitted message sends TX_HEADER. While the round runs,
ROUND_STATUS.ACTIVE is high and MESSAGE holds the index of the current
message. MESSAGE reads 0 from the first clock in which STATUS.BUSY is high,
and it steps from m to m + 1 in the first clock in which STATUS.STATE reads
SEQ_ROUND_NEXT (11) after message m ended. When the round ends, COMPLETE or FAILED
is set, MESSAGE keeps the message in which it ended, and CAUSE holds the index of the reason's event
counter (its offset from 0x300 divided by 4, 12 for ABORT). The records of all messages are cleared when the round starts, and
each message's record is written when the message ends.

.. list-table::
   :header-rows: 1

   * - Record word
     - Fields
   * - 0
     - Timestamp (31:0), transmit or receive, corrected for the antenna delay
   * - 1
     - Timestamp (39:32) in bits 7:0, VALID (8), TRANSMIT (9), HEADER_OK (10),
       PAYLOAD_OK (11), STS_CHECKED (12), TAMPER (13), UNVERIFIED (14),
       LOCK_LOST (15)
   * - 2
     - Quality, the power p at the first path (as RX_FP_POWER)
   * - 3
     - Angle (15:0) as RX_ANGLE, first-path tap (25:16)

VALID is set for a message that completed. A message that failed keeps VALID
clear, and a message that never started keeps its record cleared. LOCK_LOST
is set in the record of a received message whose header group carried
LOCK_LOST by the clock in which the message ended, so it matches
RX_STATUS.LOCK_LOST after that message. A loss of lock in the sequence or
header therefore shows LOCK_LOST with VALID clear, and a loss in the payload
shows LOCK_LOST with VALID and HEADER_OK set and PAYLOAD_OK clear. The
specification's section Round end lists every case. The RX_*
result registers and TX_TS show the last received and transmitted message of
the round as well.

ABORT ends the running operation or round. Every unit is idle within 64
clocks, the DAC port returns to zero, the ABORT counter counts once, and
ABORT_DONE is raised. An ABORT while idle does nothing.

Time base load
--------------

You can set the time base from the host, for example to place it just below
2^40 before a delayed operation whose time lies past the wrap. Write bits 31:0
of the new value V to TIME_LO, which holds them, and then write bits 39:32 of V
to bits 7:0 of TIME_HI. The time base reads V in the second clock after the
write edge of TIME_HI and counts on by 192 per clock from there. Bits 5:0 of V
are taken as zero, so the time base stays on whole samples and every port time
with it. Byte strobes
act on the held TIME_LO value, and a TIME_HI write without byte 0 takes bits
39:32 from the value that TIME_HI reads. Neither write changes what TIME_LO
and TIME_HI read.

A TIME_HI write while STATUS.BUSY is high gets an OKAY response and is dropped.
The time base counts on, TIME_LO keeps its held value, and no counter or
interrupt is raised. BUSY is sampled in the clock of the write handshake, so a
TIME_HI write that directly follows a start command is always dropped. A load
does not move TX_TIME, RX_TIME or any timestamp already in the registers, so
you should load the time base before you write them.

Interrupt
---------

mnr_host_irq is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set.
ERROR is set by every counted event.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in one clock
     - Outcome
   * - Hardware sets an IRQ_STATUS bit that the host clears
     - The bit stays set
   * - An event increments a counter that COUNTER_CLEAR clears
     - The counter reads zero, and the event is lost
   * - KEY_COMMIT and the end-of-frame counter advance
     - The commit wins, and the advance is cancelled
   * - KEY_COMMIT and the capture at a frame start
     - The frame captures the values from before the commit
   * - ABORT and a launch
     - Nothing is transmitted, or the frame is cut, and the DAC returns to zero
   * - ABORT and a completing receive
     - The receive completes if its RX_DONE is already raised, otherwise it is aborted
   * - RX_START during an estimate dump
     - Refused, because BUSY covers the dump
   * - ROUND_START with TX_START or RX_START
     - Refused with one CONFIG_ERROR
   * - ABORT between two messages of a round
     - The round ends with cause ABORT and no further message starts
   * - KEY_COMMIT during a round
     - The messages that start after the commit count from COUNTER_BASE
   * - A read of TIME_LO and any other access
     - Accesses are served one at a time, in the order the slave accepts them
