# Mutant table

`mutants.tsv` holds one row per mutant, tab separated:

| Column | Meaning |
| --- | --- |
| id | row number, never reused |
| unit | unit whose lines were drawn |
| file, line | the mutated line |
| kind | `control` or `data`, from the draw |
| operator | the operator of the fixed list that made the fault |
| old, new | the line's text before and after the fault |
| test | the test that kills the mutant |
| active | `no` once the row has left the table (it did not build or its line is gone) |

The test is a make target, optionally followed by a colon and one test of
that target's testbench, for example `unit-mapc:same_row`. `make mutants`
then runs `make unit-mapc UNIT_TEST=same_row`, which builds only the
testbench that holds that test and runs that test alone. The named test is
the one that failed first when the row ran against the whole target. A row
drawn later gets the bare target, which runs every test of the target, and
is narrowed once a run has shown which test kills it.

`python3 scripts/mutants.py run --jobs 2 3 10` runs rows 3 and 10, `check`
reports rows whose line has moved, and `check --fix` moves them.

Row 21 mutates the FLUSH pad request of `bft_alloc_pad`. That line now
requests pads for the host streams only (`osb < GC_HOT` where it was
`osb < MJ_INDEX`), so the row's old and new text carry the new bound with
the same operator.
