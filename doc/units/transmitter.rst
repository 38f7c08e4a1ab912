Transmitter
===========

The transmitter sends one frame for each arming. It waits for the launch time,
builds the preamble, delimiter, guard, ranging sequence, header and coded
payload as a stream of ternary pulses, and shapes them into three DAC samples
per clock. The pulses leave the builder as slots, one slot every eight
samples, and at most one slot falls in a clock. The frame format, the launch
rule and the timestamp are defined in the Menorca-UWB specification (Air
format, Transmitter). This page describes how the unit meets them and the
rules it adds.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - mnr_tx
     - Unit top, status collection
   * - mnr_tx_launch
     - Arming, late and configuration checks, the wait for the launch time,
       slot placement on the lanes, transmit timestamp, busy
   * - mnr_tx_builder
     - Frame position counters, code lookup, sequence bits, header bits,
       payload bytes, frame check, tail and encoder, pulse polarity
   * - mnr_tx_conv_enc
     - K = 7 (171, 133) encoder state
   * - mnr_crc16
     - Bit-serial CRC-16 (0x1021), also meant for the receive side
   * - mnr_tx_shaper
     - Lane placement, the 7-tap pulse-shaping FIR, the DAC register, enable,
       started and done
   * - mnr_tx_pkg
     - Slot and pulse types shared by these modules

A slot travels through four registers between the launch unit and the DAC
port: the builder's slot description, the pulse polarity, the shaper's impulse
window and the DAC register. The launch unit therefore holds a started
transmission for the remaining seven clocks of the lead before it places the
first slot. The header CRC is computed one bit a clock in the 16 clocks after
arming, well before the header is reached. The payload frame check is
updated as each data bit enters the encoder.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - cfg
     - in
     - Configuration. CODE_LEN, PRE_SYMBOLS, STS_PULSES, TX_HEADER and
       TX_ANT_DELAY are read
   * - reg_tx_code
     - in
     - Code RAM, element k in bits 2k + 1:2k (mnr_code_t)
   * - time_now
     - in
     - Time base of this clock, which must advance by 192 every clock
   * - seq_tx_arm
     - in
     - One-clock arming pulse with its launch time
   * - seq_tx_abort
     - in
     - One-clock abort
   * - dma_tx_byte_valid, dma_tx_byte, tx_dma_byte_ready
     - in, in, out
     - Payload byte stream. A byte moves when valid and ready are both high
   * - sts_tx_valid, sts_tx_bit, tx_sts_ready
     - in, in, out
     - Keystream bits of the ranging sequence, one per pulse. A bit moves when
       valid and ready are both high
   * - mnr_dac_sample, mnr_dac_enable
     - out
     - DAC port, registered. Q is always zero
   * - tx_seq_status
     - out
     - started, done, late and underrun are one-clock pulses. timestamp holds
       the transmit timestamp from three clocks after arming until the next
       arming
   * - tx_seq_config_error
     - out
     - One-clock pulse for an arming that was refused for its configuration
   * - tx_seq_busy
     - out
     - High from the clock after an accepted arming to the clock of done

Normal operation
----------------

You arm the unit with a one-clock pulse on seq_tx_arm while tx_seq_busy is
low. In that clock the unit forms d = launch time - time_now as a signed
40-bit difference. When d is below 192 TX_LEAD_CLOCKS the arming is late. Note
that this is the specification's late rule moved to the arming pulse, because
the pulse arrives TX_ARM_CLOCKS clocks after the command write. Otherwise the
unit captures CODE_LEN, PRE_SYMBOLS, TX_HEADER, TX_ANT_DELAY and the launch
time, and the transmission starts in the first clock (the arming clock
included) in which d is below 192 (TX_LEAD_CLOCKS + 1). The first impulse
reaches the DAC port 12 clocks later on lane (d - 192 TX_LEAD_CLOCKS) / 64 of
that clock. Because the lane comes from the modular difference, a wrap of the
time base anywhere between arming and the end of the frame is harmless.

