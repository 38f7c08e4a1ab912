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
signed 40-bit number, so a wrap between two events is harmless.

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
keystream described under Sequence keystream. A frame with P = 0 has no
sequence and the header follows the guard.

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
     - 0x0000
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
frame starts (transmit arming or receive enable), so a commit during a frame
applies to the next frame.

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
   * - Notches
     - Two cascaded adaptive complex notches. They are bypassed in this
       release.
   * - Requantization
     - Each component saturates to -127 to +127.

The statistics accumulate, per antenna, the sum of I^2 + Q^2 and the count of
clipped samples over windows of 2^(AGC_WINDOW) clocks.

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
Samples marked invalid by the AGC settle time keep their labels.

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
     - v = sat9((y + 2^(a-1)) >>> a) per component, a = ACQ_SHIFT (no rounding
       term when a = 0), sat9 limits to -255 to +255. D += v conj(previous).
       Previous := v.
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

During the last frame of a block both engines stream the magnitude of
D_A[t] + D_B[t] to the detector, with mag(x) = max(abs(I), abs(Q)) +
(min(abs(I), abs(Q)) >> 1). The detector keeps the maximum M, its tap t_max
(the earliest on a tie) and the sum Z over all 8L taps. It detects when

- M >= ACQ_THRESHOLD, and
- with CFAR enabled, 16 (8L) M >= ACQ_ALPHA Z.

