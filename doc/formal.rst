Formal proofs
=============

Each proved unit is placed as its own top inside a wrapper module in formal/.
The wrapper instantiates the unit, lets the solver drive its inputs and states
the properties as immediate assertions, because the proof flow accepts no
other form. Yosys reads the sources with read_slang, and the smtbmc engine with
Bitwuzla runs either k-induction (prove mode) or bounded model checking (bmc
mode). A result of k-induction holds for every reachable state. A bounded
result holds only for the stated number of clocks after reset. A cover task
beside every proof but the span proof shows that the checked behaviour can be reached at all,
under the same assumptions, so the proof is not passed by assumptions that
exclude every trace.

Every design property of a wrapper, apart from the span formulas, is also
written as a concurrent assertion in a checker (rtl/checkers), which Verilator
runs in every test that contains the unit. The sections below name the checker
twin of each property where its label differs. With the assertions added for
these proofs, the unit tests host_regs, seq_sequencer, seq_round,
sts_keystream, dma_traffic, dma_abort, dma_timeout, dma_error and dma_reset
passed, and so did the top-level tests reg_access (seed 2) and sts_loopback
(seeds 41 and 44, the second with two rounds). The top-level build for those
runs was made before the DMA checker twins and the register twins read_ready
and response_alone were added, which therefore ran in the unit tests only.
The other tests were not run against the new assertions.

Running the proofs
------------------

You run every proof from the repository root::

   make formal

The tasks of every .sby file run four at a time (FORMAL_JOBS), longest first
as recorded in formal/run_times.txt, and each one's status and run time are
printed as it finishes. The target fails when a task fails, ends in an error,
is undecided or runs past FORMAL_TIMEOUT seconds (900 by default), and it
fails when sby, yosys, yosys-smtbmc or bitwuzla is missing. Each task has a
work folder of its own in build/formal. The tasks of one .sby file must not
share a folder prefix, because sby then gives them one status database, and a
task that starts while another of the same file is running can end in an
error at once (mnr_regs prove did so in one CI run).

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Size
     - Mode and depth
     - Run time
   * - mnr_sequencer bmc
     - mnr_sequencer
     - As built, spans cut (see below)
     - Bounded, 10 clocks from reset
     - 64 s
   * - mnr_seq_spans prove
     - mnr_seq_spans
     - As built
     - k-induction, depth 3
     - 308 s
   * - mnr_sts_ownership prove
     - mnr_sequencer, mnr_tx_launch, mnr_sts_keystream with mnr_aes128,
       mnr_sts_owner
     - As built
     - k-induction, depth 4
     - 3 s
   * - mnr_dma bmc
     - mnr_dma
     - AXI_ADDR_WIDTH 16, TX_FIFO_DEPTH 4, TX_BURST_MAX 2, DUMP_FIFO_DEPTH
       16, RX_FIFO_DEPTH 16, TAG_DEPTH 2, DUMP_COUNT_WIDTH 5
     - Bounded, 12 clocks from reset
     - 111 s
   * - mnr_regs prove
     - mnr_regs
     - As built
     - k-induction, depth 4
     - 8 s
   * - mnr_counters prove_small
     - mnr_counters
     - WIDTH 3
     - k-induction, depth 2
     - 3 s
   * - mnr_counters prove_full
     - mnr_counters
     - WIDTH 32 (as instantiated)
     - k-induction, depth 2
     - 10 s
   * - mnr_sts_owner prove
     - mnr_sts_owner
     - As built (combinational)
     - k-induction, depth 2
     - 1 s
   * - mnr_dma_fifo prove_small
     - mnr_dma_fifo
     - WIDTH 4, DEPTH 4
     - k-induction, depth 8
     - 2 s
   * - mnr_dma_fifo prove_full
     - mnr_dma_fifo
     - WIDTH 64, DEPTH 16 (as instantiated)
     - k-induction, depth 8
     - 1 s
   * - mnr_rf_ctrl prove
     - mnr_rf_ctrl
     - As built (16-bit settle and wait counters)
     - k-induction, depth 12
     - 1 s
   * - Cover tasks
     - mnr_sequencer, mnr_sts_ownership, mnr_dma, mnr_regs, mnr_counters,
       mnr_sts_owner, mnr_dma_fifo, mnr_rf_ctrl
     - As the proofs
     - Cover, depth 2 to 27
     - 207 s for mnr_sts_ownership, 21 s for mnr_sequencer, 14 s for mnr_dma, 5 s or less for the others