mnr_dac_enable is high in every clock that holds at least one sample of the
frame, from the port time of the launch to the last sample of the last data
period. The DAC samples are zero in every other clock. tx_seq_status.started
is asserted in the first clock with the enable high, and tx_seq_status.done
in the first clock after the last one.

When STS_PULSES (P) is not zero, the P sequence pulses follow the guard, one
every 128 samples, and the header starts 128P samples after the guard. The
builder takes the keystream bit of each pulse with a one-clock tx_sts_ready
four clocks before the clock whose DAC samples hold the pulse's first sample,
and the bit must be on offer in that clock. A bit of 0 gives polarity +1 and a
bit of 1 gives -1, and the pulse has the same shape as a preamble pulse. In
mnr_top the bits come from the shared keystream generator, which captures the
key, nonce and stored counter at the arming. Its first bit is ready 23 clocks
later, long before the earliest sequence pulse (about 2,300 clocks after the
launch for L = 31 and N = 16). The sequence changes neither the late rule nor
the timestamp.

Each payload byte is requested by a one-clock tx_dma_byte_ready. The byte for
payload bits 8j to 8j + 7 is requested four clocks before the clock whose DAC
samples hold the first sample of payload data period 16j, which carries the
first coded bit of that byte. It must be valid in that clock. A frame with
LENGTH bytes takes exactly LENGTH bytes.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Clocks
   * - seq_tx_arm
     - tx_seq_status.late or tx_seq_config_error
     - 1
   * - seq_tx_arm
     - tx_seq_status.timestamp valid
     - 3
   * - Start (d below 192 (TX_LEAD_CLOCKS + 1))
     - First impulse at the DAC port
     - 12
   * - tx_dma_byte_ready
     - DAC clock holding the first sample of the byte's first data period
     - 4
   * - tx_sts_ready
     - DAC clock holding the first sample of the sequence pulse
     - 4
   * - Last clock with mnr_dac_enable high
     - tx_seq_status.done
     - 1
   * - seq_tx_abort
     - DAC at zero, enable low, tx_seq_busy low
     - 1

Rules decided for this unit
---------------------------

The specification leaves the following points open. The unit implements them
as stated here.

- The low 6 bits of the launch time are ignored, so an unaligned time is
  rounded down to its sample, and the timestamp uses the rounded time.
- An arming is refused with tx_seq_config_error when STS_PULSES is not a
  multiple of 128 or is above 4,096, CODE_LEN is below 31, or PRE_SYMBOLS is
  below 16 or above 4,096. A refused arming sends nothing and raises neither
  late nor busy. A configuration error takes precedence over a late launch
  time.
- An arming while tx_seq_busy is high is ignored, and the port checker flags
  it. An abort in the arming clock wins, and nothing is reported.
- The reserved header bits (15:14) are sent as zero whatever TX_HEADER holds,
  and the header CRC covers the bits as sent.
- The code RAM is read while the frame runs, not captured at arming. Writes to
  it during a transmission give an undefined frame, as for every other
  configuration register.
- When a byte is requested and dma_tx_byte_valid is low, the frame ends at the
  first sample of that byte's first data period. Every earlier data period is
  sent whole, including the tail of its last pulse. The enable falls after the
  last clock holding a sample before that point, and done and underrun are
  asserted together in the next clock.
- A sequence pulse whose keystream bit is not on offer is sent as no pulse,
  so that a stale polarity never goes on air, and the port checker flags it.
  The shared generator keeps a block ahead of the transmitter, so this
  happens only when it is not connected or not captured.
- An abort stops the unit at the next clock edge. It clears the pipeline and
  the DAC register and raises no status pulse. The sequencer counts it.
- The FIR adds the contributions of all seven taps in 8 bits without
  saturation. This is exact because pulses are at least 8 samples apart, and
  the shaper checker asserts that spacing.

