Host registers, time base, RF control and sequencer
===================================================

This part of Menorca-UWB holds the host's view of the block and runs single
transmit and receive operations. It is built from five modules:

- mnr_timebase counts the 40-bit time base.
- mnr_regs is the AXI4-Lite slave and register file. It contains mnr_irq
  (interrupt status and enable), mnr_counters (the 14 event counters) and
  mnr_key (key and nonce shadows, commit and the stored counter).
- mnr_rf_ctrl drives the RF control port and times the settle period.
- mnr_sequencer runs the operations, checks every exit bound and reports
  events and interrupts.

The register map, the reset values and the table of requests that meet are
defined in the Menorca-UWB interface guide. The launch and late-transmit rules,
the keystream counter and the state bounds are defined in the Menorca-UWB
specification (sections Launch, Sequence keystream and Sequencer). This guide
gives the clock-level rules that those documents leave to the design.

Time base
---------

mnr_timebase holds a 40-bit counter that is zero in reset and in the first clock
after the release, and adds 192 on every clock after that. Its output (timebase_all_now)
feeds the register file, the sequencer and every unit that compares times.

Register file
-------------

Bus timing
~~~~~~~~~~

The slave holds whichever of AW and W arrives first. The write is applied at
the clock edge that completes the later of the two handshakes, and BVALID is
high from the next clock. That next clock is called the command clock. RW
fields show the new value in the command clock, and every command bit pulses
on regs_seq_cmd in the command clock for exactly one clock.

COUNTER_CLEAR, KEY_COMMIT and the IRQ_STATUS clear act at the write edge
itself, so a read accepted in the command clock already sees their effect. An
event or interrupt set that arrives in the clock of the handshake therefore
meets them. The outcome of such a meeting is given in the interface guide
(a set wins over a clear, a clear wins over an increment, a commit wins over an
advance).

AWREADY and WREADY are low while a write response is open, and ARREADY is low
while a read response is open, so one write and one read are handled at a time.
A read returns the register value before the edge of its AR handshake. A write
and a read accepted at the same edge are therefore served read first. All
readies are low in reset and rise one clock after the release.

Address bits 1:0 and the protection bits are ignored. An address outside the
map returns SLVERR, and its read data is zero. Reserved bits read as zero and
ignore writes. Element 127 of the code RAM (CODE7 bits 31:30) does not exist
and reads as zero. TX_HEADER bits 15:14 read as zero and are sent as zero.

Outputs
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - regs_all_cfg
     - mnr_cfg_t
     - Every configuration field, updated at the write edge
   * - regs_seq_cmd
     - mnr_cmd_t
     - One-clock command pulses in the command clock
   * - regs_acq_code
     - 254
     - Code element k in bits 2k + 1:2k
   * - regs_sts_key, regs_sts_nonce
     - 128, 96
     - Committed key and nonce, KEY0 bits 31:24 in bits 127:120
   * - regs_sts_counter
     - 32
     - Stored counter, loaded from COUNTER_BASE by a commit
   * - mnr_host_irq
     - 1
     - High while IRQ_STATUS AND IRQ_ENABLE is non-zero, in the clock after the change

The stored counter adds seq_regs_counter_amount in the clock after a
seq_regs_counter_advance pulse. A commit in the same clock loads COUNTER_BASE
and drops the advance. Because the advance is applied at once, no advance is
ever pending across a commit.

Results
~~~~~~~

The receive results (RX_STATUS to RX_CARRIER_RATE) take the whole
rx_regs_result in a clock where its valid bit is high, and they are cleared
when the sequencer accepts RX_START (seq_regs_rx_start). TX_TS takes
tx_regs_status.timestamp in a clock where tx_regs_status.started is high. The
ERROR bit of IRQ_STATUS is set by any bit of seq_regs_events, and the other
bits by seq_regs_irq_set. IRQ_STATUS bit 2 has no source.

