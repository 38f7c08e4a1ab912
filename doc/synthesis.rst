Synthesis and layout
====================

Menorca-UWB is synthesized and laid out with the stock OpenROAD flow
(OpenROAD-flow-scripts) on the ASAP7 platform. The flow reads the RTL of
rtl/mnr_top.f through the slang front end, with MNR_ASAP7_MACROS defined so
that the RAM wrapper (mnr_ram_1r1w) instantiates the PDK's register-file
macros (fakeregfile_128x64 and fakeregfile_32x46). The whole block runs on one
clock of 332.8 MHz (3.0048 ns). Synthesis and its timing use the slow corner
(WC), and layout is checked at the slow and the fast corner (BC). One
configuration (syn/config.mk) and one SDC (syn/constraint.sdc) serve the full
design and every unit that you run as its own top.

Running the flow
----------------

FLOW_HOME must point to the flow folder of OpenROAD-flow-scripts, which
contains the asap7 platform. From the repository root, you run synthesis of the
full design with ``make synth`` and layout with ``make pnr``. Both call the
Makefile in syn/, which also takes the variables below.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Use
   * - FLOW_HOME
     - none
     - Flow folder of OpenROAD-flow-scripts
   * - DESIGN_NAME
     - mnr_top
     - Module synthesized or laid out as the top
   * - NUM_CORES
     - 4
     - Threads for placement, routing and timing
   * - WORK
     - build/flow
     - Folder for results, logs, reports and objects
   * - UNITS
     - mnr_rx_corr mnr_rx_engine mnr_rx_front mnr_tx mnr_sequencer mnr_dma
     - Units that ``make -C syn synth-units`` runs one after another
   * - PNR_UNITS
     - the list in `Layout unit by unit`_
     - Units that ``make pnr`` lays out one after another
   * - PNR_PARAMS_<unit>
     - set for mnr_rx_corr and mnr_rx_cond
     - Parameter and value pairs that set the reduced size of a unit, used by
       both synthesis and layout of that unit

To synthesize one unit as its own top, run for example
``make -C syn synth DESIGN_NAME=mnr_rx_corr``. To lay out a few units, run for
example ``make pnr PNR_UNITS="mnr_tx mnr_dma"``. Every run writes to its own
folders, named after DESIGN_NAME, below build/flow/results/asap7,
build/flow/logs/asap7 and build/flow/reports/asap7.

``make synth`` runs Yosys and ABC at the slow corner, then times the netlist
with OpenSTA (syn/synth_timing.tcl). The run prints the worst setup slack and
the number of failing endpoints, and writes these reports.

.. list-table::
   :header-rows: 1

   * - Report
     - Contents
   * - synth_stat.txt
     - Cell count and area by cell type, macros included
   * - synth_setup.rpt
     - The 40 worst setup paths, one per endpoint
   * - synth_setup_internal.rpt
     - The 40 worst setup paths that start and end at a flop or macro
   * - synth_setup_blocks.rpt
     - The worst setup path that ends in each block, a block being an instance
       two levels below the top, with both antennas of a unit merged

``make synth`` does not fail on negative slack, because timing before placement
is an estimate.

``make pnr`` takes each unit of PNR_UNITS through the flow to detailed routing
and extraction, then runs syn/pnr_check.tcl on it. A unit that fails does not
stop the list, and ``make pnr`` fails at the end if any unit failed. The check
fails a unit if any of these holds:

- a corner (WC or BC) has negative setup or hold slack on the extracted
  parasitics, or no timed path,
- a signal net with two or more pins has no wire,
- the detailed router reports a DRC violation,
- the final database, its SDC, the extracted parasitics or the router DRC
  report is missing.

The check prints each figure and appends one line for the unit to
build/flow/pnr_results.txt, tab-separated: unit, parameters, commit (marked
+changes where rtl/ or syn/ differ from it), instances, die area in um\ :sup:`2`,
setup slack at WC and BC, hold slack at WC and BC in ps, unrouted nets, router
DRC violations and the verdict. To check a unit that is already laid out
again, run ``make -C syn pnr-check DESIGN_NAME=<unit>``.

