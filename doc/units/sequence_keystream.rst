Sequence keystream
==================

The keystream generator turns the committed key, nonce and stored counter into
the polarity bits of one frame's ranging sequence. It captures the three values
when the frame starts, encrypts the counter blocks of the frame with an AES-128
core and offers the bits one at a time in pulse order. While the client uses
one block, the core already computes the next, so the client waits only for the
first bit of a frame. mnr_top holds one generator, and so one AES core, which
serves the transmitter and the receiver in turn. The counter block layout, the
bit order and the polarity are defined in the Menorca-UWB specification
(Sequence keystream).

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - mnr_sts_keystream
     - Capture of key, nonce and starting counter, block counter, the bit
       register and the bit port
   * - mnr_aes128
     - AES-128 encryption of one block with the key expanded on the fly
   * - mnr_aes128_pkg
     - S-box table of FIPS-197, round functions and widths
   * - mnr_sts_owner
     - Grants the bit port to the transmitter or the receiver
   * - mnr_key
     - Shadow and committed key and nonce, stored counter and its advance
       (inside mnr_regs)

The AES core is placed in the common library (rtl/lib) because a later
release will run payload encryption on it.

AES core
~~~~~~~~

A block takes 21 clocks from the start clock to the done clock. The start clock
loads the block XOR the key into the state register and the key into the round
key register. Each of the 10 rounds then takes two clocks:

1. SubBytes is applied to the state. In the same clock, RotWord, SubWord and
   the round constant are applied to the last word of the round key and the
   result is stored in a 32-bit register.
2. ShiftRows and MixColumns are applied to the state (MixColumns is left out
   in round 10). The next round key is formed from the stored word and added,
   and it replaces the round key.

A clock therefore holds either an S-box lookup or about four levels of XOR
between flops. The core contains 20 S-boxes (16 for the state and 4 for the key
schedule). The S-box is a constant table transcribed from FIPS-197, and the
round constant is doubled in the field each round instead of being looked up.

The state register is also the result register. aes_client_block holds the
result from the done clock until the next accepted start, and the keystream
generator uses it as its buffer for the next block.

Ports
-----

mnr_sts_keystream
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - regs_sts_key, regs_sts_nonce
     - in
     - Committed key (128 bits) and nonce (96 bits), byte 0 in the top bits
   * - regs_sts_counter
     - in
     - Stored counter (32 bits), taken as the starting counter C0
   * - seq_sts_capture
     - in
     - One-clock pulse at the start of a frame (transmit arming or receive
       enable)
   * - seq_sts_abort
     - in
     - One-clock pulse that returns the unit to idle
   * - client_sts_ready
     - in
     - The client takes the bit on offer
   * - sts_client_valid
     - out
     - A bit is on offer. A bit moves when valid and ready are both high
   * - sts_client_bit
     - out
     - Keystream bit of the pulse on offer. 0 gives polarity +1 and 1 gives -1
   * - sts_client_pulse
     - out
     - Pulse number p (0 to 4,095) of the bit on offer

mnr_aes128
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - client_aes_start
     - in
     - Start of one block, accepted while aes_client_busy is low
   * - client_aes_abort
     - in
     - Stops the block in progress
   * - client_aes_key, client_aes_block
     - in
     - Key and plaintext, byte 0 in bits 127:120, sampled in the start clock
   * - aes_client_busy
     - out
     - High from the clock after an accepted start to the last round clock
   * - aes_client_done
     - out
     - One-clock pulse in the first clock that holds the result
   * - aes_client_block
     - out
     - Ciphertext, byte 0 in bits 127:120

Normal operation
----------------

You pulse seq_sts_capture for one clock when a frame starts. The unit takes
regs_sts_key, regs_sts_nonce and regs_sts_counter in that clock. The committed
registers change only at the end of the clock of a commit, so a capture in the
clock of a KEY_COMMIT takes the values from before the commit, as the interface
guide requires.

In the clock after the capture the core starts block 0 with the counter block
(nonce, C0). Block j uses the counter C0 + j modulo 2^32, which never carries
into the nonce. When a block is done and the bit register is empty, the block
is loaded into the bit register and the core starts the next block in the same
clock. The bit register offers its bits from the most significant bit of byte 0
down, so the bit with sts_client_pulse = p is bit p mod 128 of block p div 128.

