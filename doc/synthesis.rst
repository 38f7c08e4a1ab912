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

To synthesize one unit as its own top, run for example
``make -C syn synth DESIGN_NAME=mnr_rx_corr``. To lay out one unit, run
``make -C syn pnr DESIGN_NAME=mnr_tx``. Every run writes to its own folders,
named after DESIGN_NAME, below build/flow/results/asap7, build/flow/logs/asap7
and build/flow/reports/asap7.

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
is an estimate. ``make pnr`` runs the flow through detailed routing and
extraction, then syn/pnr_check.tcl, which fails if any of these holds:

- a corner (WC or BC) has negative setup or hold slack on the extracted
  parasitics,
- a signal net with two or more pins has no wire,
- the detailed router reports a DRC violation.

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
   * - Clock uncertainty
     - 50 ps, setup and hold
     - core_clock
   * - Input delay
     - 901.4 ps maximum, 150.2 ps minimum (30% and 5% of the period)
     - Every input but clk and rst_n
   * - Output delay
     - 901.4 ps maximum, 150.2 ps minimum
     - Every output
   * - False path
     - From rst_n
     - The asynchronous reset, which enters through mnr_reset_sync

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
design measured does not yet contain the notch filters (they are bypassed in
the conditioning unit), the AGC, the tracking loops, the sequence unit with its
AES core and fakeregfile_32x46 banks, or the payload decoder. Of these, only
the notch unit was synthesized on its own.

A later run of ``make synth`` on the tree that adds the payload decoder, the
Viterbi decoder and the AGC to mnr_top gave 534,027 cells and 80,101 um\ :sup:`2`,
a worst setup slack of +986.4 ps at WC (from port m_axi_rvalid into the DMA
read address, with the 901.4 ps input delay) and +1,092.8 ps between flops,
with no endpoint failing. The tables below are from the earlier run.

The current tree adds the ranging sequence with its AES core and
fakeregfile_32x46 banks, the tracking loops, the least-squares fit, four
notches and the round logic to mnr_top. Its ``make synth`` was started but had
not finished technology mapping after about 70 minutes on the shared machine,
so no full-design figure of the current tree exists yet. Of the new units only
the notch was synthesized on its own (29,457 cells, no negative slack). The
first-path unit with the fit reads as 98,461 generic cells and 11,301 flops in
a Yosys ``synth -flatten -noabc`` run, which is not a timing figure. The wider
delimiter decision (adds of about 47 bits) has not been timed.

Full design
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - Cells
     - 503,834
     - make synth
   * - Area
     - 75,981 um\ :sup:`2`
     - make synth
   * - Flops
     - 74,266
     - make synth
   * - Register-file macros
     - 16 fakeregfile_128x64
     - make synth
   * - Worst setup slack at WC
     - +1,044.4 ps
     - make synth
   * - Endpoints with negative setup slack at WC
     - 0
     - make synth
   * - Yosys run time and peak memory
     - 26 minutes on one core, 2.9 GB
     - make synth

No path of the full design exceeds the 3.0048 ns period at the slow corner.
The table gives the worst path that ends in each block (synth_setup_blocks.rpt
of ``make synth``), worst first. Blocks whose worst slack exceeds 1,500 ps are
left out. Arrival is the data arrival time at the endpoint, including 901.4 ps
of input delay when the path starts at a port.

