Payload decoder
===============

The payload is demodulated by the header demodulator, which continues past
the header one data period at a time, and decoded by mnr_rx_payload. For every
period the header's RAKE forms the soft value v, the real part of the sum of
w times the sample times s[k] over the 128 samples of the period, with the
same weights as the header. The payload decoder rounds each v to the 6-bit
soft format, pairs the two periods of each trellis step, runs the Viterbi
decoder, packs the decoded bits into bytes for the receive DMA and checks the
frame. The whole path takes one soft value every 42 or 43 clocks and never
stalls the samples.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - mnr_rx_header (PAYLOAD set)
     - Sample positions, per-period tap sums and RAKE soft values after the
       header, stop after the last payload period
   * - mnr_rx_payload
     - Rounding and limiting, pairing, Viterbi control, bit sorting, byte
       packing, frame check through mnr_crc16, result
   * - mnr_rx_viterbi
     - 64-state decoder, used through its ports
   * - mnr_rx
     - Start on a good header, abort on the end of the receive, result
       publication

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - cfg
     - in
     - Configuration. Only PAYLOAD_SHIFT is read
   * - ctl_pay_start, ctl_pay_length
     - in
     - One-clock start with LENGTH, given with the header result when the
       header is good
   * - ctl_pay_abort
     - in
     - One-clock abort, also aborts the decoder
   * - hdr_pay_soft_valid_p0, hdr_pay_soft_p0
     - in
     - Soft value of each payload period from the header demodulator
   * - hdr_pay_soft_scale
     - in
     - Weight scale E from the header demodulator, taken at the start
   * - hdr_pay_fault
     - in
     - The header demodulator lost a period, which ends the frame as bad
   * - pay_ctl_busy
     - out
     - High from the clock after the start until the decoder is idle
   * - pay_ctl_done, pay_ctl_ok
     - out
     - One-clock done, and the frame check result that holds until the next
       start
   * - pay_dma_byte_valid, pay_dma_byte
     - out
     - Payload bytes, one per valid clock, never stalled

Normal operation
----------------

The receive path starts the decoder with the header result when header_ok is
set, that is when the header CRC is good and LENGTH is at most RX_BUF_LEN. The
header demodulator applies the same rule to decide whether to continue into
the payload, so the two never disagree. The decoder starts the Viterbi frame
one clock later, before the first payload soft value arrives.

At the start the decoder adds the weight scale E to PAYLOAD_SHIFT and limits
the sum T to 31, which gives the same q as any larger shift. E is the
position of the leading one of the largest weight magnitude, which the header
demodulator finds by OR-ing the 32 magnitudes. Each soft value then passes two
register stages:

.. code-block:: text

   q = sat31((v + 2^(T-1)) >>> T)   for T > 0
   q = sat31(v)                     for T = 0

where sat31 limits to -31 and +31. The weights grow with the accumulated
frame count until they saturate, and v grows with them, so taking E into the
shift keeps q at the same level for every preamble length. The first period of
a step becomes g0 (the 171 output) and the second g1 (the 133 output). The
pair goes to the decoder in the clock after its second value, and the last of
the 8B + 22 pairs carries the decoder's end pulse.

The decoder releases 8B + 22 bits in order. You can sort them as follows.

.. list-table::
   :header-rows: 1

   * - Bit count
     - Use
   * - 0 to 8B - 1
     - Payload bits, packed bit 0 first. Each full byte is sent on
       pay_dma_byte_valid in the clock after its eighth bit
   * - 8B to 8B + 15
     - Received frame check, bit 15 first
   * - 8B + 16 to 8B + 21
     - Tail, dropped

The CRC register starts at 0xFFFF and takes the payload bits and then the 16
received check bits. It ends at zero exactly when the received check matches.
pay_ctl_ok is set when the register is zero, at least one decoder input of the
frame was not zero, the decoder reported no lost pair and the last flag came
with bit 8B + 21. A frame decided from all-zero inputs is therefore never
good, even if its decisions were to pass the frame check. pay_ctl_done
follows the last bit by one clock. In a frame of more than 64 steps the last bit leaves at most
224 clocks after the last pair, so the result comes about 250 clocks after the
last payload sample.

Bytes are sent as they are decoded, also when the frame check later fails,
because a frame-check error is delivered and flagged. Bytes leave at most one
every eight clocks, in bursts during the decoder's final traceback.

Result and sequencer
--------------------

The receive path publishes rx_seq_result, with fp_done, once the first path
is done and either the header failed or the payload decoder reported done.
PAYLOAD_OK in the result is pay_ctl_ok. A bad header is therefore published at
its header result with PAYLOAD_OK clear, and the operation has already ended
with HEADER_ERROR. A good header waits for its payload, so the sequencer
counts PAYLOAD_ERROR exactly when the frame check failed.

The sequencer bounds its payload state by the received LENGTH, taken from
rx_seq_result.header in the clock of header_done. The bound is the payload
duration 16,384 (8 LENGTH + 22) units plus 4 (S + 2) symbol periods and
BUS_TIMEOUT clocks, which covers the decoder latency and the last DMA write.