All 19 tasks passed. With the tasks run one after another, the whole target
took 12 minutes 45 seconds of wall time (9 minutes 29 seconds of CPU) on the
shared 8-core machine while other simulations and proofs ran beside it. Four
at a time, it took 4 minutes 23 seconds of wall time and 8 minutes of CPU, of
which the span proof took 263 s and the ownership cover 226 s. The span proof
is slow because the solver expands its multiplications, and the ownership
cover must run the AES core through a block. The limit of a task is 900
seconds, because under a heavier load the span proof came near the earlier
600.

Sequencer state bounds
----------------------

mnr_sequencer_formal checks that every state leaves by the bound of the State
exit bounds table in the specification, whatever the transmitter, the receive
chain, the DMA, the RF port and the host commands do. All of these inputs are
free in every clock. The time base is the only input that is constrained. It
advances by 192 units each clock, and the host can load it only while the
sequencer is idle and no command arrives, because a load takes a register
write of its own. The configuration is free but held for the whole proof, and
no command arrives in the first three clocks after reset, while the spans are
formed.

The bounds are taken on 40-bit times. To keep the solver away from the
multiplications, the outputs of mnr_seq_spans are cut from the sequencer proof and replaced by free
values that are held constant and obey the relations that the second proof
establishes (each preamble span is its window span plus the slack span, each
window span is at least one clock, and every span is below 2^38 units).
mnr_seq_spans_formal then proves that, once the configuration has held for two
clocks, every span equals the bound of the specification written out from the
configuration fields (for example 512 L (W + 4 (S + 2)) units for the
preamble). Together the two proofs give the bounds of the table. The span
proof has no checker twin of its own, because mnr_sequencer_chk computes every
bound from the configuration with the same formulas.

.. list-table::
   :header-rows: 1

   * - Property
     - Checker twin
     - Meaning
   * - tx_wait_armed
     - tx_wait_armed
     - SEQ_TX_WAIT without an arm lasts at most two clocks (the late rule)
   * - tx_wait_bound
     - SEQ_TX_WAIT past its bound
     - An armed SEQ_TX_WAIT ends before the launch time plus 64 clocks
   * - tx_run_bound, rx_wait_bound, rx_preamble_bound, rx_delimiter_bound,
       rx_header_bound, rx_payload_bound, rx_first_path_bound, dump_bound
     - The state bound assertions of mnr_sequencer_chk
     - Every timed state ends by the first clock whose time base reaches its
       base plus its span, from the third clock in the state on
   * - round_next_bound
     - round_next_bound
     - SEQ_ROUND_NEXT lasts at most three clocks
   * - abort_bound, abort_minimum
     - abort state too long, abort_minimum
     - SEQ_ABORT lasts at least four and at most 32 clocks

The sequencer proof is bounded. It holds for the first 10 clocks after reset,
which leaves seven clocks for an operation after the first command. Because the
spans and the time base are free, the solver can choose spans of a few clocks
and a time base next to the wrap, so every exit by a deadline is exercised
within that depth, but a state that lasts longer than the depth is not
covered. A k-induction run of the same wrapper with the helpers below did not
finish within 10 minutes at depth 2 or 15 minutes at depth 4, and the abc pdr
engine gave no result in 12 minutes, so neither is part of ``make formal``. The checker twins run in every simulation that contains the
sequencer.

A bound of a timed state is counted from the clock of the event that caused
the state, except the preamble bound, which is counted from the receiver
enable and keeps counting after a return from SEQ_RX_DELIMITER or
SEQ_RX_HEADER. A round
receive after message 0 waits for the time that the round computed from the
previous timestamp. For that case the proof states only that the wait ends
when the time base reaches the stored start time, which is never more than
2^39 units ahead.

The sub-units that the sequencer waits on (the launch of the transmitter, the
receive chain, the DMA clients and mnr_rf_ctrl) are not part of this proof.
Because their inputs to the sequencer are free, a hang of any of them still
ends in the bound above. The RF port's own timeout is proved by
mnr_rf_ctrl_formal.

Keystream ownership
-------------------

mnr_sts_ownership_formal joins the sequencer, the launch control of the
transmitter (mnr_tx_launch, which drives tx_seq_busy), the keystream generator
with its AES core and the owner multiplexer. The receive chain, the shaper,
the builder, the DMA and the RF port are free inputs. Two rules of those free
units are assumed, and both are checked in simulation by mnr_sts_owner_chk:

- The receiver takes no bit in the first clock of its enable
  (rx_ready_after_enable). The generator restarts in that clock and may still
  offer a bit of the previous frame.
- The transmitter reports done only while its launch drains
  (done_while_draining), as the shaper does.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - owners_exclusive
     - The transmitter and the receiver never own the keystream together
   * - capture_idle
     - The generator is never restarted while the transmitter owns it
   * - tx_frame_owned, rx_frame_owned
     - Every bit a side takes was produced after the capture of a frame of
       that side
   * - pulses_tied
     - The pulse number offered equals the number of bits taken since the
       capture, so no bit is lost, repeated or carried from another frame

