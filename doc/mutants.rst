Mutants
=======

The mutants are deliberate test bugs. Each row of ``dv/mutants/mutants.tsv`` is
a one-line fault in the RTL: the file and line, the old text, the new text, the
unit build, and the test list expected to catch it. ``dv/scripts/run_mutant.py
<id>`` applies a row to a copy of the tree under ``build/mutants/<id>/``, never
to the product, runs the unit's tests on the copy and passes when one of them
fails. A test listed in ``dv/known_failures.txt`` never counts as a catch, and
a build error or a wall-clock time-out is not a kill. A row that no test can
catch has a proof as its entry in ``dv/mutants/tests.list`` instead, which
passes only when the proof holds. ``make mutants`` runs every row, CI runs
them with the other tests, and the summary of both gives the number of rows
caught, proved, waived (listed as known failures) and surviving.

Draw
----

- ``dv/scripts/draw_mutants.py`` draws the lines with ``shuf`` from a seeded
  random source, so the draw repeats: fifteen from the control units
  (gdf_evt, gdf_gcl, gdf_fsm, gdf_cca, gdf_csr) and fifteen from the datapath
  units (gdf_adc, gdf_chz, gdf_pwr, gdf_ofd, gdf_dss). The fault of a line is
  the first operator of a fixed list that applies to it (compare flips, logic
  and arithmetic operator swaps, constant bit flips, dropped inversions).
  Register loads of a constant are left out, because nearly all of them are
  reset values. The filter looks at ``<=`` lines only, so constant ``assign``
  lines (the tie-offs and pads of rows 18, 20, 31, 43 and 44) are drawn.
- The table is committed before its rows run. A row leaves it only when the
  mutant does not build or its line is gone, and later draws only add rows.
- The runner applies a row to its recorded line or, where edits above it moved
  the line, to the one line of the file with the same text. Text that stands
  on several other lines cannot be told apart, so the line counts as gone.

Rows left the table as follows. Each was replaced by rows drawn with
``dv/scripts/draw_mutants.py`` (``--groups``, ``--count`` and the seed given).

.. list-table::
   :header-rows: 1

   * - rows gone and reason
     - rows drawn for them, and the draw
   * - 19 (``gdf_chz_delay.v``) and 26 (``gdf_pwr_hist.v``), width changes that are lint errors, so they did not build
     - 31 and 32
   * - 2, 7 and 8 (``gdf_fsm.v``), text on several lines; 22 and 27 (``gdf_dss_chain.v``), lines gone
     - 33 to 35 (``control``, 3) and 36, 37 (``datapath``, 2), seed ``gigue-dfe-redraw-1``
   * - 20 and 31, see below
     - 38 and 39 (``datapath``, 2), seed ``gigue-dfe-redraw-2``
   * - 38, a zero replication narrower than its register, refused by the build
     - 40 (``datapath``, 1), seed ``gigue-dfe-redraw-3``
   * - 39 (``gdf_ofd_chain.v``), line gone when the template allowance became a register field
     - 41 (``datapath``, 1), seed ``gigue-dfe-redraw-4``
   * - 41, a zero replication wider than its bus, refused by the build
     - 42 (``datapath``, 1), seed ``gigue-dfe-redraw-6`` (seed ``-redraw-5`` drew a line with no fault to apply)

The faults of rows 19, 26 and 38 are in the history of the table, and the
commits that took them out record that they did not build. Row 41 never
reached the table, and only the commit that drew row 42 records that it did
not build. Before they left, rows 2, 7 and 8 were caught by
``fsm_timeouts``, ``fsm_sig_reload`` and ``fsm_swap_coarse``, rows 22 and 27
by ``dssx_sync`` and row 39 by ``ofd_aligned_restart``.

Four rows were changed by hand after their draw:

- Rows 22 and 27 lost their lines when the DSSS chain was reworked, and were
  put on other lines of ``gdf_dss_chain.v`` with other faults (a lag
  accumulation and the Barker filter step). They left the table as rewritten
  rows.
