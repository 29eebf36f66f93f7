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

The runner applies a row to its recorded line, or, where edits above it moved
the line, to the one line of the file with the same text. Text that stands on
several lines other than the recorded one cannot be told apart, so the row's
line counts as gone. Rows 2, 7 and 8 (``gdf_fsm.v``) left the table for that
reason, and rows 22 and 27 (``gdf_dss_chain.v``) because their lines had gone
earlier and the rows had been pointed at other lines by hand. Rows 33 to 35
were drawn from the control units and 36 and 37 from the datapath units to
replace them (``dv/scripts/draw_mutants.py --groups control --count 3`` and
``--groups datapath --count 2``, seed ``gigue-dfe-redraw-1``), and the table was
committed before they ran. The datapath draw ran on a tree whose ``gdf_adc``
held more candidate lines, so the same call gives other lines on this
revision.

Row 37 turns a ``>`` into ``>=`` in the output saturation of the measurement
DFT, where both give 32767 at the limit, so no test can catch it.
``dv/mutants/eqy/37.eqy`` proves the mutated ``gdf_chz_meas_dft`` equivalent to
the product, and its CI entry runs that proof instead of a test.

Results
-------

The last ``.ci/run`` caught 27 of the 30 rows with a test. Row 37 is proved
equivalent by eqy, and rows 18 and 31 survive and are the two waivers: no
output of the product build can see either line (see the Survivors section).
No row failed to build. Each log under ``build/logs/ci`` (or
``build/logs/mutants`` for ``make mutants``) names the catching test.