RF control
----------

mnr_rf_ctrl keeps a target mode and gain. A request from the sequencer
(seq_rf_request with seq_rf_mode) sets the mode and loads the gain from
RF_GAIN. A request from the AGC (agc_rf_request with agc_rf_gain) sets the
gain only, and it wins for the gain when both arrive in one clock. When the
port is free, the target is placed on mnr_rf_mode and mnr_rf_gain with
mnr_rf_valid high, at the earliest in the clock after the request. The request is
held unchanged until rf_mnr_ready is seen, and it is never withdrawn. Requests
that arrive meanwhile merge into one later request that carries the newest
target.

.. list-table::
   :header-rows: 1

   * - Output
     - Rule
   * - rf_all_accept
     - One-clock pulse in the clock after each handshake
   * - rf_all_settle
     - High for RF_SETTLE clocks from the clock after each handshake
   * - rf_seq_timeout
     - One-clock pulse in the clock after a request has waited max(BUS_TIMEOUT, 1) clocks without ready, once per request
   * - rf_all_pending
     - A request is on the port or waiting for it

Modes are 0 (off), 1 (receive) and 2 (transmit). The sequencer asks for
transmit at arming, for receive at receiver enable, and for off when an
operation ends, is aborted or enters the dump. It never waits for the RF port.
A timeout ends a running operation with a DMA_TIMEOUT count, and outside an
operation it is counted on its own, so a stalled RF port cannot hang the block.

Sequencer
---------

Normal operation
~~~~~~~~~~~~~~~~

TX_START and RX_START are accepted in the command clock when the sequencer is
idle. STATUS.BUSY is high from the clock after acceptance until the sequencer
is idle again, so it covers the dump and the abort.

For a transmit, the launch time T is taken in the command clock c. It is
TX_TIME with bits 5:0 cleared, or the time base of clock c plus
192 (TX_LEAD_CLOCKS + TX_ARM_CLOCKS) for an immediate transmit.
The sequencer evaluates the late rule on the arming difference of clock c
(TX_TIME with bits 5:0 cleared, less the time base of c, read as a signed
40-bit number, below 192 (TX_LEAD_CLOCKS + TX_ARM_CLOCKS)). A late request is
never armed: LATE_TX counts two clocks after c and the operation ends, so a
launch 2^39 units or more ahead cannot wait for the wrap. Otherwise
seq_tx_arm.arm is high for one clock exactly TX_ARM_CLOCKS = 2 clocks after c,
together with seq_dma_tx_start (and seq_dma_tx_length from TX_HEADER.LENGTH)
and the RF request for transmit. The transmitter checks the same rule again on
its arm input. The operation ends with TX_DONE when the transmitter reports
done.

For a receive, seq_rx_enable rises in the clock after c, or with RX_DELAYED in
the first clock whose time base is at or past RX_TIME (and not before c + 3).
The receive then follows the receive controller's events:

#. detect moves to the delimiter wait,
#. delim_confirm moves to the header,
#. header_done with header_ok starts the payload DMA (seq_dma_rx_start, with
   seq_dma_rx_length taken from bits 9:0 of rx_seq_result.header in the clock
   of header_done),
#. dma_seq_rx_done without dma_seq_rx_failed moves to the first-path wait,
#. fp_done (or an fp_done seen earlier in the receive) ends the receive.

With DUMP_ENABLE set, the end of the first-path wait lowers seq_rx_enable,
pulses seq_rx_dump_start and seq_dma_dump_start with
seq_dma_dump_words = 16L + 256, and waits for both rx_seq_dump_done and a
dma_seq_dump_done without dma_seq_dump_failed. RX_DONE is raised at the end of
the receive, after the dump, together with DUMP_DONE when a dump ran.

The flags of rx_seq_result at fp_done are counted as the receive ends:
PAYLOAD_ERROR when PAYLOAD_OK is clear, TAMPER and UNVERIFIED when set. They do
not end the receive.

