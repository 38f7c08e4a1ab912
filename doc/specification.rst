Menorca-UWB specification
=========================

Menorca-UWB is a two-antenna impulse-radio ultra-wideband ranging baseband. It
runs on one clock of 332.8 MHz and moves three complex samples per clock in
every receive and transmit datapath, so the sample rate is 998.4 Msps. The three
samples of a clock are called lanes, and lane 0 is the earliest. This document
defines the air format, the time base and every fixed-point rule that the
bit-accurate reference model must repeat. The ports and registers are defined
in the Menorca-UWB interface guide.

Fixed numbers
-------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Chip
     - 2 samples (2.003 ns)
   * - Time unit
     - 1/128 chip (15.65 ps), 64 per sample, 192 per clock
   * - Time base
     - 40 bits, wraps
   * - Preamble code length L
     - 31 to 127 ternary elements
   * - Symbol
     - 8L samples (1,016 for L = 127)
   * - Preamble
     - 16 to 4,096 symbols
   * - Delimiter
     - 8 symbols
   * - Guard
     - 4 silent symbol periods
   * - Ranging sequence length P
     - 0, or 128 to 4,096 pulses in steps of 128
   * - Sequence pulse spacing
     - 128 samples
   * - Data period
     - 128 samples, 16 pulses
   * - Header
     - 16 field bits and 16 CRC bits, 8 data periods a bit
   * - Payload
     - 0 to 1,023 bytes, 16 CRC bits and 6 tail bits, rate 1/2, one coded bit a data period
   * - Carrier and clock offset
     - one offset for both, within +/-40 ppm

Time base
---------

The time base is a 40-bit counter in units of 1/128 chip. It is zero after
reset and adds 192 on every clock. Every time in the block is a value of this
counter. Two times are compared through their difference modulo 2^40, read as a
signed 40-bit number, so a wrap between two events is harmless. The host can
load the counter while the sequencer is idle (Menorca-UWB interface guide,
section Time base load). A loaded value should be a multiple of 64, so that
port times stay on sample boundaries.

The port time of a sample is the time base value in the clock in which the
sample stands at the ADC or DAC port, plus 64 times its lane. A testbench that
connects the DAC port to the ADC port with a delay of D samples therefore sees a
delay of exactly 64D units between the two port times.

Air format
----------

Pulses
~~~~~~

Every pulse sits on a chip boundary, which is an even sample. A pulse of
polarity +1, -1 or 0 is an impulse into the pulse-shaping filter below. The
transmitter places pulses only on every fourth chip, so two pulses are never
closer than 8 samples.

Preamble
~~~~~~~~

The host loads the code c[0] to c[L-1] into the code RAM. Element k of a
preamble symbol is a pulse of polarity c[k] on sample 8k of the symbol, and the
other samples of the symbol carry no pulse. The preamble repeats the symbol N
times, where N is the PRE_SYMBOLS register.

The code must have low periodic autocorrelation sidelobes, as a
maximal-length sequence has, for the first-path search and the consistency
check to hold. With a random ternary code the sidelobes of the estimate power
p (First path and timestamp) can exceed EARLY_FRACTION x p_max, and an early
copy in the sequence can then go unflagged.

Delimiter
~~~~~~~~~

The delimiter is 8 symbols. Symbol i is the preamble symbol multiplied by d[i].

.. list-table::
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - d[i]
     - -1
     - +1
     - -1
     - -1
     - +1
     - +1
     - +1
     - -1

The pattern sums to zero. Correlated against a stream of +1 decisions, then
the delimiter, then silence, its metric peaks at 8 and no other offset exceeds
2 in magnitude.

Guard and RMARKER
~~~~~~~~~~~~~~~~~

Four silent symbol periods (32L samples) follow the delimiter. RMARKER is the
first sample after the last delimiter symbol. Both timestamps refer to the
RMARKER of the frame.

Ranging sequence
~~~~~~~~~~~~~~~~

The sequence starts 32L samples after RMARKER. Pulse p (0 <= p < P) falls on
sample 128p of the sequence. Its polarity is bit p of the AES-128 counter-mode
keystream described under Sequence keystream, and its shape is that of a
preamble pulse. A frame with P = 0 has no sequence and the header follows the
guard. P must be 0 or a multiple of 128 up to 4,096, and any other value is
refused as a configuration error.

Data period and spreading
~~~~~~~~~~~~~~~~~~~~~~~~~

A data period is 64 chips (128 samples) and carries one bit b. Pulse k of the
period (k = 0 to 15) sits on sample 8k with polarity (1 - 2b) s[k].

.. list-table::
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - s[k]
     - +1
     - +1
     - +1
     - -1
     - +1
     - +1
     - -1
     - -1
     - +1
     - -1
     - +1
     - -1
     - -1
     - -1
     - -1
     - +1

Header
~~~~~~

The header starts 128P samples after the start of the sequence. It is 32 bits,
each sent as 8 identical data periods (1,024 samples), so the header lasts
32,768 samples. The 16 field bits go first, bit 0 first, and the 16 CRC bits
follow, CRC bit 15 first.

.. list-table::
   :header-rows: 1

   * - Field bits
     - Name
     - Meaning
   * - 9:0
     - LENGTH
     - Payload length in bytes, 0 to 1,023
   * - 13:10
     - MESSAGE
     - Message index within a ranging round, 0 to 15
   * - 15:14
     - RESERVED
     - Sent as zero, ignored on receive

Payload
~~~~~~~

The payload starts at the end of the header. Its bytes are sent bit 0 first,
followed by the 16 bits of the frame check, bit 15 first, and 6 zero tail bits.
This stream of 8B + 22 bits enters a K = 7, rate 1/2 convolutional encoder with
generators 171 and 133 (octal). The encoder starts in the zero state. For each
input bit it emits the 171 output first and the 133 output second. Each coded
bit fills one data period, so a payload of B bytes lasts 2(8B + 22) data periods.
A frame with B = 0 still sends the frame check and the tail.

The generator taps apply to the input bit and the six previous input bits, the
newest bit on the most significant generator bit.

CRC
~~~

Both checks use the polynomial x^16 + x^12 + x^5 + 1 (0x1021), processed one
bit at a time in transmission order, with no reflection and no final inversion.

.. list-table::
   :header-rows: 1

   * - Check
     - Initial value
     - Covers
   * - Header CRC
     - 0xFFFF
     - The 16 header field bits
   * - Payload frame check
     - 0xFFFF
     - The 8B payload bits

Pulse shape
~~~~~~~~~~~

The pulse-shaping filter is a real 7-tap FIR at two samples per chip, a raised
cosine with roll-off 0.5 scaled to 63. An impulse at sample n gives output
samples n to n + 6, and its peak is at n + 3 (a group delay of 192 units). The
transmitter drives the Q output with zero.

.. list-table::
   :header-rows: 1

   * - Tap
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
   * - h
     - -8
     - 0
     - 38
     - 63
     - 38
     - 0
     - -8

Because pulses are at least 8 samples apart, at most one pulse contributes to an
output sample and the output always fits 8 bits.

Sequence keystream
------------------

The key is 128 bits and the nonce 96 bits. The counter block for AES block j of
a frame is the nonce (bytes 0 to 11) followed by the 32-bit counter C0 + j in
big-endian order (bytes 12 to 15), where C0 is the frame's starting counter.
Pulse p uses block p div 128. Its bit p mod 128 counts from the most
significant bit of byte 0 of the AES output. A bit of 0 gives polarity +1 and a
bit of 1 gives -1.

The host writes the key and nonce into shadow registers and makes them active
with a commit command, which also loads the stored counter from the
COUNTER_BASE register. Every frame that carries a sequence takes C0 from the
stored counter as follows:

- A single transmit or receive uses the stored counter and then advances it by
  32, whether or not the frame was received.
- Message m of a ranging round uses the round base plus 32m, where the round
  base is the stored counter when the round starts. When the round ends, for
  any reason, the stored counter advances by 32 times the message count of the
  round.

The step of 32 blocks is fixed, so both ends of a round agree on every
message's counter even when a message is lost. A commit replaces the stored
counter and cancels a pending advance, and when a commit and an advance fall in
one clock the commit wins. The working key, nonce and C0 are captured when a
frame starts (transmit arming, receive enable, or a return to acquisition after
a header error), so a commit during a frame applies to the next frame.

One AES-128 core computes the keystream for both directions. The transmitter
owns it from its arming to the end of its frame, and the receiver from the
receive enable to the end of the reception. The sequencer never runs the two
at once, so they never share it. The core takes 21 clocks for a block and
starts the next block as soon as the current one is handed to its user. A block
serves 128 pulses, which last 16,384 samples (5,461 clocks), so the next block
is ready 5,440 clocks before its first pulse.

Transmitter
-----------

Launch
~~~~~~

A transmission is armed with a launch time T that is sample aligned (its low 6
bits are zero). T is the port time at which the first preamble impulse enters
the pulse-shaping filter, so the peak of the first pulse leaves the DAC port at
T + 192. Let d = (T - now) read as a signed 40-bit number, where now is the time
base value in a given clock.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - TX_LEAD_CLOCKS
     - 12
     - Clocks from the builder start to the first impulse at the DAC port
   * - TX_ARM_CLOCKS
     - 2
     - Clocks from the command register write to the arming of the transmitter

The transmitter is armed TX_ARM_CLOCKS clocks after the clock in which the
command write takes effect, and d at that earlier clock is called the arming
difference. A request whose arming difference is below 192 (TX_LEAD_CLOCKS +
TX_ARM_CLOCKS) is a late transmit. It sends nothing, counts once and ends the
operation. Negative differences are late too, so a time more than 2^39 units
ahead is late.

Otherwise the builder starts on the first clock in which d < 192
(TX_LEAD_CLOCKS + 1), and the first impulse reaches the DAC port TX_LEAD_CLOCKS
clocks later on lane (d - 192 TX_LEAD_CLOCKS) / 64. An immediate transmit uses
T = now + 192 (TX_LEAD_CLOCKS + TX_ARM_CLOCKS) at the clock in which the
command takes effect.

Transmit timestamp
~~~~~~~~~~~~~~~~~~

The transmit timestamp is T + 64 (8L) (N + 8) + 192 + TX_ANT_DELAY, modulo
2^40. It is the port time of the peak of the pulse that would stand on RMARKER.

The DAC port drives zero outside a transmission, and the DAC enable output is
high from the first to the last sample of the frame, including the filter tail.

Keystream capture
~~~~~~~~~~~~~~~~~

A frame with P > 0 takes its key, nonce and C0 at the arming. A KEY_COMMIT
whose command clock comes after the arming applies to the next frame. The
sequence changes neither the late rule nor the timestamp, because RMARKER lies
before it.

Payload source
~~~~~~~~~~~~~~

The payload is read by DMA from TX_BUF_ADDR into a FIFO, starting when the
transmitter is armed. When a byte is needed and the FIFO is empty, the
transmission stops at once, the DAC output returns to zero and the operation
ends with a transmit underrun.

Receive datapath
----------------

Each antenna's samples pass through conditioning, then the derotator, then the
correlator. The labelling unit gives every sample a tap number (0 to 8L - 1) and
a frame number. All later units work from these labels.

Conditioning
~~~~~~~~~~~~

The conditioning steps run in the order below on each lane of each antenna. All
shifts are arithmetic, and a right shift rounds toward minus infinity unless
rounding is stated.

.. list-table::
   :header-rows: 1

   * - Step
     - Rule
   * - Clip flag
     - A raw I or Q of -128 or +127 marks the sample clipped for the statistics.
   * - DC removal
     - The estimate e (24-bit signed per component, 16 fraction bits) is
       updated once a clock with s, the sum of the three raw lane values:
       e' = e + ((s * 2^16) >>> k) - ((3e) >>> k), with k = DC_SHIFT.
       Each lane outputs x - ((e + 2^15) >>> 16), using e before the update.
       With DC removal disabled, e stays zero.
   * - Impulse blanking
     - A sample with abs(I) + abs(Q) above BLANK_LEVEL (after DC removal) sets
       a hold count of BLANK_HOLD samples. A sample that is above the level,
       or is within the hold count after such a sample, is replaced by zero.
       BLANK_LEVEL = 0 disables blanking.
   * - Requantization
     - Each component saturates to -127 to +127.
   * - Notches
     - Two adaptive complex notches in cascade, as described under Notches
       below. A notch passes its input unchanged until it finds a tone.

The statistics accumulate, per antenna, the sum of I^2 + Q^2 and the count of
clipped samples over windows of 2^(AGC_WINDOW) clocks. They are taken from the
requantized samples ahead of the notches, so the AGC sees the interferer that
the ADC sees.

A window ends in the clock in which its count reaches 2^(AGC_WINDOW) - 1 or
more. A write that shortens AGC_WINDOW below the count of the running window
therefore ends that window in the next clock, so a window never runs past the
longer of the two lengths.

Notches
^^^^^^^