The first bit is offered 23 clocks after the capture clock. From then on
sts_client_valid stays high until the frame has used its 32 blocks, whatever
the request rate. The next block is ready 21 clocks after the current one is
loaded, and a client that takes a bit on every clock needs 128 clocks to empty
the current block. A client that asks for one bit per pulse period (one request
every 42 or 43 clocks) therefore always finds its bit waiting.

Sharing between transmit and receive
------------------------------------

The sequencer pulses seq_sts_capture in the clock in which it arms the
transmitter, in the clock in which it raises the receive enable, and in the
clock in which a header error returns a receive to acquisition with the enable
held. It never runs a transmission and a reception at once. mnr_sts_owner grants the bit
port to the side that runs. It is combinational and holds no state.

.. list-table::
   :header-rows: 1

   * - Owner
     - From
     - To
     - Its ready reaches the generator
   * - Transmitter
     - The clock after the arming (tx_seq_busy rises)
     - The done or abort clock (tx_seq_busy falls)
     - tx_sts_ready
   * - Receiver
     - The receive enable clock (seq_rx_enable rises)
     - The end of the reception (seq_rx_enable falls)
     - rx_sts_ready

sts_tx_valid and sts_rx_valid are the generator's valid gated by the owner, so
the side that does not own the port sees no bit. The bit itself goes to both
sides, and the pulse number goes to the receiver only. The ABORT command and
every failed operation abort the generator through the sequencer's DMA abort.

Throughput
----------

A block carries 128 pulses, and the pulses are 128 samples apart, so one block
lasts 16,384 samples (5,461 clocks). The core needs 21 clocks for a block and
starts the next block in the clock in which the current one is loaded into the
bit register. The next block is therefore ready 5,440 clocks before the client
needs its first bit, and the core is busy for 21 clocks out of every 5,461.
A client that took a bit on every clock would empty a block in 128 clocks and
would still find the next one waiting.

Stored counter
--------------

mnr_key keeps the stored counter that the generator captures. After a frame
with a sequence, the sequencer asks for an advance of 32 blocks (the
seq_regs_counter_advance pulse with its amount). A KEY_COMMIT loads the counter
from COUNTER_BASE and cancels the advance still owed by the frame that
captured the old counter. The advance is owed from the capture clock to the
advance clock.

.. list-table::
   :header-rows: 1

   * - KEY_COMMIT takes effect in
     - The frame captures
     - Stored counter after the frame
   * - A clock before the capture
     - The new counter
     - The new counter + 32
   * - The capture clock
     - The old counter
     - The new counter
   * - A clock after the capture, up to the advance clock
     - The old counter
     - The new counter
   * - A clock after the advance
     - The old counter
     - The new counter

A frame without a sequence owes no advance, because the sequencer never asks
for one.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Clocks
   * - seq_sts_capture
     - First clock with sts_client_valid high
     - 23
   * - seq_sts_abort
     - sts_client_valid low and the core idle
     - 1
   * - client_aes_start
     - aes_client_done
     - 21
   * - client_aes_abort
     - aes_client_busy low
     - 1

Rules decided for this unit
---------------------------

The specification leaves the following points open. The unit implements them
as stated here.

- A capture delivers at most 32 blocks (4,096 bits). After bit 4,095 has been
  taken, sts_client_valid stays low until the next capture. A frame therefore
  never uses a counter that belongs to the next message.
- The unit does not read STS_PULSES. It computes blocks one ahead of the
  client, and the client takes as many bits as the frame has pulses. The
  sequencer asks for the counter advance after the frame.
- A capture while a frame is running restarts the unit with the new values.
  The block in the core is dropped, and the pulse number starts again at 0.
- An abort and a capture in the same clock leave the unit idle.
- In the core, a start while aes_client_busy is high is ignored, and an abort
  in the start clock wins. After an abort, aes_client_block holds a partial
  state until the next block is done.
- The working key, nonce and counter are reset to zero. They keep their values
  after the frame, until the next capture.

Checks
------

The checkers mnr_aes128_chk and mnr_sts_keystream_chk are bound to mnr_aes128
and mnr_sts_keystream. They assert these rules:

- An accepted start raises busy, and done follows exactly 21 clocks after the
  start clock for one clock.
- Busy falls only with done or after an abort, and the round number stays in
  range while busy.