A unit of about 30,000 cells routes in about an hour with NUM_CORES=2, and a
unit of 60,000 cells needs about 18 GB. On a shared machine you should run one
layout at a time.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Applies to
   * - Clock core_clock
     - 3004.8 ps period
     - Port clk
   * - Virtual clock port_clock
     - 3004.8 ps period, 250 ps source latency
     - Reference of every port delay
   * - Ideal latency of core_clock
     - 250 ps, until the clock tree is built
     - core_clock
   * - Clock uncertainty
     - 50 ps, setup and hold
     - core_clock and port_clock
   * - Input delay
     - 901.4 ps maximum, 150.2 ps minimum (30% and 5% of the period)
     - Every input but clk and rst_n
   * - Output delay
     - 901.4 ps maximum, 150.2 ps minimum
     - Every output
   * - False path
     - From rst_n
     - The asynchronous reset, which enters through mnr_reset_sync

The port delays are given against port_clock, because the flops that drive and
capture the ports sit behind a clock tree just as the flops inside do. Its
source latency of 250 ps stands for that tree, which had five buffer levels in
the mnr_dma layout. Against the bare clock root, the first mnr_dma layout
found 4,839 endpoints with negative hold slack after clock tree synthesis, the
worst of them (-170.7 ps) flops loaded from input ports, and it stopped when
hold repair reached its buffer limit. Before clock
tree synthesis, core_clock carries the same 250 ps as ideal latency, so that
port paths keep their budget in synthesis and placement. A unit of a few
hundred cells has a much shallower tree, so syn/Makefile sets PORT_CLOCK_DELAY
to 50 ps for the smallest units (see Layout unit by unit), and the SDC takes
that value in place of 250 ps.

The false path on rst_n is the only timing exception. Its assertion is
asynchronous, and its release reaches the design through the synchronizer
flops, so the recovery checks start at those flops and are timed after
placement. The period is set with ``set clk_period``, because the flow reads
that name to give ABC its delay target.

When a unit runs as its own top, the registers of its neighbours become ports
with 901.4 ps of input or output delay. Such paths are pessimistic against the
full design, and synth_setup_internal.rpt lists the unit's own paths between
flops apart from them.

Timing before placement
-----------------------

The synthesized netlist has no wires, and its reset and other high-fanout nets
are not buffered yet. syn/synth_timing.tcl therefore times data pins only. It
switches off recovery and removal checks, because the reset synchronizer drives
about 11,700 asynchronous resets from one unbuffered net and would hide every
real path. The slack after synthesis has no wire delay and no clock skew. In
the mnr_tx layout below, the worst setup slack fell from 1,097.1 ps after
synthesis to 767.4 ps after routing. Hold is not checked before layout.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - SYNTH_HDL_FRONTEND
     - slang
     - SystemVerilog front end of the flow
   * - SYNTH_SLANG_ARGS
     - --unroll-limit 100000
     - The correlator adder trees unroll past the default loop limit of slang
   * - SYNTH_ARGS
     - -noabc
     - The flow runs its own ABC pass with the clock period after synthesis
   * - SYNTH_HIERARCHICAL, SYNTH_MINIMUM_KEEP_SIZE
     - 1, 5000
     - ABC maps every module above 5,000 gate equivalents on its own, because
       mapping the flattened full design did not finish within 70 minutes
   * - ADDER_MAP_FILE
     - empty
     - Adders are left to Yosys and ABC
   * - SYNTH_MEMORY_MAX_BITS
     - 16384
     - Yosys infers the correlator delay line (1,011 slots of 16 bits per
       antenna) as a memory and maps it to flops. The delay line is read at
       every slot, so it cannot be a RAM. Every other inferred array is
       smaller than 4,096 bits.
   * - ADDITIONAL_LEFS, ADDITIONAL_LIBS
     - fakeregfile_128x64, fakeregfile_32x46
     - Macros behind the RAM wrapper
   * - CORNERS
     - WC BC
     - Layout is repaired and checked at both corners
   * - HOLD_SLACK_MARGIN
     - 20 ps
     - Without a margin, the mnr_tx layout ended with -2.0 ps of hold slack
       at BC after detailed routing
   * - CORE_UTILIZATION, PLACE_DENSITY
     - 40%, 0.55
     - Floorplan of every run

Results
-------

The results below were measured with Yosys 0.69 and OpenROAD 26Q2. The full
design was synthesized with everything that mnr_top contains: the notches, the
AGC, the tracking loops, the least-squares fit, the sequence unit with its AES
core and fakeregfile_32x46 banks, the payload decoder and the round logic. The
run used the tree before the latest changes to the notch find rule, the
tracking steps, the receive flush on enable and the time base load, which were
not synthesized again as a whole design.

