DMA master
==========

The DMA master moves payloads and channel-estimate dumps between the block
and host memory over a 64-bit AXI4 master port. It serves three clients. The
transmit payload fetch reads bytes for the transmitter, the estimate dump
writes 64-bit words from the receive side, and the receive payload write stores
the decoded bytes of a frame. Each client runs one operation at a time, and the
three can run at once. The read channels belong to the transmit fetch alone,
so it is never delayed by writes. The two write clients share the write
channels.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - mnr_dma
     - Unit top, fixed AXI attributes, timeout-pending state, event merge
   * - mnr_dma_read
     - Transmit fetch with its read bursts, payload FIFO and byte stream
   * - mnr_dma_write
     - Write address arbitration, data-beat order, response routing
   * - mnr_dma_write_client
     - One write operation with its word FIFO, burst planning and outstanding tags
   * - mnr_dma_pack
     - Packs receive bytes into words and detects overrun
   * - mnr_dma_tags
     - Outstanding transactions of one client, in issue order
   * - mnr_dma_watchdog
     - Bus wait counter of one client
   * - mnr_dma_fifo
     - Flop FIFO

Each transaction carries its client in the AXI ID (0 for the transmit fetch,
1 for the dump, 2 for the receive payload). Responses of one ID come back in
issue order, so every client keeps a small queue of tags for its outstanding
transactions (four by default). A tag records whether the transaction still
belongs to the open operation and whether it was outstanding when that
operation timed out.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - AXI_ADDR_WIDTH
     - 40
     - Address width of the master port
   * - TX_FIFO_DEPTH
     - 16
     - Transmit payload FIFO, in 64-bit words
   * - TX_BURST_MAX
     - 4
     - Longest transmit read burst, in beats
   * - DUMP_FIFO_DEPTH
     - 32
     - Dump FIFO, in words (at least 16)
   * - RX_FIFO_DEPTH
     - 16
     - Receive payload FIFO, in words (at least 16)
   * - TAG_DEPTH
     - 4
     - Outstanding transactions per client
   * - DUMP_COUNT_WIDTH
     - 16
     - Width of the dump word count

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - clk, rst_n
     - in
     - Clock and active-low asynchronous reset
   * - cfg
     - in
     - mnr_cfg_t, of which tx_buf_addr, dump_addr, rx_buf_addr and
       bus_timeout are read
   * - seq_dma_tx_start, seq_dma_tx_length
     - in
     - Start a transmit fetch of 0 to 1,023 bytes from cfg.tx_buf_addr plus
       the buffer offset
   * - seq_dma_dump_start, seq_dma_dump_words
     - in
     - Start a dump of 0 to 65,535 words to cfg.dump_addr
   * - seq_dma_rx_start, seq_dma_rx_length
     - in
     - Start a receive payload write of 0 to 1,023 bytes to cfg.rx_buf_addr
       plus the buffer offset
   * - seq_dma_buf_offset
     - in
     - Byte offset of the current round message's payload buffers, bits 2:0
       ignored, read in the clock of a start
   * - seq_dma_abort
     - in
     - Return every client to idle
   * - dma_seq_tx_done, dma_seq_tx_failed
     - out
     - End of a transmit fetch, and whether it failed (same clock)
   * - dma_seq_dump_done, dma_seq_dump_failed
     - out
     - End of a dump, and whether it failed
   * - dma_seq_rx_done, dma_seq_rx_failed
     - out
     - End of a receive payload write, and whether it failed
   * - dma_seq_error
     - out
     - One pulse per operation ended by an error response
   * - dma_seq_timeout
     - out
     - One pulse per operation ended by a bus timeout or refused while a
       timeout is pending
   * - dma_seq_rx_overrun
     - out
     - One pulse per receive operation that dropped bytes
   * - dma_seq_timeout_pending
     - out
     - Level, high while a timed-out transaction is outstanding
   * - dma_tx_byte_valid, dma_tx_byte, tx_dma_byte_ready
     - out, out, in
     - Payload bytes to the transmitter
   * - rx_dma_dump_valid, rx_dma_dump_word, dma_rx_dump_ready
     - in, in, out
     - Dump words from the receive side
   * - rx_dma_byte_valid, rx_dma_byte
     - in
     - Receive payload bytes, one per valid clock, never stalled
   * - m_axi_aw*, m_axi_w*, m_axi_b*, m_axi_ar*, m_axi_r*
     - in, out
     - AXI4 master, standard names, 64-bit data

