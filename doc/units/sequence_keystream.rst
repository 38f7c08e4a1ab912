Sequence keystream
==================

The keystream generator turns the committed key, nonce and stored counter into
the polarity bits of one frame's ranging sequence. It captures the three values
when the frame starts, encrypts the counter blocks of the frame with an AES-128
core and offers the bits one at a time in pulse order. While the client uses
one block, the core already computes the next, so the client waits only for the
first bit of a frame. The counter block layout, the bit order and the polarity
are defined in the Menorca-UWB specification (Sequence keystream).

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

The AES core is placed in the common library (rtl/lib) because the transmitter
will use it as well.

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
  counter advance after the frame is done by the sequencer.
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

Verification
------------

You run the two unit tests from the repository root::

   BUILD_DIR=build/aes scripts/sim.sh dv/unit/aes_kat
   BUILD_DIR=build/aes scripts/sim.sh dv/unit/sts_keystream

Expected values come from the FIPS-197 vectors, the expected-bits file
written with the Python cryptography package (dv/tests/cases), and the
reference model classes mnr_model_aes and mnr_model_keystream.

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
       Every bit and pulse number is compared with the model, the first bit
       must come 23 clocks after the capture, and no request may wait after
       the first bit except under random backpressure
     - Passed (37,337 checks)

Both tests run in under a second after a build of about ten seconds. A failing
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

- The unit is not yet connected in mnr_top, and the interface guide still
  refuses frames with a sequence.
- Nearly all of the area is in the 20 S-boxes, although the core is busy for
  21 clocks out of the 5,376 that a block lasts at the sequence rate. A core
  that substitutes one column per clock with four shared S-boxes would be
  several times smaller at about 60 clocks per block.
- The timing figures come from synthesis only. They have not been confirmed
  after placement and routing.