- Rows 20 (``assign hb_term_q[m] = {ACC_W{1'b0}};``, the pad terms of the Q
  adder tree) and 31 (``assign pad2_i[m] = {ACC_W{1'b0}};``, the third-level
  pads of the I adder tree) were moved with the split of ``gdf_chz_hb.v`` into
  rails onto the lines of ``gdf_chz_hb_rail.v`` that do the same job for both
  rails (140 and 200). They were then taken out as gone with the split,
  although both lines still stand. Before the split row 20 was caught by
  ``chz-bitexact-bw20`` and row 31 was waived, its line never elaborated. Rows 44 and 43 bring them back with their
  original faults on those lines, and rows 38 and 39 stay, since later draws
  only add rows.

The datapath draw of the first seed ran on a tree whose ``gdf_adc`` held more
candidate lines, so it gives other lines on this revision. Rows 38 and 40 are
reset or flush constants whose replication count is an expression, which the
filter of those draws missed. The filter now also takes a count in parentheses,
which leaves out 25 more lines of this revision, all zero fills. Row 40 is
plainly a constant load and stays, because a row leaves only when it does not
build or its line is gone. No other row is a constant load by the new filter.

Results
-------

The last ``make mutants`` (``JOBS=2``) on this revision ran all 32 rows and
printed ``mutants: 29 caught, 3 proved, 0 waived, 0 survived``. No row is
waived, no row fails to build, and ``dv/known_failures.txt`` lists none. Each
log under ``build/logs/mutants`` (``build/logs/ci`` in CI) names the catching
test or the proof. The run took 1,051 s of wall time. A later change of
``gdf_pwr.v`` moved row 24 to line 615, and the rows of the power unit (17,
21, 23, 24, 25 and 29) and the proofs of rows 18 and 43 were run again on it
with the same outcomes.

The recorded lines were brought up to this revision, with their text
unchanged. Row 40's text also stands in the flush branch (line 160), so the
runner finds it only on its recorded line. On this revision before the
update, the runner reported row 40's line as gone.

.. list-table::
   :header-rows: 1

   * - tests run or proof
     - row, file and line, outcome
   * - ``dv/unit/gcl/tests.list``
     - - 1, ``rtl/gdf_gcl_chain.v`` 239, caught by ``gcl_fine``
       - 10, ``rtl/gdf_gcl.v`` 109, caught by ``gcl_coarse``
   * - ``dv/unit/cca/tests.list``
     - - 3, ``rtl/gdf_cca.v`` 152, caught by ``cca_wander``
   * - ``dv/unit/fsm/tests.list``
     - - 4, ``rtl/gdf_fsm.v`` 595, caught by ``fsm_rifs_wdog``
       - 5, ``rtl/gdf_fsm.v`` 531, caught by ``fsm_relock_htmf``
       - 9, ``rtl/gdf_fsm.v`` 526, caught by ``fsm_legacy``
       - 12, ``rtl/gdf_fsm.v`` 409, caught by ``fsm_legacy``
       - 15, ``rtl/gdf_fsm.v`` 798, caught by ``fsm_hold``
       - 34, ``rtl/gdf_fsm.v`` 817, caught by ``fsm_legacy``
       - 35, ``rtl/gdf_fsm.v`` 416, caught by ``fsm_legacy``
   * - ``dv/unit/csr/tests.list``
     - - 6, ``rtl/gdf_csr.v`` 199, caught by ``csr_commit``
       - 14, ``rtl/gdf_csr.v`` 262, caught by ``csr_reset``
       - 33, ``rtl/gdf_csr.v`` 167, caught by ``csr_reset``
   * - ``dv/unit/evt/tests.list``
     - - 11, ``rtl/gdf_evt.v`` 395, caught by ``evt_sat``
       - 13, ``rtl/gdf_evt.v`` 132, caught by ``evt_sat``
   * - ``dv/unit/ofd/tests.list``
     - - 16, ``rtl/gdf_ofd_chain.v`` 458, caught by ``ofd_detect_10db``
       - 36, ``rtl/gdf_ofd_chain.v`` 527, caught by ``ofd_detect_10db``
       - 40, ``rtl/gdf_ofd_chain.v`` 140, caught by ``ofd_from_reset``
   * - ``dv/unit/pwr/tests.list``
     - - 17, ``rtl/gdf_pwr_hist.v`` 308, caught by ``pwr_hist``
       - 23, ``rtl/gdf_pwr_hist.v`` 187, caught by ``pwr_hist``
       - 25, ``rtl/gdf_pwr.v`` 402, caught by ``pwr_settle``
   * - ``dv/unit/pwr_model/tests.list``
     - - 21, ``rtl/gdf_pwr_engine.v`` 410, caught by ``pwr-random``
       - 24, ``rtl/gdf_pwr.v`` 615, caught by ``pwr-random``
       - 29, ``rtl/gdf_pwr_hist.v`` 197, caught by ``pwr-random``
   * - ``dv/unit/dss_exact/tests.list``
     - - 28, ``rtl/gdf_dss.v`` 211, caught by ``dssx_sync``
   * - ``dv/unit/chz_streams/tests.list``
     - - 30, ``rtl/gdf_chz_out.v`` 160, caught by ``chz_streams_timing``
       - 32, ``rtl/gdf_chz_theta.v`` 180, caught by ``chz_streams_theta``
       - 42, ``rtl/gdf_chz_theta_line.v`` 79, caught by ``chz_streams_tags``
   * - ``dv/unit/chz/tests.list``
     - - 44, ``rtl/gdf_chz_hb_rail.v`` 140, caught by ``chz-bitexact-bw20``
   * - eqy
     - - 37, ``rtl/gdf_chz_meas_dft.v`` 301, proved equivalent by eqy
   * - netlist comparison
     - - 18, ``rtl/gdf_ofd.v`` 97, proved, identical netlists
       - 43, ``rtl/gdf_chz_hb_rail.v`` 200, proved, identical netlists

Proofs
------

Rows 18, 37 and 43 make no change that an output can see, so no test can
catch them, and the CI entry of each runs a proof that passes only when it
holds.

- Row 37 turns a ``>`` into ``>=`` in the output saturation of the measurement
  DFT (``gdf_chz_meas_dft.v``), where both give 32767 at the limit.
  ``dv/mutants/eqy/run_eqy.sh 37`` applies the row to a copy under
  ``build/mutant-verif/eqy/`` and proves the mutated ``gdf_chz_meas_dft``
  equivalent to the product with eqy (``dv/mutants/eqy/37.eqy``), in about
  40 s.
- Row 18 sets the p2 sum of a chain outside the build to ones in
  ``gdf_ofd.v``. The line is elaborated only for chains at or above
  ``NUM_CHAINS``, whose lanes the combine stage takes as off, so the value is
  never read.
- Row 43 sets the third-level pads of the rail adder tree to ones in
  ``gdf_chz_hb_rail.v``. The pads exist only in a rail of 17 to 48
  multipliers. ``gdf_chz_tree`` holds the only instances, stages B, C and D
  with 14, 4 and 2 multipliers, so no build elaborates the line.

``dv/mutants/netlist/run_netlist.py <row>`` proves rows 18 and 43. It applies
the row to a copy under ``build/mutant-verif/netlist/``, has Yosys read
``gdf_top`` from both copies at ``NUM_CHAINS`` 4 and 1, runs ``prep`` and
``opt_clean -purge`` and writes each netlist without attributes. It passes
only when the two netlists of each build are identical, which makes the
mutant equivalent to the product at every port, from every initial state.
Identical netlists are the expected result here, because both faults are
constants that optimization removes or that are never elaborated. The check
does fail on a fault that reaches logic: compared the same way on
``gdf_chz_tree``, row 44 gives different netlists. The two builds took about
four minutes in the last run.

The eqy runs of row 18 (four chains and one) never completed. eqy split
``gdf_ofd`` into 39,004 partitions, about 8 a second at two jobs, and one
partition per module left the SAT step undecided after 500 s. Their files are
removed. At two and three chains, which no build uses, the netlists of
``gdf_ofd`` alone with and without row 18 were also compared once by hand and
are identical.

Reset state
-----------

Row 40 sets the reset value of ``ofd_clean`` to ones, so a chain that leaves
reset would take the RAM words before its first sample as clean partners.
In the block this state never reaches a sample, because ``CTRL.ENABLE``
resets to 0 and flushes every chain. It was waived on that ground. The unit,
however, takes ``enable`` as a port, and the OFDM detector notes count
samples from the last restart, with reset returning the RAM write pointer as
``clear`` does. ``ofd_from_reset`` tests that reset state: it leaves reset
with ``enable`` high and no flush, from a random initial state
(``+verilator+rand+reset+2``), and requires the STF aligned to the template
phase to be detected at sample 31 exactly, as ``ofd_aligned_restart`` does
after a restart. It passes on the product and catches row 40, with which the
template count stays at zero and none of the 20 trials detects.