- The result does not change while the core is idle.
- A bit on offer is held with its pulse number until it is taken, and the
  pulse number steps by one per transfer.
- No bit is offered beyond pulse 4,095 or while the unit is idle, and the
  position in the bit register matches the pulse number.
- The counter equals C0 plus the number of blocks started, and at most 32
  blocks are started per capture.
- A block is never started over a busy core or an unloaded result, and the
  next block is started in the clock of every load.
- A capture or an abort clears the frame state in the next clock.

The checker mnr_sts_owner_chk is bound to mnr_top. It asserts that the
transmitter and the receiver never own the bit port together, that a side
asks for and takes a bit only while it owns the port, and that seq_sts_capture comes with
every transmitter arming, every rise of the receive enable and every receive
restart (seq_regs_rx_start while the enable stays high) and at no other time,
never while the transmitter runs. mnr_tx_chk asserts that the
transmitter finds its bit on offer whenever a sequence pulse needs one.

Verification
------------

You run the two unit tests from the repository root::

   BUILD_DIR=build/aes scripts/sim.sh dv/unit/aes_kat
   BUILD_DIR=build/aes scripts/sim.sh dv/unit/sts_keystream

Expected values come from the FIPS-197 vectors, the expected-bits file
written with the Python cryptography package (dv/tests/cases), and the
reference model classes mnr_model_aes and mnr_model_keystream. In
sts_keystream the generator captures from the real mnr_key, whose shadows
the testbench writes word by word, and the stored counter after each case is
compared with the rules of the specification (Sequence keystream).

.. list-table::
   :header-rows: 1

   * - Test
     - What is checked
     - Result
   * - aes_kat
     - All 256 S-box entries against the model's field inverse and affine
       map. The FIPS-197 Appendix B and C.1 ciphertexts, the Appendix B state
       at the start of round 1, after SubBytes of round 1 and at the start of
       round 2, and round keys 1 and 10 of Appendix A.1. The four blocks of the
       expected-bits file (counters 0xFFFFFFFE to 0x00000001). 300 random
       blocks against the model, each started in the done clock of the one
       before. Latency of 21 clocks, a start while busy, an abort in each of
       the 21 clocks of a block followed by a start, a reset in mid-block with
       a start in the first clock after it, and the result held while idle
     - Passed (23 checks)
   * - sts_keystream
     - The 512 bits of the expected-bits file at one request per 42 clocks. A
       whole message of 4,096 bits in one burst from counter 0xFFFFFFF0, with
       no bit offered after it. Random keys at the sequence rate, from counter
       0xFFFFFFFF, under random backpressure and in a burst from counter 0.
       A capture in the clock of a commit, in the clock after it, and the next
       frame. A second capture 1 to 27 clocks after the first and at pulse 150.
       An abort 1 to 28 clocks after a capture followed by a capture in the
       next clock, an abort together with a capture, an abort in mid-stream,
       and a reset in mid-traffic with a capture in the first clock after it.
       The stored counter over nine frames: an advance across the counter
       wrap, a commit inside a frame, a commit in the capture clock, in the
       clock before a capture, in the advance clock and in the clock after
       it, and a commit between frames after a frame without an advance.
       Every bit and pulse number is compared with the model, the first bit
       must come 23 clocks after the capture, and no request may wait after
       the first bit except under random backpressure
     - Passed (39,462 checks)

Both tests run in about a second after a build of about ten seconds. A failing
assertion stops the simulation with the assertion message and a non-zero exit
code, but without the closing TEST line.

Synthesis
---------

mnr_sts_keystream was synthesized alone with the project flow at the slow
ASAP7 corner (before placement, data pins only).

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 15,737
   * - Area
     - 1,788 square micrometres, of which 265 in flops
   * - Worst setup slack between flops
     - 2,389 ps (a 32-bit counter increment)
   * - Worst setup slack at the ports
     - 1,618 ps

Known limits
------------

- The tests of this unit check the stored counter rules for single frames
  only. The advance across the messages of a ranging round is checked by the
  unit test seq_round and the top-level round_pair and round_lost tests.
- Nearly all of the area is in the 20 S-boxes, although the core is busy for
  21 clocks out of the 5,461 that a block lasts at the sequence rate. A core
  that substitutes one column per clock with four shared S-boxes would be
  several times smaller at about 60 clocks per block.
