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
     - Find the first position of a new frame
   * - p1
     - Sample the frame policy, choose the operation of each position, issue the reads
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
   * - ENGINE_IDLE, ENGINE_READ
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

In estimator frames the engine collects y and H at taps P_REF - 1, P_REF and
P_REF + 1, modulo 8L. Index 0, 1 and 2 of the record hold these three taps in
that order. H is the value after the update of that frame, and y is zero for an
invalid lane or a skipped tap. The record leaves with valid high for one clock,
one clock after the last of the three taps has been written. With P_REF = 0 or
P_REF = 8L - 1 that is at the end of the frame. A frame in which one of the
three taps never arrives (only possible in a frame with a label jump) gives no
record.

Read port
~~~~~~~~~

A pulse on ctl_eng_read_start is held as a request. The stream starts when the
policy register holds ENGINE_READ and no operation is in the pipeline, and it
then presents the 8L words in tap order, one per clock at most, through a
4-entry FIFO with eng_read_valid and rd_eng_ready. A request that arrives during
a stream starts a second stream after it. While a stream runs, positions are
given no operation, and the checker flags a policy that asks for one.

The two engines stay in lockstep only if they get the same correlator labels,
the same policy inputs and the same rd_eng_ready.

Jump clocks
~~~~~~~~~~~

In the clock of a label jump the lanes need not be consecutive taps. The
engine then drops the operation of any position whose bank is already used by
an earlier position of that clock (lane 0, lane 1, lane 2, then the skipped
tap). The frame with the jump is dead for every accumulation, so this loses
nothing that is kept.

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
read handshake, tap order on the read port, the read FIFO bounds, and that no
operation is asked for during a read stream.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - corr_random
     - y, validity and every label field for every output lane against a model in the testbench, for L = 31, 127, 64, 100 and 127, with random codes and samples, skips, repeats, jumps, receiver off and on, invalid samples, length changes without reset, and label-event overloads (lost clocks must be marked and exact output must resume)
   * - engine_accum
     - Correlator and engine together for L = 31, 127 and 45 (P_REF at 0, random and 8L - 1) against an independent model, through store-only, block-start and accumulating acquisition frames, a direct change from acquisition to estimation, estimator accumulation with invalid samples, slips and repeats. Three skips are forced in each of five writing frames so that the skipped taps were carried by each lane in the frame before. Every word is compared through the read port four times per code length under random backpressure, and every stream entry and reference-tap record is compared

Both tests passed on seeds 1 to 8 (corr_random) and 1 to 5 (engine_accum).
Each simulation takes under two seconds after a build of about ten seconds.
Synthesis and timing of these units have not been run yet.