State bounds
~~~~~~~~~~~~

Every state leaves by its bound whatever its inputs do. A time bound is
checked on the time base as a signed difference from the state's base time,
so a base nearly 2^39 units ahead never wraps the compare, and the state is
left in the first clock whose time base is at or past it. Because the compare is registered, a state is never
left by its bound less than three clocks after it was entered. L is CODE_LEN,
N is PRE_SYMBOLS, P is STS_PULSES, S is ACQ_BLOCK, B is TX_HEADER.LENGTH and a
symbol period is 512 L units. "Entry" is the time base in the clock of the
event that caused the state (the command clock for a transmit wait).

.. list-table::
   :header-rows: 1

   * - State
     - Normal exit
     - Bound
     - Counted at the bound
   * - SEQ_IDLE
     - A command
     - None, the host starts every operation
     - None
   * - SEQ_TX_WAIT
     - started, late or config error from the transmitter
     - T + 192 x 64. A request whose arming difference is below 192 x 14 leaves after two clocks
     - LATE_TX
   * - SEQ_TX_RUN
     - done or underrun
     - T + 64 (8L (N + 12) + 128P + 32,768 + 256 (8B + 22) + 7) + 192 x 64
     - TX_UNDERRUN
   * - SEQ_RX_WAIT
     - The time base reaches RX_TIME
     - RX_TIME, at most 2^39 units ahead
     - None
   * - SEQ_RX_PREAMBLE
     - detect, or window_closed
     - Receiver enable + (RX_WINDOW + 4 (S + 2)) symbol periods
     - RX_TIMEOUT
   * - SEQ_RX_DELIMITER
     - delim_confirm, or delim_timeout
     - Entry + (RX_DELIM_LIMIT + 4 (S + 2)) symbol periods
     - DELIM_TIMEOUT
   * - SEQ_RX_HEADER
     - header_done
     - Entry + 64 (32L + 128P + 32,768) + 4 (S + 2) symbol periods
     - HEADER_ERROR
   * - SEQ_RX_PAYLOAD
     - dma_seq_rx_done
     - Entry + 16,384 (8 LENGTH + 22) + 4 (S + 2) symbol periods + 192 BUS_TIMEOUT,
       where LENGTH is bits 9:0 of rx_seq_result.header in the clock of header_done
     - PAYLOAD_ERROR
   * - SEQ_RX_FIRST_PATH
     - fp_done
     - Entry + 192 x 6,656
     - RX_TIMEOUT
   * - SEQ_DUMP
     - Both dump done inputs
     - Entry + 192 (64L + 1,024 + BUS_TIMEOUT)
     - DMA_TIMEOUT
   * - SEQ_ABORT
     - tx_seq_busy low, after at least 4 clocks
     - 32 clocks
     - None (ABORT was counted on entry)

The preamble bound keeps counting from the receiver enable after a return to
acquisition, so a receive never waits longer than the window plus the slack for
the preamble. Each bound has its own assertion in mnr_sequencer_chk, which
computes it independently from the configuration.

Ending an operation
~~~~~~~~~~~~~~~~~~~

An operation that ends for any reason other than an abort raises TX_DONE or
RX_DONE. A failed operation counts exactly one reason and also pulses
seq_dma_abort (and seq_tx_abort for a transmit). In one clock the reasons are
taken in this order:

#. ABORT command,
#. dma_seq_error (DMA_ERROR),
#. dma_seq_timeout or rf_seq_timeout (DMA_TIMEOUT),
#. dma_seq_rx_overrun during a receive (RX_OVERRUN),
#. the state's own event, then its bound.

The events of an operation that has already ended are ignored. A DMA done with
its failed flag does not end the operation, because the DMA's error or timeout
pulse follows and gives the reason. A request while a timed-out DMA transaction
is outstanding is still issued, and the DMA fails it with a timeout pulse.