.. list-table::
   :header-rows: 1

   * - Block
     - Slack (ps)
     - Arrival (ps)
     - Start point
     - End point
     - Logic on the path
   * - u_rx.u_front
     - 1,044.4
     - 1,876.4
     - g_cond[1].u_cond.dc_estimate_q_q[0]
     - g_cond[1].u_cond.dc_estimate_q_q[10]
     - DC estimate update, a shift by the programmed amount and an add, closed
       in one clock
   * - u_dma.u_write
     - 1,055.9
     - 1,865.0
     - port m_axi_bvalid
     - u_dump.reserved_q[5]
     - Write response accounting into the reservation count of the dump
       client
   * - u_rx.u_fp
     - 1,083.0
     - 1,849.5
     - taps_q[6]
     - u_fit.denominator_q[31]
     - Tap arithmetic and the four-term sum of the fit denominator
   * - u_rx.u_delim
     - 1,087.0
     - 1,848.3
     - metric_pair_p7[38]
     - metric_p8[37]
     - Two chained adds of the four pair terms of the delimiter metric
   * - u_tx.u_builder
     - 1,097.9
     - 1,822.9
     - u_tx.u_launch.state_q[2]
     - symbol_q[11]
     - Launch state decode and the symbol counter
   * - u_rx.u_header
     - 1,118.3
     - 1,815.4
     - read_pointer_q[0]
     - u_rake.product_q_p1[22]
     - FIFO read multiplexer and the RAKE weight multiply
   * - u_rx.u_ctrl
     - 1,130.2
     - 1,789.1
     - u_regs.regs_all_cfg[705]
     - disturbed_q[3]
     - Configuration decode into the disturbance flags
   * - u_rx.u_acq
     - 1,149.9
     - 1,785.8
     - u_regs.regs_all_cfg[705]
     - recip_product_r1[31]
     - Reciprocal selection and the multiply by the CORDIC angle
   * - u_rx.g_antenna[*].u_corr
     - 1,164.7
     - 1,755.6
     - insert_q[83]
     - g_corr_lane[1].u_lane.valid_q[0]
     - Insertion point selection into the lane valid
   * - u_sequencer
     - 1,183.1
     - 1,759.7
     - u_timebase.timebase_all_now[7]
     - deadline_q[39]
     - 40-bit add of the deadline from the time base
   * - u_regs
     - 1,205.2
     - 1,734.4
     - port s_axil_awaddr[3]
     - regs_acq_code[101]
     - Address decode and write enable of the code registers
   * - u_tx.u_launch
     - 1,210.6
     - 1,729.6
     - state_q[2]
     - ant_delay_q[13]
     - Launch state decode into the antenna delay register
   * - u_regs.u_irq
     - 1,233.0
     - 1,708.8
     - port s_axil_awaddr[3]
     - mnr_host_irq
     - Address decode, status clear and the interrupt level
   * - u_dma.u_read
     - 1,262.5
     - 1,658.4
     - port m_axi_rvalid
     - reserved_q[4]
     - Read data accounting into the reservation count
   * - u_rx.g_antenna[*].u_engine
     - 1,378.2
     - 1,564.5
     - work_p5[40]
     - eng_trk_ref_taps_p6[101]
     - Reference tap compare and capture
   * - u_regs.u_key
     - 1,460.1
     - 1,460.6
     - port s_axil_awaddr[5]
     - key_regs_base[30]
     - Address decode of the key registers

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
     - 29,457
     - 3,664.7
     - 976.6
     - 1,700.2
     - estimate_q to itself, the estimate low-pass

The notch unit (mnr_rx_notch) was run with MNR_FILE_LIST naming a file list of
mnr_pkg.sv and the five notch files (mnr_rx_notch_table_pkg.sv,
mnr_rx_notch_pkg.sv, mnr_rx_notch_angle.sv, mnr_rx_notch_adapt.sv and
mnr_rx_notch.sv), so that the run reads only the notch. Its worst port path (976.6 ps) runs from cfg to the window
threshold (u_adapt.threshold_p6). The cell count is that of one notch, and
the design holds four.

The worst port paths of mnr_rx_front (565.0 ps, from cfg to the tap labels)
and mnr_sequencer (685.7 ps, from time_now to deadline_q) carry the full
901.4 ps input delay. In the full design the same logic starts at a register
and keeps more than 1,000 ps of slack.

Layout
~~~~~~

Each unit below was laid out as its own top with
``make -C syn pnr DESIGN_NAME=<unit>``, and syn/pnr_check.tcl passed for both.

.. list-table::
   :header-rows: 1

   * - Figure
     - mnr_tx
     - mnr_sequencer
   * - Instances after layout
     - 5,987
     - 7,695
   * - Die area (um\ :sup:`2`)
     - 1,475.7
     - 2,183.0
   * - Worst setup slack at WC (ps)
     - +767.4
     - +494.4
   * - Worst setup slack at BC (ps)
     - +1,475.0
     - +1,348.0
   * - Worst hold slack at WC (ps)
     - +37.0
     - +32.1
   * - Worst hold slack at BC (ps)
     - +13.9
     - +16.3
   * - Unrouted nets
     - 0
     - 0
   * - Router DRC violations
     - 0
     - 0

Not run
-------

- Layout of the full design. At 503,834 cells it is far past the 40,000 cells
  above which the block is laid out unit by unit, so the full design was
  synthesized and timed only.
- Layout of mnr_rx_corr, mnr_rx_front, mnr_rx_engine, mnr_dma and the units
  not listed above. Their timing is from synthesis only.
- Hold timing and the fast corner before layout.
- The top-level test on the synthesized netlist and the start-from-X reset
  check in Icarus.
