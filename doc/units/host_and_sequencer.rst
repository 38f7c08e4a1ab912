Host registers, time base, RF control and sequencer
===================================================

This part of Menorca-UWB holds the host's view of the block and runs single
transmit and receive operations and two-way ranging rounds. It is built from
these modules:

- mnr_timebase counts the 40-bit time base.
- mnr_regs is the AXI4-Lite slave and register file. It contains
  mnr_regs_axil (the bus handshakes and the byte-strobe merge), mnr_regs_map
  (the read value of every address, placed once for the write merge and once
  for the read), mnr_regs_cfg (the configuration registers and their reset
  values), mnr_irq (interrupt status and enable), mnr_counters (the 14 event
  counters) and mnr_key (key and nonce shadows, commit and the stored counter),
  and it holds the round records.
- mnr_rf_ctrl drives the RF control port and times the settle period.
- mnr_sequencer runs the operations and rounds, checks every exit bound and
  reports events and interrupts. mnr_seq_spans derives its state spans and the
  reply offset from the configuration, mnr_seq_timing keeps the deadline, the
  receive window and the launch time, mnr_seq_requests holds the request,
  event and interrupt flops, mnr_seq_record collects the results of the
  current message and mnr_seq_round keeps the round state and records.

The register map, the reset values and the table of requests that meet are
defined in the Menorca-UWB interface guide. The launch and late-transmit rules,
the keystream counter, the round rules and the state bounds are defined in the
Menorca-UWB specification (sections Launch, Sequence keystream and Sequencer).
This guide gives the clock-level rules that those documents leave to the
design.

Time base
---------

mnr_timebase holds a 40-bit counter that is zero in reset and in the first clock
after the release, and adds 192 on every clock after that. Its output (timebase_all_now)
feeds the register file, the sequencer and every unit that compares times.

A host load arrives as regs_timebase_load with regs_timebase_value, and the
counter takes the value at the next edge instead of adding 192. The register
file raises regs_timebase_load for one clock in the command clock of a TIME_HI
write, with {TIME_HI bits 7:0, held TIME_LO} as the value, and only when
seq_regs_busy was low in the clock of the write handshake. The held TIME_LO
is a separate register that reads never show, and TIME_LO reads still return
the counter.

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
   * - regs_timebase_load, regs_timebase_value
     - 1, 40
     - Time base load pulse in the command clock of a TIME_HI write while idle, and its value
   * - mnr_host_irq
     - 1
     - High while IRQ_STATUS AND IRQ_ENABLE is non-zero, in the clock after the change

The stored counter adds seq_regs_counter_amount in the clock after a
seq_regs_counter_advance pulse. A commit in the same clock loads COUNTER_BASE
and drops the advance. A commit between a frame's capture (seq_sts_capture)
and its advance also drops that advance, because the next frame must start
from COUNTER_BASE.

Results
~~~~~~~

The receive results take the timestamp group of rx_regs_result in a clock
where ts_valid is high and the header group where valid is high, and they are
cleared when a receive starts (seq_regs_rx_start, also for each received
message of a round and for each return to acquisition after a header
error). TX_TS takes tx_regs_status.timestamp in a clock where
tx_regs_status.started is high. The ERROR bit of IRQ_STATUS is set by any bit
of seq_regs_events or seq_regs_extra_events, RX_TIMESTAMP by ts_valid, and
every bit also by seq_regs_irq_set.

ROUND_STATUS shows seq_regs_round_status as it is. A seq_regs_round_start
pulse clears the four records, and a seq_regs_record_write pulse stores
seq_regs_record into the record that seq_regs_record_message selects. Both act
at the next clock edge.

mnr_counters adds seq_regs_events and seq_regs_extra_events, so a counter that
both inputs hit in one clock steps by two. It saturates at 0xFFFFFFFF, also
when two events meet one below it.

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
   * - rf_seq_timeout, rf_seq_timeout_tag
     - One-clock pulse in the clock after a request has waited max(BUS_TIMEOUT, 1) clocks without ready, once per request, with the tag of the newest sequencer request
   * - rf_all_pending
     - A request is on the port or waiting for it

Modes are 0 (off), 1 (receive) and 2 (transmit). The sequencer asks for
transmit at arming, for receive at receiver enable, and for off when an
operation or round message ends, is aborted or enters the dump. It never waits
for the RF port.

Every sequencer request carries seq_rf_tag, which the sequencer toggles when it
accepts an operation or a round. A sequencer request that arrives while the
port is stalled restarts the wait and clears the once-per-request flag, so the
new request gets its own full BUS_TIMEOUT. BUS_TIMEOUT is read in every clock
of the wait. A write that lowers it to or below the wait already spent raises
the pulse in the clock after the new value takes effect. A timeout whose tag
matches the running operation ends it with a DMA_TIMEOUT count. Any other
timeout, and a timeout while idle or aborting, is counted on its own on
seq_regs_extra_events, so a stalled RF port can neither hang the block nor end
an operation on behalf of the one before it.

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

