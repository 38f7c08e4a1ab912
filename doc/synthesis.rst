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
     - set for mnr_rx_corr, mnr_rx_cond and mnr_rx_fp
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
       two levels below the top, with both antennas of a unit merged. A flop
       that sits directly in a block counts for that block.

``make synth`` does not fail on negative slack, because timing before placement
is an estimate.

``make pnr`` takes each unit of PNR_UNITS through the flow to detailed routing
and extraction, then runs syn/pnr_check.tcl on it. A unit that fails does not
stop the list, and ``make pnr`` fails at the end if any unit failed. The check
fails a unit if any of these holds:

- a corner (WC or BC) has negative setup or hold slack on the extracted
  parasitics, or no timed path,
- a unit with clear pins has negative recovery or removal slack, or no timed
  recovery or removal check, at either corner (the synchronizer, whose clear
  pins hang on the untimed asynchronous reset alone, is exempt),
- a signal net with two or more pins has no wire,
- the detailed router reports a DRC violation,
- the final database, its SDC, the extracted parasitics or the router DRC
  report is missing.

The check prints each figure and appends one line for the unit to
build/flow/pnr_results.txt, tab-separated: unit, parameters, commit (marked
+changes where rtl/ or syn/ differ from it), instances, die area in um\ :sup:`2`,
setup slack at WC and BC, hold slack at WC and BC, recovery slack at WC and
removal slack at BC in ps, unrouted nets, router DRC violations and the
verdict. Setup and hold include recovery and removal. To check a unit that
is already laid out again, run ``make -C syn pnr-check DESIGN_NAME=<unit>``.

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
     - 50 ps for setup, 20 ps for hold
     - core_clock and port_clock
   * - Input delay
     - 901.4 ps maximum, 150.2 ps minimum (30% and 5% of the period)
     - Every input but clk and the asynchronous reset, so the synchronized
       reset rst_n of a unit laid out as its own top is included
   * - Output delay
     - 901.4 ps maximum, 150.2 ps minimum
     - Every output
   * - False path
     - From the asynchronous reset
     - rst_n of mnr_top and rst_n_async of mnr_reset_sync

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

The hold check compares a launch and a capture on the same clock edge, so the
period jitter that the 50 ps setup uncertainty covers does not enter it, and
hold uses 20 ps. With 50 ps on hold as well, every flop loaded straight from
another flop needed a hold buffer, and hold repair reached its buffer limit in
mnr_dma (4,664 endpoints) and mnr_rx_corr (5,232). The units laid out before
this change (their rows below name the commit) met hold with the 50 ps figure.

The false path on the asynchronous reset is the only timing exception. Its
assertion needs no clock, and its release reaches the design through the
synchronizer flops, so nothing before those flops can be timed. Every other
unit receives the synchronized reset as its port rst_n, and the SDC gives that
port the input delays of a data input, so the recovery and removal checks of
its clear pins are timed against the port clock. ``make pnr`` times them
at both corners (see `Layout unit by unit`_), and syn/pnr_check.tcl
prints the worst recovery slack and the worst removal slack apart from setup
and hold. ``make synth`` does not time them (see `Timing before placement`_),
and the full design is not laid out, so the release from the synchronizer of
mnr_top to its clear pins is timed only unit by unit, from the unit's rst_n
port on. The period is set with ``set clk_period``, because the flow reads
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
     - --unroll-limit 100000 --disable-instance-caching=false
     - The correlator adder trees unroll past the default loop limit of slang.
       With instance caching, identical instances share one module, which
       ABC maps once (see `Run time`_).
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
core and fakeregfile_32x46 banks, the payload decoder and the round logic.

Technology mapping of the flattened design did not finish within 70 minutes,
so the flow keeps every module above 5,000 gate equivalents as its own level
(SYNTH_HIERARCHICAL and SYNTH_MINIMUM_KEEP_SIZE in syn/config.mk) and ABC maps
them one at a time.

Full design
~~~~~~~~~~~