The checker twins in mnr_sts_owner_chk carry the same labels. The proof
replaces the assumption of mnr_sts_owner_formal, which is kept as a proof of
the multiplexer alone.

DMA transfers
-------------

mnr_dma_formal drives the whole DMA master with a free AXI4 slave that obeys
the protocol (a write response only after the last beat of a burst of that
ID, and read data only for an open read of the transmit ID). The sequencer
starts an operation only while the same client is idle, and a new transmit
fetch waits until no read address is held on the bus. Stalls, errors, bus
timeouts and aborts are free.

The dump client is followed with a chosen word. The wrapper queues the write
bursts in the order their addresses appear, because the data beats follow
that order, and marks each burst with the dump in which it appeared. It counts
the dump words that the DMA accepts and the dump beats that carry data (any
strobe set). The solver picks one position (pick), and the wrapper keeps the
word accepted in that position.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - beat_after_address
     - No data beat leaves before its burst address has appeared
   * - dump_beat_taken
     - A dump beat with data never runs ahead of the accepted words, so no
       word is duplicated or made up
   * - dump_beat_in_place
     - The beat in the picked position carries the word accepted in that
       position, so no word is lost or reordered before it
   * - dump_all_written
     - A dump that ends without failure has sent as many beats as it
       accepted words
   * - fetch_in_order
     - Every read burst of the transmit fetch starts at the word after the
       previous burst, from the buffer address plus the offset
   * - fetch_in_length
     - No read burst runs past the words of the requested length

The proof is bounded. It holds for the first 12 clocks after reset, in which
the first dump beats can leave (the cover task reaches the checked beat in
clock 7). The run time grows steeply with depth (15 clocks took about three
and a half minutes), so it is not run deeper in ``make formal``. The receive payload client,
the bytes that the transmit fetch hands to the transmitter and the order of
write responses are not checked here. mnr_dma_chk and the DMA unit tests
cover them in simulation.

Register port
-------------

mnr_regs_formal drives the AXI4-Lite port and every other input of the
register file freely, with back-to-back and stalled traffic on all five
channels. The wrapper counts address and data halves of writes, completed
writes and accepted reads at the port.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - write_answered, read_answered
     - BVALID is high exactly while a completed write is unanswered, and
       RVALID exactly while an accepted read is unanswered, so every request
       gets one response
   * - writes_single, reads_single, address_single, data_single
     - At most one write and one read are open, so responses come in request
       order
   * - address_ready, data_ready, read_ready, halves_paired, response_alone,
       write_blocked, read_blocked
     - A held half write blocks its own channel, and an open response blocks
       new requests
   * - write_response_held, read_response_held
     - A response and its data stay until taken

The checker twins are in mnr_regs_chk with the same labels. The held
responses and the blocked channels are its existing hold and one-at-a-time
assertions, and the single-request rules are combined in writes_single. The proof does not check
which register a response reads or writes.

Event counters
--------------

mnr_counters_formal checks every one of the 14 counters, at a width of 3 bits
so that saturation is reached in a few clocks, and again at 32 bits.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - counter_cleared
     - A clear wins over events
   * - counter_stepped
     - The counter adds both event inputs and saturates
   * - counter_held_full
     - A full counter stays full until cleared
   * - counter_counts_two
     - Two events in one clock add two

The twins are in mnr_regs_chk (counter stepped wrongly, counter not cleared,
counter_held_full and counter_counts_two).

Keystream owner multiplexer
---------------------------

mnr_sts_owner_formal proves the multiplexer alone, under the assumption that
tx_owner_busy and seq_owner_rx_enable are never high together. The keystream
ownership proof above shows that assumption for the design.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - offer_exclusive
     - The bit is never offered to both sides in one clock
   * - tx_offer_owned, rx_offer_owned
     - A side sees valid only while it owns the port
   * - tx_offer_passed, rx_offer_passed
     - Every bit on offer reaches the owner
   * - tx_bit_passed, rx_bit_passed
     - The bit (and for the receiver the pulse number) is the generator's
   * - tx_ready_granted, rx_ready_granted
     - A ready from the owner reaches the generator in the same clock
   * - transfer_once, transfer_not_both
     - A generator transfer happens exactly when one side takes the bit

DMA FIFO
--------

The wrapper keeps its own count of accepted words from the inputs alone (a
push is accepted below DEPTH words, a pop above zero, and flush empties the
FIFO). It also follows one word chosen by the solver (the track_push input)
and counts the words ahead of it. Nothing is assumed beyond the start in
reset.

