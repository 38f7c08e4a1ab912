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

The 30 rows are spread over the twelve units of the requirements' unit list,
three rows for each of the six largest units and two for the others. The
shares were fixed per unit before drawing, and they give 16 control rows and
14 data rows, one control row more than half.

`make mutants` applies every row of a unit listed in
dv/mutants/active_units.txt to a copy of rtl/, dv/ and scripts/, and runs the
row's test. A row is killed when the test fails or its cycle watchdog fires.
A build error is no kill, and neither is a wall-clock timeout. A surviving row
whose reason starts with "equivalent" is proved equivalent to the original
design by eqy (`scripts/mutants.py equiv ID`) in the same run, and the run
fails if the proof does not close. At most two other rows may be waived with a
reason. The run fails on any other survivor and on any row whose line is gone.

Results
-------

Measured by `make mutants` on the current table: 28 rows killed, and rows 9
and 16 proved equivalent by eqy. No row is waived. The units of every row are
active, because each unit's own tests pass, although the AGC, notch, Viterbi
and keystream units are not yet part of mnr_top.
