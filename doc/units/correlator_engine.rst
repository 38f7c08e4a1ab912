Correlator and accumulation engine
==================================

Each antenna has one correlator (mnr_rx_corr) and one accumulation engine
(mnr_rx_engine). The correlator turns the three derotated samples of every clock
into three correlator outputs y with their labels, and the engine accumulates
them into one 64-bit word per tap in eight register-file banks. Both units take
three samples on every clock and never stall. The fixed-point rules are those
of the Menorca-UWB specification, sections Correlator and Accumulation engine.
This guide gives the structure, the timing and the rules that the
specification leaves to the units.

Correlator
----------

Structure
~~~~~~~~~

The delay line holds 3 x 337 samples in flops, in groups of three (one group
per clock). New samples enter the group K(L) = ceil(8(L - 1) / 3) and move down
one group per clock, so element k of the code always multiplies the sample in
slot j + 8k for output lane j. Because of this, the adder trees have fixed
inputs for every code length, and only the insertion point depends on L. Groups
above the insertion point hold their contents.

Every slot is a plain register whose enable is the shift bit of its group. The
insertion and shift bits are registered when the code length changes. Group g
is the insertion group when L equals the one length whose K(L) is g, and it
shifts when L is at least the shortest length whose K(L) reaches g. Both
constants come from package functions, so the decode is one comparison per
group and synthesis sees flops rather than a memory.

Each lane has its own adder tree of 127 ternary leaves and one correction leaf.
A minus element feeds the inverted sample, and the correction leaf adds the
number of minus elements once, which completes every negation without an
incrementer per element. The tree adds four inputs per stage over four
register stages. The sum is exact in 15 bits, because its magnitude cannot
exceed 127 x 128.

Latency
~~~~~~~

The output for the samples that enter in clock t leaves in clock
t + K(L) + 5, together with the labels of that input clock. Lane j of the output
carries y[n] for the sample of lane j of that input clock.

.. list-table::
   :header-rows: 1

   * - L
     - K(L)
     - Latency in clocks
   * - 31
     - 80
     - 85
   * - 64
     - 168
     - 173
   * - 127
     - 336
     - 341

Validity
~~~~~~~~

A sample is good when its lane is valid in mnr_lanes_t and its label is valid.
The correlator counts the run of good samples in arrival order and stores, with
each sample, whether it ends a run of at least 8L - 7 good samples. The output
lane is valid when the newest sample of its window carries that flag. This is
the specification's rule that every sample from x[n] to x[n + 8(L - 1)] must be
valid.

Labels
~~~~~~

The label bundle of each clock is delayed by the same K(L) + 5 clocks. A full
copy of 112 bits per clock would cost more flops than the sample line, so the
correlator sends a 2-bit step per clock down a line instead. A bundle that is
the previous bundle advanced by three taps (with the frame wrap) is sent as
ADVANCE, an unchanged bundle as HOLD, and any other bundle is stored in an
8-entry event FIFO and sent as LOAD. The output side rebuilds each bundle with
the same advance rule, so the delayed labels are exact for any label stream.

Skips, repeats, jumps and receiver on or off each cost one event. The FIFO
therefore carries at most 8 such events within any K(L) + 5 clocks, which
is far above what a clock rate within +/-40 ppm can cause. When a ninth event
arrives, that clock and the following ones until the next stored bundle leave
as lost, with every lane shown as a repeat and invalid and with no skip or
jump, so the engine does nothing with them. Lanes whose input label was not
valid also leave as repeats.

The skip_tap and skip_frame fields read as zero in a clock without a skip.

Code and length
~~~~~~~~~~~~~~~

A CODE_LEN below 31 is used as 31. A change of the code length flushes the
delay line, the run counter and the label steps, and the input of the clock
in which the change is seen is discarded. All lanes are then shown as
repeats until the first new input leaves the correlator. You must therefore
change the code length and the code only while the receiver is off. The count
of minus elements follows a code change after three clocks.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - clk, rst_n
     - in
     - logic
     - Clock and asynchronous reset
   * - cfg
     - in
     - mnr_cfg_t
     - Configuration, only code_len is used
   * - reg_corr_code
     - in
     - logic [253:0]
     - Code element k in bits 2k + 1:2k, encoded as mnr_code_t
   * - front_corr_lanes_p0
     - in
     - mnr_lanes_t
     - Derotated samples and their valid bits
   * - front_corr_label_p0
     - in
     - mnr_label_bundle_t
     - Labels of the same clock
   * - corr_eng_bundle_p5
     - out
     - mnr_corr_bundle_t
     - y and the delayed labels, K(L) + 5 clocks after the input

Accumulation engine
-------------------

Pipeline
~~~~~~~~