Normal operation
----------------

A start pulse opens an operation on an idle client. The client samples its
address from cfg and its length from the start port in that clock. The low
three address bits are ignored, so buffers must be 8-byte aligned, and the
address bits above AXI_ADDR_WIDTH are ignored. Byte n of a stream sits at
address base + n, which is bits 8k+7 to 8k of the 64-bit word, with
k = n mod 8.

Every burst is INCR with AWSIZE or ARSIZE of 3 (8 bytes). A burst holds at most
16 beats and ends at the next 4 KB boundary if it would cross it. Write
strobes are full, except on the last beat of a receive payload whose length is
not a multiple of 8, where they mark the valid low bytes. AWCACHE and ARCACHE
are 0011 (bufferable, modifiable) and AWPROT and ARPROT are 000. BREADY and
RREADY are high from the first clock after reset, because the fetch reserves
FIFO space for every word it requests.

The transmit fetch reads bursts of up to TX_BURST_MAX beats while its FIFO has
room for the whole burst, so up to four reads are outstanding. It offers bytes
to the transmitter as soon as a word has arrived. The operation is done when
every requested word has arrived. The FIFO keeps its bytes after that until the
transmitter has taken them, or until the next start or an abort empties it.

The dump takes words while its FIFO has room and issues a write once a full
burst is buffered (16 words, or fewer up to a 4 KB boundary) or once the last
word has arrived. The receive payload write packs bytes into words the same
way, and its last word may be partial. Receive bytes that arrive while the
client is idle, or after the given length, are ignored.

When both write clients have a burst ready in the same clock, the receive
payload goes first, because its byte stream cannot stall. Data beats follow the
order of the write addresses. A write operation is done when every word has
been written and its last write response has arrived.

Because AXI4 does not interleave write data, a slave that holds WREADY low for
good also holds the other write client once its address is queued. That client
then times out on its own count, and the specification's Sequencer section
states the limit for the block.

Results
-------

.. list-table::
   :header-rows: 1

   * - Outcome
     - done
     - failed
     - Event pulse
   * - Every response OKAY
     - 1
     - 0
     - none
   * - Length or word count of zero
     - 1
     - 0
     - none
   * - SLVERR or DECERR response
     - 1
     - 1
     - dma_seq_error
   * - Bus timeout
     - 1
     - 1
     - dma_seq_timeout
   * - Request while a timeout is pending
     - 1
     - 1
     - dma_seq_timeout
   * - Receive overrun
     - 1
     - 1
     - dma_seq_rx_overrun
   * - Abort
     - none
     - none
     - none

The done pulse comes two clocks after the last response of a successful
operation, and two clocks after the request for a zero-length operation.
A failure closes the operation in the clock of the error response or timeout,
and the done pulse follows one clock later. The error or timeout pulse follows
the done pulse by one clock. When several clients fail in the same clock, their
pulses leave one per clock, so the counters see every event. The overrun pulse
comes one clock after the first dropped byte.

EXOKAY is taken as OKAY. An error response closes the operation at the first
error, and later responses of the same operation are dropped uncounted. On any
failure the client returns to idle and empties its FIFO, so the transmitter
sees no more bytes and the dump source sees dma_rx_dump_ready low. The
sequencer must stop the dump source itself.

Bus timeout
-----------

Each client has its own wait counter. A client waits when its open operation
has a burst ready to issue, or has a transaction outstanding. Waiting on the
byte or word streams or on free FIFO space does not count. Every clock in which
the client waits and none of its handshakes completes (address, data beat,
response beat) adds one. Any of its handshakes clears the count. The operation
times out in the BUS_TIMEOUT-th consecutive such clock, and a BUS_TIMEOUT of
zero acts as one. Note that a client whose address or data waits behind
another client's stuck transaction is waiting too.