Technology mapping of the flattened design did not finish within 70 minutes,
so the flow now keeps every module above 5,000 gate equivalents as its own
level (SYNTH_HIERARCHICAL and SYNTH_MINIMUM_KEEP_SIZE in syn/config.mk) and ABC
maps them one at a time.

Full design
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - Cells
     - 951,695
     - make synth
   * - Area
     - 131,730 um\ :sup:`2`
     - make synth
   * - Flops
     - 108,573
     - make synth
   * - Register-file macros
     - 17 fakeregfile_128x64, 8 fakeregfile_32x46
     - make synth
   * - Worst setup slack at WC
     - +1,042.5 ps
     - make synth
   * - Worst setup slack between flops at WC
     - +1,042.5 ps
     - make synth
   * - Endpoints with negative setup slack at WC
     - 0
     - make synth
   * - Yosys run time and peak memory
     - 87 minutes, 2.7 GB, on the shared machine
     - make synth

``make synth`` was run again at commit 65fbdb8, which contains every change
named above, with the constraints before the port clock. It gave 976,032 cells,
134,731.5 um\ :sup:`2` and 110,253 flops with the same macros, and a worst
setup slack of +1,073.9 ps at WC with no failing endpoint, from a
configuration register to the carrier product of the tracking unit. Yosys
took 112 minutes and 2.8 GB on the shared machine. The table by unit below is
from the earlier run.

No path of the full design exceeds the 3.0048 ns period at the slow corner.
The worst path starts at a configuration register and ends in the carrier
product of the tracking unit.

The table gives cells and area by unit, with both antennas, every lane and
every notch of a unit added together. A module under 5,000 gate equivalents is
counted in the unit above it, so the line for mnr_top holds the transmitter
builder and shaper, the DMA read side and other small blocks.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
   * - Correlators and engines, both antennas (u_rx.g_antenna)
     - 329,818
     - 51,519
   * - Receive front, with four notches (u_rx.u_front)
     - 159,945
     - 19,935
   * - First path with the fit (u_rx.u_fp)
     - 123,314
     - 15,742
   * - Tracking (u_rx.u_track)
     - 66,735
     - 8,349
   * - Delimiter (u_rx.u_delim)
     - 59,878
     - 7,660
   * - Acquisition (u_rx.u_acq)
     - 37,838
     - 5,071
   * - Header (u_rx.u_header)
     - 30,132
     - 3,888
   * - Sequence check (u_rx.u_sts_check)
     - 22,023
     - 2,786
   * - DMA write (u_dma.u_write)
     - 20,647
     - 2,813
   * - Sequence estimates, both antennas (u_rx.g_sequence)
     - 19,169
     - 3,057
   * - Registers (u_regs)
     - 18,624
     - 2,466
   * - AES core (u_sts_keystream.u_aes)
     - 13,776
     - 1,481
   * - mnr_top and its small blocks
     - 11,605
     - 1,574
   * - Payload and Viterbi decoder (u_rx.u_payload)
     - 9,827
     - 1,664
   * - Sequencer, rounds and spans (u_sequencer)
     - 11,088
     - 1,451
   * - Receive top level (u_rx)
     - 4,823
     - 638
   * - Sequence placement (u_rx.u_sts_place)
     - 4,151
     - 552
   * - Counters (u_regs.u_counters)
     - 3,122
     - 409
   * - AGC (u_rx.u_agc)
     - 2,915
     - 394
   * - Transmit launch (u_tx.u_launch)
     - 2,265
     - 282

The correlator is the largest unit because its job is large. Each antenna
correlates three samples per clock against a code of up to 127 ternary elements
spread by 4, so every lane sums up to 127 signed samples in I and in Q every
clock, and the 1,011-slot delay line that feeds the lanes must stay in flops
because every slot is read in every clock.

Three units are larger than their work needs. The first-path unit, the
tracking unit and the delimiter each make at most one decision per frame of
1,016 samples, yet they hold wide adders and multipliers for every term of
their formulas side by side (the fit's candidate arithmetic, the loop filters
and CORDIC, the 47-bit sums and 60-bit compare of the delimiter). Sharing one
multiplier and one adder over many clocks would shrink each of them several
times. They are listed in the known issues.