The two tables below were printed by scripts/synth_table.py from the reports,
the netlist and the Yosys log of ``make synth`` at commit cb3789a, run with
NUM_CORES=2 on the shared machine beside two layouts, test builds and a figure
run. The RTL of this tree differs from that commit in three places. In the
notch pair one AND gate per antenna keeps a find of the engine from the first
notch for NOTCH_LATENCY clocks after a low enable. The receive control keeps
the store-only restart for a frame that starts in the second clock after a
return to acquisition. Acquisition sums the refused taps into Z_R and ends
the refusal of the acquired grid on an empty grid, which adds about 100 flops,
three adders and one compare to mnr_rx_acq. To print the tables for your own
run, you call ``python3 scripts/synth_table.py build/flow``. The script stops
with an error if a report, a section that it reads or the netlist is missing.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 864,627
   * - Area
     - 121,898.2 um\ :sup:`2`
   * - Flops
     - 100,753
   * - Register-file macros
     - 18 fakeregfile_128x64, 23 fakeregfile_32x46
   * - Worst setup slack at WC
     - +855.0 ps
   * - Worst path
     - ``u_regs/u_cfg.cfg_regs_cfg[926]`` to ``u_rx/u_acq/shared_a_q[31]``
   * - Yosys run time
     - 20 minutes (15 minutes in ABC), 20 minutes of CPU time
   * - Yosys peak memory
     - 1.4 GB

No path of the full design exceeds the 3.0048 ns period at the slow corner,
and no endpoint has negative setup slack. The worst path runs from a
configuration register into the shared multiplier operand of acquisition.
The whole ``make synth`` took 25 minutes on the loaded machine, and its
largest process reached 4.9 GB in the timing step, the only step whose log
gives no peak.