A timeout never abandons the bus. An address that is already presented stays
presented until accepted, its data beats are sent with all strobes low, and its
responses are taken and dropped uncounted. These transactions are marked as
timed out, and dma_seq_timeout_pending is high while any of them is
outstanding. While it is high, every start is refused in the next clock with
done, failed and a timeout pulse, so no request waits on the bus. The level
clears one clock after the last of these responses arrives, or at reset.

Abort
-----

seq_dma_abort closes every open operation in the clock in which it is seen. In
the next clock every client is idle, dma_tx_byte_valid and dma_rx_dump_ready
are low, and no done pulse follows. Issued transactions are completed on the
bus as after a timeout (strobes low, responses dropped uncounted), but they do
not set the timeout-pending level. A start in the next clock is accepted, and
its transactions queue behind the aborted ones. An abort in the same clock as a
start wins, and the start is ignored.

Receive overrun
---------------

The receive path holds RX_FIFO_DEPTH words plus one word being packed, so at
least 136 bytes by default are buffered before an overrun, and more when data
beats have already left ahead of their address. When a byte arrives while the
packed word cannot enter the full FIFO, that byte and the rest of the frame are
dropped and dma_seq_rx_overrun pulses once. The bytes already buffered are
still written, so memory holds a word-aligned prefix of the frame, and the
operation then ends with done and failed.

Reset
-----

Reset clears every operation, tag and the timeout-pending level at once. All
valid outputs, BREADY, RREADY, dma_rx_dump_ready and dma_tx_byte_valid are
low in reset. Transactions in flight are forgotten, so the interconnect must be
reset with the block. A start in the first clock after reset is accepted.

Limits
------

* A start on a client whose operation is still open is ignored. The bound
  checker flags it as a sequencer error.
* Buffers are 8-byte aligned. An unaligned address is rounded down.
* A stuck data channel also holds back the other write client. Its wait is
  bounded by its own timeout.
* Transactions left by an abort count toward the client's four tags, so a
  start after an abort may wait for their responses.

Verification
------------

The bound checkers (mnr_dma_chk and one for each submodule that has state to
guard) check that every valid is held until ready with a stable payload, the
burst shape (length, size, INCR, alignment, no 4 KB crossing), WLAST on the
last beat of its burst, the strobe rule, at most TAG_DEPTH transactions open
per ID, that every response matches an open transaction, FIFO and tag
overflow and underflow, and the reservation invariants.

Every test uses an AXI4 slave memory model with random ready and valid on
every channel and random response delays. The model rechecks the burst rules
and WLAST independently. Memory is compared byte for byte with the data the
test fed in, including 16 bytes on either side. Each test ends with one
TEST PASSED or TEST FAILED line.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - dma_traffic
     - All clients at once with random backpressure, lengths 0 to 1,023 and
       dumps up to 700 words, addresses just below 4 KB boundaries. Then long
       response delays, where at least four reads and four writes must be open
       at once, bursts of 16 beats and bursts that end on a boundary
   * - dma_error
     - SLVERR on two bursts of one dump and on the last burst of another,
       DECERR on a receive, SLVERR on a fetch. Exactly one error event per
       operation, the transmitter sees no bytes after the error, and the next
       operation succeeds. Late SLVERR responses of an aborted dump arrive
       while the next dump runs and are neither counted nor disturb it
   * - dma_timeout
     - A write response and a read response later than the timeout, with the
       late write response being SLVERR. One timeout event each, every client
       refused within two clocks while pending, the late response uncounted,
       the level clearing with the last response and the next operation
       succeeding. WREADY held low for good, with an abort before the timeout
       and a later write timing out behind the stuck beats. AWREADY held low for
       good. Both cleared by reset, with an operation started in the first
       clock after it
   * - dma_abort
     - A receive overrun while AWREADY is held low (one event, a prefix of at
       least 136 bytes, nothing after it). An abort with all three clients
       busy and transactions open, idle in the next clock, no done pulse, a
       dump started at once that succeeds, and operations after it
   * - dma_reset
     - Reset in the middle of a write burst with all clients busy, outputs
       quiet in reset, no done from the cut operations, and each client
       started in the first clock after reset
