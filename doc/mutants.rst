Mutants
=======

The mutant table holds one-line faults planted in copies of the RTL to check
that each unit's own test catches them. These are deliberate test bugs. None
of them is ever applied to the design itself, and the product has no switch
that enables one.

The table is dv/mutants/mutants.tsv. Each row gives the unit, the class
(control or data), the file and line, the operator, the old text, the new
text, the unit test that must catch it and, where the fault is harmless, the
reason. Rows were drawn with `make mutants-draw UNIT=name TEST=folder`, which
runs scripts/mutants.py. It collects every line of the unit that holds logic
and one of the operators below, lets shuf pick the unit's share of control and
data lines, and picks the fault among the operators that apply to the line.
The table was committed before any run. A row leaves it only if it does not
build or its line is gone, and later draws only add rows. When a file is
edited, `scripts/mutants.py relocate` follows each row's line to its new
number through the edits made since the table was last committed.

.. list-table::
   :header-rows: 1

   * - Operator
     - Fault
   * - eq_to_ne, ne_to_eq
     - == and != swapped
   * - and_to_or, or_to_and
     - && and || swapped
   * - ge_to_gt, lt_to_le
     - >= to >, < to <=
   * - add_to_sub, sub_to_add
     - + and - swapped
   * - one_to_zero, zero_to_one
     - 1'b1 and 1'b0 swapped
   * - drop_not
     - a logical ! removed
   * - bitand_to_or
     - & to |

The first 30 rows were spread over the twelve units of the requirements' unit
list, three rows for each of the six largest units and two for the others.
Later draws added two rows, one control and one data, for each unit that was
built afterwards and whose own tests passed: the ranging rounds (rows 31 and
32), the least-squares fit (33 and 34), the tracking loops (35 and 36), the
reworked notch (37 and 38) and the sequence estimate (39 and 40).

Rows whose lines are gone have left the table:

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Line that is gone
   * - 16
     - delimiter
     - The declaration of fresh_weight_p1 in mnr_rx_delim.sv, which the
       delimiter's rework to shared multipliers removed.
   * - 18
     - first path
     - The old divider of the parabola fraction.
   * - 19
     - acquisition
     - The reset branch of penultimate_seen_q in mnr_rx_acq.sv. The flop now
       sits in mnr_rx_acq_peak.sv. Relocation follows a line only inside the
       file that the row names, and its text (if (!rst_n) begin) is on ten
       lines of mnr_rx_acq.sv, so the line counts as gone.
   * - 30
     - notch
     - The old notch recursion.
   * - 34
     - fit
     - A weight of the fit's template table before it was generated again
       from the transmit pulse.
   * - 35
     - tracking loops
     - The abort branch of the timing detector in mnr_rx_track_detect.sv,
       which no longer has an abort input.
   * - 20
     - acquisition
     - The rounding of the pipelined CORDIC (mnr_rx_cordic.sv), which left the
       design because acquisition used its own CORDIC of one reused stage and
       nothing placed the pipelined one.
   * - 37
     - notch
     - The output valid of the notch's CORDIC in mnr_rx_notch_angle.sv. The
       file left the design when the notch, acquisition, the first-path angle
       and the tracking detector moved to the shared CORDIC (mnr_cordic.sv).

After the rework of the receive path, `scripts/mutants.py relocate` moved rows
15, 17, 22, 33, 36, 39 and 40 to the new numbers of their unchanged lines and
found rows 16, 19 and 35 gone. A draw now adds only what a unit lacks of its
share of control and data rows, so a unit whose rows left with their lines
gets new rows, and a unit that holds its share is refused. Rows 41 to 45 were
drawn that way for the reworked acquisition (control), delimiter (data),
first path (data), fit (data) and tracking loops (control), and row 46
(data) for acquisition after row 20 left, and row 47 (control) for the notch
after row 37 left. The 39 rows hold 21 control rows and 18 data rows. The
result collection of the receive path (mnr_rx_result.sv) and the shared
CORDIC (mnr_cordic.sv and mnr_cordic_stage.sv in rtl/lib) belong to no unit
of the draw and have no row.

`make mutants` applies every row of a unit listed in
dv/mutants/active_units.txt to a copy of rtl/, dv/ and scripts/, and runs the
row's test. A row is killed when the test fails or its cycle watchdog fires.
A build error is no kill, and neither is a wall-clock timeout. A surviving row
whose reason starts with "equivalent" is proved equivalent to the original
design by eqy (`scripts/mutants.py equiv ID`) in the same run, and the run
fails if the proof does not close. At most two other rows may be waived with a
reason. The run fails on any other survivor and on any row whose line is gone.

The rows run in parallel, on every core unless MUTANT_JOBS gives a number.
The rows whose test took longest in dv/tests/run_times.txt start first, so
that no long row is left to run alone at the end. Each row prints its outcome
and its wall seconds as it finishes, and the summary follows once every row
has run. The build folder of a row is deleted as soon as its test has ended,
and only the copy of the sources and run.log stay.

A row builds its test with the same optimization level as the unit test
itself, so where ccache is installed the two builds share every object that
the fault leaves unchanged. In practice that is the Verilator runtime library
and little else, because Verilator flattens a unit into a few large files and
one changed line alters most of them.

Results
-------

The 34 rows before the new draws were run with `MUTANT_JOBS=2
scripts/mutants.py run`, which is `make mutants` on two jobs, after the
relocation above and with every unit active. It passed in about 15 minutes of
wall time: 32 rows killed and rows 9 and 36 proved equivalent by eqy. Row 36
now sits in the tracking unit that shares its arithmetic over the steps of an
update, and eqy proved it equivalent to the original mnr_rx_track again. Row
32 is killed since seq_round checks ROUND_STATUS.MESSAGE in every clock.

Rows 41 to 45 were then run alone, in a copy of the tree whose table held
only them, with the same command on three jobs. Rows 41 to 44 were killed by
their tests (acq_detect and delim_detect report wrong results, fp_search ends
on its cycle watchdog, fp_fit reports 505 mismatches). Row 45 survived and is
waived. Row 46, run the same way against corr_random, survived, and
`scripts/mutants.py equiv 46` proved it equivalent with eqy: its added last
pass of the adder loop writes past the end of the third-level sums and
changes no flop. Row 47 was run alone with the row runner of
scripts/mutants.py (run_row, as make mutants calls it), and notch_cw killed
it because the notch status then differs from the model. The count of killed
rows below holds row 47 in place of row 37.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
   * - Killed by the row's test
     - 35
   * - Survived, proved equivalent by eqy
     - 3 (rows 9, 36 and 46)
   * - Waived
     - 1 (row 45)
   * - Other survivor, no build or line gone
     - 0

Row 45 marks every entry of the phase unit's window of eight records valid
when an accumulation starts, instead of the first one only. A stale entry
then counts in the weighted phase sum only when the accumulation restarts
within eight frames of the frame that is later taken as the last delimiter
symbol, and no test restarts the estimate there. Row 35, which was waived
before, left the table with its line.

The rows in mnr_rx_sts_check.sv (39 and 40) were relocated on the version of
that file that this run used. You must run `scripts/mutants.py relocate` again
after the file changes, and check that every row still points at its old text.