The table by unit adds up every instance of a unit, so both antennas, every
lane and every notch are in one line. A unit is an instance two levels below
the top. A module under 5,000 gate equivalents is counted in the kept module
above it, so the line for ``(top)`` holds the transmitter builder and shaper,
the DMA read side, the time base, the RF control and other small blocks, and
the line for
``u_rx`` holds the receive control and the result logic. The worst setup slack
and path of each unit come from synth_setup_blocks.rpt. The register maps
(``u_regs.u_read_map`` and ``u_regs.u_write_map``) are combinational and end
no timed path.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
     - Flops
     - Macros
     - Worst setup slack (ps)
     - Worst path
   * - ``u_rx.g_antenna[*].u_corr``
     - 264,894
     - 38,777.6
     - 44,686
     - none
     - +1,772.6
     - ``u_regs/u_cfg.cfg_regs_cfg[929]`` to ``u_rx/g_antenna[0].u_corr/u_label/label_corr_bundle_p5[96]``
   * - ``u_rx.u_front``
     - 211,732
     - 27,412.5
     - 13,439
     - 14 fakeregfile_32x46
     - +1,174.7
     - ``u_regs/u_cfg.cfg_regs_cfg[924]`` to ``u_rx/u_front.u_label/last_q[23]``
   * - ``u_rx.u_fp``
     - 75,964
     - 9,988.8
     - 6,657
     - 1 fakeregfile_128x64, 1 fakeregfile_32x46
     - +1,284.5
     - ``u_rx/u_fp/u_stamp.u_angle/imaginary_q[4]`` to ``u_rx/u_fp/u_stamp.u_angle/u_cordic.u_stage.y_q[22]``
   * - ``u_rx.g_antenna[*].u_engine``
     - 65,114
     - 12,733.8
     - 6,932
     - 16 fakeregfile_128x64
     - +1,412.5
     - ``u_rx/g_antenna[0].u_engine/shift_q[0]`` to ``u_rx/g_antenna[0].u_engine/g_update[0].u_update/v_i_p3[0]``
   * - ``u_rx.u_header``
     - 37,951
     - 4,912.4
     - 4,555
     - none
     - +1,264.2
     - ``u_rx/u_header/read_pointer_q[0]`` to ``u_rx/u_header/u_rake/product_i_p1[23]``
   * - ``u_rx.u_track``
     - 27,158
     - 3,481.0
     - 2,507
     - none
     - +1,142.6
     - ``u_rx/u_track/count_q[4]`` to ``u_rx/u_track/u_detect/u_cordic.x_q[38]``
   * - ``u_rx.u_acq``
     - 22,449
     - 3,082.6
     - 2,928
     - none
     - +855.0
     - ``u_regs/u_cfg.cfg_regs_cfg[926]`` to ``u_rx/u_acq/shared_a_q[31]``
   * - ``u_dma.u_write``
     - 20,824
     - 2,818.4
     - 3,681
     - none
     - +1,417.9
     - ``m_axi_bid[2]`` to ``u_dma.u_write/u_dump.reserved_q[5]``
   * - ``u_rx.g_sequence[*].u_sts``
     - 19,298
     - 3,071.9
     - 1,978
     - 8 fakeregfile_32x46
     - +2,126.1
     - ``u_regs/u_cfg.cfg_regs_cfg[904]`` to ``u_rx/g_sequence[0].u_sts/u_read.issue_tap_q[6]``
   * - ``u_rx.u_sts_check``
     - 18,210
     - 2,382.0
     - 1,903
     - none
     - +1,548.6
     - ``u_rx/u_sts_check/u_power/root_p2[1][2]`` to ``u_rx/u_sts_check/u_power/square_p3[1][31]``
   * - ``u_rx.u_delim``
     - 15,853
     - 2,096.5
     - 1,494
     - none
     - +1,253.4
     - ``u_regs/u_cfg.cfg_regs_cfg[525]`` to ``u_rx/u_delim/product_q[27]``
   * - ``u_sts_keystream.u_aes``
     - 13,757
     - 1,489.8
     - 303
     - none
     - +1,735.5
     - ``u_rx/u_sts_place/fetched_q[0]`` to ``u_sts_keystream.u_aes/aes_client_block[113]``
   * - ``u_regs``
     - 12,833
     - 1,825.4
     - 2,701
     - none
     - +1,252.3
     - ``s_axil_awaddr[3]`` to ``u_regs/u_cfg.cfg_regs_cfg[549]``
   * - ``(top)``
     - 11,682
     - 1,585.1
     - 1,955
     - none
     - +1,382.0
     - ``u_regs/u_cfg.cfg_regs_cfg[927]`` to ``u_tx.u_builder.symbol_q[12]``
   * - ``u_rx.u_payload``
     - 9,844
     - 1,665.5
     - 1,848
     - 1 fakeregfile_128x64
     - +1,965.0
     - ``u_rx/u_payload.shift_q[1]`` to ``u_rx/u_payload.rounded_p1[29]``
   * - ``u_sequencer``
     - 6,279
     - 807.5
     - 604
     - none
     - +1,416.8
     - ``u_rx/u_header/hdr_ctl_result[4]`` to ``u_sequencer/u_timing.deadline_limit_q[39]``
   * - ``u_rx``
     - 4,986
     - 659.3
     - 656
     - none
     - +1,410.5
     - ``u_regs/u_cfg.cfg_regs_cfg[924]`` to ``u_rx/u_ctrl.disturbed_q[5]``
   * - ``u_sequencer.u_spans``
     - 4,968
     - 658.7
     - 443
     - none
     - +1,586.3
     - ``u_regs/u_cfg.cfg_regs_cfg[924]`` to ``u_sequencer/u_spans/window_product_p1[19]``
   * - ``u_rx.u_sts_place``
     - 4,346
     - 576.5
     - 453
     - none
     - +1,909.3
     - ``u_rx/u_sts_place/header_position_q[0]`` to ``u_rx/u_sts_place/place_hdr_last_frame[2]``
   * - ``u_regs.u_read_map``
     - 3,987
     - 377.8
     - 0
     - none
     - no path
     - no timed endpoint
   * - ``u_regs.u_write_map``
     - 3,987
     - 377.8
     - 0
     - none
     - no path
     - no timed endpoint
   * - ``u_regs.u_counters``
     - 3,308
     - 435.3
     - 480
     - none
     - +1,409.5
     - ``s_axil_awvalid`` to ``u_regs/u_counters/counters_regs_value[399]``
   * - ``u_rx.u_agc``
     - 2,925
     - 394.8
     - 377
     - none
     - +2,144.4
     - ``u_rf_ctrl.settle_q[0]`` to ``u_rx/u_agc/state_q[2]``
   * - ``u_tx.u_launch``
     - 2,278
     - 287.4
     - 173
     - none
     - +1,597.3
     - ``u_regs/u_cfg.cfg_regs_cfg[924]`` to ``u_tx.u_launch/span_q[18]``

