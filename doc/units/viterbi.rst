Payload Viterbi decoder
=======================

The decoder recovers the bits that entered the transmitter's K = 7, rate 1/2
convolutional encoder (Menorca-UWB specification, Payload). It takes one pair
of soft values for each trellis step and runs the 64-state add-compare-select
with two units over 32 clocks. Each step leaves one 64-bit decision word in a
128 x 64 register file. From the 65th step on, a traceback of 64 steps from the
best state releases one bit per step. When you end the frame, a last traceback
from state zero releases the remaining bits. A step needs 37 clocks of
add-compare-select and 62 clocks of traceback, which run in parallel on
successive steps, so pairs every 85 clocks never wait.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - mnr_rx_viterbi
     - Frame control, step count, survivor memory through mnr_ram_1r1w,
       traceback requests, overrun report
   * - mnr_rx_viterbi_acs
     - Branch costs, one butterfly (two add-compare-select operations) a
       clock, path metrics, decision words, best state
   * - mnr_rx_viterbi_trace
     - Survivor reads, path register, bit output
   * - mnr_rx_viterbi_pkg
     - Widths, the soft pair type and the modulo metric compare

The path metrics sit in flops as shift registers. Butterfly j reads the old
metrics of states 2j and 2j + 1, which are always at the head of the old
register, and writes new states j and j + 32 into two 32-entry registers that
become the old register at the end of the step. No metric is addressed through
a wide multiplexer. The survivor memory is one mnr_ram_1r1w of 128 words of 64
bits (fakeregfile_128x64 in synthesis), written once per step at the step
number modulo 128. Besides the register file, the unit holds about 1,900
flops in a generic Yosys synthesis.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ctl_vit_start
     - in
     - One-clock pulse that starts a frame and sets the metrics to state zero.
       A start in mid-frame abandons the old frame
   * - ctl_vit_end
     - in
     - One-clock pulse after the tail, or with the last pair, that starts the
       flush
   * - ctl_vit_abort
     - in
     - One-clock pulse that returns the decoder to idle
   * - dem_vit_soft_valid_p0, dem_vit_soft_p0
     - in
     - One trellis step. dem_vit_soft_p0 is vit_soft_pair_t, with g0 for the
       171 output and g1 for the 133 output
   * - vit_ctl_busy
     - out
     - High from the clock after a start to the clock after the last bit
   * - vit_ctl_overrun
     - out
     - One-clock pulse for each dropped pair or lost traceback
   * - vit_pack_bit_valid, vit_pack_bit, vit_pack_bit_last
     - out
     - Decoded bits in step order, at most one a clock. last marks the final
       bit of the frame

Soft values
-----------

A soft value is a 6-bit two's complement number. A positive value means a
coded 0, which matches the header rule that a bit is 1 when its soft value is
negative. Zero carries no information, and -32 is read as -31.

The payload demodulator forms v, the real part of the RAKE sum over the 128
samples of one data period, exactly as for a header bit, and rounds it to q
with the shift T = PAYLOAD_SHIFT + E, where E follows the largest RAKE weight
(specification, Header and payload demodulation, and the payload decoder
guide). The soft value of the first data period of a step goes to g0 and that
of the second to g1.

Decoding rules
--------------

These rules fix every output bit, so a reference model that follows them
matches the decoder bit for bit at any noise level.

#. The state is the six previous input bits, the newest in bit 5, as in the
   encoder. From state p, input b leads to state {b, p[5:1]} and emits
   g0 = parity({b, p} & 171) and g1 = parity({b, p} & 133), octal masks.
#. A coded bit c costs 31 - s for c = 0 and 31 + s for c = 1, where s is the
   soft value with -32 read as -31. A branch costs the sum of its two bits
   (0 to 124).
#. At the start, state 0 has metric 0 and every other state has 1,024. After
   six steps every survivor starts in state 0, which makes the penalty
   equivalent to an infinite one.
#. Each new state keeps the cheaper of its two candidates. On a tie it keeps
   the predecessor whose bit 0 is 0. Its decision bit is bit 0 of the kept
   predecessor.
#. The best state of a step has the lowest metric, and on a tie the lowest
   index.
#. After step n, for n of 64 and above, the decoder traces back from the best
   state of step n and releases the input bit (bit 5 of the state) of step
   n - 64. The traceback depth is therefore 64 steps.
#. At the end, the decoder traces back from state 0 at the last step N - 1
   and releases the bits of steps max(0, N - 64) to N - 1 in order.

The decoder releases exactly one bit per accepted step, N bits in all. The
last six are the tail, which you can drop after the frame check.

Path metrics are 12 bits wide and wrap. Two metrics are compared by the sign
of their 12-bit difference. Every state is reached from every other in six
steps, so after the sixth step no two metrics differ by more than 6 x 124.
Before then the start penalty adds at most 1,024, and two candidates never
differ by more than 1,024 + 6 x 124 = 1,768, which is below 2,048. The modulo
compare therefore always agrees with unbounded metrics.