Each antenna has two notches in cascade and one search engine that serves
both. Notch 0 takes the requantized samples, and notch 1 takes the output of
notch 0. A notch mixes its input down with its own NCO, low-pass filters the
sum of the three mixed lanes to estimate the complex amplitude of a tone at
the NCO frequency, and subtracts that estimate, mixed back up, from every lane.
The search engine looks for a tone in a running average of the spectra of
64-sample blocks of the input of notch 1. When one bin pair holds a large
enough part of the power, the notch that the search served tunes its NCO to
the bin, measures the remaining offset with its own mixer, and then tracks the
tone by steering the NCO with the phase advance of the estimate. A tracking
notch keeps its tone while the power of its estimate stays a large enough part
of its input power. Input and output samples are 8-bit signed I and Q in the
symmetric range -127 to +127.

A notch is in one of three states. It searches (the reset state), it tunes,
or it tracks. While it searches or tunes, its estimate is zero and it passes
its input through unchanged.

A notch works on records. Record k is the three samples of the k-th clock after
the receive enable rose, so record 0 is the first. Record k of notch 1 is the
output of notch 0 for its record k, and the search engine takes the records of
notch 1 in the clock in which they enter notch 1. A record is valid when its
samples are valid, which excludes an RF settle time. While the receive path is
disabled, or while the notch's NOTCH_ENABLE bit is clear, the notch restarts:
it searches, P, F, the estimate a and the tracking window are zero, and every
sample passes unchanged. The search engine restarts while the receive path is
disabled. NOTCH_CONFIG and NOTCH_LEVEL must not change during a reception.

The filter applies the rules below to every record. All products are exact,
all shifts are arithmetic, and v(z) stands for z when z >= 0 and for -1 - z
when z < 0.

.. list-table::
   :header-rows: 1

   * - Step
     - Rule
   * - Phasors
     - The NCO holds a phase P and a frequency F, both 32-bit in units of
       2^-32 turn. Lane l uses theta = P + lF (mod 2^32), and P advances by 3F
       after each record. The table index is i = ((theta + 2^22) >> 23) mod
       512, and the phasor is w = (C[i], S[i]) with
       C[i] = round(64 cos(2 pi i / 512)) and
       S[i] = round(64 sin(2 pi i / 512)), rounded half away from zero.
   * - Mixing
     - d = x conj(w), so d_I = x_I C + x_Q S and d_Q = x_Q C - x_I S. D is the
       sum of d over the three lanes.
   * - Estimate
     - In a tracking record, a' = a + ((16 D) >>> mu) - ((3a) >>> mu) per
       component, with mu = NOTCH_MU. In a searching or tuning record, a' = 0.
       The estimate a is 20-bit signed and never wraps.
   * - Mantissa
     - r = a' >>> 8 per component (11-bit signed). With n the bit length of
       v(r_I) OR v(r_Q), the exponent is g = max(0, n - 8) and the mantissa is
       m = r >>> g per component (9-bit signed).
   * - Subtraction
     - e = m w, so e_I = m_I C - m_Q S and e_Q = m_I S + m_Q C. Each lane
       outputs sat(x - ((e 2^g + 2^7) >>> 8)), where sat limits to -127 to
       +127.

Note that the subtraction uses the estimate after the update by its own record.

A tracking record that is valid and was taken with the freeze input low, or
that settles (see Settle below), steers the frequency:

- D10 = D >>> 7 and a10 = a >>> 9, with a before the update of this record,
  both 10-bit signed,
- q = D10_Q a10_I - D10_I a10_Q, which is proportional to the phase advance of
  the estimate in this record,
- b is the bit length of v(a10_I) OR v(a10_Q), and 0 when that value is zero,
- the step is ((q 2^26) >>> (2b + NOTCH_FREQ)) mod 2^32.

The step of record k is added to F, and to the advance of P, from record
k + 10 on. Records that do not steer add nothing.

Search
""""""

The search engine serves one notch at a time, called its target. The target of
a record is decided when the record enters notch 1:

- notch 0 when its NOTCH_ENABLE bit is set and it took the record while it
  searched,
- otherwise notch 1 when its NOTCH_ENABLE bit is set, it searches in that
  clock, and notch 0 has reported FOUND in each of the 256 clocks before that
  clock or has its NOTCH_ENABLE bit clear,
- otherwise none.

A searching notch 0 passes its samples unchanged, so the engine sees its input.
A notch 1 target sees the input with the tone of notch 0 removed, and the wait
of 256 clocks keeps notch 0 settling on a new tone out of the run.

While the engine is idle, a valid record with a target starts a run, and its
number is w. The run takes block b (0, 1, 2 and so on) from record w + 67b,
and its sample n (0 to 63) is lane (n mod 3) of record w + 67b + (n div 3), so
a block takes 22 records and its last one gives lane 0 only. The run ends at
the first record whose target differs from that of record w, or at the first
record of a block that is not valid. The engine is then idle, and that record
can start the next run. Records between blocks need not be valid.

Each block is transformed by a 64-point decimation-in-frequency FFT in six
stages. The words are 12-bit signed per component, and the input of stage 0
is y_n = 8 x_n. Stage s (0 to 5) has the half span h = 32 >> s. For every
group start g (a multiple of 2h) and every t from 0 to h - 1 it takes the pair
y_(g+t) and y_(g+t+h), with z = y_(g+t) - y_(g+t+h), and writes

- y_(g+t) = (y_(g+t) + y_(g+t+h) + 1) >>> 1 per component,
- y_(g+t+h) = (u + 2^6) >>> 7 per component, where the table index is
  i = t 2^(s+3), u_I = z_I C[i] + z_Q S[i] and u_Q = z_Q C[i] - z_I S[i]
  (the phasor table above).

After stage 5, y_m is bin X_k with k the six bits of m in reverse order, and
X_k is close to (1/64) times the sum over n of 8 x_n exp(-2 pi sqrt(-1) nk / 64).
Every component stays within +/-1,500, so the words never wrap. After block b
the bin sums are

- T_k = T_k - (T_k >> 3) + X_k,I^2 + X_k,Q^2, with T_k = 0 before block 0,

and the power sum is E = sum over k of T_k. Both stay below 2^25, and E is
close to the sum of I^2 + Q^2 over the blocks of the run, each block weighted
down by 7/8 for every later block.

The engine decides on the sums after every block b from block 4 on. The
decision clock of block b is the clock in which record d = w + 67b + 160 enters
notch 1, and the decision is made when the run still holds at record d - 1.
The decision takes the pair sums U_k = T_k + T_((k+1) mod 64). Let k* be the
smallest k with the largest U_k, and let the bin c be k* when
T_k* >= T_((k*+1) mod 64), otherwise (k* + 1) mod 64. The sums hold a tone
when

- E >= 2048, and
- 256 U_k* >= NOTCH_FIND E.

A decision with a tone ends the run in its decision clock, the record of that
clock starts no run, and the target tunes. For notch 1 the tuning starts at
record d + 1, and for notch 0 at record d + 8, which are the first records to
enter each notch after the decision clock. The engine takes the enable
NOTCH_LATENCY clocks after notch 0, so notch 0 drops a decision when its own
enable was low in the decision clock or in any of the six clocks before it,
because the engine then still decided on records of the previous reception.