On detection the carrier offset per symbol is the angle of D_A + D_B at t_max,
a 16-bit value in units of 2^-16 turn from a CORDIC. It measures what is left
after derotation at the current rate, so the carrier rate becomes
R' = R + ((angle RECIP[L]) >>> 8), where R is the rate in use (CARRIER_RATE
until the first detection) and RECIP[L] = round(2^24 / (8L)) comes from a
constant table. The clock rate becomes rho = (R' CLOCK_RATIO) >>> 16, where
CLOCK_RATIO is the sample rate over the carrier frequency in units of 2^-16.
The frame
counter is re-phased so that t_max becomes tap P_REF. This is done by adding
(P_REF - t_max) mod 8L to the tap of the next label, without changing the frame
number, and the frame that contains the jump counts as invalid for every
accumulation.

Channel estimator
~~~~~~~~~~~~~~~~~

The estimator's first frame is frame f_j + 2, where f_j is the frame of lane 0
in the clock in which the label jump takes effect. Its correlator window lies
wholly after the rate update.
It accumulates H over whole frames and counts them (the accumulated frame
count F) until the delimiter unit stops it at the end of a frame. A forced gain
step during accumulation restarts it with a writing frame and restarts the
delimiter's decision count. A forced gain step after it has stopped leaves H alone and
marks the frame unverified.

Delimiter
~~~~~~~~~

Once a frame, the engine passes y and H at taps P_REF - 1, P_REF and P_REF + 1
of both antennas to the delimiter unit. With h = sat16(H >>> DELIM_SHIFT), the
decision of the frame is

z = sum over the six taps of (y_I h_I + y_Q h_Q).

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

Header and payload demodulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The header demodulator is a RAKE over 8 taps with weights w = conj(H) at taps
P_REF - 2 to P_REF + 5, each weight sat8(H >>> RAKE_SHIFT) per component,
summed over both antennas. Every sample of a data period belongs to exactly one
pulse and one weight: the sample at header position u (counted in samples from
tap P_REF - 2 of the first header frame, with repeats ignored and skips
counted) belongs to bit u div 1024, pulse (u div 8) mod 16 and weight u mod 8.
The soft value of a bit is the real part of the sum of w times the sample
times s[k] over all its samples. The bit is 1 when the soft value is negative.
The first-path unit guide gives the clock-level rules.

The payload follows the header with the same weights. Header position
u >= 32,768 belongs to coded bit (u - 32,768) div 128, with pulse and weight
taken from u as in the header. The soft value v of each coded bit is rounded to
the decoder's 6-bit input as q = sat31((v + 2^(S - 1)) >>> S), or sat31(v) for
S = 0, where S is PAYLOAD_SHIFT and sat31 limits to -31 to +31. A payload is
demodulated only when the header CRC is good and LENGTH is at most RX_BUF_LEN.
PAYLOAD_OK is set when the frame check matches, the decoder lost no pair and
exactly 8B + 22 bits were decoded. The payload bytes are delivered to the
receive buffer even when the frame check fails.

First path and timestamp
~~~~~~~~~~~~~~~~~~~~~~~~

The first-path unit reads H_A and H_B once as a stream and forms
p[t] = |H_A[t]|^2 + |H_B[t]|^2 from the values shifted right by FP_SHIFT. It
finds the peak p_max at t_peak (the earliest on a tie), and the noise floor
as the mean of p over 2^FP_NOISE_LOG2 taps starting FP_NOISE_OFFSET taps after
the peak (modulo 8L). The first path is the earliest tap t in the window of
FP_WINDOW taps that ends at t_peak with p[t] above both FP_NOISE_FACTOR times
the floor / 16 and FP_PEAK_FRACTION times p_max / 256. The sub-sample fraction
is a signed number of 1/64 samples (-32 to +31), the vertex of the parabola
through p at t_fp - 1, t_fp and t_fp + 1. The first-path unit guide gives its
exact divider steps and the capping of p.

The receive timestamp is

RMARKER + 64 t_fp + fraction - RX_ANT_DELAY, modulo 2^40,

where RMARKER is the boundary time of the RMARKER frame and t_fp is counted
from tap 0. Because acquisition places the strongest path on P_REF, the first
path normally lies a little before P_REF.

The clock loop's fractional timing phase drifts while H accumulates, so the
timestamp corrects for the weighted mean phase of the accumulated frames,
tau_mean = (sum over accumulated frames of w_f tau_f) / (sum of w_f), where
tau_f is the timing phase at the start of frame f and w_f is the frame's symbol
sign (+1 for a preamble frame, d[i] for delimiter frame i). The delimiter
frames' signal cancels in H, so their phases must not move the correction, and
the weights give exactly that because the pattern sums to zero. The sum of the
weights is the preamble frame count, and the division uses a reciprocal table.
The correction belongs to the tracking loops and is not applied in this
release.

The angle is the angle of H_A conj(H_B) at the first path tap, in units of
2^-16 turn, less ANGLE_OFFSET.

Consistency check
~~~~~~~~~~~~~~~~~

A frame with a sequence is checked by comparing the sequence estimate's first
path t_s with the preamble's first path t_p, both as frame taps. The frame is
flagged as tampered when any of these holds:

- t_s is more than LATE_TAPS taps after t_p,
- t_s is more than EARLY_TAPS taps before t_p, which catches an early copy
  injected into the sequence while the true path stays intact,
- the sequence power at t_p, scaled for the pulse and symbol counts, is below
  POWER_FRACTION / 256 of the preamble power at t_p.

A frame whose sequence check could not be made, because a forced gain step hit
the sequence, reports unverified instead. A frame without a sequence reports
that no check was made.

Sequencer
---------

The sequencer runs one operation at a time: a transmit, a receive, or a
ranging round. Each state has an exit bound.

.. list-table::
   :header-rows: 1

   * - State
     - Exit bound
   * - Wait for launch
     - The launch time, at most 2^39 units ahead
   * - Transmit
     - The frame length
   * - Wait for receive start
     - The start time, at most 2^39 units ahead
   * - Wait for preamble
     - RX_WINDOW symbol periods from receive enable, plus a hard deadline on
       the time base at the window end plus 4 (S + 2) symbol periods, whether
       or not a decision is pending
   * - Wait for delimiter
     - RX_DELIM_LIMIT symbol periods after detection, plus the same hard
       deadline
   * - Header and payload
     - Their lengths
   * - First path
     - Its pipeline, at most 6,656 clocks
   * - DMA
     - BUS_TIMEOUT clocks for each wait
   * - Abort
     - 64 clocks from the command to idle

A delimiter timeout inside an open receive window is counted, releases the AGC
freeze and returns to acquisition for the rest of the window. The operation
ends with a receive timeout only when the window closes.

Every rejected or aborted frame increments exactly one reason counter.