The correlator is the largest unit because its job is large. Each antenna
correlates three samples per clock against a code of up to 127 ternary elements
spread by 4, so every lane sums up to 127 signed samples in I and in Q every
clock, and the 1,011-slot delay line that feeds the lanes must stay in flops
because every slot is read in every clock.

The first-path unit, the tracking unit and the delimiter are still above their
area targets, and they are listed in the known issues.

Run time
~~~~~~~~

Most of the time of ``make synth`` is spent in ABC, which maps every kept
module on its own, one after another on one thread. The slang front end
writes a module for every instance unless instance caching is on. Without it,
the six correlator lanes, the six engine updates, the four notches with their
adaptation, and both copies of the correlator, engine, conditioning chain and
sequence estimate were each mapped once per copy, although no parameter
differs between the copies. syn/config.mk therefore passes
``--disable-instance-caching=false`` to slang. Instances of one module with
the same parameters then share one module, and ABC maps 45 modules of the
full design instead of 68.

Note that a shared module is named after the path of one of its instances.
All six lanes, for example, are instances of
``mnr_rx_corr_lane$mnr_top.u_rx.g_antenna[0].u_corr.g_corr_lane[0].u_lane``.
The instance names, and so every path in the timing reports, do not change.

The table compares the runs with and without instance caching, and two other
settings that were tried on units. Every run used NUM_CORES=1 on the shared
machine at the same time as other jobs, so the wall times vary with the load.
The CPU time is that of Yosys and ABC together, and the ABC column gives the
wall time of the abc pass, which exceeds its CPU time under load. The units
were synthesized at full size (``PNR_PARAMS_mnr_rx_corr=`` and
``PNR_PARAMS_mnr_rx_cond=`` on the command line), and a run without caching
sets ``SYNTH_SLANG_ARGS="--unroll-limit 100000"``.

.. list-table::
   :header-rows: 1

   * - Top
     - Settings
     - Yosys (min:s)
     - CPU (s)
     - ABC wall (s)
     - Cells
     - Area (um\ :sup:`2`)
     - Worst slack (ps)
     - Between flops (ps)
   * - mnr_top
     - without caching
     - 36:23
     - 1,849
     - 1,742
     - 812,493
     - 114,194.4
     - +940.7
     - +940.7
   * - mnr_top
     - instance caching
     - 24:06
     - 1,087
     - 1,156
     - 814,547
     - 114,408.6
     - +950.7
     - +950.7
   * - mnr_rx_corr
     - without caching
     - 3:50
     - 205
     - 171
     - 132,401
     - 19,425.1
     - +1,157.2
     - +1,800.1
   * - mnr_rx_corr
     - instance caching
     - 1:45
     - 94
     - 66
     - 132,653
     - 19,422.7
     - +1,157.2
     - +1,800.1
   * - mnr_rx_corr
     - instance caching, ABC_AREA=1
     - 1:15
     - 45
     - 33
     - 153,006
     - 20,988.6
     - +502.5
     - +502.5
   * - mnr_rx_engine
     - without caching
     - 1:22
     - 61
     - 60
     - 32,300
     - 6,325.4
     - +1,357.7
     - +1,623.2
   * - mnr_rx_engine
     - instance caching
     - 0:51
     - 41
     - 36
     - 32,704
     - 6,386.9
     - +1,352.4
     - +1,510.1
   * - mnr_rx_cond
     - without caching
     - 4:36
     - 178
     - 230
     - 67,267
     - 8,327.5
     - +873.2
     - +1,532.9
   * - mnr_rx_cond
     - instance caching
     - 3:02
     - 120
     - 151
     - 67,165
     - 8,323.6
     - +934.4
     - +1,649.4
   * - mnr_rx_cond
     - instance caching, SYNTH_MINIMUM_KEEP_SIZE=2000
     - 2:22
     - 112
     - 110
     - 67,632
     - 8,391.8
     - +948.2
     - +1,565.5