The first-path wait ends once both result groups of rx_seq_result have been
seen (ts_valid and valid, in either order and in any clock since the receive
started). The event fp_done is not used. The flags are counted as the receive
ends: PAYLOAD_ERROR when PAYLOAD_OK is clear, TAMPER and UNVERIFIED when set.
They do not end a single receive.

Rounds
~~~~~~

ROUND_START is accepted in the command clock like the start of message 0,
which is a transmit (initiator) or a receive (responder) and follows the rules
above. The clock after acceptance pulses seq_regs_round_start and sets
ROUND_STATUS.ACTIVE.

When a message ends without a failure and is not the last one, the sequencer
enters SEQ_ROUND_NEXT instead of SEQ_IDLE and stays there for three clocks.
The first two compute TS + ROUND_REPLY_DELAY and TS + ROUND_RX_DELAY, and then
the launch rounded up to a sample, from the timestamp TS of the message that
ended. The third clock (called the dispatch clock) starts the next message:

- A transmit enters SEQ_TX_WAIT. The late rule is evaluated on the dispatch
  clock, and seq_tx_arm follows two clocks later as for TX_START.
- A receive enters SEQ_RX_WAIT with TS + ROUND_RX_DELAY as its start time, and
  uses ROUND_RX_WINDOW for its window and preamble bound.

The clock after a message ends, seq_regs_record_write pulses with the record of
that message (not for a failure in SEQ_ROUND_NEXT, where no message runs).
seq_dma_buf_offset holds m ROUND_BUF_STRIDE from the start of message m, and
zero for single operations. The record takes a transmit timestamp from the
started pulse, and the receive fields from the two result groups, as
mnr_seq_record sees them during the receive states. LOCK_LOST is taken from
the header group together with HEADER_OK and PAYLOAD_OK. The group is merged
combinationally into the record of its own clock, so a header group that
arrives in the clock in which the message ends is kept. This matters for a
loss of lock before the header result, where the header end, the header group
and the HEADER_ERROR end of the message fall in one clock.

A round ends with ROUND_DONE one clock after its last message ends or after
its first failure, with ROUND_STATUS updated at the same edge. Under
OP_CTRL.TAMPER_POLICY a TAMPER or UNVERIFIED flag at the end of a received
message is the round's reason. It is counted once, and the record is written
with VALID set. ABORT in any round state, SEQ_ROUND_NEXT included, follows the
abort rules below and leaves ROUND_STATUS with FAILED and cause 12.

State bounds
~~~~~~~~~~~~

The exit bound of every state, SEQ_ROUND_NEXT included, is given in the
specification's Sequencer section. Each bound has its own assertion in
mnr_sequencer_chk, which computes it independently from the configuration. The
checker also recomputes the reply launch and the round window start from the
timestamps it sees on the transmitter and receive ports, and it compares the
LOCK_LOST bit of every record written with the header groups that the
message saw in its receive states.

Ending an operation
~~~~~~~~~~~~~~~~~~~

A single operation that ends for any reason other than an abort raises TX_DONE
or RX_DONE. A failed operation counts exactly one reason and also pulses
seq_dma_abort (and seq_tx_abort for a transmit). In one clock the reasons are
taken in this order:

#. ABORT command,
#. dma_seq_error (DMA_ERROR),
#. dma_seq_timeout, or rf_seq_timeout with the operation's own tag (DMA_TIMEOUT),
#. dma_seq_rx_overrun during a receive (RX_OVERRUN),
#. the state's own event, then its bound.

The events of an operation that has already ended are ignored. A DMA done with
its failed flag does not end the operation, because the DMA's error or timeout
pulse follows and gives the reason. A request while a timed-out DMA transaction
is outstanding is still issued, and the DMA fails it with a timeout pulse.

AGC_RESTART is counted whenever agc_restart pulses in a receive, and it does not
end the receive. Refused commands and RF timeouts that belong to no running
operation go out on seq_regs_extra_events, so they count even in the clock of
an operation's own reason for the same counter.

Return to acquisition
~~~~~~~~~~~~~~~~~~~~~

A delim_timeout, or the delimiter bound, while the window is open counts
DELIM_TIMEOUT, pulses seq_rx_reacquire, keeps seq_rx_enable high and returns
to SEQ_RX_PREAMBLE. A header error in SEQ_RX_HEADER (header_done with
header_ok low, or the header bound) while the window is open does the same
with a HEADER_ERROR count. It also clears the message record in its own
clock, and in the next clock pulses seq_regs_rx_start, which clears RX_STATUS
and the result registers, and seq_sts_capture, which restarts the keystream
from C0. The window is open when no window_closed has been seen
since the enable and the time base is before the window end, which is the
receiver enable + RX_WINDOW symbol periods (ROUND_RX_WINDOW for a round
receive after message 0). A delimiter timeout after the
window has closed ends the receive with DELIM_TIMEOUT alone, and a header
error after it ends the receive with HEADER_ERROR. A delim_confirm in the same
clock as a delim_timeout wins.

Abort
~~~~~

ABORT while an operation or round runs moves to SEQ_ABORT in the next clock.
That clock pulses seq_tx_abort and seq_dma_abort, lowers seq_rx_enable, asks the RF port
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