Timing
------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Clocks
   * - Pair of step n
     - Best state of step n, start of its traceback
     - 36
   * - Pair of step m + 64
     - vit_pack_bit_valid with the bit of step m
     - 99
   * - ctl_vit_start or ctl_vit_abort
     - Pipeline and traceback cleared
     - 1

Let P be the clock of the last pair and E the clock of the end. In a frame of
more than 64 steps the last bit leaves in clock max(P + 224, E + 126), and the
64 flushed bits leave on consecutive clocks. In a shorter frame the last bit
leaves no later than that. Each traceback keeps the read port busy for 62
clocks, so pairs must be at least 63 clocks apart. The demodulator delivers a
pair every 85 or 86 clocks.

Frame control
-------------

A pair is accepted in a running frame when the add-compare-select is idle,
and in the clock of a start, where it becomes step 0 of the new frame. A pair
in the clock of an abort is dropped with its frame and is not reported. Every
other pair is dropped and reported on vit_ctl_overrun, including pairs that
arrive while the decoder is idle or flushing. A traceback request that finds
the previous traceback still running is dropped with its bit and reported the
same way. Each overrun pulse therefore stands for exactly one pair that yields
no bit.

The end is taken only in a running frame and never in the clock of a start.
The flush begins when the last step's add-compare-select and traceback are
done, so you can assert the end with the last pair. A frame with no pairs ends
without any bit.

A start or an abort clears the pipeline and the traceback in the next clock.
A bit shown in the clock of the start or abort still belongs to the old frame.
Bits of the old frame that were still in the traceback are lost, and so are
its unflushed bits, so wait for vit_ctl_busy to fall before you start the next
frame if you need them. An abort in the clock of a start wins. A reset has the
same effect as an abort.

Checks
------

The checkers mnr_rx_viterbi_chk, mnr_rx_viterbi_acs_chk and
mnr_rx_viterbi_trace_chk are bound to the three modules. They assert that
every pair outside the clock of an abort is accepted or reported, that an
abort reports no overrun, that a lost traceback is reported, the
step count and survivor address, that the traceback reads only words written
in the current frame and never the word being written, that tracebacks start
only when the previous one has ended, a quiet idle state, the last flag only
in the flush and followed by no bit, the order of the butterflies, the best
state two clocks after the decision word, the bound of 1,768 between any two
compared metrics, the read stream, and that the path register holds every bit
to be released.

Verification
------------

The unit test viterbi_decode has its own encoder, CRC, channel and reference
decoder, written from the specification and the rules above. The encoder is
checked against its impulse response 11 10 11 11 00 01 11 and the CRC, which
starts at 0xFFFF, against the check value 0x29B1 for "123456789". The reference decoder keeps unbounded
metrics with a start penalty of 2^40. Every frame is compared bit for bit
against the reference, with the last flag, the number of bits and the
overruns. For frames of more than 64 steps the test also checks the 99-clock
bit latency, the flush timing and back-to-back flushed bits. The noise is
Gaussian on a soft amplitude of 16 before rounding and saturation.

.. list-table::
   :header-rows: 1

   * - Scenario
     - What is checked
   * - Eight frames of 0 to 24 random bytes with frame check and tail, no noise
     - Decoded bits equal the sent bits, frame check passes
   * - Streams of 1, 5, 6, 7, 58, 63, 64, 65, 66, 70, 128 and 129 steps
     - Decoded bits equal the sent bits
   * - Four frames with one soft value flipped every 12 to 20 steps
     - Decoded bits equal the sent bits
   * - Five frames with noise sigma 6, 10, 10, 14 and 20
     - Equal to the reference
   * - 300 uniform soft values in -32 to 31, 300 in -1 to 1, 200 zeros
     - Equal to the reference, through ties and wide metric spreads
   * - Pairs 63 clocks apart with noise, and a start 40 clocks before the
       first pair
     - Equal to the reference, no overrun
   * - Pairs 62 clocks apart, one pair 20 clocks after the previous one, a
       pair while idle
     - Bits out plus overruns equal the steps, last flag on the final bit
   * - Start with the first pair of a new frame in mid-frame, during the
       flush, and before the flush
     - New frame equal to the reference, 34 old bits before the mid-frame
       restart
   * - Abort in mid-frame, together with a pair, in the flush, and together
       with a start
     - Idle in the next clock, no bit and no overrun afterwards
   * - Reset in mid-frame, then a start with a pair in the first clock after it
     - Whole frame equal to the reference
   * - Empty frame, and an end in the clock of a start
     - No bit, and the end is ignored
   * - One frame of 1,023 bytes, no noise
     - Decoded bits equal the sent bits, frame check passes

The test passes for seeds 1 to 4. It runs in about a second after a build of
about fifteen seconds.

Known limits
------------

- The decoder is synthesized and laid out inside mnr_rx_payload (synthesis
  and layout guide), not on its own.
- The bit error rate against Eb/N0 has not been measured.