The worst path that ends in each block (synth_setup_blocks.rpt of
``make synth``) is above 1,040 ps of slack in every block. The closest blocks
are the tracking unit (1,042.5 ps, configuration register to the carrier
product), the receive front (1,073.3 ps, configuration to the frame-boundary
time of the label unit) and the interrupt logic (1,298.9 ps, from the AXI4-Lite
write address).

Units on their own
~~~~~~~~~~~~~~~~~~

Each unit below was synthesized as its own top with
``make -C syn synth DESIGN_NAME=<unit>``. The first slack column includes
paths from the unit's ports, and the second covers paths between flops and
macros only. No path of these units exceeds the period at the slow corner.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
     - Worst slack (ps)
     - Worst slack between flops (ps)
     - Worst path between flops
   * - mnr_rx_corr
     - 121,586
     - 18,428.8
     - 1,089.3
     - 1,757.6
     - u_label.prev_q to u_label.events_q, label event capture
   * - mnr_rx_front
     - 38,387
     - 4,855.7
     - 565.0
     - 1,307.8
     - u_label.label_corr_bundle_p2 to itself, tap label increment and wrap
   * - mnr_rx_engine
     - 30,276
     - 6,110.6 (8 macros)
     - 1,375.7
     - 1,655.8
     - work_p5 to eng_trk_ref_taps_p6, reference tap capture
   * - mnr_dma
     - 27,430
     - 3,737.1
     - 1,124.8
     - 1,920.9
     - u_write.u_rx.reserved_q to client_write_word_addr, address add
   * - mnr_sequencer
     - 6,078
     - 800.0
     - 685.7
     - 1,485.3
     - launch_q to deadline_q, 40-bit deadline add
   * - mnr_tx
     - 4,293
     - 530.4
     - 1,097.1
     - 1,808.2
     - u_launch.state_q to u_launch.span_q, launch span compare
   * - mnr_rx_notch
     - 28,981
     - 3,584.5
     - 801.8
     - 1,590.2
     - estimate_q to itself, the estimate low-pass
   * - mnr_rx_fp, full size
     - 75,754
     - 9,947.5 (2 macros)
     - 873.8
     - 1,122.2
     - u_fit.u_square point power macro to u_fit.term_p4, weighted term
   * - mnr_rx_fp, ESTIMATE_WIDTH = 12, OPERAND_WIDTH = 8
     - 35,654
     - 4,934.0 (2 macros)
     - 1,139.0
     - 1,795.3
     - the same path
   * - mnr_rx_fp_weight
     - 7,715
     - 1,058.2
     - 1,397.3
     - 2,202.8
     - shift_q to weight_hdr_weight, shift and sign of one weight

The notch unit (mnr_rx_notch) was run with the default file list
(rtl/mnr_top.f), from which the flow keeps only the notch below its top. Its
worst port path (801.8 ps) runs from cfg (NOTCH_MU) to the estimate. The cell
count is that of one notch, and the design holds four.

The RAKE weight scaler (mnr_rx_fp_weight) was run alone after the weights
were made to follow the estimate. It scales one tap of both antennas a clock
on four shifters, over eight clocks. The first version, which held a shifter
for each of the 32 components, measured 11,055 cells. Its worst port path (1,367.5 ps) runs from
the streamed estimate through the magnitude into the OR of the magnitudes.

The first-path unit (mnr_rx_fp) was run at both sizes, the full size on
commit 5fb2321 and the reduced size on the change that added the size
parameters. The ``synth`` target passes the layout parameters of a unit, so
``make -C syn synth DESIGN_NAME=mnr_rx_fp`` gives the reduced size, and you
add ``PNR_PARAMS_mnr_rx_fp=`` for the full size. The worst port path runs from
cfg into the overflow flag of the power pipeline at full size and into the
noise sum of the level unit at the reduced size.

The worst port paths of mnr_rx_front (565.0 ps, from cfg to the tap labels)
and mnr_sequencer (685.7 ps, from time_now to deadline_q) carry the full
901.4 ps input delay. In the full design the same logic starts at a register
and keeps more than 1,000 ps of slack.

Layout unit by unit
-------------------