.. list-table::
   :header-rows: 1

   * - Property
     - Checker twin
     - Meaning
   * - count_matches
     - count_matches
     - count equals the number of accepted words
   * - count_in_range
     - fifo_count
     - The count never exceeds DEPTH
   * - full_matches, empty_matches
     - full_matches, empty_matches
     - The flags follow the count
   * - tracked_at_head
     - head_matches
     - The followed word is at the head after exactly the words ahead of it
       have left

The checker's fifo_overflow and fifo_underflow state that the users of the
FIFO never push when full or pop when empty. They are rules of the enclosing
DMA units and are not proved here.

RF control port
---------------

The wrapper drives RF_GAIN, RF_SETTLE and BUS_TIMEOUT from free inputs, which
can change in any clock. The wrapper and mnr_rf_ctrl_chk take their counters
from one module, mnr_rf_ctrl_watch.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - request_held
     - A request without ready stays valid with the same mode and gain
   * - settle_level
     - rf_all_settle is high for RF_SETTLE clocks after every accept
   * - stall_reported
     - A stalled request is reported in the clock after its wait reaches
       BUS_TIMEOUT
   * - timeout_with_request
     - A timeout is reported only with a request pending in that clock or the
       one before
   * - timeout_tag
     - The timeout carries the tag of the newest sequencer request

Induction helpers
-----------------

Some assertions in the wrappers tie internal registers of the unit to the
wrapper's own bookkeeping (the deadline, window end, round window, step and
abort counters of the sequencer, the held write halves of mnr_regs, the launch
state and pulse count in the ownership proof, the FIFO pointers and the RF
counters). They add nothing to the checked behaviour and only make the
induction step close. They read internal names, so a change of those names
needs the same change in the wrapper.

Design fault found
------------------

The sequencer proof found that an immediate receive accepted after a round
whose last message was a receive opened its window with ROUND_RX_WINDOW
instead of RX_WINDOW. The round window flag was updated in the same clock as
the command, so the command clock still read the flag of the old round.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Expected
     - Seen
   * - A round whose last message is a receive, then RX_START with
       CONTROL.RX_DELAYED low
     - Window and preamble bound from RX_WINDOW
     - Window and preamble bound from ROUND_RX_WINDOW

A cover run reached the case 12 clocks after reset (a round that fails in its
receive, then RX_START). The bound was still finite, so the block did not
hang. The round unit now passes the new flag on in the clock of the start, and
the sequencer proof no longer leaves the command out: its bounded run of 10
clocks passes with it.

Faults the proofs find
----------------------

To show that the proofs are not vacuous, one-line faults were put into copies
of the units and the proofs were run on the copies by hand. These runs are not
part of ``make formal``. The DMA proof was not run against a planted fault.
A fault that ends a proof in an induction failure (UNKNOWN) also fails
``make formal``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Fault
     - Failing assertions
   * - mnr_dma_fifo
     - push_enable = push (no full guard)
     - count_matches, full_matches
   * - mnr_dma_fifo
     - head_data read one place past the read pointer
     - tracked_at_head in the proof, head_matches in the dma_traffic unit test
   * - mnr_rf_ctrl
     - Expiry one clock late (wait_q >= BUS_TIMEOUT)
     - not_overdue, overdue_timed_out, overdue_reporting
   * - mnr_rf_ctrl
     - Timeout tag taken from seq_rf_tag instead of the stored tag
     - timeout_tag
   * - mnr_sts_owner
     - sts_tx_valid not gated by the owner
     - offer_exclusive, tx_offer_owned, transfer_once, transfer_not_both
   * - mnr_sequencer
     - SEQ_RX_DELIMITER ignores its deadline
     - rx_delimiter_bound, at clock 9 of the bounded run
   * - mnr_sequencer
     - seq_tx_abort not sent when a transmit fails
     - busy_in_transmit (induction step of the ownership proof)
   * - mnr_regs
     - AWREADY not blocked by an open write response
     - address_ready, write_blocked
   * - mnr_counters
     - Sum wraps instead of saturating
     - counter_stepped (induction step)
   * - mnr_counters
     - Two events in one clock add one
     - counter_counts_two, counter_stepped (induction step)

What is not proved
------------------

- The sequencer bounds are proved for 10 clocks after reset only. The spans
  behind them are proved by induction.
- The DMA proof is bounded at 12 clocks and follows the dump client and the
  read addresses only. The receive payload client and the transmit bytes are
  checked in simulation only.
- The sequencer and ownership proofs hold the configuration constant. A
  configuration write during an operation leaves its result undefined (the
  interface description says so), and the bounds are not proved for it.
- In mnr_rf_ctrl, the rule that the mode is never 3 depends on the
  sequencer's request and is not proved.
- The register proof does not check register contents, and the counter proof
  does not check the event sources.
- Wrapper and RTL are proved at the sizes in the table only.
