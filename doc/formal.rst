Formal proofs
=============

Three units are proved with SymbiYosys, each as its own top inside a wrapper
module in formal/. The wrapper instantiates the unit, lets the solver drive its
inputs and states the properties as immediate assertions, because the proof
flow accepts no other form. Yosys reads the sources with read_slang, and the
smtbmc engine with Bitwuzla runs k-induction (prove mode), so every result
below holds for all reachable states and not only up to a depth. A cover task
beside each proof shows that the checked behaviour can be reached at all.

Every design property in a wrapper is also written as a concurrent assertion
in the checker of that unit (rtl/checkers), which Verilator runs in every test
that instantiates the unit. mnr_sts_owner_chk is bound to mnr_top, so its
assertions run in the top-level tests, and mnr_dma_fifo_chk is bound to every
mnr_dma_fifo, so its assertions run in the DMA unit tests as well. The tables
below name both labels where they differ. With the assertions added for these
proofs, the unit tests dma_traffic, dma_reset, dma_abort and top_smoke and the
top-level tests sts_loopback (seeds 41 and 81) passed. The other tests were not
run against them.

Running the proofs
------------------

You run every proof from the repository root::

   make formal

Each task of each .sby file runs in turn, and its status and run time are
printed as it finishes. The target fails when a task fails, ends in an error,
is undecided or runs past FORMAL_TIMEOUT seconds (600 by default), and it
fails when sby, yosys, yosys-smtbmc or bitwuzla is missing. The work folders
are placed in build/formal.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Size
     - Mode and depth
     - Result
     - Run time
   * - mnr_sts_owner prove
     - mnr_sts_owner
     - As built (combinational)
     - k-induction, depth 2
     - Proved
     - 2 s
   * - mnr_dma_fifo prove_small
     - mnr_dma_fifo
     - WIDTH 4, DEPTH 4
     - k-induction, depth 8
     - Proved
     - 2 s
   * - mnr_dma_fifo prove_full
     - mnr_dma_fifo
     - WIDTH 64, DEPTH 16 (as instantiated)
     - k-induction, depth 8
     - Proved
     - 5 s
   * - mnr_rf_ctrl prove
     - mnr_rf_ctrl
     - As built (16-bit settle and wait counters)
     - k-induction, depth 12
     - Proved
     - 5 s
   * - Three cover tasks
     - All three
     - As the small proofs
     - Cover, depth 2 to 12
     - Every cover reached
     - 2 to 3 s each

The whole target took 21 s of wall time (9 s of CPU) on the shared 8-core
machine under a load of about 12, measured by ``make formal``.

Keystream owner
---------------

mnr_sts_owner grants the keystream generator of the single AES core to the
transmitter or the receiver. The proof assumes that tx_owner_busy and
seq_owner_rx_enable are never high together, which is the sequencer's rule
that a transmission and a reception never run at once. In simulation that
assumption is itself checked at the top level by owners_exclusive.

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
     - A ready from the owner reaches the generator in the same clock, so a
       request is granted within zero clocks
   * - transfer_once, transfer_not_both
     - A generator transfer happens exactly when one side takes the bit, so no
       bit is lost or taken twice

DMA FIFO
--------

The wrapper keeps its own count of accepted words from the inputs alone (a
push is accepted below DEPTH words, a pop above zero, and flush empties the
FIFO). It also follows one word chosen by the solver (the track_push input)
and counts the words ahead of it, so any word that reaches the head must be
the one pushed in that place. Nothing is assumed beyond the start in reset.

.. list-table::
   :header-rows: 1

   * - Property
     - Checker twin
     - Meaning
   * - count_matches
     - count_matches
     - count equals the number of accepted words, so a push when full and a
       pop when empty are never taken
   * - count_in_range
     - fifo_count
     - The count never exceeds DEPTH
   * - full_matches, empty_matches
     - full_matches, empty_matches
     - The flags follow the count
   * - tracked_at_head
     - head_matches
     - The followed word is at the head after exactly the words ahead of it
       have left, so words are neither lost, duplicated nor reordered

The checker twin keeps a queue of the accepted words and compares head_data
with its front whenever the FIFO is not empty, which covers every word and not
only a chosen one. The checker's fifo_overflow and fifo_underflow state that
the users of the FIFO never push when full or pop when empty. They are rules
of the enclosing DMA units and are not proved here.

RF control port
---------------

The wrapper drives the three configuration fields that mnr_rf_ctrl reads
(RF_GAIN, RF_SETTLE and BUS_TIMEOUT) from free inputs, which can change in any
clock. The wrapper and mnr_rf_ctrl_chk take their counters from one module,
mnr_rf_ctrl_watch, so the proof and the simulation checks count alike.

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
       BUS_TIMEOUT, which bounds the wait of the sequencer
   * - timeout_with_request
     - A timeout is reported only with a request pending in that clock or the
       one before
   * - timeout_tag
     - The timeout carries the tag of the newest sequencer request

These are the assertions of mnr_rf_ctrl_chk in the same order, where they
carry no labels.

Induction helpers
-----------------

Some assertions in the wrappers tie the unit's internal registers to the
wrapper's own counters (pointers_match_count, tracked_stored, tracked_queued,
settle_tied, tag_tied, idle_clear, wait_tied, not_overdue, overdue_timed_out,
overdue_reporting). They add nothing to the checked behaviour and only make
the induction step close. They read internal names, so they have no twin in
the checkers.

Faults the proofs find
----------------------

To show that the proofs are not vacuous, one-line faults were put into copies
of the units and the proofs were run on the copies by hand. These runs are not
part of ``make formal``.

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

What is not proved
------------------

- That the transmitter and the receiver never own the keystream together is
  assumed at mnr_sts_owner, not proved. It rests on the sequencer and is
  checked only in simulation.
- The rule that seq_sts_capture comes with every frame start, and the rest of
  mnr_sts_owner_chk that concerns the sequencer, is not proved.
- In mnr_rf_ctrl, the rule that the mode is never 3 depends on the
  sequencer's request and is not proved.
- No state bound of mnr_sequencer is proved. Its bounds are taken on 40-bit
  times across many states and are checked only in simulation by
  mnr_sequencer_chk.
- Wrapper and RTL are proved at the sizes in the table only. mnr_sts_owner
  and mnr_rf_ctrl have no size parameters.