The engine handles four positions per clock: the skipped tap (when the clock
has one) and the three lanes, in that arrival order. Tap t lives in bank t mod 8
at row t div 8. Three consecutive taps and the tap skipped before them always
fall into four different banks, so every position has its own read and write
port.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - p0
     - Find the first position of a new frame, mark the reference taps
   * - p1
     - Sample the frame policy and the frame shift, choose the operation of each position, issue the reads
   * - p2
     - Read data returns and is routed to the positions
   * - p3
     - Products v conj(previous) and H + y
   * - p4
     - New word
   * - p5
     - Write back, acquisition stream
   * - p6
     - Reference-tap record

The frame shift of the specification (Acquisition, Frame shift) is formed in
p1, and the update in p2 takes the larger of it and the sample's own shift. Each valid lane contributes the bits of u above the 9-bit range that differ
from its sign, and these are ORed over the frame. When a position starts a
frame, the highest of those bits of the frame before gives the new shift, and
the OR starts again from that position. A frame that starts after a clock
without any position takes shift 0. Positions of two frames can share a clock,
so the OR and the shift are chained through the positions in arrival order.

A word is written four clocks after it is read. A tap comes back only after
about 8L samples, so no forwarding is needed.

Frame policy
~~~~~~~~~~~~

A position starts frame f when its frame number differs from that of the
previous position, or when it is the first position after a clock without any
position (the receiver was off). eng_ctl_frame_start is high for one clock,
one clock after that position enters the engine, with eng_ctl_frame = f. The
policy inputs present in that same clock apply to every position of frame f,
including a skipped tap that belongs to it. While no position arrives, the
policy register follows the inputs on every clock.

.. list-table::
   :header-rows: 1

   * - Policy
     - Valid lane
     - Invalid lane or skipped tap
   * - ENGINE_ACQUIRE, write
     - previous := v, D := 0
     - word := 0
   * - ENGINE_ACQUIRE, block_start
     - previous := v, D := v conj(previous)
     - word := 0
   * - ENGINE_ACQUIRE
     - previous := v, D += v conj(previous)
     - unchanged
   * - ENGINE_ESTIMATE, write
     - H := y
     - word := 0
   * - ENGINE_ESTIMATE
     - H += y
     - unchanged
   * - ENGINE_IDLE
     - unchanged, reference taps are read
     - unchanged, reference taps are read
   * - ENGINE_READ
     - unchanged
     - unchanged

Repeat lanes are ignored in every mode. The write input takes precedence over
block_start, and block_start has no effect in the estimator. D wraps at 23 bits
and H at 27 bits. Neither can wrap within a block of 32 frames or within 4,112
estimator frames.

ctl_eng_block_start is an input the receive controller needs for the
specification's block structure, in which the first accumulating frame of a
block writes D := v conj(previous). If you start every block with a store-only
frame instead, tie it low.

Acquisition stream
~~~~~~~~~~~~~~~~~~

In an acquisition frame whose policy has stream set, every valid lane gives
one stream entry at p5 with its tap, frame and D after the update (I in bits
45:23, Q in bits 22:0). Skipped taps and invalid lanes give no entry.

Reference-tap record
~~~~~~~~~~~~~~~~~~~~

The engine sends one record for every frame that runs in ENGINE_ESTIMATE or
ENGINE_IDLE. The delimiter unit needs a decision for each frame while a
candidate is pending, and the controller holds the engines in ENGINE_IDLE for
those frames. Index 0, 1 and 2 of the record hold taps P_REF - 1, P_REF and
P_REF + 1, modulo 8L.

.. list-table::
   :header-rows: 1

   * - Field
     - ENGINE_ESTIMATE frame
     - ENGINE_IDLE frame
   * - y
     - y of the frame, zero for an invalid lane or a skipped tap
     - y of the frame, zero for an invalid lane or a skipped tap
   * - h
     - H after the update of the frame
     - bits 53:0 of the word as it stands in the RAM

In an idle frame the three taps are read through the bank read ports as they
pass, with the same timing as an update, and nothing is written. The h field
is meaningful only while the RAM holds an estimate. Idle frames before the
estimator start (the settle frames after a detection) carry acquisition words
in h, and you must ignore their records, as the delimiter unit does.

ENGINE_ACQUIRE and ENGINE_READ frames give no record. No unit needs one there,
and in ENGINE_READ the bank read ports belong to the read stream.

The record leaves with valid high for one clock, one clock after the last of
the three taps has passed the write stage. With P_REF = 0 or P_REF = 8L - 1
that is at the end of the frame. A frame start clears the taps collected so
far, so a frame gives at most one record. A frame in which one of the three
taps never arrives gives no record. That can only happen in a frame with a
label jump, which also drops a read whose bank is taken (see Jump clocks).

Read port
~~~~~~~~~

The read stream runs only while the applied mode is ENGINE_READ. The applied
mode is the mode in the policy register, or, in a clock in which the register
loads, the mode it loads. A pulse on ctl_eng_read_start in such a clock is held
as a request. The stream starts when no operation is in the pipeline, and it
then presents the 8L words in tap order, one per clock at most, through a
4-entry FIFO with eng_read_valid and rd_eng_ready. A request that arrives
during a stream starts a second stream after it.