Both runs of mnr_top were made on the tree of commit 5fb2321, the one without
caching as it stood and the other with the setting of commit 162db78. The
whole ``make synth`` took 46 minutes without caching and 34 minutes with it,
of which about 9 minutes went to the timing step after Yosys, whose OpenSTA
process peaks at 4.5 GB. On a machine without other load, Yosys takes about
its CPU time, and you can expect ``make synth`` of the full design to take 25
to 35 minutes. The earlier run at commit 65fbdb8 took 112 minutes, but Yosys had only 59 minutes
of CPU time in it, because the machine was heavily loaded.

Caching does not change what is elaborated. The elaborated modules of both
runs (1_1_yosys_canonicalize.rtlil) were compared once, with source attributes
dropped and automatic names numbered in order of appearance. Each of the 155
modules without caching is then identical to one of the 93 modules with it.
The mapped netlist stays within the spread that ABC and the Yosys passes
show between identical copies that differ only in their names. In the run
without caching, the four notches came out at 18,754 to 19,361 cells, and the
two engines at 1,544 and 1,560 flops with asynchronous reset. With caching,
the full design has 0.25% more cells, 0.19% more area and 10 ps more worst
slack, and the worst slack of the units moves by -92 to +210 ps.

ABC_AREA=1 maps the correlator in half the CPU time but gives 15% more cells
and 655 ps less slack, and a smaller SYNTH_MINIMUM_KEEP_SIZE (2000) saves 6% of
the CPU time of mnr_rx_cond at 0.7% more cells. Neither is used.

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
- mnr_rx_cond with NOTCHES = 1 instead of 2, which synthesizes to 59,733
  cells, because the notch search engine of the antenna sits inside it. That
  is past 40,000 cells, so the unit needs a run of its own with nothing
  beside it. The notch is laid out at full size as mnr_rx_notch and the
  search engine (18,865 cells with seven fakeregfile_32x46 macros) as
  mnr_rx_notch_search.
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