.. list-table::
   :header-rows: 1

   * - row
     - file
     - line now
     - tests run
     - outcome
   * - 1
     - ``rtl/gdf_gcl_chain.v``
     - 238
     - ``dv/unit/gcl/tests.list``
     - caught by ``gcl_fine``
   * - 3
     - ``rtl/gdf_cca.v``
     - 152
     - ``dv/unit/cca/tests.list``
     - caught by ``cca_wander``
   * - 4
     - ``rtl/gdf_fsm.v``
     - 576
     - ``dv/unit/fsm/tests.list``
     - caught by ``fsm_rifs_wdog``
   * - 5
     - ``rtl/gdf_fsm.v``
     - 512
     - ``dv/unit/fsm/tests.list``
     - caught by ``fsm_relock_htmf``
   * - 6
     - ``rtl/gdf_csr.v``
     - 183
     - ``dv/unit/csr/tests.list``
     - caught by ``csr_commit``
   * - 9
     - ``rtl/gdf_fsm.v``
     - 507
     - ``dv/unit/fsm/tests.list``
     - caught by ``fsm_legacy``
   * - 10
     - ``rtl/gdf_gcl.v``
     - 109
     - ``dv/unit/gcl/tests.list``
     - caught by ``gcl_coarse``
   * - 11
     - ``rtl/gdf_evt.v``
     - 364
     - ``dv/unit/evt/tests.list``
     - caught by ``evt_sat``
   * - 12
     - ``rtl/gdf_fsm.v``
     - 397
     - ``dv/unit/fsm/tests.list``
     - caught by ``fsm_legacy``
   * - 13
     - ``rtl/gdf_evt.v``
     - 129
     - ``dv/unit/evt/tests.list``
     - caught by ``evt_sat``
   * - 14
     - ``rtl/gdf_csr.v``
     - 246
     - ``dv/unit/csr/tests.list``
     - caught by ``csr_reset``
   * - 15
     - ``rtl/gdf_fsm.v``
     - 767
     - ``dv/unit/fsm/tests.list``
     - caught by ``fsm_hold``
   * - 16
     - ``rtl/gdf_ofd_chain.v``
     - 448
     - ``dv/unit/ofd/tests.list``
     - caught by ``ofd_detect_10db``
   * - 17
     - ``rtl/gdf_pwr_hist.v``
     - 308
     - ``dv/unit/pwr/tests.list``
     - caught by ``pwr_hist``
   * - 18
     - ``rtl/gdf_ofd.v``
     - 94
     - ``dv/unit/ofd/tests.list``
     - survives, waived (see Survivors)
   * - 20
     - ``rtl/gdf_chz_hb.v``
     - 212
     - ``dv/unit/chz/tests.list``
     - caught by ``chz-bitexact-bw20``
   * - 21
     - ``rtl/gdf_pwr_engine.v``
     - 411
     - ``dv/unit/pwr_model/tests.list``
     - caught by ``pwr-random``
   * - 23
     - ``rtl/gdf_pwr_hist.v``
     - 187
     - ``dv/unit/pwr/tests.list``
     - caught by ``pwr_hist``
   * - 24
     - ``rtl/gdf_pwr.v``
     - 575
     - ``dv/unit/pwr_model/tests.list``
     - caught by ``pwr-random``
   * - 25
     - ``rtl/gdf_pwr.v``
     - 359
     - ``dv/unit/pwr/tests.list``
     - caught by ``pwr_settle``
   * - 28
     - ``rtl/gdf_dss.v``
     - 194
     - ``dv/unit/dss_exact/tests.list``
     - caught by ``dssx_sync``
   * - 29
     - ``rtl/gdf_pwr_hist.v``
     - 197
     - ``dv/unit/pwr_model/tests.list``
     - caught by ``pwr-random``
   * - 30
     - ``rtl/gdf_chz_out.v``
     - 113
     - ``dv/unit/chz_streams/tests.list``
     - caught by ``chz_streams_timing``
   * - 31
     - ``rtl/gdf_chz_hb.v``
     - 288
     - ``dv/unit/chz_tree/tests.list``
     - survives, waived (see Survivors)
   * - 32
     - ``rtl/gdf_chz_theta.v``
     - 180
     - ``dv/unit/chz_streams/tests.list``
     - caught by ``chz_streams_theta``
   * - 33
     - ``rtl/gdf_csr.v``
     - 151
     - ``dv/unit/csr/tests.list``
     - caught by ``csr_reset``
   * - 34
     - ``rtl/gdf_fsm.v``
     - 785
     - ``dv/unit/fsm/tests.list``
     - caught by ``fsm_legacy``
   * - 35
     - ``rtl/gdf_fsm.v``
     - 404
     - ``dv/unit/fsm/tests.list``
     - caught by ``fsm_legacy``
   * - 36
     - ``rtl/gdf_ofd_chain.v``
     - 517
     - ``dv/unit/ofd/tests.list``
     - caught by ``ofd_detect_10db``
   * - 37
     - ``rtl/gdf_chz_meas_dft.v``
     - 301
     - eqy
     - proved equivalent by eqy (``dv/mutants/eqy/37.eqy``)

Survivors
---------

Three rows survive every test of their lists.

- Row 18 (``gdf_ofd.v``, the p2 sum of a chain outside the build) is
  elaborated only for chains at or above ``NUM_CHAINS``, so not in the
  product build. In the one-chain build the chain's enable is 0 and the
  combine stage zeroes its p2 sum. It is waived.
- Row 31 (``gdf_chz_hb.v``, the third-level pad of the I adder tree) is never
  elaborated, because no instance of ``gdf_chz_hb`` has three adder levels
  since stage A moved to ``gdf_chz_hb_const``. It is waived.
- Row 37 (``gdf_chz_meas_dft.v``) is equivalent and is proved so (see
  Results).

``dv/mutants/eqy/run_eqy.sh <row>`` applies a row to a copy under
``build/mutant-verif/eqy/`` and runs every ``<row>*.eqy`` against the product
RTL. A run passes only when eqy proves every partition. Row 37 proves in
about 40 s. The runs of rows 18 and 31 have not completed: eqy splits
``gdf_ofd`` into 39,004 partitions, about 8 a second at two jobs, and grouping
each module into one partition left the SAT step undecided after 500 s.
