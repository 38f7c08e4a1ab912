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
reworked notch (37 and 38) and the sequence estimate (39 and 40). Rows 18 (the
old divider of the parabola fraction), 30 (the old notch recursion) and 34 (a
weight of the fit's template table before it was generated again from the
transmit pulse) left the table because their lines are gone. The 37 rows hold
21 control rows and 16 data rows.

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

Measured by `make mutants` in a clean run of .ci/run on the current table:
32 rows killed, rows 9, 16 and 36 proved equivalent by eqy, and rows 32 and
35 waived, which uses both
waivers the requirements allow. Row 32 (ROUND_STATUS.MESSAGE not stepping
inside a round) survives because seq_round reads the status only after the
round ends, and the specification does not fix the clock at which MESSAGE
steps. Row 35 (the timing detector's accumulation flag set on an abort)
survives because track_loop never aborts the detector in the middle of a
record. Both test gaps are in the known issues. The units of every row are
active, because each unit's own tests pass.

Since that run, seq_round checks ROUND_STATUS.MESSAGE in every clock. Row 32,
applied to a copy and run against seq_round alone, fails it with 20 errors, so
the row is no longer waived. make mutants has not been run again since.