The table gives the result of each unit from ``make pnr`` with the SDC that
times the synchronized reset (see Constraints), with the commit that it ran
on. Instances count every instance of the final database, the tap, end-cap
and filler cells among them. Recovery and removal are the worst slacks at the
clear pins. The RTL of every unit with a result is the same on the commit of
this tree as on the commit of its row.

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
     - Recovery WC (ps)
     - Removal BC (ps)
     - Unrouted nets
     - DRC
   * - mnr_tx
     - full
     - e31f6de
     - 12,907
     - 1,546.0
     - +339.7
     - +1,146.2
     - +63.9
     - +9.1
     - +1,539.1
     - +302.8
     - 0
     - 0
   * - mnr_sequencer
     - full
     - 344fa12
     - 31,536
     - 3,965.7
     - +634.2
     - +1,271.2
     - +63.8
     - +16.2
     - +1,425.3
     - +295.9
     - 0
     - 0
   * - mnr_dma
     - full
     - 27a0ca6
     - 71,906
     - 9,863.5
     - +538.9
     - +1,189.1
     - +66.5
     - +18.7
     - +1,372.4
     - +257.5
     - 0
     - 0
   * - mnr_regs
     - full
     - 27a0ca6
     - 67,865
     - 7,895.7
     - +455.3
     - +1,134.7
     - +67.9
     - +17.5
     - +1,231.4
     - +296.0
     - 0
     - 0
   * - mnr_sts_keystream
     - full
     - cb3789a
     - 37,696
     - 4,709.5
     - +835.0
     - +1,347.5
     - +70.0
     - +16.1
     - +1,555.0
     - +302.9
     - 0
     - 0
   * - mnr_rx_payload
     - full
     - bab4438
     - 28,663
     - 4,901.0
     - +1,212.1
     - +1,562.1
     - +66.5
     - +11.5
     - +1,806.8
     - +261.1
     - 0
     - 0
   * - mnr_rx_corr
     - MAX_CODE_LENGTH = 31
     - 27a0ca6
     - 91,679
     - 13,490.4
     - +596.9
     - +1,258.8
     - +66.0
     - +17.1
     - +1,610.5
     - +239.4
     - 0
     - 0
   * - mnr_rx_engine
     - full
     - cb3789a
     - 94,008
     - 16,592.5
     - +1,090.3
     - +1,458.5
     - +60.1
     - +9.2
     - +1,350.9
     - +212.4
     - 0
     - 0
   * - mnr_rx_notch
     - full
     - f0dc437
     - 81,641
     - 10,673.8
     - +697.2
     - +1,077.2
     - +60.6
     - +16.7
     - +1,612.6
     - +273.1
     - 0
     - 0
   * - mnr_rx_notch_search
     - full
     - f0dc437
     - 49,170
     - 7,955.4
     - +759.1
     - +1,337.3
     - +74.0
     - +15.4
     - +1,776.5
     - +262.2
     - 0
     - 0
   * - mnr_rx_cond
     - NOTCHES = 1
     - e44788f
     - 153,316
     - 20,911.2
     - +486.2
     - +1,227.7
     - +63.4
     - +15.2
     - +1,458.9
     - +230.5
     - 0
     - 0
   * - mnr_rx_derot
     - full
     - 27a0ca6
     - 45,166
     - 5,526.9
     - +965.6
     - +1,429.9
     - +116.2
     - +27.5
     - +1,631.9
     - +294.2
     - 0
     - 0
   * - mnr_rx_label
     - full
     - e31f6de
     - 21,140
     - 2,850.8
     - +160.8
     - +1,060.9
     - +66.0
     - +4.6
     - +1,611.1
     - +300.8
     - 0
     - 0
   * - mnr_rx_sts
     - full
     - cb3789a
     - 25,689
     - 4,237.7
     - +1,270.6
     - +1,569.9
     - +63.9
     - +16.8
     - +1,592.6
     - +282.0
     - 0
     - 0
   * - mnr_rx_sts_check
     - full
     - 27a0ca6
     - 44,769
     - 5,791.1
     - +972.1
     - +1,050.7
     - +66.1
     - +18.3
     - +1,689.9
     - +295.3
     - 0
     - 0
   * - mnr_rx_sts_place
     - full
     - ded62ab
     - 11,926
     - 1,579.3
     - +925.6
     - +1,045.1
     - +64.4
     - +4.5
     - +1,548.7
     - +309.4
     - 0
     - 0
   * - mnr_rx_agc
     - full
     - 344fa12
     - 8,257
     - 1,120.2
     - +1,300.1
     - +1,581.2
     - +67.1
     - +10.3
     - +1,421.2
     - +317.2
     - 0
     - 0
   * - mnr_rx_ctrl
     - full
     - a20e083
     - 13,789
     - 3,026.9
     - +425.6
     - +1,119.7
     - +65.2
     - +5.1
     - +1,584.1
     - +323.9
     - 0
     - 0
   * - mnr_rx_dump
     - full
     - 53767e5
     - 7,111
     - 1,554.5
     - +906.4
     - +1,041.4
     - +65.7
     - +7.5
     - +1,788.7
     - +322.5
     - 0
     - 0
   * - mnr_rf_ctrl
     - full
     - 53767e5
     - 2,667
     - 627.3
     - +1,517.6
     - +1,796.1
     - +73.6
     - +21.7
     - +1,911.5
     - +144.2
     - 0
     - 0
   * - mnr_timebase
     - full
     - 2488c35
     - 1,846
     - 411.3
     - +1,744.3
     - +1,890.8
     - +81.4
     - +26.7
     - +1,922.5
     - +143.7
     - 0
     - 0
   * - mnr_sts_owner
     - full
     - 53767e5
     - 102
     - 33.2
     - +1,061.2
     - +1,110.6
     - +280.5
     - +280.5
     - no clear pins
     - no clear pins
     - 0
     - 0
   * - mnr_reset_sync
     - full
     - 2488c35
     - 108
     - 33.0
     - +1,919.7
     - +2,018.2
     - +69.5
     - +22.5
     - raw reset, untimed
     - raw reset, untimed
     - 0
     - 0
   * - mnr_rx_acq
     - full
     - b7becf1
     - 61,229
     - 8,462.2
     - +167.3
     - +1,059.6
     - +69.7
     - +20.6
     - +1,810.9
     - +270.6
     - 0
     - 0
   * - mnr_rx_header
     - full
     - 27a0ca6
     - 93,146
     - 12,631.3
     - +718.0
     - +1,595.5
     - +69.2
     - +16.9
     - +1,803.7
     - +243.9
     - 0
     - 0
   * - mnr_rx_delim
     - full
     - cb3789a
     - 43,632
     - 5,602.1
     - +68.0
     - +1,011.6
     - +67.1
     - +18.8
     - +1,511.2
     - +283.6
     - 0
     - 0
   * - mnr_rx_track
     - full
     - e31f6de
     - 70,518
     - 8,954.8
     - +615.9
     - +927.4
     - +64.9
     - +18.1
     - +1,436.6
     - +261.5
     - 0
     - 0
   * - mnr_rx_fp
     - ESTIMATE_WIDTH = 12, OPERAND_WIDTH = 8
     - 27a0ca6
     - 90,113
     - 12,874.1
     - +839.6
     - +1,095.4
     - +68.1
     - +9.4
     - +1,655.8
     - +228.5
     - 0
     - 0