The full design is far past 40,000 cells, so ``make pnr`` lays out the units
of mnr_top as their own tops, one after another, from the same configuration
and SDC. A unit takes everything it instantiates along, so mnr_regs comes with
its counters, interrupt logic and key registers, mnr_sts_keystream with the
AES core, mnr_rx_payload with the Viterbi decoder and its register files,
mnr_rx_engine and mnr_rx_sts with their register-file macros, mnr_rx_acq with
its CORDIC and reciprocal, and mnr_rx_sts_check with its power estimate (the
same module as in the first-path unit).

Three units are laid out at a reduced size, set by parameters whose defaults
are the full size used in mnr_top:

- mnr_rx_corr with MAX_CODE_LENGTH = 31 instead of 127, which synthesizes to
  34,482 cells. Its delay line shrinks from 169 to 41 groups of three slots,
  and each lane correlates 31 taps. A longer code is run at the maximum
  length. The lane adder tree keeps its 128 leaves, the unused ones tied to
  zero.
- mnr_rx_cond with NOTCHES = 1 instead of 2, which synthesizes to 37,588
  cells. The notch itself is laid out at full size as mnr_rx_notch.
- mnr_rx_fp with ESTIMATE_WIDTH = 12 instead of 27 and OPERAND_WIDTH = 8
  instead of 16, which synthesizes to 35,654 cells against 75,754 at full
  size. ESTIMATE_WIDTH is the width of I and Q of the estimate inside the
  unit (window, power pipeline, fit scaling, RAKE weights and angle), and
  OPERAND_WIDTH the operand width of its multipliers (fit lanes, point
  powers, power squares and the angle product). Every module of the unit is
  synthesized, only narrower, and both register-file macros stay, the fit's
  correlation store at its full 64-bit word. The unit does not compute the
  specified results at this size, so it is used for layout only. The tracking unit (26,343 cells)
  and the delimiter (16,119 cells) fit at full size and were added at the end
  of the list, with mnr_rx_fp after them.

The register-file macros are placed with a halo of 2 um (MACRO_PLACE_HALO) and
connected by the platform's power grid, which reaches each macro on M4 and M5.

The table gives the result of each unit from ``make pnr``, with the commit that
it ran on. Instances count every instance of the final database, the tap,
end-cap and filler cells among them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Commit
     - Instances
     - Die area (um\ :sup:`2`)
     - Setup WC (ps)
     - Setup BC (ps)
     - Hold WC (ps)
     - Hold BC (ps)
     - Unrouted nets
     - DRC
   * - mnr_tx
     - full
     - c6aaf08
     - 13,615
     - 1,542.7
     - +557.5
     - +1,387.8
     - +31.3
     - +14.3
     - 0
     - 0
   * - mnr_sequencer
     - full
     - 136abba
     - 32,634
     - 3,970.0
     - +577.2
     - +1,262.9
     - +88.3
     - +0.2
     - 0
     - 0
   * - mnr_dma
     - full
     - 65fbdb8
     - stopped in clock tree synthesis
     -
     -
     -
     -
     -
     -
     -
   * - mnr_regs
     - full
     - not run
     -
     -
     -
     -
     -
     -
     -
     -
   * - mnr_sts_keystream
     - full
     - not run
     -
     -
     -
     -
     -
     -
     -
     -
   * - mnr_rx_payload
     - full
     - not run
     -
     -
     -
     -
     -
     -
     -
     -
   * - mnr_rx_corr
     - MAX_CODE_LENGTH = 31
     - not run
     -
     -
     -
     -
     -
     -
     -
     -
   * - mnr_rx_engine
     - full
     - not run
     -
     -
     -
     -
     -
     -
     -
     -
   * - mnr_rx_notch
     - full
     - not run
     -
     -
     -
     -
     -
     -
     -
     -
   * - mnr_rx_cond
     - NOTCHES = 1
     - not run
     -
     -
     -
     -
     -
     -
     -
     -
   * - mnr_rx_derot
     - full
     - 07d21ac
     - failed, hold slack -5.1 ps at BC
     -
     -
     -
     -
     -
     -
     -
   * - mnr_rx_label
     - full
     - not run
     -
     -
     -
     -
     -
     -
     -
     -
   * - mnr_rx_sts
     - full
     - not run
     -
     -
     -
     -
     -
     -
     -
     -
   * - mnr_rx_sts_check
     - full
     - not run
     -
     -
     -
     -
     -
     -
     -
     -
   * - mnr_rx_sts_place
     - full
     - 07d21ac
     - 12,652
     - 1,586.3
     - +1,083.4
     - +1,480.9
     - +90.7
     - +2.6
     - 0
     - 0
   * - mnr_rx_agc
     - full
     - 07d21ac
     - 8,372
     - 1,077.7
     - +1,272.0
     - +1,564.7
     - +90.0
     - +7.5
     - 0
     - 0
   * - mnr_rx_ctrl
     - full
     - 044f5c0
     - stopped in pin placement, 1,270 pins for 1,136 places
     -
     -
     -
     -
     -
     -
     -
   * - mnr_rx_dump
     - full
     - 044f5c0
     - 7,457
     - 1,554.5
     - +914.0
     - +1,049.0
     - +98.8
     - +4.4
     - 0
     - 0
   * - mnr_rf_ctrl
     - full
     - 07d21ac
     - 2,725
     - 627.3
     - +1,502.1
     - +1,778.2
     - +99.3
     - +16.1
     - 0
     - 0
   * - mnr_timebase
     - full
     - 07d21ac
     - 1,895
     - 411.3
     - +1,721.9
     - +1,882.0
     - +89.9
     - +16.7
     - 0
     - 0
   * - mnr_sts_owner
     - full
     - 07d21ac
     - 102
     - 33.2
     - +1,061.2
     - +1,110.6
     - +250.5
     - +250.5
     - 0
     - 0
   * - mnr_reset_sync
     - full
     - 07d21ac
     - 113
     - 33.0
     - +1,919.7
     - +2,018.2
     - +90.8
     - +26.4
     - 0
     - 0
   * - mnr_rx_acq
     - full
     - not run
     -
     -
     -
     -
     -
     -
     -
     -
   * - mnr_rx_header
     - full
     - not run
     -
     -
     -
     -
     -
     -
     -
     -
   * - mnr_rx_delim
     - full
     - not run
     -
     -
     -
     -
     -
     -
     -
     -
   * - mnr_rx_track
     - full
     - not run
     -
     -
     -
     -
     -
     -
     -
     -
   * - mnr_rx_fp
     - ESTIMATE_WIDTH = 12, OPERAND_WIDTH = 8
     - not run
     -
     -
     -
     -
     -
     -
     -
     -