Special cases
-------------

- An abort, or the end of the receive, stops the decoder and the header
  demodulator at the next edge. No result is published for that frame.
- An abort or a header fault also empties the rounding and pairing stages,
  and a pair that meets it at the decoder is dropped with the frame. Neither
  is reported as a lost pair.
- A LENGTH over RX_BUF_LEN is a header error. No period is demodulated and no
  byte is sent.
- An empty payload still carries 22 steps, so its result comes after the
  frame check and the tail.

Checks
------

The checker mnr_rx_payload_chk is bound to the decoder. It asserts that soft
values arrive only while the frame runs, the pair count, soft values in -31
to +31, that the decoder never drops a pair, the bit count, no more bytes than
LENGTH and exactly LENGTH bytes in a good frame, a flush shorter than 256
clocks, a start only when idle and a one-clock done. The header checker also
asserts that a payload period never finds the bit FIFO full.

Verification
------------

The unit test payload_demod drives labelled samples of both antennas through
a random eight-tap channel per antenna into the header demodulator and the
decoder. The weights are formed as the first-path unit forms them from an
estimate of a given frame count, with RAKE_SHIFT 0, and PAYLOAD_SHIFT stays
at its reset value of 9 unless a scenario says otherwise. The test has its own
header CRC, frame check, encoder, RAKE model and weight scale, so it checks
every payload soft value exactly, every rounded pair against the rule above,
the weight scale, each delivered byte and pay_ctl_ok, and that no pair is
reported lost. It takes +seed=N (default 1).

The header demodulator raises hdr_pay_fault only when its bit FIFO overflows
in the payload, which its checker rules out. The test therefore raises the
fault itself and aborts the header demodulator in the same clock. A soft value
already out of the RAKE still reaches the decoder with the fault, as it would
after a real overflow.

.. list-table::
   :header-rows: 1

   * - Scenario
     - What is checked
   * - LENGTH 0 and 1, then 8 random lengths of 0 to 40 bytes, over random L
       and P_REF with light sample noise, 64 frames
     - Soft values, pairs, bytes equal to the sent bytes, PAYLOAD_OK set
   * - One coded bit inverted every 12 to 16 steps with sample noise, for 37
       bytes and for an empty payload
     - Bytes equal to the sent bytes, PAYLOAD_OK set
   * - One payload bit corrupted after the check, and one check bit
       corrupted in an empty payload
     - The corrupted bytes are delivered, PAYLOAD_OK clear
   * - 24 bytes from estimates of 16, 64 and 4,096 frames, clean and with one
       coded bit inverted every 16 to 18 steps, and clean on a channel at half
       the usual amplitude
     - Bytes equal to the sent bytes, PAYLOAD_OK set. In the clean frames on
       the usual channel at most a quarter of the decoder inputs are zero and
       at most half are at the limit of +/-31
   * - PAYLOAD_SHIFT 31, which clears every decoder input, for 12 bytes and
       for an empty payload
     - Every input zero, LENGTH bytes delivered, PAYLOAD_OK clear
   * - LENGTH 30 with RX_BUF_LEN 20
     - No period demodulated, no byte, no payload result
   * - Abort in the payload, then a clean frame
     - Both units idle, no result, the next frame decodes
   * - Abort in the clock in which a pair reaches the decoder, then a clean
       frame
     - Both units idle, no result, no lost pair, the next frame decodes
   * - Header fault in the clock in which the first soft value of a random
       pair of a 12-byte payload reaches the decoder and in each of the 41
       clocks after it, then in the clock of the second soft value and each of
       the 4 after it (the pair reaches the Viterbi decoder in the third),
       each fault followed by a clean frame
     - One result with PAYLOAD_OK clear, pay_ctl_busy low from the next clock,
       no soft value, pair or byte afterwards, no lost pair, the next frame
       decodes. Every place of the pair in the rounding and pairing stages
       meets a fault
   * - LENGTH 1,023 with coded errors
     - All 1,023 bytes, PAYLOAD_OK set

The test passes for seeds 1 to 3. A run takes 4 to 7 seconds after a build
of under a minute. The top-level test top_smoke sends loopback frames with
payloads of 0, 1 and 37 bytes at L = 31 and 127 and checks the bytes at
RX_BUF_ADDR, PAYLOAD_OK, and that no counter moves.

Known limits
------------

- The unit test has no slip, settle gap or reset inside the payload. The
  header test covers slips and gaps for the same position logic.
- The bit error rate against Eb/N0 has not been measured.
- The weights follow the estimate's largest component, so E is 6 for every
  estimate of 64 or more, and the decoder inputs follow the signal level at
  the ADC instead. On the unit test's channel at 12% of its amplitude, one
  draw in six (seed 2) rounded every input to zero and cleared PAYLOAD_OK,
  while the header decoded. Half the amplitude keeps every input non-zero for
  seeds 1 to 6.