Every unit of the list passes. The rows of commits 27a0ca6 and b7becf1 ran
with NUM_CORES=3, at most three units at once, beside test builds, figure
runs and a CI run. Each unit was first taken to global routing
(``make grt`` of the flow), and its detailed routing started only while the
expected peaks of the detailed routes in flight, about 0.8 GB for every
1,000 um\ :sup:`2` of die area plus 1 GB, summed to less than 20 GB. Run
this way, each of them took 18 to 70 minutes of its own from synthesis to the checks,
and none was ended for memory. The largest detailed route, mnr_rx_header,
held about 11 GB. mnr_rx_cond at NOTCHES = 1 took 94 minutes with at most
17.8 GB in detailed routing. Earlier layouts with the untimed reset are not
listed, because their recovery and removal were never checked.

The first layout of mnr_dma (commit 65fbdb8, before the port clock) stopped in
clock tree synthesis, because hold repair reached its buffer limit with
-84.0 ps left (4,839 endpoints, -170.7 ps before repair). With the port clock
and 50 ps of hold uncertainty it stopped there again (4,664 endpoints), as did
mnr_rx_corr (5,232 endpoints). With the hold uncertainty at 20 ps (see
Constraints) it passes.

The units under a few thousand cells are laid out with two settings of their
own in syn/Makefile. mnr_reset_sync, mnr_rf_ctrl, mnr_timebase and
mnr_sts_owner run at a core utilization of 10% and with a port clock delay of
50 ps, and mnr_rx_dump and mnr_rx_ctrl at 10%. At the common 40% and 250 ps,
mnr_reset_sync failed detailed placement after hold repair, mnr_rf_ctrl (945
pins), mnr_rx_dump (1,252 pins) and mnr_rx_ctrl (1,270 pins) had more ports
than their die edge holds, and mnr_timebase ran out of hold buffers, because
their outputs left a shallow clock tree against a port clock that carried
250 ps. mnr_sts_owner holds no flop with a clear pin, and the clear pins of
mnr_reset_sync hang on the raw reset alone.

Not laid out
~~~~~~~~~~~~

These parts of mnr_top are in no unit of the list:

- The logic of mnr_rx_front itself, which joins two conditioning chains, the
  derotator and the labeller. Each of those is laid out on its own.
- The glue logic written in mnr_rx and mnr_top themselves.

Not run
-------

- Layout of the full design. At 864,627 cells it is far past the 40,000 cells
  above which the block is laid out unit by unit.
- Layout of the parts listed under `Not laid out`_.
- Hold timing and the fast corner before layout.