- TX_START, RX_START or ROUND_START while BUSY is high,
- any start with a STS_PULSES that is not a multiple of 128 or is above 4,096,
- RX_START or ROUND_START with P_REF of 0 or above 8 CODE_LEN - 62, or with
  RX_DELIM_LIMIT above 4,112,
- two start bits together, or a start together with ABORT, whose ABORT still
  acts as under Abort.

COUNTER_CLEAR and KEY_COMMIT are never refused. A tx_seq_config_error from the
transmitter ends the transmit with CONFIG_ERROR.

Counter advance
~~~~~~~~~~~~~~~

seq_regs_counter_advance pulses one clock after an operation with a sequence
(STS_PULSES not zero) ends or is aborted, with seq_regs_counter_amount on the
same clock. Every accepted single operation advances by 32, whatever its
outcome, so a transmit that is late, refused at arming or aborted before its
launch steps the counter exactly as the peer's receive timeout does. In a round
every message end advances by 32, and the end of the round advances by 32
times the messages that remain including the current one, whether or not their
frames started. seq_sts_capture pulses with seq_tx_arm.arm, in the first
clock of seq_rx_enable and in the first clock of a return after a header
error, for the keystream and mnr_key. The capture of a return leaves one
advance owed, so the operation still advances the stored counter once.

A KEY_COMMIT whose write edge ends the capture clock or a later clock, so
whose command clock follows the capture, cancels the advance of the frame that
captured the old counter (mnr_key). The sequencer itself never drops an
advance. A transmit that is not armed ends in the clock in which it would have
been armed, so its advance reaches mnr_key in the clock its capture would have
taken, and a commit in that clock wins as it does over any advance. A commit
before that clock leaves the advance standing, exactly as for an armed
transmit. A delayed receive aborted before its enable keeps its advance
whatever commits come during the wait.

Configuration timing
~~~~~~~~~~~~~~~~~~~~

The sequencer derives its spans from the configuration through two register
stages. A configuration write must therefore precede the command that uses it
by two clocks. The AXI4-Lite slave always leaves at least two clocks between
two writes, so you cannot violate this through the bus.

Verification
------------

Four unit tests cover these modules. All run with the bound checkers
(mnr_regs_chk, mnr_rf_ctrl_chk, mnr_sequencer_chk, mnr_timebase_chk).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - host_regs
     - Reset values of every register, RW round trips with random strobes and random AW, W and AR timing and B and R backpressure, RO, WO and CMD behaviour, SLVERR on random unmapped addresses, the W1C clear against a same-clock set, counting, two events for one counter in one clock, saturation and clear against a same-clock increment, key and nonce shadows, commit, advance and commit against a same-clock advance, the TIME_LO and TIME_HI snapshot across a carry into bit 32, results and STATUS, ROUND_STATUS, the record words and their clear, the command clock, reset during accesses and an access held through reset
   * - seq_sequencer
     - The arming clock and launch time of an immediate transmit, delayed transmits at 13, 14 and 15 clocks of arming difference, across the time base wrap and 2^39 + 192 units ahead, every state bound with a stand-in that never answers, a full receive with dump, the hard deadline with a silent receive path, the delimiter timeout and the header error inside and after the window (the return with its result clear and keystream capture), abort in every state, refused commands, a stalled RF port, and the timeout of the previous operation's RF request while the next receive waits
   * - seq_round
     - Complete rounds in all four roles with the reply time (ROUND_REPLY_DELAY to ROUND_REPLY_DELAY + 63 between the corrected timestamps), the window start, records, buffer offsets and the counter advance, a lost or silent receive in each position, delimiter, header and first-path failures, tamper and unverified with and without the policy, LATE_TX on the reply, a reply that never starts, abort in every state of a round (SEQ_ROUND_NEXT included, idle within 64 clocks), refused round starts, and a loss of lock before the header result (alone and with a DMA error in the same clock) and in the payload, a header error and a loss of lock inside the window that return to acquisition and let the next frame complete the round, with LOCK_LOST in the record and the port's LOCK_LOST held high into the next message
   * - rf_ctrl
     - mnr_rf_ctrl alone with a stalled RF port: a request that times out at BUS_TIMEOUT of 20, 1 and 0 (taken as 1) in the clock after its wait reaches the limit, with its tag, and a BUS_TIMEOUT lowered from 4,096 to 1,000 after 2,000 clocks of stall, which times the request out in the clock after the write and gives no second pulse when it is raised and lowered again

Expected values come from the interface guide and the specification, written
into the testbenches as their own tables and formulas. The counter saturation
case loads two counters close to 2^32 - 1 from the testbench, with the
checker's step assertion paused for those two clocks.

Known limits
------------

The receive controller must present the header fields on rx_seq_result in the
clock of header_done, and PAYLOAD_OK in the clock of valid. The sequencer does
not check header LENGTH against RX_BUF_LEN, so header_ok must already include
that check. The stand-ins of seq_round play the peer and the receive path, so
the round is not run over the air in these tests.