mnr_tx ran with the constraints before the port clock (see Constraints), and
it is laid out again near the end of the list. In mnr_sequencer, hold repair
inserted 1,040 buffers after clock tree synthesis, and its hold slack at BC
is the smallest of the table.

The first layout of mnr_dma (commit 65fbdb8, before the port clock) stopped in
clock tree synthesis. Hold repair found 4,839 endpoints with negative hold
slack, inserted 5,763 buffers and reached its buffer limit with -84.0 ps
left (-170.7 ps before repair). Its second layout, on the port clock, was
stopped in placement when its session ended, and it has not run again.

The units under a few thousand cells are laid out with two settings of their
own in syn/Makefile. mnr_reset_sync, mnr_rf_ctrl, mnr_timebase and
mnr_sts_owner run at a core utilization of 10% and with a port clock delay of
50 ps, and mnr_rx_dump at 10%. At the common 40% and 250 ps, mnr_reset_sync
failed detailed placement after hold repair, mnr_rf_ctrl (945 pins) and
mnr_rx_dump (1,252 pins) had more ports than their die edge holds, and
mnr_timebase ran out of hold buffers, because their outputs left a shallow
clock tree against a port clock that carried 250 ps. mnr_rx_derot routed
but failed the check with -5.1 ps of hold slack at BC, and mnr_rx_ctrl has
more pins than its die edge holds at 40%, so each needs a second attempt.
The units of the table that are marked not run were still queued when the
session ended.

The earlier layouts of mnr_tx and mnr_sequencer on a tree before the ranging
sequence and the rounds are no longer listed, because their commit was not
recorded.

Not laid out
~~~~~~~~~~~~

These parts of mnr_top are in no unit of the list:

- The logic of mnr_rx_front itself, which joins two conditioning chains, the
  derotator and the labeller. Each of those is laid out on its own.
- The glue logic written in mnr_rx and mnr_top themselves.

Not run
-------

- Layout of the full design. At 951,695 cells it is far past the 40,000 cells
  above which the block is laid out unit by unit.
- Layout of the units marked not run in the table above and of the parts
  listed under `Not laid out`_.
- Hold timing and the fast corner before layout.