Checks
------

The checkers mnr_tx_chk, mnr_tx_builder_chk and mnr_tx_shaper_chk are bound
to mnr_tx, mnr_tx_builder and mnr_tx_shaper. They assert the arming and
byte-stream rules above, the time base step while busy, zero DAC samples
while the enable is low, Q at zero, the started, done and underrun timing,
that refused armings leave the unit idle, the abort exit, the builder state,
the header CRC being ready before the header, bytes requested only in the
payload, keystream bits taken only in the sequence, only while busy and only
when on offer, and the pulse spacing under every FIR output.

Verification
------------

The unit test tx_frame arms the transmitter and compares every DAC
sample and the enable of each clock with a frame model in the testbench. The
model is written from the specification, with its own CRC and encoder, and it
checks its CRC against the CRC-16 check values for "123456789" (0x29B1 with
initial value 0xFFFF, 0x31C3 with 0x0000) and its encoder against the impulse
response 11 10 11 11 00 01 11 before it is used. All scenarios use N = 16.

The testbench also contains the keystream generator with its AES core, wired
as in mnr_top and captured at every arming. Its key, nonce and starting counter
(0xFFFFFFF0, so the counter wraps inside a full sequence) and the expected
polarities come from dv/tests/cases/tx_keystream_expected.svh. That file holds
the 4,096 bits computed with the cryptography package, and you regenerate it
with::

   python3 dv/py/mnr_keystream.py --key 000102030405060708090a0b0c0d0e0f \
      --nonce 5a3c96e1f00d1b2c3d4e5f60 --counter 4294967280 --pulses 4096 \
      --out dv/tests/cases/tx_keystream_bits.txt \
      --include dv/tests/cases/tx_keystream_expected.svh

You run the test from the repository root::

   BUILD_DIR=build/tx scripts/sim.sh dv/unit/tx_frame

.. list-table::
   :header-rows: 1

   * - Scenario
     - What is checked
   * - Launch on lanes 0, 1 and 2, L = 127, and L = 31
     - Whole frame with header fields and 0 to 5 payload bytes, timestamp,
       status timing, busy length, bytes taken
   * - d at arming of 192 x 12 - 192 and 192 x 12 - 64, negative, and 2^39 + 192
     - Late pulse in the next clock, nothing sent
   * - d at arming of 192 x 12, 192 x 12 + 128 and 192 x 12 + 192
     - Frame launched on time, including a start in the arming clock
   * - Time base wrap before the launch and during the frame
     - Whole frame and timestamp across the wrap
   * - Underrun at the first and at the third byte
     - Frame cut at the data period, done with underrun
   * - First byte valid exactly in its request clock, and one clock later
     - Frame sent whole, and frame cut with underrun at the first byte
   * - Abort while waiting and during the preamble, reset during the header
     - DAC at zero and idle in the next clock, no done
   * - Arming in the first clock after a reset
     - Whole frame
   * - P = 128 (L = 31), 384 (L = 127, lane 2) and 4,096 (L = 127)
     - Whole frame with every sequence pulse, keystream bits taken in pulse
       order and exactly P of them
   * - P = 256 with a time base wrap during the sequence
     - Whole frame and timestamp across the wrap
   * - P = 128 with an underrun at the second byte
     - Sequence whole, frame cut at the data period
   * - Abort during the sequence (P = 512), reset during the sequence (P = 256)
     - DAC at zero and idle in the next clock, no done
   * - STS_PULSES = 200 and 4,224, CODE_LEN = 30, PRE_SYMBOLS = 15
     - Configuration error pulse, nothing sent
   * - L = 31 with a 20-byte payload
     - Whole frame

All 33 scenarios pass. The simulation takes about two seconds after a build
of under a minute. A failing assertion in a checker stops the
simulation with the assertion message and a non-zero exit code, but without
the closing TEST line.
