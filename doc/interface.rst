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
zero), W1C (write one to clear) and CMD (write only, each set bit is a one-clock
command).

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
     - TX_START (0), RX_START (1), ABORT (3), COUNTER_CLEAR (4), KEY_COMMIT (5)
   * - 0x008
     - STATUS
     - RO
     - STATE (3:0), BUSY (4), DMA_TIMEOUT_PENDING (5), TX_ACTIVE (6), RX_ACTIVE (7)
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - TX_DONE (0), RX_DONE (1), ERROR (3), DUMP_DONE (4), ABORT_DONE (5), 0
   * - 0x010
     - IRQ_ENABLE
     - RW
     - Same bits as IRQ_STATUS, 0
   * - 0x014
     - TIME_LO
     - RO
     - Time base bits 31:0. The read captures bits 39:32 into TIME_HI
   * - 0x018
     - TIME_HI
     - RO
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
     - DELIM_SHIFT (4:0), 12, and DELIM_BETA in 1/256 (15:8), 160
   * - 0x094
     - RAKE_SHIFT
     - RW
     - RAKE_SHIFT (4:0), 12, and PAYLOAD_SHIFT (12:8), 14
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
     - LATE_TAPS (7:0), 4, EARLY_TAPS (15:8), 4, and POWER_FRACTION in 1/256 (23:16), 64
   * - 0x0AC
     - AGC_CONFIG
     - RW
     - AGC_WINDOW (3:0), 8, AGC_CLIP_RUN (11:8), 4, and AGC_CLIP_LEVEL in 1/256 (23:16), 8
   * - 0x0B0
     - AGC_LEVELS
     - RW
     - AGC_LOW (15:0), 1024, and AGC_HIGH (31:16), 4096, mean I^2 + Q^2 per sample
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
     - VALID (0), HEADER_OK (1), PAYLOAD_OK (2), STS_CHECKED (3), TAMPER (4), UNVERIFIED (5), 0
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
   * - 0x1C0, 0x1C4
     - TX_TS_LO, _HI
     - RO
     - Transmit timestamp, 0
   * - 0x300 to 0x334
     - Event counters
     - RO
     - See below, 0

RX_STATUS and the receive results are cleared when a receive starts, and the
transmit timestamp is written when a transmission starts.

Event counters
~~~~~~~~~~~~~~

Each counter is 32 bits, saturates at 0xFFFFFFFF and is cleared by
COUNTER_CLEAR. Every rejected or aborted frame increments exactly one of them.
A delimiter timeout inside an open receive window counts DELIM_TIMEOUT for the
abandoned acquisition, and the receive goes on, so the frame it finally ends
with can count a reason of its own.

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
     - Preamble but no delimiter within RX_DELIM_LIMIT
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
     - Forced gain step after the estimate stopped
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
     - Estimator restarted by a gain step or invalid samples during accumulation, once for each run of restarted frames
   * - 0x330
     - ABORT
     - Operation ended by the ABORT command
   * - 0x334
     - CONFIG_ERROR
     - Command refused (busy, or a configuration this release does not support)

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
raised at the end, after the dump.

DUMP_ADDR, RX_BUF_ADDR and TX_BUF_ADDR must be multiples of 8. Their low three
bits are stored and read back, but the DMA master ignores them and starts at the
address rounded down to a multiple of 8.

The dump writes 64-bit words to DUMP_ADDR: antenna 0's preamble estimate (8L
taps), antenna 1's preamble estimate, then antenna 0's and antenna 1's
sequence estimates (128 taps each, zero for a frame without a sequence). Each
word holds I sign-extended in bits 31:0 and Q sign-extended in bits 63:32.

A command while STATUS.BUSY is high is refused and counts CONFIG_ERROR. So is
a TX_START or RX_START with a non-zero STS_PULSES in this release, because the
sequence unit is not part of it.

ABORT ends the running operation. Every unit is idle within 64 clocks, the DAC
port returns to zero, the ABORT counter counts once, and ABORT_DONE is raised.
An ABORT while idle does nothing.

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
   * - A read of TIME_LO and any other access
     - Accesses are served one at a time, in the order the slave accepts them
