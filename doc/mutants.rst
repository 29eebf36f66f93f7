Mutants
=======

The mutants are deliberate test bugs. Each row of ``dv/mutants/mutants.tsv`` is
a one-line fault in the RTL: the file and line, the old text, the new text, the
unit build, and the test list expected to catch it. A fault is applied only to
a copy of the tree under ``build/mutants/<id>/``, never to the product, by
``dv/scripts/run_mutant.py <id>``, which then runs the unit's tests on the copy
and passes when one of them fails. A test that is listed in
``dv/known_failures.txt`` never counts as a catch. A build error or a
wall-clock time-out is not a kill. ``make mutants`` runs every row, and CI runs
them with the other tests.

The lines were drawn once with ``shuf`` by ``dv/scripts/draw_mutants.py``,
fifteen from the control units (gdf_evt, gdf_gcl, gdf_fsm, gdf_cca, gdf_csr) and
fifteen from the datapath units (gdf_adc, gdf_chz, gdf_pwr, gdf_ofd, gdf_dss),
from a seeded random source so the draw repeats. The fault of a line is the
first operator of a fixed list that applies to it (compare flips, logic and
arithmetic operator swaps, constant bit flips, dropped inversions). Lines that
only load a constant are left out of the draw, because nearly all of them are
reset values. The table was committed before any run.

Rows leave the table only when the mutant does not build or its line is gone,
and later draws only add rows. Rows 19 (``gdf_chz_delay.v``, a constant
function) and 26 (``gdf_pwr_hist.v``, a width) do not build because the width
changes they make are lint errors, so they left the table, and rows 31 and 32
were drawn from the datapath units to replace them.

Results
-------

@MUTANT_RESULTS@