Tune
""""

Let j be the first tuning record. From record j on, F = c 2^26, and P keeps
running. Records j to j + 31 form four groups of 8 records. Each group sums
D over its valid records, and an invalid record adds nothing. With V_g the
group sum of group g shifted right by 8 (13-bit signed per component), the lag
sum is

- Z_I = sum for g = 1 to 3 of (V_g,I V_(g-1),I + V_g,Q V_(g-1),Q),
- Z_Q = sum for g = 1 to 3 of (V_g,Q V_(g-1),I - V_g,I V_(g-1),Q),

both 28-bit signed. Z is shifted right by max(0, n - 15), where n is the
bit length of v(Z_I) OR v(Z_Q), and the CORDIC steps of the receive control
guide with an input width of 16 bits give its angle A in 2^-16 turn, which is
the phase advance of the mixed tone over 24 samples. From record j + 72 on,
the notch tracks with F = (c 2^26 + ((10923 A) >>> 2)) mod 2^32. The tone lies
within half a bin of c, so A stays inside +/-0.2 turn and does not wrap.

Track and lose
""""""""""""""

A tracking notch sums the power I^2 + Q^2 of the three input lanes of every
valid record into a window power W. The first window starts at the first
tracking record. After 256 valid records the window closes, and the next one
starts from W = 0. With a' the estimate after the update by the closing record
and u = a' >>> 6 per component, the window holds its tone when

- W >= 3072, and
- 768 (u_I^2 + u_Q^2) >= NOTCH_LOSE W.

For a steady tone, abs(a) is 1024 times its amplitude per sample, so
(u_I^2 + u_Q^2) / 256 is its power per sample, and the rule compares the power
of the tone with NOTCH_LOSE / 256 of the power of the input.

.. list-table::
   :header-rows: 1

   * - Event
     - Rule
   * - Find
     - A decision of the search engine finds a tone. Its target tunes as given
       under Search and tracks from record j + 72, where j is its first
       tuning record.
   * - Lose
     - A tracking window without its tone closes at record k, and record k was
       taken with the freeze input low. From record k + 15 on, the notch
       searches. F keeps its value.
   * - Settle
     - A find whose last tuning record (j + 31) was taken with the freeze
       input high. Records j + 72 to j + 1095 (1,024 records) steer as if the
       freeze input were low. A lose ends the settling.
   * - Restart request
     - The last settling record (j + 1095) was taken with the freeze input
       high. The notch requests a restart in the clock in which record
       j + 1096 enters it.

A record is taken with the freeze input high when the freeze level is high in
the clock in which the record enters the notch. The receive controller holds
freeze high from a detection until the end of the reception, and a
reacquisition lowers it again. The notches therefore behave as follows.

- During acquisition they search, find and follow tones freely. A tone that
  dominates the input from the enable on is tracked by notch 0 from record 508,
  and the estimate settles within about 2^mu clocks. A second tone is searched
  for by notch 1 once notch 0 has tracked for 256 clocks.
- During the coherent accumulation of the channel estimate, the sequence and
  the payload, F stays fixed and no tone is lost, so a tracking notch is a
  fixed linear filter and every symbol of the accumulation sees the same
  filter. The estimate keeps running because it is part of that filter.
- A searching notch may still find a tone that starts after the detection,
  because an interferer left in the path would corrupt the estimate more than
  a change of the filter. It then settles: it steers through the freeze for
  1,024 records and then requests a restart. A restart request from any notch
  of either antenna acts on the receive control as a gain step whose new gain
  applies from the ADC port clock in which the request is made. During
  accumulation the estimator therefore restarts with a writing frame and the
  delimiter's decision count restarts, so the estimate holds only frames taken
  with the settled filter. The request is not a forced gain step, and it never
  counts AGC_RESTART.
- A request marks the frame unverified when its first sample at the new gain
  (the sample of the ADC port clock in which it is made) reaches the
  correlator input in one of two spans. The first runs from the clock of a
  candidate event up to and including the clock of its rejection, and a mark
  made there is cleared when the estimator starts a writing frame after it and
  before the confirmation. A request that meets a candidate which is then
  rejected spoils the frame it falls in, so the resumption writes and nothing
  stays marked. The second span is the 1,024 clocks after the clock of the
  confirmation event. A request there ends a settle that was running at the
  confirmation, so H holds frames taken while the notch was still steering. A
  request later than that ends a settle that began after the confirmation,
  for example for a tone that starts in the sequence, and H is clean, so it
  marks nothing. The timestamp group always comes after the second span.
  Every gain step that meets the first span marks the frame in the same way,
  forced or not, and an ordinary step whose accept comes after the detection
  follows the rule of a request in the second span as well.
- After a gain step the estimate follows the new amplitude within about 2^mu
  clocks. Records inside the settle time are invalid, so they neither steer,
  nor count in a tracking window, nor enter a block. Both tests compare powers,
  so they do not depend on the gain.
- With its NOTCH_ENABLE bit clear, a notch is bypassed. It keeps its latency of
  7 clocks and outputs its input unchanged.

NOTCH_STATUS reports for each notch whether it tracks (FOUND) and the upper 16
bits of F (FREQUENCY), which is the tone frequency in 2^-16 of the sample rate,
signed. A tuning notch reports FOUND low and the frequency of its bin.

The statistic 256 U_k* / E was measured with this fixed-point rule on 150
random draws of 40 blocks for each L = 31, 63 and 127, at every block from
block 3 on (5,550 decisions for each L). The draws are noiseless pulse trains
of a maximal-length preamble through two paths (the first path 0 to 6 dB down
and 1 to 4 samples earlier, random phases, peaks of 50 to 100). From block 4
on the statistic reached at most 75.4 (0.29, L = 63), so the margin under
the reset NOTCH_FIND is 4.6 (0.018). Block 3 reached 78.4 (L = 127), which is
why no decision is made before block 4. White noise gives 0.04 to 0.07. One
tone gives 0.81 to 1.0 of its share of the power,
so two equal tones 20 dB above white noise give 0.40 to 0.99 (0.49 at +0.11
and -0.14 of the sample rate), and one tone 3 dB above white noise gives at
least 0.35. The reset NOTCH_FIND is 80 (0.31), so a tone is found when it holds
at least about 0.39 of the input power, other tones included. A tone that
starts during a run enters the sums with the first block that holds it, so a
strong one is found at the decision of that block. On the lose side, a notch
that tracks one of two equal tones 20 dB above the noise measures
768 (u_I^2 + u_Q^2) / W at 122 to 130, a tone alone reaches 254, and white
noise alone stays below 3. The reset NOTCH_LOSE is 32 (0.125), which keeps one
of two equal tones and stays below the find level, so a tone that was just
found is not lost.

At the reset values (NOTCH_MU = 6, NOTCH_FREQ = 8), a tracking notch must
remove a continuous-wave tone by at least 30 dB. Its 3 dB width is 3 2^-mu
radians per clock on each side of the tone, about 2.5 MHz on each side at
NOTCH_MU = 6, and it halves for every step up in NOTCH_MU. A notch that finds
nothing passes its samples unchanged, bit for bit. Both notches are enabled
after reset.

Derotator
~~~~~~~~~

The carrier NCO holds a 32-bit phase in units of 2^-32 turn and a 32-bit signed
rate R per sample. In a clock with phase phi, lane l uses phi + lR, and the
phase advances by 3R. The table index is ((phi + lR + 2^23) >> 24) mod 256.
The constant table gives c[i] = round(255 cos(2 pi i / 256)) and
s[i] = round(255 sin(2 pi i / 256)). The derotated sample is

- I' = sat((I c + Q s + 128) >>> 8)
- Q' = sat((Q c - I s + 128) >>> 8)

where sat limits to -127 to +127. Both antennas use the same phase. The phase
is zero and R is CARRIER_RATE at receive enable, until acquisition loads R.
After that the carrier loop reloads R (see Tracking loops). A load changes the
rate and never the phase.

Clock NCO, labels and slips
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The clock NCO holds a timing phase tau (33-bit signed, units of 2^-32 sample)
and a 32-bit signed rate rho per sample. Once a clock, tau' = tau + 3 rho. If
tau' >= 2^31 the clock has a skip and tau' is reduced by 2^32. If tau' < -2^31
the clock has a repeat and tau' is increased by 2^32. A positive rho means that
the transmitter's clock is fast, so the received symbol is short and taps are
skipped.

The labels of a clock follow the previous label (tap t, frame f) one sample at a
time, wrapping from 8L - 1 to 0 and incrementing f at each wrap. A slip acts on
lane 0 only:

- On a skip, lane 0 advances by two taps instead of one. The tap passed over is
  the skipped tap of that clock, and the engine sees it with its frame number.
- On a repeat, lane 0 keeps the previous tap and frame and is flagged as a
  repeat. The engine ignores that lane.

The first sample after receive enable is tap 0 of frame 0 and tau is zero.
Samples marked invalid by the AGC settle time keep their labels. Acquisition
loads rho once, and the clock loop reloads it after that (see Tracking loops).

The tracking loops read the phase as tau16 = tau' >>> 16, in units of 2^-16
sample, where tau' is the reduced phase of the clock whose labels carry the
tap in question. Two phases are kept per frame for the last 8 frames, by
frame number:

- the reference phase of frame f, taken in the clock in which a lane that is
  not a repeat carries tap P_REF of frame f, or in which the skip passes over
  that tap,
- the boundary phase of frame f, taken in the same way for tap 0.

A later clock that carries the same tap and frame again (after a label jump)
replaces the value.

The boundary time of frame f is the ADC port time of the sample labelled tap 0
of frame f (or, when tap 0 was skipped, that of the sample labelled tap 1 less
64). The labelling unit keeps the boundary times of the last 16 frames by frame
number.

Correlator
~~~~~~~~~~

For each antenna and each sample n in arrival order, the correlator forms

y[n] = sum over k < L of c[k] x[n + 8k]

from the derotated samples, in full precision (15-bit I and Q). The output y[n]
carries the label of x[n]. It is valid only when every sample of its window
(x[n] to x[n + 8(L - 1)]) is valid, so a gain step or settle time also marks
the outputs whose windows reach into it. y[n] is known only when
x[n + 8(L - 1)] has arrived, so the units after the correlator run about one
symbol behind the input.

Accumulation engine
~~~~~~~~~~~~~~~~~~~

The engine of each antenna holds one 64-bit word per tap, in eight banks by
tap mod 8 with row tap div 8. It runs in one of two modes.

.. list-table::
   :header-rows: 1

   * - Mode
     - Word
     - Update for each valid, non-repeat lane with tap t
   * - Acquisition
     - bits 63:46 previous y (9-bit I, 9-bit Q), bits 45:0 D (23-bit I, 23-bit Q)
     - u = (y + 2^(a-1)) >>> a per component, a = ACQ_SHIFT (no rounding
       term when a = 0). v = sat9(u >>> e) per component, with
       e = max(e_f, e_s), where e_f is the frame shift (see Acquisition,
       Frame shift), e_s is the smallest shift (0 to 7) that puts both
       u_I >>> e_s and u_Q >>> e_s within -256 to +255, and sat9 limits to
       -255 to +255. D += v conj(previous). Previous := v.
   * - Estimator
     - bits 53:27 H I, bits 26:0 H Q (27 bits each), bits 63:54 zero
     - H += y

An accumulation runs over whole frames. Its first frame writes instead of
adding (D := 0 and previous := v in acquisition, H := y in the estimator), so no
clear pass is needed. A tap skipped in a writing frame is written as zero. A
sample that is marked invalid contributes nothing, and in a writing frame its
tap is written as zero.

Acquisition
~~~~~~~~~~~

Acquisition accumulates D over blocks of S = ACQ_BLOCK symbols (1 to 32).
Frames here are frames of the correlator output stream. A frame that contains
an invalid output, or a label jump, is a dead frame. The first whole frame after
receive enable and the first whole frame after a dead frame are store-only
frames: they write previous := v and D := 0 for every tap, so that no product
mixes a symbol taken before a gain step with one taken after it. The block's S
accumulating frames follow the store-only frame, and the first of them also
writes (D := v conj(previous)). A dead frame inside a block restarts the block
in the same way.

Frame shift
^^^^^^^^^^^

Each engine has one frame shift e_f, which every acquisition update of a frame
uses as the least shift of v. It is set when the frame starts, from the samples
of the frame before.
A frame starts at the first engine position (a non-repeat lane, or a skipped
tap, which comes before lane 0 of its clock) whose frame label differs from
that of the position before it. The frame before is the previous frame in this
order, whatever mode the engine was in during it. Let m be the bitwise OR of
u_I and u_Q over every valid, non-repeat sample of that frame, each component
complemented (bitwise NOT) when negative, with u formed as in the table above
from the ACQ_SHIFT in force. With b the highest set bit of m, e_f = b - 7
when b is 8 or more, and e_f = 0 otherwise (also when m is zero). This is the
smallest shift that brings every component of u in the frame before within
-256 to +255, and it never exceeds 7. The first frame after receive enable uses
e_f = 0. The two antennas keep their own frame shifts.

On a preamble of steady level no sample needs more than e_f, so every tap of a
frame takes the same shift and v keeps the order of the magnitudes across
taps. A strong peak therefore cannot lose the peak search to a weaker
neighbour. A sample that grew beyond the frame before, for example in the
frame after the preamble starts, takes its own larger shift e_s instead of
being clipped, so its angle is kept for the carrier estimate.

During the last frame of a block both engines stream the magnitude of
D_A[t] + D_B[t] to the detector, with mag(x) = max(abs(I), abs(Q)) +
(min(abs(I), abs(Q)) >> 1). The detector keeps the maximum M, its tap t_max
(the earliest on a tie) and the sum Z over all 8L taps. It detects when

- M >= ACQ_THRESHOLD, and
- with CFAR enabled, 16 (8L) M >= ACQ_ALPHA Z.

A detection arms acquisition and loads nothing yet. While acquisition is
armed, the frame at phase 2 of a block (the second accumulating frame after
the block start) is streamed as well, also after RX_WINDOW has passed, and the
search does not end at the window before that decision is made. The next
decision after the arming one confirms. It loads the rates and the jump from

- its own t_max, angle and M when it detects, is not refused and its frame is
  not dead, or
- the arming decision in every other case.

When the confirming decision loads its own values and its t_max lies within
one tap of the arming t_max (modulo 8L), its angle is taken of
(D_arm + D_conf) >>> 1 per component instead of D_conf, where D_arm and D_conf
are D_A + D_B at the two decisions' t_max. A block that held the preamble
throughout thus keeps its S products in the carrier estimate.

When the confirming decision loads its own values and its t_max lies two to
four taps from the arming t_max (modulo 8L), the confirming frame is also read
at the arming t_max. There D_at is D_A + D_B of the confirming frame, and M_at
is mag(D_at). Both are zero when no streamed lane of the frame carries that
tap. When 4 M_at >= M, where M is the maximum of the confirming decision, the
angle is taken of (D_arm + D_at) >>> 1 per component instead of D_conf. The
tap, M and the jump stay those of the confirming decision. Two paths of nearly
equal power can trade the peak from one block to the next, and the arming
block's S products on one path measure the same rotation as the two products of
the confirming frame on the other. A block that the preamble entered in its
last frames usually peaks where the confirming frame holds no path, so its
angle is not used. The bound of four taps also keeps such a peak out when a
weaker path of the channel happens to lie under it further away.

Acquisition is then no longer armed. With ACQ_BLOCK at 1 or 2 the confirming
decision is the ordinary decision of the next block. A receive enable or a
return to acquisition clears the armed state.

Everywhere else in this document a detection means the loading decision. The
sequencer's detect event, the AGC freeze and the notch freeze all follow it,
and an arming decision changes nothing outside acquisition.

The confirmation moves the earliest load to the frame at phase 2 after the
first block, which is frame S + 3 when frame 0 is dead. The estimator then
starts four frames later, and its estimate must hold at least two preamble
frames. A preamble of N symbols whose first sample reaches the ADC E whole
frames after the receive enable is therefore received when E + N >= S + 9 and
can be missed when E + N is smaller. For the shortest preambles you should open
the window early enough or lower ACQ_BLOCK.

The confirmation is needed because a block that the preamble enters during its
last frame or two holds no product of two whole preamble windows. At the true
tap the preamble window meets a window of noise, while at the taps up to a
symbol after it a window that holds only the first elements of the preamble
meets a sidelobe of the next frame. Those products can exceed the one at the
true tap, and their angle is unrelated to the carrier. D of the next block,
restarted at the block start, holds at least one product of two whole preamble
windows at the true tap by its second accumulating frame.

On a loading decision the carrier offset per symbol is the angle of D_A + D_B at t_max,
a 16-bit value in units of 2^-16 turn from a CORDIC. It measures what is left
after derotation at the current rate, so the carrier rate becomes
R' = R + ((angle RECIP[L]) >>> 8), where R is the carrier rate last loaded
into the derotator before the decision and RECIP[L] = round(2^24 / (8L)) comes
from a constant table. R is CARRIER_RATE from the receive enable and then
follows every load, by acquisition or by the carrier loop. After a return to
acquisition, R is therefore the carrier loop's last rate, at which the
derotator still runs. The clock rate becomes rho = (R' CLOCK_RATIO) >>> 16, where
CLOCK_RATIO is the sample rate over the carrier frequency in units of 2^-16.
The frame shift keeps the angle of v when the correlator peak exceeds
255 x 2^ACQ_SHIFT. Clipping I and Q apart would pull the angle of a strong
peak towards the axes and diagonals by an amount that depends on the carrier
phase, and the carrier estimate of a strong frame would then be several ppm
off. On a preamble of steady level the angle is therefore within the CORDIC's
2^-12 turn plus the rounding of v.

The frame
counter is re-phased so that t_max becomes tap P_REF. This is done by adding
(P_REF - t_max) mod 8L to the tap of the next label, without changing the frame
number, and the frame that contains the jump counts as invalid for every
accumulation.

Once a detection has loaded the rates, acquisition refuses later detections
of the same receive enable whose jump (P_REF - t_max) mod 8L is 0, 1 or 7
modulo 8, until the refusal ends. Every pulse of a frame (preamble, delimiter,
sequence, header and payload) sits on chips 4k, so the acquired frame's later
pulses keep the 8-sample grid that the first detection put through P_REF, and
its peaks fall on the refused taps, the taps t whose (t - P_REF) mod 8 is 0, 1
or 7. Each decision also sums the magnitude over the refused taps of its frame
into Z_R, as it sums every tap into Z. A refused detection neither arms nor
loads, and acquisition goes on as after a block without detection.

The refusal ends at the first decision after the load with 2 Z_R < Z, and
that decision is not refused. Every decision counts, also one that detects
nothing and one on a dead frame, and a decision with Z = 0 does not end the
refusal. The loading decision sets the refusal whatever its own Z_R, and so
does every later load. A loss of lock before the delimiter confirmation (see
Tracking loops) also ends the refusal, so that the next detection of the same
frame can load again. A loss after the confirmation (Loss of lock after the
delimiter) does not end it.

Noise alone puts about 3/8 of Z on the refused taps. A header or payload on
the grid puts a pulse under every refused tap and almost nothing between them,
because the pulse shape is zero two samples from its peak, so while the
abandoned frame is on the air well above the noise its data keeps the refusal
standing, and a return to acquisition cannot lock onto it. A strong remaining
preamble or delimiter does the same through its peak. Once that frame has
ended, or when the acquisition was made on noise, the first decision on noise
ends the refusal, and a later frame on the same grid is acquired. On a
noiseless input Z is 0 once the frame has ended, so no decision on the empty
air ends the refusal.

A frame other than the acquired one has its peak on the refused taps with a
probability of 3/8, for example a frame from another transmitter or the real
frame after an acquisition on noise. Once its preamble puts half of Z on the
refused taps, it keeps the refusal standing in the same way, and the frame is
missed. This happens when its preamble is already that strong at the first
decision after the return, or when it follows the abandoned frame so closely
that no decision sees noise alone between the two.

P_REF must lie from 1 to 8L - 62, because the estimator must stop at the end
of the candidate's frame. Let t be the clock in which the correlator output
carrying tap P_REF + 1 of frame s enters the engine. The record of frame s is
presented in clock t + 6 (Tracking loops, Update timing), the delimiter
reports the candidate in clock t + 19, and the receive controller presents the
stopped policy from clock t + 21. The engine samples the policy in the clock
after the first position of frame s + 1 enters it, so that position must enter
in clock t + 20 or later. The taps P_REF + 2 to 8L - 1 fill 8L - P_REF - 2
lanes, and a skip of the clock NCO can take one of them away. With tap
P_REF + 1 on lane 0 and one skip, tap 0 of frame s + 1 enters in clock
t + floor((8L - P_REF - 2) / 3). That is t + 20 at P_REF = 8L - 62, which
leaves no clock of margin, and 8L - 61 would be one clock late. Two skips
within 61 taps cannot occur at 40 ppm. At P_REF = 0 the last reference tap is
tap 8L - 1, which is too late as well. RX_START and ROUND_START are refused
with CONFIG_ERROR when P_REF is 0 or above 8L - 62, and also when
RX_DELIM_LIMIT is above 4,112, because longer accumulation of a full-scale
preamble-like input could overflow the 27-bit estimate.

Channel estimator
~~~~~~~~~~~~~~~~~

The estimator's first frame is frame f_j + 2, where f_j is the frame of lane 0
in the clock in which the label jump takes effect. Its correlator window lies
wholly after the rate update.
It accumulates H over whole frames and counts them (the accumulated frame
count F) until the delimiter unit stops it at the end of a frame. A forced gain
step during accumulation restarts it with a writing frame and restarts the
delimiter's decision count. A forced gain step after the delimiter has been
confirmed leaves H alone and marks the frame unverified. A forced gain step
while a candidate is pending leaves H alone. If that candidate is rejected,
the estimator resumes with a writing frame, which restarts the accumulation
and the delimiter's decision count, so no estimate mixes two gains. If the
candidate is confirmed, H is final and holds one gain, but the sequence is
taken at the new gain, so the frame is marked unverified (see Notches for the
span and the clearing by a writing frame). A step whose first sample reaches
the correlator input in the clock of the candidate event itself counts as
during accumulation for AGC_RESTART and the restart, and as meeting the
candidate for the mark.

A forced gain step is during accumulation when the first sample taken at the
new gain reaches the correlator input after the start of the estimator's first
frame, while no delimiter candidate is pending or confirmed. It comes after the
stop when a candidate is pending or confirmed at that moment. A forced step
before the estimator's first frame restarts nothing and is not counted.
AGC_RESTART counts every forced gain step during accumulation, one count per
step, also when several steps fall into one frame or into adjacent frames. A
restart caused by a settle time or by a notch restart request is not counted.

Delimiter
~~~~~~~~~

Once a frame, the engine passes y and H at taps P_REF - 1, P_REF and P_REF + 1
of both antennas to the delimiter unit. The decision of the frame is

z = sum over the six taps of (y_I H_I + y_Q H_Q),

formed exactly from the whole 27-bit H, and DELIM_SHIFT does not enter it.
A weight shifted down to 16 bits rounds to zero or one while H is still small
(a short code, a weak signal or few accumulated frames), and a window of such
decisions can pass the threshold on a few noise values.

The metric of the latest frame s is M_s = sum over i < 8 of d[i] z[s - 7 + i],
and its reference is the magnitude of the same window,
Q_s = sum over i < 8 of abs(z[s - 7 + i]). Frame s is a candidate when

- at least 8 decisions have been made since the estimator started or
  restarted,
- M_s > 0, and
- 256 M_s >= DELIM_BETA Q_s.

A delimiter that lines up with the window gives M_s = Q_s, while the pattern's
sidelobes against the preamble and the guard stay at or below a quarter of Q_s.
Because the reference comes from the window itself, it follows the growth of
H and needs no history. The candidate is confirmed when the metric of the next
frame is below M_s. If it is not, and the next frame is a candidate itself, it
replaces the first one. Otherwise the candidate is rejected and the estimator
resumes. When a candidate is confirmed, the frame it names is the last
delimiter symbol, and RMARKER is the boundary time of the frame after it.

The delimiter timeout and the receive window are compared with the frame label
of the decision being made, and a candidate that is pending when the limit is
reached finishes its confirmation.

A loss of lock reported by the tracking loops (see Tracking loops, Loss of
lock) before the confirmation ends the preamble in the same way as a delimiter
timeout. The receive controller raises delim_timeout to the sequencer in the
clock after the report, so inside an open receive window DELIM_TIMEOUT is
counted and acquisition starts again, and otherwise the receive ends with a
delimiter timeout. A loss after the confirmation ends the frame instead (see
Loss of lock after the delimiter).

Tracking loops
~~~~~~~~~~~~~~

A second-order carrier loop reloads the derotator rate R and a second-order
clock loop reloads the clock NCO rate rho. Both start from the rates that
acquisition loads. Because one reference drives both offsets, the clock loop
adds its own correction to the clock rate that the carrier loop implies.
Every value below is a signed two's-complement integer and every sum and
product is exact unless a width is given. A right shift >>> is arithmetic and
rounds towards minus infinity, with no rounding term unless one is written.
R, rho, I_c, F and I_t are 32-bit values that wrap modulo 2^32 like the NCO
registers.

Preamble detectors
^^^^^^^^^^^^^^^^^^

The loops use the engine's record of each estimator frame (a frame to which
the engine applied the estimator mode). For antenna a and d = -1, 0, +1, let
y_d = Y_d >>> k_y and h_d = H_d >>> k_h, where Y_d and H_d are the record's
correlator output and estimate at tap P_REF + d. The shift k_y is the
smallest one (0 or more) that brings all twelve components of the Y values
into -2^15 to 2^15 - 1. It follows from the bitwise OR of the components,
each complemented (bitwise NOT) when negative: with b the highest set bit of
that OR, k_y = b - 14 when b is 15 or more, and 0 otherwise. k_h is found in
the same way from the twelve H components. Because the errors below are
angles, the shifts do not change their scale, and a strong signal cannot
saturate the detector. Let Re(u, v) = u_I v_I + u_Q v_Q. Summed over both
antennas,

- c_I = sum over d of Re(y_d, h_d), whose sign is the symbol decision,
- c_Q = sum over d of (y_Q,d h_I,d - y_I,d h_Q,d),
- E = Re(y_0, h_(-1)) - Re(y_0, h_(+1)) + Re(y_(+1), h_0) - Re(y_(-1), h_0).

Each sum fits 36 bits. With s = -1 when c_I < 0 and s = +1 otherwise, the
carrier error theta_c is the CORDIC angle of (s c_I, s c_Q) and the timing
error theta_t is the CORDIC angle of (s c_I, s E). Both use the CORDIC steps
of the receive control guide with 36-bit inputs (u is a 36-bit number and k
its count of leading zeros), and both angles are read as signed 16-bit values
in 2^-16 turn. E compares the cross-correlation of y and h one tap late and
one tap early, so it is zero when y is a real multiple of H, whatever the
shape of H. Because s flips the -1 symbols of the delimiter, they do not kick
the loops by half a turn.

Phase sums
^^^^^^^^^^

For every record of an estimator frame f, whatever the loop state and
whether or not the loops use the record, the unit updates a phase sum S and a
frame count N with the reference phase tau16_f of frame f (see Clock NCO,
labels and slips). In a frame that the engine writes instead of adding,
S = tau16_f and N = 1. In any other estimator frame, S = S + tau16_f and
N = N + 1. The unit also keeps the phases and frame numbers of the eight
newest estimator frames since the last writing frame, for the timestamp
correction.

The template phase is tau_H = div(S, N), formed from the updated S and N,
where div(a, b) = sign(a) floor((abs(a) + floor(b / 2)) / b), which rounds
halves away from zero. It is formed by a sequential divider, not a divide
operator.

The pulse of frame f sits in label space at its true position less tau16_f,
while H holds the mean of those positions. The clock error therefore refers
the early-late measure to the signal's own time,

eps = sat16(tau_H - tau16_f - ((129 theta_t) >>> 4)),

in 2^-16 sample, where 129/16 is the slope of theta_t against delay in samples
for the specification's pulse and sat16 limits to -32,768 to +32,767. A
positive eps means that the pulse came early, so rho must grow.

Loop filters
^^^^^^^^^^^^

The loops keep a carrier integrator I_c, a clock integrator I_t and the
implied clock rate F. Let A(x) = (x CLOCK_RATIO) >>> 16 be the acquisition's
rule, with x signed and CLOCK_RATIO unsigned, taken modulo 2^32. A preamble
update first forms the rate steps that would remove each error within one
symbol,

- a_c = (theta_c RECIP[L]) >>> 8 and a_t = (eps RECIP[L]) >>> 8,

with RECIP[L] the acquisition's reciprocal table, and then, in this order,

- I_c = I_c + (a_c >>> CARRIER_KI) and F = A(I_c), with the new I_c,
- R = I_c + (a_c >>> CARRIER_KP),
- I_t = I_t + (a_t >>> CLOCK_KI),
- rho = F + I_t + (a_t >>> CLOCK_KP), with the new F and I_t.

The proportional term therefore moves the phase by 2^-CARRIER_KP of the
error over the symbol until the next update, and the integral term by
2^-CARRIER_KI, whatever the code length.

An acquisition load sets I_c to the loaded carrier rate, F to the loaded clock
rate and I_t to zero, and the load reaches the front in its own clock.

The sign-corrected detector reads a carrier error modulo half a turn, so the
loops follow a change of the offset only while the phase error stays within a
quarter turn. Until the integrator catches up, a sudden change that turns the
phase by delta turn a symbol leaves an error of about delta 2^CARRIER_KP. At
the reset gains a sudden change of up to 1/64 turn a symbol (1.9 ppm on an
8 GHz carrier at L = 127) is followed, and a larger one slips the loop by half
turns. The loss of lock below catches such a slip.

Loss of lock
^^^^^^^^^^^^

Every preamble symbol is +1, so a used preamble record with c_I < 0 shows a
carrier phase error beyond a quarter turn. The unit keeps this flag for the last
eight used preamble records since the acquisition load. When six or more of
them are set after an update, the lock is lost. That update loads nothing, the
state becomes Off, and the NCOs keep the rates they run on until the next
acquisition load. The unit reports the loss to the receive controller in the
clock in which the loads of the update would have been presented (r + 64).
The loss belongs to its update, so an event that drops the update in flight
drops the loss with it, and the flag of a dropped record is not kept. The
delimiter has four -1 symbols, so it needs two wrong decisions besides to
cause a loss. A loop that slips by half a turn locks onto the -1 half-plane
and sets the flag on the following records until H has turned with it.

The confirmation clears the flags, and the used sequence records then fill
the same window of eight. A sequence record, whose keystream polarity is
removed, is flagged when c_I < 0 or abs(theta_c) > 12,288 (3/16 turn). When
three or more of the last eight flags are set after an update, the lock is
lost, and the update, the state, the NCOs and the report follow the rules
above. A loop that keeps slipping sweeps its error across the whole range and
flags about 5/8 of its sequence records, while a tracking loop at -15 dB
flags almost none.

Data records are flipped by their own decisions, so theta_c reads the carrier
error modulo half a turn and lies within -16,384 to +16,384. A loop still
pulling in after a short preamble can carry 0.2 turn into the header, so the
size of the error is not a sign of a slip. A slip is seen instead as a jump of
the read error across the quarter turn. Data records set no flag and do not
enter the window. The unit keeps theta_p, the theta_c of the last data record
whose update was not dropped, a mark that theta_p is held, and a signed wrap
count W. For every used data record with theta_p held, the change
d = theta_c - theta_p is formed exactly (17 bits):

- d < -16,384 is an upward wrap (the error passed +1/4 turn), and W = W + 1,
- d > +16,384 is a downward wrap, and W = W - 1,
- otherwise, and when theta_p is not held, W does not change.

When W is +2 or -2 after an update, the lock is lost, and the update, the
state, the NCOs and the report follow the rules above. When the update stands,
theta_p takes the record's theta_c, the mark is set and W keeps its new value. An update
dropped by an event changes none of them. The confirmation, an acquisition
load and receive enable low clear the mark and set W to zero.

A loop that keeps slipping by delta turn a record (1,024 samples) wraps in
one direction about every 0.5/delta records, so the lock is lost at its second
wrap. By the loop equations at the reset gains this takes about 27 records at
delta = 0.035, 9 records at 0.08 (a step of 10 ppm on an 8 GHz carrier) and 4
to 8 records from 0.1 to 0.2. A noise excursion past the quarter turn and back
gives a wrap and its return, which cancel. A data loop that slips by half a
turn once and locks again is not seen, because its decisions turn with it,
and neither is a step of the offset worth less than about 0.03 turn a
record, after which the loop slips at most once before its integrator
catches up. Near 1/4 turn a
record the read error aliases, and the loss can take tens of records. The
header CRC or the frame check then fails.

Update timing
^^^^^^^^^^^^^

The engine presents the record of a frame in clock r, 6 clocks after the clock
in which the correlator output carrying the last of taps P_REF - 1 to
P_REF + 1 enters the engine. The delimiter unit reports a candidate, rejection
or confirmation from that record in clock r + 13. The sequence unit presents
the record of an AES block 5 clocks after the front output clock that carries
the block's last sample at window tap S_PRE + 1. The header demodulator
presents a data record 19 clocks after its RAKE starts on the last bit or
period of the record's span. The RAKE starts on a bit or period in the latest
of these clocks: 5 clocks after the front output clock that carries the first
counted sample after it, 2 clocks after the RAKE issues the last of the 16
terms of the previous bit or period, and 2 clocks after the first-path unit
loads the weights. On a steady stream a data record therefore comes 24 clocks
after the front output clock that carries the first counted sample after its
span. Both loads of an update from
a record presented in clock r (R and rho) are presented to the front in clock
r + 64, and the front uses the new rates from clock r + 69 on, by its rule for
rate loads (a load in clock n applies from clock n + 5). The loops use one
record at a time. A record is used when all of these hold in clock r:

- the state (below) takes records of its kind,
- TRACK_ENABLE is set,
- no update is in flight (none was used in clocks r - 63 to r - 1), and no
  timestamp correction is waiting for or using the divider,
- no event listed below falls in clock r.

Preamble records come once a frame, at least 83 clocks apart, and data
records 1,024 samples apart, so in practice only a record that meets an event
is passed over. A passed-over record still
updates the phase sums.

These events, in falling priority, change the state and drop every update in
flight (its integrator changes included): receive enable low, an acquisition
load, the receive controller's delim_timeout to the sequencer (see Delimiter)
or a seq_rx_reacquire from the sequencer, a delimiter candidate, a rejection
and a confirmation. When several fall in one clock, the highest one decides
the new state. The delim_timeout and seq_rx_reacquire put the loops in Off, so
no load and no loss of lock follows a return to acquisition.

Loop states
^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - State
     - Entered on
     - Updates
   * - Off
     - Reset, receive enable low, a delim_timeout, seq_rx_reacquire, or a loss
       of lock
     - None. After an enable the front runs on CARRIER_RATE and CLOCK_RATE
       until acquisition loads its rates.
   * - Track
     - An acquisition load, or a rejection in Hold
     - Both loops on every used record of an estimator frame. A rejection
       loads nothing, so the hold rates stay until the next update.
   * - Hold
     - A candidate in Track or Hold
     - None. In clock c + 1, where c is the clock of the candidate, R = I_c
       and rho = F + I_t are presented to the front, dropping the
       proportional terms. A replacing candidate repeats this load.
   * - Sequence
     - A confirmation with STS_PULSES above zero
     - Both loops on every used sequence record, with the sequence shifts
   * - Data
     - A confirmation with STS_PULSES zero, or a data record in Sequence
     - Both loops on every used data record, until receive enable falls

A candidate in Off, Sequence or Data leaves the state as it is.

Sequence updates
^^^^^^^^^^^^^^^^

A sequence record is presented once for every AES block j of the sequence,
after the last sample of pulse 128j + 127 at tap S_PRE + 1 of the sequence
window. It holds, for each antenna and d = -1, 0, +1, the sum of b_p x over
the 128 pulses p of the block at window tap u = S_PRE + d, formed by the
rules of Sequence estimate but starting from zero in every block. The
detectors use it in place of Y, against the H of the last estimator record,
with the shifts, sums and sign s of Preamble detectors.

The labels follow the clock NCO, so within a block the pulses drift against
the labels only by the rate error that is left, and the record stands for
the middle of the block. Its reference phase is

tau16_r = wrap16(tau16_b - ((127 rho) >>> 10)),

where tau16_b is the phase tau' >>> 16 of the clock 5 clocks before the
record (the front output clock whose labels carry the block's last sample at
window tap S_PRE + 1) and rho is the clock rate that the unit last presented
to the front. This is the phase 8,128 samples earlier at that rate, which is
the mean position of the block's pulses at tap S_PRE to within one sample.
The clock error is

eps = sat16(tau_D - tau16_r - ((129 theta_t) >>> 4)),

with tau_D as in Data updates. The rate steps that would remove each error
within the 16,384 samples of the block are

- a_c = 4 theta_c and a_t = 4 eps,

and the loop filters then run as for a preamble update, with the shifts
SEQ_CARRIER_KP, SEQ_CARRIER_KI, SEQ_CLOCK_KP and SEQ_CLOCK_KI in place of
CARRIER_KP, CARRIER_KI, CLOCK_KP and CLOCK_KI. The update is presented with
the same 64-clock latency. Because theta_c lies within a quarter turn and eps
within half a sample, abs(a_c) <= 2^16 and abs(a_t) <= 2^17, and no limit is
needed.

A block whose span holds a skip or a repeat mixes pulses on both sides of the
wrap of tau', so its sum stands for the mean of the reduced phases of its
pulses rather than for tau16_r, and its eps can be off by up to half a sample
(0.3 sample for a skip 30% into the block). At 40 ppm about two blocks in
three hold a slip. The error changes sign with the place of the slip in the
block, and at the reset shifts it moves the pulse by at most 0.03 sample in
the next block.

The update of the last block, j = P/128 - 1, loads the integrators alone.
I_c, F and I_t are updated as above, and then R = I_c and rho = F + I_t are
presented. A proportional term turns the phase back over the block that
follows it, and after the last block it would stay in the rates until the
first data update. The blocks are counted from zero at the confirmation, one
for every sequence record presented, whether or not it is used.

One block spans 16 symbols at L = 127, so with the preamble shifts the loops
would keep 1/16 of their preamble bandwidth in time, and the carrier loop
could follow at most 1/64 turn a block. At the reset sequence shifts the
carrier loop removes the whole phase error of a block over the next block
and its integrator takes 1/8 of the rate step, and the clock loop removes
1/16 of the timing error with a damping of about 1. With the acquisition
1.2 ppm off at L = 127 and 30 preamble updates, the preamble leaves about
0.57 ppm (0.075 turn a block on an 8 GHz carrier). The first two blocks then meet a phase error of
about 1/8 turn against H, which the following blocks take out, and the
sequence check and the header are not affected.

Data updates
^^^^^^^^^^^^

Through the header and payload the loops are decision directed. The header
demodulator presents a data record for every header bit and for every group of
eight payload periods, counted from the first period. A last group of fewer
than eight periods gives no record. Every record therefore spans 1,024
samples. For antenna a and d = -1, 0, +1, the record holds

X_d = sum over the bits or periods k of the span of z_k x_(k,d),

where x_(k,d) is the tap sum of bit or period k at weight index 2 + d (tap
P_REF + d), that is the sum of s[k] times the sample over the samples of k that
belong to that weight, and z_k = -1 when the soft value of k is negative and +1
otherwise. The record also carries tau16_e, the phase tau' >>> 16 of the clock
whose labels carry the first counted sample after the span.

The detectors use X in place of Y, against the H of the last estimator record,
with the shifts, sums and sign s of Preamble detectors. The record refers to
the middle of its span through

tau16_r = wrap16(tau16_e - (rho >>> 7)),

where rho is the clock rate that the unit last presented to the front (an
acquisition load included) and wrap16 keeps the low 16 bits as a signed value,
so tau16_r is the phase 512 samples earlier at that rate. The clock error is

eps = sat16(tau_D - tau16_r - ((129 theta_t) >>> 4)),

where tau_D is tau_mean = div(S_w, N_w) of First path and timestamp, formed
at the confirmation, because H holds the delimiter frames with their pattern
weights. When N_w is below one, tau_D = div(S, N). The rate steps that would
remove each error within the 1,024 samples of the span are

- a_c = 64 theta_c and a_t = 64 eps,

and the loop filters then run exactly as for a preamble update, both
integrators included, with the same 64-clock latency. The shifts remove the
same fraction of the error in every update as in the preamble. At L = 127 the
span is 8 samples longer than a symbol, so the loop bandwidths in time are
within 1% of those of the preamble. At a shorter code they are 8L/1,024 of
them (a quarter at L = 31).

Track enable
^^^^^^^^^^^^

TRACK_ENABLE is read in the clock of each record and each candidate. With it
clear, no record is used and no hold load is made, so I_c, F and I_t keep
the values of the acquisition load, the NCOs keep the acquisition rates and
RX_CLOCK_RATE reports the acquisition's clock rate. The states, the phase
sums and the timestamp correction run as usual. You should change
TRACK_ENABLE only while receive enable is low, because an update that was
used before a change still loads.

Header and payload demodulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The header demodulator is a RAKE over 8 taps with weights w = conj(H), taken
from the 27-bit estimate H at taps (P_REF - 2 + k) mod 8L for k = 0 to 7 and
summed over both antennas. The weights
are H scaled down to 8 bits by a shift that follows the estimate, so they keep
their full width for every preamble length and gain. Let M be the largest
magnitude among the 32 components of H at these taps (I and Q of 8 taps on
both antennas), and let B = floor(log2 M), or B = 0 when M = 0. The weight
shift is

.. code-block:: text

   K = max(B - 6, 0) + RAKE_SHIFT

and each weight component is the component h of H truncated toward zero,

.. code-block:: text

   w = floor(abs(h) / 2^K)      for h >= 0
   w = -floor(abs(h) / 2^K)     for h < 0

so h and -h always give weights of equal magnitude. With RAKE_SHIFT at its
reset value of 0 and M of at least 64, the largest weight magnitude lies
between 64 and 127, and no weight needs a limit. When RAKE_SHIFT is 0 and M is
below 64, the weights equal H. RAKE_SHIFT adds to the shift, and a RAKE_SHIFT of 7 or more clears every
weight. For example, with M = 300 (B = 8) and RAKE_SHIFT 0, K is 2, and the
components 300, -300, 3 and -3 give the weights 75, -75, 0 and 0.

Every sample of a data period belongs to exactly one
pulse and one weight: the sample at header position u (counted in samples from
the sample 32L + 128P + P_REF - 2 samples after tap 0 of the RMARKER frame,
through the labels, with repeats ignored and skips counted) belongs to bit
u div 1024, pulse (u div 8) mod 16 and weight u mod 8.
The soft value of a bit is the real part of the sum of w times the sample
times s[k] over all its samples. The bit is 1 when the soft value is negative.
The first-path unit guide gives the clock-level rules.

The payload follows the header with the same weights. Header position
u >= 32,768 belongs to coded bit (u - 32,768) div 128, with pulse and weight
taken from u as in the header.

The payload soft values are scaled by the weights themselves. Let W
be the largest magnitude among the 32 weight components (I and Q of 8 taps on
both antennas), and let E = floor(log2 W), or E = 0 when W = 0. The soft value
v of each coded bit is rounded to the decoder's 6-bit input as

.. code-block:: text

   q = sat31((v + 2^(T-1)) >>> T)   for T > 0
   q = sat31(v)                     for T = 0
   T = S + E

where S is PAYLOAD_SHIFT and sat31 limits to -31 to +31. Any T of 31 or more
gives q = 0. With this scale one PAYLOAD_SHIFT serves every preamble length
and every RAKE_SHIFT that leaves the weights non-zero.

A payload is demodulated only when the header CRC is good and LENGTH is at
most RX_BUF_LEN. PAYLOAD_OK is set when the frame check matches, at least one
decoder input q of the frame is non-zero, the decoder lost no pair and exactly
8B + 22 bits were decoded. The payload bytes are delivered to the receive
buffer even when the frame check fails.

Decisions made from all-zero soft values are never reported good. For the
payload the rule above ensures it. For the header it follows from the CRC,
because all-zero soft values decide every bit as 0 and a CRC that starts at
0xFFFF never matches 32 zero bits. A RAKE_SHIFT that clears every weight
therefore gives a header error.

First path and timestamp
~~~~~~~~~~~~~~~~~~~~~~~~

The first-path unit reads H_A and H_B as a stream and forms
p[t] = ``|H_A[t]|^2 + |H_B[t]|^2`` from the values shifted right by FP_SHIFT. It
finds the peak p_max at t_peak (the earliest on a tie), and the noise floor
as the mean of p over 2^FP_NOISE_LOG2 taps starting FP_NOISE_OFFSET taps after
the peak (modulo 8L). The leading edge t_e is the earliest tap t in the window
of FP_WINDOW taps that ends at t_peak with p[t] above both FP_NOISE_FACTOR
times the floor / 16 and FP_PEAK_FRACTION times p_max / 256. The first-path
unit guide gives the capping of p and the window rules.

A least-squares fit of the pulse shape around t_e then places the first path
on a grid of 1/8 sample, and a parabola through the fit's energies refines it
to 1/64 sample. It fits one path and two paths, and it reports the
earlier path of the two-path fit only when that fit explains clearly more of
the estimate than one path does. A path 6 dB weaker than a stronger one within
two samples merges with it into one lobe, and the fit separates the two. All
shifts below are arithmetic and round toward minus infinity, and every sum and
product is exact.

Pulse templates
^^^^^^^^^^^^^^^

Template f (f = 0 to 7) is the transmitted pulse as the receiver samples it
after a delay of f/8 sample, with its peak at 3 + f/8 samples, sampled at
m = 0 to 7 and scaled to 127,

T[f][m] = round(127 q(m - 3 - f/8)), with q(u) = (1/63) sum over n = 0 to 6 of
h[n] sinc(u + 3 - n),

where h is the pulse-shaping filter of Pulse shape, sinc(x) = sin(pi x) /
(pi x), and round takes halves away from zero. Because q is the band-limited
interpolation of the transmitted samples, it equals the pulse that a channel
with a fractional delay delivers. A template cut from the continuous raised
cosine would differ from it by up to 7 in the outer taps. The table is
normative.

.. list-table::
   :header-rows: 1

   * - f
     - m = 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - 0
     - -16
     - 0
     - 77
     - 127
     - 77
     - 0
     - -16
     - 0
   * - 1
     - -14
     - -6
     - 66
     - 126
     - 87
     - 7
     - -17
     - -1
   * - 2
     - -12
     - -11
     - 55
     - 123
     - 97
     - 15
     - -18
     - -3
   * - 3
     - -10
     - -14
     - 44
     - 119
     - 105
     - 24
     - -18
     - -5
   * - 4
     - -7
     - -16
     - 34
     - 113
     - 113
     - 34
     - -16
     - -7
   * - 5
     - -5
     - -18
     - 24
     - 105
     - 119
     - 44
     - -14
     - -10
   * - 6
     - -3
     - -18
     - 15
     - 97
     - 123
     - 55
     - -11
     - -12
   * - 7
     - -1
     - -17
     - 7
     - 87
     - 126
     - 66
     - -6
     - -14

The weights follow from the table. With e[f] the sum over m of T[f][m]^2 and
nearest(a, b) = floor((2a + b) / (2b)) for b > 0,

- the one-path weight is B[f] = nearest(2^26, e[f]),
- for a pair of grid points d apart (d = 4 to 63) whose first point has
  fraction f1, the second has fraction f2 = (f1 + d) mod 8 and starts
  q = (f1 + d) div 8 taps later, the overlap is r = sum over m of
  T[f1][m] T[f2][m - q] (terms with m - q outside 0 to 7 are zero), and
  det = e[f1] e[f2] - r^2,
- the pair weights are A1 = nearest(2^26 e[f2], det),
  A2 = nearest(2^26 e[f1], det) and A12 = nearest(-2^27 r, det).

Every weight fits 16-bit signed. They are the inverse Gram matrix of the two
templates, so that the energy below is the energy of the projection of the
estimate onto the templates.

Window and scaling
^^^^^^^^^^^^^^^^^^

The fit reads the 15 taps from t_e - 7 to t_e + 7 (modulo 8L) of both
antennas, as X_a[k] = H_a[(t_e - 7 + k) mod 8L] for k = 0 to 14. Let b be the
bit length of the OR over all 60 components x of (x for x >= 0, -x - 1 for
x < 0), which is 0 when that OR is 0, and let s = b - 15. Every component is
scaled to Y = x >>> s when s >= 0 and to Y = x << -s when s < 0, so the largest
one fills 16-bit signed. The window energy is

S = (sum over a and k of Y_I^2 + Y_Q^2) >> 8.

Correlations and energies
^^^^^^^^^^^^^^^^^^^^^^^^^

Grid point j (j = 0 to 63) stands for the position t_e - 4 + j/8 samples. With
i = j div 8 and f = j mod 8, its correlation is, per antenna and component,

c_a(j) = (sum over m of T[f][m] Y_a[i + m]) >>> 9,

which fits 16-bit signed. Then

- P(j) = (sum over a of c_I,a(j)^2 + c_Q,a(j)^2) >> 16,
- X(j1, j2) = (sum over a of c_I,a(j1) c_I,a(j2) + c_Q,a(j1) c_Q,a(j2)) >>> 16,
- the one-path energy of j is E1(j) = B[j mod 8] P(j),
- the two-path energy of j1 < j2 is E2(j1, j2) = A1 P(j1) + A2 P(j2) +
  A12 X(j1, j2), with the weights of f1 = j1 mod 8 and d = j2 - j1.

The one-path fit takes the largest E1 over all 64 grid points, the smallest j
on a tie, and calls it E1* at j*. The two-path fit takes the largest E2 over
the pairs with j1 = 0 to 39 and j2 = j1 + 4 to 63, the smallest j1 and then
the smallest j2 on a tie, and calls it E2* at (j1*, j2*). The earlier path
thus lies between t_e - 4 and t_e + 7/8 samples, and the two paths are at
least half a sample apart. The grid starts four samples before t_e because a
first path up to 6 dB below the strongest stays under the reset
FP_PEAK_FRACTION of one half and leaves t_e on the strongest path, up to four
samples after it.

One path or two
^^^^^^^^^^^^^^^

The gain of the second path is G = E2* - E1*. The noise level in the same
scale is N = F << v for v >= 0 and N = F >> -v for v < 0, where F is the noise
floor and v = 2 FP_SHIFT - 2s - 5, which is eight times the floor in energy
units. The fit takes two paths when G > (E2* >>> 7) and G > N, so the second
path must explain more than 1/128 of the fitted energy and more than eight
taps of noise. It then reports j_fp = j1* and E* = E2*, and otherwise
j_fp = j* and E* = E1*.

Sub-grid offset
^^^^^^^^^^^^^^^

The offset o refines j_fp with the energies of its two grid neighbours, a below
and c above, and b = E*. For one path, a = E1(j* - 1) and c = E1(j* + 1). For
two paths the earlier point moves and the later one stays, so
a = E2(j1* - 1, j2*) and c = E2(j1* + 1, j2*). With D = 2b - a - c, the offset
in 1/64 sample is the vertex of the parabola through the three energies,

o = 4 (c - a) / D, rounded to the nearest integer with halves away from zero.

Because b is the largest energy of its kind, abs(c - a) never exceeds D and o
runs from -4 to +4. The offset is 0 when D is 0 and when a neighbour is not a
candidate of the search, which is the case for j* = 0 or 63 with one path and
for j1* = 0, j1* = 39 or j2* - j1* = 4 with two.

Result
^^^^^^

The first path lies at t_e - 4 + j_fp/8 + o/64 samples. With
z = 8 j_fp + o + 32, which is never negative, it is reported as the tap
t_fp = (t_e - 4 + z div 64) mod 8L and the fraction (z mod 64) - 32 in
1/64 sample, which runs from -32 to +31, so the first path lies at
t_fp + fraction / 64. The quality figures are

- the first-path power p[t_fp],
- the fit residual max(0, S - E*) << u for u >= 0, or
  max(0, S - E*) >> -u for u < 0, with u = 2s + 8 - 2 FP_SHIFT, limited to
  2^32 - 1, which puts the energy that neither path explains in the units of
  p.

Because acquisition places the strongest path on P_REF, the first path
normally lies a little before P_REF, and with a small P_REF it can lie before
tap 0, where the estimate labels it near 8L - 1. The timestamp therefore counts
the first path from P_REF. Its distance d_fp = (t_fp - P_REF) mod 8L, less 8L
when it is 4L or more, runs from -4L to 4L - 1, and the first path position is
x_fp = P_REF + d_fp taps, which can be negative. The receive timestamp is

RMARKER + 64 x_fp + fraction + C - RX_ANT_DELAY, modulo 2^40,

where RMARKER is the boundary time of the RMARKER frame, the fraction is signed
and C is the fractional-timing correction below. RX_FIRST_PATH reports t_fp,
the tap itself.

The sample grid drifts against the signal while H accumulates, so the pulse
in H sits at its true position less the weighted mean phase of the accumulated
frames,

tau_mean = (sum over accumulated frames of w_f tau16_f) / (sum of w_f),

where w_f is the frame's symbol sign. With f_D the frame of the last delimiter
symbol, an accumulated frame f has w_f = d[f - f_D + 7] when
f_D - 7 <= f <= f_D, and w_f = +1 otherwise. The delimiter frames' signal
cancels in H when all eight are accumulated, and the weights then keep their
phases out of the mean because the pattern sums to zero. A replaced or
rejected candidate can leave one or two delimiter frames out of H, and the
weights follow the frames that were accumulated. Every accumulated delimiter
frame is among the eight newest estimator frames of the phase window (see
Tracking loops, Phase sums), so with n_neg the number of window frames whose
weight is -1 and T_neg the sum of their phases,

- S_w = S - 2 T_neg, the weighted phase sum,
- N_w = N - 2 n_neg, the sum of the weights,
- tau_mean = div(S_w, N_w).

With tau_R the boundary phase of the RMARKER frame, the correction in time
units is

C = floor((tau_mean - tau_R + 512) / 1024),

which is the difference in 2^-16 sample rounded to the nearest 1/64 sample,
halves rounded up (the sum is formed first, then shifted right by 10 bits).
C is zero when N_w is below 1. It normally lies within one sample (64 units)
and never exceeds 320 in magnitude, so the signed 16-bit result holds it
exactly, and RX_TIMING_CORRECTION reports it sign-extended to 32 bits. It is
ready at most 35 clocks after the confirmation event and holds until the next
one, also across receive enable low. RX_CLOCK_RATE reports F + I_t in the
clock of the confirmation.

The angle is the angle of H_A conj(H_B) at the first path tap, in units of
2^-16 turn, less ANGLE_OFFSET.

Sequence estimate
~~~~~~~~~~~~~~~~~

A frame with P > 0 gets a second channel estimate E of 128 taps per antenna,
built from the derotated samples of the sequence multiplied by the pulse
polarities. Tap u of E stands for frame tap (P_REF - S_PRE + u) mod 8L, so
with the reset values the window starts 96 taps before P_REF and ends 31 taps
after it.

With f_D the frame of the last delimiter symbol, the sequence frame is
f_S = f_D + 5, the RMARKER frame plus the four guard frames. A sample whose
label carries frame f and tap t has the window position

k = 8L (f - f_S) + t - (P_REF - S_PRE),

and it belongs to pulse p = k div 128 at tap u = k mod 128 when
0 <= k < 128P. The polarity b_p is +1 when keystream bit p is 0 and -1 when it
is 1. Each antenna's E follows these rules, with x the derotated sample (I and
Q from -127 to +127):

- A lane flagged as a repeat is ignored.
- The tap passed over by a skip has a position but no sample.
- A sample is usable when its label valid bit and its antenna's sample valid
  bit are both set.
- In pulse 0, a usable sample writes E[u] = b_0 x, and an unusable sample or a
  skipped tap writes E[u] = 0, so no value of an earlier frame survives.
- In pulse p >= 1, a usable sample adds b_p x to E[u], and an unusable sample
  or a skipped tap leaves E[u] unchanged.

Nothing is rounded. E holds 23-bit signed I and Q, and because
abs(E) <= 127 x 4,096 = 520,192 < 2^22, it never overflows. A path that
reaches the preamble estimate at tap P_REF adds up coherently at u = S_PRE in
every pulse, while the other pulses' samples add with random signs.

S_PRE must be at most 16L, so that the window starts no earlier than frame
f_S - 2, after the delimiter has been confirmed.

The sequence estimate is searched with the leading-edge rules of the preamble
estimate, without the fit and without wrapping, because its taps do not form
a circle.

- q[u] is the sum over both antennas of (E_I >>> 4)^2 + (E_Q >>> 4)^2. It is
  at most 4 x 32,512^2 < 2^32, so it is never limited.
- The peak q_max is the largest q[u], at u_peak (the earliest on a tie).
- The noise floor is the sum of q[u] over u = 0 to 2^FP_NOISE_LOG2 - 1,
  shifted right by FP_NOISE_LOG2. These taps lie S_PRE taps or more ahead of
  P_REF, where no path of the channel can be. FP_NOISE_OFFSET is not used.
- The window holds W = min(FP_WINDOW, u_peak + 1) taps and ends at u_peak. A
  tap u qualifies when it lies in the window, 16 q[u] > FP_NOISE_FACTOR x
  floor and 256 q[u] > FP_PEAK_FRACTION x q_max.
- u_s is the smallest qualifying u, or u_peak when none qualifies.

The sequence first path is the frame tap t_s = (P_REF - S_PRE + u_s) mod 8L,
which RX_STS_FIRST_PATH reports.

Consistency check
~~~~~~~~~~~~~~~~~

The check compares the sequence estimate with the preamble estimate at their
first paths. It uses t_s, the preamble first path tap t_p (t_fp of First path
and timestamp), the preamble power p_p = p[t_p] (RX_FP_POWER), the
accumulated frame count F (RX_FRAMES), the number K of non-zero elements among
c[0] to c[L - 1], and P. All arithmetic is exact.

- The distance is d = (t_s - t_p) mod 8L, less 8L when it is 4L or more, so
  that -4L <= d < 4L.
- LATE holds when d > LATE_TAPS.
- The preamble first path falls on sequence tap u_p = (t_p - P_REF + S_PRE)
  mod 8L, and the sequence power there is q_p = q[u_p] when u_p < 128, or 0
  otherwise. RX_STS_POWER reports q_p.
- The early search repeats the search of Sequence estimate over the same
  window with EARLY_FRACTION in place of FP_PEAK_FRACTION and a fixed noise
  level of its own. A tap u qualifies when it lies in the window,
  16 q[u] > FP_NOISE_FACTOR x floor, 16 q[u] > 192 x floor and
  256 q[u] > EARLY_FRACTION x q_max. The early tap u_e is the smallest
  qualifying u, or u_peak when none qualifies.
- The preamble early tap t_pe repeats the search of First path and timestamp
  over its window with EARLY_FRACTION in place of FP_PEAK_FRACTION. A tap t
  qualifies when it lies in the window, 16 p[t] > FP_NOISE_FACTOR x floor and
  256 p[t] > EARLY_FRACTION x p_max. t_pe is the first qualifying tap of the
  window, or the peak tap when none qualifies. It falls on sequence tap
  u_pe = (t_pe - P_REF + S_PRE) mod 8L.
- The early distance is d_e = (u_e - u_pe) mod 8L, less 8L when it is 4L or
  more.
- EARLY holds when -d_e > EARLY_TAPS. It catches an early copy injected into
  the sequence while the true path stays intact.
- G = (F - 8) K is the number of pulse copies that add coherently in the
  preamble estimate, because the eight delimiter frames cancel.
- WEAK holds when

  2^16 q_p G^2 < POWER_FRACTION x p_p x P^2 x 4^FP_SHIFT.

  This compares the sequence power per pulse with POWER_FRACTION / 256 of the
  preamble power per pulse copy, with the shifts of q (4) and of p
  (FP_SHIFT) undone.

G assumes that H holds all eight delimiter frames, whose signs cancel, and one
gain. In two cases the rule errs, by a bounded amount.

- A rejected candidate leaves the frame after it out of H, and a replaced one
  leaves out the frame after the first candidate. At most two delimiter frames
  are left out. F no longer counts a left-out frame, and its sign no longer
  cancels one of the opposite sign, so a left-out -1 frame makes the true count
  2K higher than G and a left-out +1 frame changes nothing. The true count
  lies from (F - 8) K to (F - 4) K, so the rule overstates the preamble power
  per copy by at most 20 log10((F - 4) / (F - 8)) dB. That is 1.9 dB at
  F = 24 and below 1 dB from F = 41, and WEAK can be set on a sequence up to
  that much above the limit. The error grows as F falls to its least values.
  At F = 10 with two -1 frames left out, the true count is 6K against G = 2K,
  so the preamble power per copy is overstated by 9.5 dB and a clean frame at
  the reset POWER_FRACTION is flagged. At F = 8, G is zero and WEAK is always
  set when p_p is above zero. The rule is kept, and these frames need a
  preamble long enough to put F well above 8.
- A forced gain step while a candidate is pending would leave H at the old
  gain and the sequence at the new one. Such a frame is marked unverified
  (Channel estimator), so the check is not made.

TAMPER is LATE or EARLY or WEAK. The outcome of a frame is reported in
RX_STATUS as follows.

.. list-table::
   :header-rows: 1

   * - Frame
     - STS_CHECKED
     - TAMPER
     - UNVERIFIED
   * - P = 0
     - 0
     - 0
     - 1 after a forced gain step or a gain step or notch request that marks
       the frame, otherwise 0
   * - P > 0 with a forced gain step or a gain step or notch request that
       marks the frame
     - 0
     - 0
     - 1
   * - P > 0 otherwise
     - 1
     - LATE or EARLY or WEAK
     - 0

A forced gain step counts here when it comes after the delimiter confirmation
and before TS_VALID is set, and a gain step or notch restart request when it
marks the frame (see Notches), which is always before TS_VALID is set. A step during the sequence mixes two
gains in E, so the check is not made. The TAMPER and UNVERIFIED counters count the frame once
when it ends.

EARLY has its own level because a copy only a little weaker than the true
path must still be caught. A copy 3 dB below the true path that falls half a
sample off the tap grid shows up to about 5 dB below the peak of q, and noise
moves it further, so the peak fraction of the first-path search (one half)
misses some of them. The level is taken against q_max and not against the
preamble power p_p, because a comparison with p_p would need a multiply by G^2
for every tap. With P = 1,024 at -15 dB per sample, the true path stands about
22 dB above the mean of q on a noise tap, so the reset value of EARLY_FRACTION
(16, which is 12 dB below the peak) lies about 10 dB above that mean, and a
noise tap passes it with a probability near 10^-7.

Short sequences need the fixed level of 12 floors as well. At -15 dB per
sample the true path stands only about 15.7 dB above the noise mean of q when
P is 256 or less (18.7 dB at P = 512), so the early level falls below four
floors. A noise tap of q has four degrees of freedom and exceeds four times
its mean with a probability of 3 x 10^-3, and about 59 window taps lie ahead
of the true path, which would flag about 16 % of clean frames at
P = 128. A noise tap exceeds 12 floors with a probability near 10^-9. The
price is that at P = 128 and -15 dB a copy more than about 5 dB below the
true path is not flagged.

The early distance is measured from the preamble early tap and not from the
preamble first path, because a real channel often has a first path weaker
than half the strongest. Such a path lies below FP_PEAK_FRACTION in p and above
EARLY_FRACTION in q, so a distance to t_p would flag the frame whenever the
path leads the strongest by 5 to 63 taps. The same level applied to both
estimates finds that path in both, and only a copy that the preamble does not
carry is flagged.

With the reset values, the EARLY rule flags a copy whose power in E is above
1/16 of the strongest sequence path when the copy's earliest tap above that
level lies 3 to 63 taps (0.9 to 18.9 m) before the preamble early tap, within
the window. The pulse stays above the early level for one to one and a half
samples on either side of its peak, in p as in q. A copy as strong as the
true path or stronger therefore has its earliest tap as many taps ahead of
the preamble early tap as the copy is ahead of the true path, give or take
one tap for the sub-sample position. A copy up to 3 dB weaker than the true
path is held to a level up to 3 dB higher against its own peak, and this
moves its earliest tap later by at most one more tap. A copy 4 samples or
more ahead, from 3 dB below to 6 dB above the true path, is therefore flagged
at every sub-sample position. Without noise, a copy 3 samples ahead is
flagged at most sub-sample positions, and a copy 2 samples ahead is never
flagged. A copy 64 taps ahead can still be flagged through its trailing tap.

On a clean frame both early taps lie on the leading edge of the same first
path, in one path as in a multipath channel, so they differ only by noise
and by the residual timing offset between the two estimates. The rule leaves
room for a difference of up to 2 taps.

Result timing
~~~~~~~~~~~~~

The receiver publishes its results in two groups. The timestamp group holds
RX_TS, RX_FIRST_PATH, the quality and angle registers, RX_FRAMES,
RX_CARRIER_RATE, RX_CLOCK_RATE, RX_TIMING_CORRECTION, RX_STS_FIRST_PATH,
RX_STS_POWER and the STS_CHECKED, TAMPER and UNVERIFIED bits. It is written
with TS_VALID, and RX_TIMESTAMP is raised, within 6,656 clocks (20 us) of the
last sequence sample, or of the end of the guard when P = 0. The last sequence
sample is the one 32L + 128P - 1 samples after the received RMARKER
(RX_TS + RX_ANT_DELAY). The header group (VALID, HEADER_OK, PAYLOAD_OK,
LOCK_LOST, RX_HEADER) follows at the end of the frame.

Loss of lock after the delimiter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the confirmation a loss of lock ends the frame with its own status bit
(RX_STATUS.LOCK_LOST) and its own counter (LOCK_LOST). A loss reported by the tracking loops in clock c counts as
a loss after the delimiter when the delimiter was confirmed in clock c - 1 or
earlier and seq_rx_enable is high in clocks c and c + 1. The receive
controller passes it on in clock c + 1, and the receive path acts on it in that
clock as the table shows.

.. list-table::
   :header-rows: 1

   * - Frame in clock c + 1
     - Action
   * - No header result yet. The sequence is running, the sequence check is
       pending or header bits are being demodulated, and a header result that
       arrives in clock c + 1 counts as none.
     - The header ends in clock c + 1, or later in the clock in which the
       timestamp group is published if that group is still due. A header
       result that arrives first ends it instead. In that clock the sequencer
       sees header_done with header_ok low, and the header group is published
       with VALID and LOCK_LOST set and HEADER_OK, PAYLOAD_OK and RX_HEADER
       zero. A header result of that clock is dropped, so no payload starts.
   * - Header good and header group not yet published. The payload periods,
       the decoder or the payload DMA are running.
     - The payload and its DMA run to their end unchanged. The header group is
       published when it would have been, with LOCK_LOST set and PAYLOAD_OK
       clear, also when the payload result comes in clock c + 1.
   * - Header group already published
     - Nothing, and the loss is not counted.

LOCK_LOST is counted in clock c + 1 in the first two cases. It is counted on
its own, like AGC_RESTART, and is never the reason of a frame.

The wait keeps the verdict of the sequence check, so a carrier jump in the
sequence cannot withhold TAMPER. The timestamp group then carries
STS_CHECKED and TAMPER as the check found them, with the sequence estimate
taken across the slip. Result timing bounds the wait at 6,656 clocks after
the last sequence sample, or after the end of the guard when P = 0. When the
header ends, in clock e, the sequencer counts HEADER_ERROR once in clock e
(State exit bounds, SEQ_RX_HEADER, which counts once also when its bound falls
in the same clock). Inside the open window the receive then returns to
acquisition (Return to acquisition). Otherwise it ends there and
seq_rx_enable falls in clock e + 1. RX_DONE is raised, or a round ends with
cause HEADER_ERROR. The first-path unit, the sequence accumulators and check
and the header demodulator stop with the enable, the keystream generator stops
on the sequencer's abort of the failed operation, and the stored counter
advances as at the end of every operation. In both cases no timestamp group is
published after clock e.

When the loss falls in the payload, the frame ends with the payload. The
timestamp group was published before the header ended (Result timing), so the
timestamp, the sequence check and the record of a round message stand. The
sequencer ends the receive in SEQ_RX_FIRST_PATH and counts PAYLOAD_ERROR as for
every frame with PAYLOAD_OK clear, and a round goes on. The header group is
published at most 86 (8 LENGTH + 22) + 1,024 clocks after clock c + 1, where
LENGTH is bits 9:0 of the received header.

Events of the sequencer in the clock of the header end keep their own
priority over the HEADER_ERROR that the loss causes. An ABORT, DMA_ERROR,
DMA_TIMEOUT or RX_OVERRUN in that clock is the frame's reason instead, while
the header group with LOCK_LOST is still published. An end of the receive
while the header end waits drops the wait, and LOCK_LOST stays counted from
clock c + 1. An ABORT or any
other end of the receive in clock c or earlier makes seq_rx_enable low in
clock c + 1, so the loss is dropped. A DMA error, DMA timeout or receive
overrun that ends the receive during the payload comes before the header group
is published, so LOCK_LOST is then counted while RX_STATUS.VALID stays clear.

A loss cannot meet a confirmation in one clock, because the loops hold from the
candidate to the confirmation and report no loss in that time.

Sequencer
---------

The sequencer runs one operation at a time: a single transmit (TX_START), a
single receive (RX_START) or a two-way ranging round (ROUND_START). A round is
a fixed series of messages that runs without the host from the command to the
ROUND_DONE interrupt.

Every accepted single operation with a sequence advances the stored counter by
32 when it ends, also when it is late, refused at arming or aborted before its
frame starts, so the two ends of a link stay in step (section Sequence
keystream). A KEY_COMMIT cancels the advance only from the clock in which the
operation captures its counter, or would have captured it, up to the advance.
That clock is the third after the command clock for a transmit and the second
for an immediate receive. A commit before it leaves the advance standing, as it
does for a transmit that goes out on time, because the peer's receive of the
same frame advances too. A delayed receive aborted before its enable has no
such clock, so a commit during its wait never cancels its advance.

Ranging rounds
~~~~~~~~~~~~~~

ROUND_CTRL selects the role and whether the round is single- or double-sided.

.. list-table::
   :header-rows: 1

   * - Role
     - DOUBLE_SIDED
     - Message 0
     - Message 1
     - Message 2
   * - Initiator
     - 0
     - Transmit poll
     - Receive response
     -
   * - Initiator
     - 1
     - Transmit poll
     - Receive response
     - Transmit final
   * - Responder
     - 0
     - Receive poll
     - Transmit response
     -
   * - Responder
     - 1
     - Receive poll
     - Transmit response
     - Receive final

Message 0 starts like the single operation of its kind, at TX_TIME or
RX_TIME when TX_DELAYED or RX_DELAYED is set and at once otherwise, and a
receive uses a window of RX_WINDOW symbol periods. Every later message is
timed from the timestamp TS of the message before it, which is the corrected
transmit or receive timestamp of that message:

- A transmitted message is launched at
  T = TS + ROUND_REPLY_DELAY - (64 (8L) (N + 8) + 192 + TX_ANT_DELAY),
  rounded up to a multiple of 64, modulo 2^40. Its own transmit timestamp is
  then TS + ROUND_REPLY_DELAY + r with 0 <= r < 64.
- A received message enables the receiver in the first clock whose time base
  is at or past TS + ROUND_RX_DELAY, modulo 2^40, and searches for
  ROUND_RX_WINDOW symbol periods.

A reply launch obeys the late-transmit rule of the Launch section, where the
arming difference is taken in the clock in which the sequencer computes T. A
reply that is late is not sent, counts LATE_TX and ends the round. Because
every receive after message 0 waits for the peer's reply to the message before
it, and both ends of a round use the same ROUND_REPLY_DELAY, one
ROUND_RX_DELAY and one ROUND_RX_WINDOW serve every receive of a round. The
final message carries no timestamps in its payload. The host computes the
distance from the records of both ends.

Every transmitted message sends TX_HEADER. Message m reads its payload from
TX_BUF_ADDR + m ROUND_BUF_STRIDE, or writes it to RX_BUF_ADDR + m
ROUND_BUF_STRIDE. A round never dumps the estimates, and it raises neither
TX_DONE nor RX_DONE.

ROUND_STATUS.MESSAGE follows the round clock by clock. It reads 0 from the
first clock in which STATUS.BUSY is high after ROUND_START. When message m
ends and the round goes on, MESSAGE steps to m + 1 in the first clock in
which STATUS.STATE reads SEQ_ROUND_NEXT (11), and it keeps that value through
the wait and through message m + 1. The end of the round leaves MESSAGE as it
is, so an ABORT or a fault during SEQ_ROUND_NEXT ends the round with MESSAGE
naming the next message, which was not started. RECORDm shows the record of
message m from the clock after the one in which MESSAGE steps. A read of
RECORDm that is issued after a read returned MESSAGE = m + 1 therefore returns
the new record.

Antenna delays
~~~~~~~~~~~~~~

Every reported timestamp is corrected for the antenna delays, modulo 2^40. The
transmitter adds TX_ANT_DELAY (section Transmit timestamp) and the first-path
unit subtracts RX_ANT_DELAY (section First path and timestamp). The reply
launch starts from the corrected timestamp TS and takes TX_ANT_DELAY off with
the rest of the transmit offset. The reply time between the two corrected
timestamps of a responder is therefore ROUND_REPLY_DELAY, rounded up to a
sample, whatever the two delays are.

Round end
~~~~~~~~~

A round ends after its last message or at the first message that fails.

.. list-table::
   :header-rows: 1

   * - Condition in a message
     - Round
     - Counted
   * - Receive timeout, delimiter timeout or header error after the window,
       late transmit, transmit underrun, DMA error, DMA timeout, receive
       overrun
     - Ends with that cause
     - The reason, once
   * - Tamper or unverified with OP_CTRL.TAMPER_POLICY set
     - Ends with that cause after the message is recorded
     - The flag, once
   * - Tamper or unverified without the policy, payload error
     - Goes on, the record carries the flag
     - The flag, once
   * - ABORT command
     - Ends with cause ABORT
     - ABORT, once

ROUND_DONE is raised when a round ends for any reason other than ABORT, which
raises ABORT_DONE instead. ROUND_STATUS then shows COMPLETE or FAILED, the
message in which the round ended and, for a failed round, the cause as the
index of the reason's event counter (12 for ABORT).

At the end of every message that was started, the message's record is written
with its timestamp, the flags of its receive result, the power at the first
path as its quality figure, its angle and its first-path tap. VALID is set for
a message that completed, which includes a received message that ends the
round under the tamper policy. ROUND_START clears every record.

LOCK_LOST in the record of a received message is the LOCK_LOST bit of the
header group that the receive path publishes between the start of the message
and the clock in which the message ends, both included, and after the last
return to acquisition that followed a header error. It is clear for a
transmitted message and for a receive that ends before its header group, so
it always equals RX_STATUS.LOCK_LOST after the message. The cases of section
Loss of lock after the delimiter give these records:

.. list-table::
   :header-rows: 1

   * - Loss of lock
     - Message
     - VALID
     - HEADER_OK
     - PAYLOAD_OK
     - LOCK_LOST
   * - In the sequence or header, before the header result
     - Fails with HEADER_ERROR after the window, or with a DMA_ERROR,
       DMA_TIMEOUT or RX_OVERRUN of the same clock. Inside the window the
       message returns to acquisition and its record starts again
     - 0
     - 0
     - 0
     - 1
   * - In the payload
     - Completes and counts PAYLOAD_ERROR
     - 1
     - 1
     - 0
     - 1
   * - In the payload, and a DMA error, DMA timeout or receive overrun ends
       the receive before the header group
     - Fails with that cause
     - 0
     - 0
     - 0
     - 0

An ABORT writes no record, so an aborted message keeps its record cleared.
A loss of lock before the delimiter confirmation ends the preamble like a
delimiter timeout (section Delimiter) and never sets LOCK_LOST. The record of
a failed message holds the timestamp group if that group was published by the
clock in which the message ended and after its last return to acquisition, and
zero fields otherwise.

For a round whose frames carry a sequence, the stored counter advances by 32
at the end of every message. When the round ends early it advances by 32 for
each message not run, so that message m captures the round base plus 32m and
the round advances the counter by 32 times its message count in all (section
Sequence keystream). A KEY_COMMIT during a round loads COUNTER_BASE at once,
and the messages after it count from there.

State exit bounds
~~~~~~~~~~~~~~~~~

Every state leaves by its bound whatever its inputs do. A time bound is
checked on the time base as a signed difference from the state's base time,
so a base nearly 2^39 units ahead never wraps the compare, and the state is
left in the first clock whose time base is at or past it. Because the compare
is registered, a state is never left by its bound less than three clocks after
it was entered. L is CODE_LEN, N is PRE_SYMBOLS, P is STS_PULSES, S is
ACQ_BLOCK, B is TX_HEADER.LENGTH, W is RX_WINDOW (ROUND_RX_WINDOW for a round
receive after message 0) and a symbol period is 512 L units. Entry is the time
base in the clock of the event that caused the state.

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
     - T + 192 x 64. A request whose arming difference is below 192 x 14 leaves
       after two clocks
     - LATE_TX
   * - SEQ_TX_RUN
     - done or underrun
     - T + 64 (8L (N + 12) + 128P + 32,768 + 256 (8B + 22) + 7) + 192 x 64
     - TX_UNDERRUN
   * - SEQ_RX_WAIT
     - The time base reaches RX_TIME, or TS + ROUND_RX_DELAY in a round
     - That time, at most 2^39 units ahead
     - None
   * - SEQ_RX_PREAMBLE
     - detect, or window_closed
     - Receiver enable + (W + 4 (S + 2)) symbol periods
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
       where LENGTH is bits 9:0 of the received header
     - PAYLOAD_ERROR
   * - SEQ_RX_FIRST_PATH
     - Both result groups seen
     - Entry + 192 x 6,656
     - RX_TIMEOUT
   * - SEQ_DUMP
     - Both dump done inputs
     - Entry + 192 (64L + 1,024 + BUS_TIMEOUT)
     - DMA_TIMEOUT
   * - SEQ_ROUND_NEXT
     - The next message starts
     - 3 clocks
     - None
   * - SEQ_ABORT
     - tx_seq_busy low, after at least 4 clocks
     - 32 clocks
     - None (ABORT was counted on entry)

The preamble bound keeps counting from the receiver enable after a return to
acquisition, so a receive never waits longer than the window plus the slack for
the preamble. A delimiter timeout or a header error inside an open receive
window is counted and returns the receive to acquisition for the rest of the
window (Return to acquisition). The receive ends with a receive timeout only
when the window closes. ABORT returns every unit to idle within 64 clocks of
the command, in any state of an operation or a round.

Return to acquisition
~~~~~~~~~~~~~~~~~~~~~

A receive whose detection leads to no frame goes back to acquisition for the
rest of its window. A false acquisition, or a false delimiter on noise, then
costs the time it takes to fail, and a frame whose preamble outlasts that time
is still received unless the refusal of the acquired grid keeps it out
(Acquisition). Two failures return:

- a delimiter timeout in SEQ_RX_DELIMITER (delim_timeout, or the state's
  bound), and
- a header error in SEQ_RX_HEADER (header_done with header_ok low, or the
  state's bound). That is a header CRC error, a LENGTH above RX_BUF_LEN, or a
  loss of lock that ends the header (Loss of lock after the delimiter).

A failure in clock e returns when the window is open in clock e, which is the
case when the time base of clock e - 1 is before the window end. The window
end is the time base at the receiver enable plus W symbol periods. A failure
after the window has closed ends the receive with that failure as its reason.
A payload error, TAMPER, UNVERIFIED and every other reason end the receive as
before, inside the window as well, because they follow a good header.

On a return in clock e the sequencer

- counts DELIM_TIMEOUT or HEADER_ERROR once in clock e, as an event of its
  own, so the receive can later end with a reason of its own,
- moves to SEQ_RX_PREAMBLE in clock e + 1, with its bound still at the
  receiver enable plus (W + 4 (S + 2)) symbol periods,
- keeps seq_rx_enable high and raises seq_rx_reacquire for one clock, in
  clock e + 1.

After a header error it also

- clears the record of the running message in clock e, so a header group of
  clock e does not enter it,
- clears RX_STATUS and every receive result register as RX_START does. They
  read zero from clock e + 2 until the receive path publishes its next group.
  In clock e + 1 they still show the groups that the abandoned frame
  published, with HEADER_OK clear,
- captures the key, nonce and C0 again in clock e + 1, as at a receive enable,
  so a frame received after the return takes its keystream from its first
  block. A KEY_COMMIT made during the receive therefore applies to that frame,
  and the operation still advances the stored counter once at its end.

On seq_rx_reacquire the receive path

- starts acquisition again with a store-only frame and clears the armed
  state. The refusal of the acquired frame's grid stays until it ends as
  section Acquisition states, so acquisition does not go back to the
  abandoned frame while that frame puts half of Z on the refused taps, also
  after a loss of lock after its delimiter,
- releases the AGC freeze and the notch freeze,
- puts the tracking loops in Off and drops every update in flight (Tracking
  loops, Update timing),
- stops the first-path unit, the sequence placement and check, the header
  demodulator and the payload decoder, as at receive enable low,
- starts its result collection again as at a receive enable. No result group
  of the abandoned frame is published after clock e, and an UNVERIFIED mark
  of that frame does not carry over.

A delimiter timeout comes before any keystream is taken and before any result
group, so it clears no register and captures nothing.

The host sees every abandoned acquisition only through the counters and the
ERROR interrupt. A frame that failed in its header has already published its
timestamp group and raised RX_TIMESTAMP, so one receive can raise RX_TIMESTAMP
more than once, and RX_DONE (or the end of a round message) comes once, at the
end. Only what the result registers hold after RX_DONE belongs to the frame
that ended the receive. If you read the timestamp group on RX_TIMESTAMP, read
RX_STATUS last and discard the group unless TS_VALID is still set. At the
close of a window that found no frame after a return, RX_STATUS and the
results read zero and the receive ends with RX_TIMEOUT.

In a round, a receive message returns in the same way inside its
ROUND_RX_WINDOW. The round goes on with that message and ends with cause
HEADER_ERROR or DELIM_TIMEOUT only for a failure after the window. The
message's record holds only the frame that ended it.

A return never moves the window end or the preamble bound. A detection inside
the window can still take its delimiter search and header past the window end,
as for the first detection. Acquisition resumes only after the failure, so a
frame that arrives while a false header is demodulated is received only when
enough of its preamble is left after the return and the refusal does not keep
it out (Acquisition).

Counting
~~~~~~~~

Every rejected or aborted frame increments exactly one reason counter. Events
that are counted on their own (a refused command, the timeout of an RF request
whose operation has ended, a forced gain step during accumulation, a loss of
lock after the delimiter) can meet an operation's reason in one clock, and two
events for one counter in one clock count two.

An RF request that waits BUS_TIMEOUT clocks ends the operation that made it
with DMA_TIMEOUT. When an operation queues a request behind a stalled one, the
wait starts again for the new request, so the timeout of an earlier
operation's request is counted on its own and never ends a later operation.
The wait is compared with the current BUS_TIMEOUT in every clock. A write that
lowers BUS_TIMEOUT to or below the wait of a stalled request makes that request
time out in the clock after the new value takes effect.

AXI4 has no write interleaving, so write data must follow the order of the
write addresses. A slave that holds WREADY low for good therefore holds every
later write of both write clients (estimate dump and receive payload). Each
operation that waits on such a write ends with DMA_TIMEOUT after BUS_TIMEOUT
clocks, and until the slave takes the stalled data, every new DMA request,
including the transmit fetch, fails at once with DMA_TIMEOUT. This limit
stands, because only a reset of the block and the interconnect can abandon an
issued AXI4 write.