AGC_RESTART is counted whenever agc_restart pulses in a receive, and it does not
end the receive.

Delimiter timeout
~~~~~~~~~~~~~~~~~

A delim_timeout, or the delimiter bound, while the window is open counts
DELIM_TIMEOUT, pulses seq_rx_reacquire, keeps seq_rx_enable high and returns
to SEQ_RX_PREAMBLE. The window is open when no window_closed has been seen
since the enable and the time base is before the window end, which is the
receiver enable + RX_WINDOW symbol periods. A delimiter timeout after the
window has closed ends the receive with DELIM_TIMEOUT alone. A delim_confirm in
the same clock as a delim_timeout wins.

Abort
~~~~~

ABORT while an operation runs moves to SEQ_ABORT in the next clock. That clock
pulses seq_tx_abort and seq_dma_abort, lowers seq_rx_enable, asks the RF port
for off and counts ABORT once. No arm is sent once the abort is accepted, even
in the clock between the command and the arming. The sequencer is idle within
33 clocks of the command, and ABORT_DONE is raised as it becomes idle. ABORT
while idle, or while already aborting, does nothing. An abort in the clock in
which an operation would have completed wins, and the operation raises no
TX_DONE or RX_DONE.

Refused commands
~~~~~~~~~~~~~~~~

The following start commands are refused with one CONFIG_ERROR count and leave
the sequencer as it was:

- TX_START or RX_START while BUSY is high,
- TX_START or RX_START with a non-zero STS_PULSES,
- TX_START together with RX_START, or a start together with ABORT.

COUNTER_CLEAR and KEY_COMMIT are never refused. A tx_seq_config_error from the
transmitter ends the transmit with CONFIG_ERROR.

Counter advance
~~~~~~~~~~~~~~~

When an operation whose frame carried a sequence ends or is aborted after its
frame started (arming or receiver enable), the sequencer pulses
seq_regs_counter_advance with an amount of 32. Frames with a sequence are
refused in this release, so the advance never fires yet.

Configuration timing
~~~~~~~~~~~~~~~~~~~~

The sequencer derives its spans from the configuration through two register
stages. A configuration write must therefore precede the command that uses it
by two clocks. The AXI4-Lite slave always leaves at least two clocks between
two writes, so you cannot violate this through the bus.

Verification
------------

Two unit tests cover these modules. Both run with the bound checkers
(mnr_regs_chk, mnr_rf_ctrl_chk, mnr_sequencer_chk, mnr_timebase_chk).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - host_regs
     - Reset values of every register, RW round trips with random strobes and random AW, W and AR timing and B and R backpressure, RO, WO and CMD behaviour, SLVERR on random unmapped addresses, the W1C clear against a same-clock set, counting, saturation and clear against a same-clock increment, key and nonce shadows, commit, advance and commit against a same-clock advance, the TIME_LO and TIME_HI snapshot across a carry into bit 32, results and STATUS, the command clock, reset during accesses and an access held through reset
   * - seq_sequencer
     - The arming clock and launch time of an immediate transmit, delayed transmits at 13, 14 and 15 clocks of arming difference, across the time base wrap and 2^39 + 192 units ahead, every state bound with a stand-in that never answers, a full receive with dump, the hard deadline with a silent receive path, the delimiter timeout inside and after the window, abort in every state, refused commands and a stalled RF port

Expected values come from the interface guide and the specification, written
into the testbenches as their own tables and formulas. The counter saturation
case loads two counters close to 2^32 - 1 from the testbench, with the
checker's step assertion paused for those two clocks.

Known limits
------------

Two events for the same counter in one clock count once (for example a refused
start and a tx_seq_config_error). The receive controller must present the
header fields on rx_seq_result in the clock of header_done, and it must pulse
fp_done only once PAYLOAD_OK is known. The sequencer does not check header
LENGTH against RX_BUF_LEN, so header_ok must already include that check.