In the clock in which the applied mode changes from ENGINE_READ to any other
mode, the stream issues no RAM read, so the first positions of the new frame
have the bank ports to themselves. At the next edge the stream ends, and the
FIFO, the read in flight and a held request are dropped. A word offered in the
change clock can still be taken, and eng_read_valid is low from the next clock
on. A request that arrives while the applied mode is not ENGINE_READ is
dropped.

This is how a read is cancelled. When the first-path unit or the dump stops
taking words in the middle of a stream (for example on an abort), the stream
ends as soon as the engines leave ENGINE_READ. That happens at the first frame
of the next reception at the latest, so the next acquisition always
accumulates. The receive controller must therefore keep ENGINE_READ on
ctl_eng_mode for as long as a reader runs, including a dump after the receiver
has been disabled, and present another mode to cancel a read.

The two engines stay in lockstep only if they get the same correlator labels,
the same policy inputs and the same rd_eng_ready.

Jump clocks
~~~~~~~~~~~

In the clock of a label jump the lanes need not be consecutive taps. The
engine then drops the operation of any position whose bank is already used by
an earlier position of that clock (lane 0, lane 1, lane 2, then the skipped
tap). The frame with the jump is dead for every accumulation, so this loses
nothing that is kept. A jump can also bring a tap back within four clocks of
its write, and a read of that tap then returns the older word. This too only
touches the jump frame, whose record comes before the estimator start.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - clk, rst_n
     - in
     - logic
     - Clock and asynchronous reset
   * - cfg
     - in
     - mnr_cfg_t
     - code_len, acq_shift and p_ref are used
   * - corr_eng_bundle_p0
     - in
     - mnr_corr_bundle_t
     - Correlator output
   * - ctl_eng_mode, ctl_eng_write, ctl_eng_block_start, ctl_eng_stream
     - in
     - mnr_engine_mode_t, logic
     - Policy for the frame that starts
   * - eng_ctl_frame_start, eng_ctl_frame
     - out
     - logic, logic [15:0]
     - Frame start pulse and frame number
   * - eng_acq_valid_p5, eng_acq_tap_p5, eng_acq_frame_p5, eng_acq_d_p5
     - out
     - per lane
     - Acquisition stream
   * - eng_trk_ref_taps_p6
     - out
     - mnr_ref_taps_t
     - Reference-tap record for tracking and the delimiter
   * - ctl_eng_read_start
     - in
     - logic
     - Read request
   * - eng_read_valid, eng_read_tap, eng_read_word, rd_eng_ready
     - out, out, out, in
     - logic, logic [9:0], logic [63:0], logic
     - Read stream

Verification
------------

The checkers bound to both units assert the delay line shape, the label FIFO
bounds, one frame start per clock, distinct banks for reads and writes, the
read handshake, tap order on the read port, the read FIFO bounds, that no
operation is asked for during a read stream, that a stream read never shares a
bank port with a position, that the stream, its FIFO and a held request are
gone one clock after the applied mode leaves ENGINE_READ, and that a frame
start comes between two records.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - corr_random
     - y, validity and every label field for every output lane against a model in the testbench, for L = 31, 127, 64, 100 and 127, with random codes and samples, skips, repeats, jumps, receiver off and on, invalid samples, length changes without reset, and label-event overloads (lost clocks must be marked and exact output must resume)
   * - engine_accum
     - Correlator and engine together for L = 31, 127 and 45 (P_REF at 0, random and 8L - 1) against an independent model, through store-only, block-start and accumulating acquisition frames, a direct change from acquisition to estimation, estimator accumulation with invalid samples, slips and repeats, and idle frames between estimator frames and after reads. Three skips are forced in each of five writing frames so that the skipped taps were carried by each lane in the frame before, and skips and invalid samples are placed on reference taps in idle and estimator frames. Every word is compared through the read port four times per code length under random backpressure, and every stream entry and reference-tap record is compared. Four more runs abort a read. In three of them the reader stops in mid-stream with a second request queued behind the stream, and the next acquisition starts straight from ENGINE_READ (L = 31) or after the receiver has been off for 1 to 40 clocks (L = 127 and L = 64 with P_REF = 0), the latter with a request made while the engine is not reading. In the fourth (L = 45, P_REF = 1) a reader that takes every word is cut by an accumulating frame. Each new reception must accumulate exactly and read back from tap 0, and the read port must be quiet one clock after a frame start outside ENGINE_READ

The label stimulus of engine_accum keeps at most eight label events within the
correlator latency, because the correlator marks clocks as lost beyond that,
and the model does not follow lost clocks.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - corr_random, seeds 1 to 8
     - Passed
   * - engine_accum, seeds 1 to 20
     - Passed, about 2.5 seconds a run after a build of about 15 seconds
   * - verilator --lint-only -Wall and slang on the engine with its checkers, and on mnr_top
     - Clean
   * - Yosys elaboration of mnr_rx_engine alone (proc, check, no latch)
     - Clean

Both units are synthesized as their own tops and in the full design, and
their figures are given in the synthesis and layout guide (Units on their
own, Full design).
