Mutants
=======

The mutants are deliberate test bugs, one-line RTL faults listed in
``dv/mutants/mutants.tsv`` with the unit build and test list expected to catch
each. ``dv/scripts/run_mutant.py <id>`` applies a row to a copy under
``build/mutants/<id>/``, never to the product, and passes when one of the
unit's tests fails there. A known failure never counts as a catch, and a build
error or wall-clock time-out is no kill. A row that no test can catch has a
proof as its entry in ``dv/mutants/tests.list``. ``make mutants`` and CI run
every row and print the rows caught, proved, waived and surviving.

Draw
----

- ``dv/scripts/draw_mutants.py`` draws with seeded ``shuf`` fifteen lines of
  the control units (gdf_evt, gdf_gcl, gdf_fsm, gdf_cca, gdf_csr) and fifteen
  of the datapath units (gdf_adc, gdf_chz, gdf_pwr, gdf_ofd, gdf_dss). The
  fault is the first of a fixed list of operators that applies.
- Constant register loads (``<=`` lines) are left out. Constant ``assign``
  lines are drawn (rows 18, 20, 31, 43 and 44). Rows 38 and 40 are constant
  loads that the filter of their draws missed, and row 40 stays. The filter
  now also skips a count in parentheses (25 more zero fills).
- The first datapath draw ran on a tree with more candidate lines in
  ``gdf_adc``, so its seed gives other lines on this revision.
- A row leaves only when it does not build or its line is gone, and draws only
  add rows. The runner and both proof scripts apply a row to its recorded
  line, or else to the one line with the same text (text on several lines
  counts as gone).

.. csv-table::
   :header: "rows gone and reason", "rows drawn for them, and the draw"

   "19 (``gdf_chz_delay.v``) and 26 (``gdf_pwr_hist.v``), width changes that are lint errors, so they did not build", "31 and 32"
   "2, 7 and 8 (``gdf_fsm.v``), text on several lines; 22 and 27 (``gdf_dss_chain.v``), lines gone", "33 to 35 (``control``, 3) and 36, 37 (``datapath``, 2), seed ``gigue-dfe-redraw-1``"
   "20 and 31, taken out with the split of ``gdf_chz_hb.v`` into rails", "38 and 39 (``datapath``, 2), seed ``gigue-dfe-redraw-2``"
   "38, a zero replication narrower than its register, refused by the build", "40 (``datapath``, 1), seed ``gigue-dfe-redraw-3``"
   "39 (``gdf_ofd_chain.v``), line gone when the template allowance became a register field", "41 (``datapath``, 1), seed ``gigue-dfe-redraw-4``"
   "41, a zero replication wider than its bus, refused by the build", "42 (``datapath``, 1), seed ``gigue-dfe-redraw-6`` (seed ``-redraw-5`` drew a line with no fault to apply)"

Four rows were changed by hand after their draw:

- Rows 22 and 27 lost their lines when the DSSS chain was reworked and were
  put on other lines of ``gdf_dss_chain.v`` with other faults (a lag
  accumulation and the Barker filter step). They left as rewritten rows.
- Rows 20 and 31 were moved with the split of ``gdf_chz_hb.v`` onto the lines
  of ``gdf_chz_hb_rail.v`` that do the same job (140 and 200), then taken out
  as gone although both lines still stand. Row 20 had been caught by
  ``chz-bitexact-bw20`` and row 31 waived. Rows 44 and 43 bring them back with
  their original faults on those lines, and rows 38 and 39 stay.

Before they left, rows 2, 7 and 8 were caught by ``fsm_timeouts``,
``fsm_sig_reload`` and ``fsm_swap_coarse``, rows 22 and 27 by ``dssx_sync``
and row 39 by ``ofd_aligned_restart``. The faults of rows 19, 26 and 38 are in
the history of the table, and row 41 never reached it (the commit that drew
row 42 records that it did not build).

Results
-------

The ``make mutants`` of the last ``.ci/run`` (code commit 1ddb238, after the
loss-power change moved rows 11, 13, 21, 24 and 25) ran all 32 rows and
printed ``mutants: 29 caught, 3 proved, 0 waived, 0 survived``. An earlier
``make mutants`` (``JOBS=2``) took 1,051 s.
Each log under ``build/logs/mutants`` names the catching test or proof. After
a later ``gdf_pwr.v`` change moved row 24 to line 615, rows 17, 21, 23, 24, 25
and 29 and the proofs of rows 18 and 43 were run again with the same outcomes.
Row 40's text also stands on line 160, so only its recorded line finds it.
The receive-control changes of ``gdf_fsm.v`` and ``gdf_gcl.v`` moved the
lines of rows 4, 5, 9, 10, 12, 15, 34 and 35. Their recorded lines were set to
the current ones, and the eight rows were run again with
``dv/scripts/run_mutant.py`` under the test runner (two jobs, 43 s). Each was
applied at its recorded line and caught by the same test as before.

.. list-table::
   :header-rows: 1

   * - tests run or proof
     - row, file and line, outcome
   * - ``dv/unit/gcl/tests.list``
     - - 1, ``rtl/gdf_gcl_chain.v`` 239, caught by ``gcl_fine``
       - 10, ``rtl/gdf_gcl.v`` 110, caught by ``gcl_coarse``
   * - ``dv/unit/cca/tests.list``
     - - 3, ``rtl/gdf_cca.v`` 152, caught by ``cca_wander``
   * - ``dv/unit/fsm/tests.list``
     - - 4, ``rtl/gdf_fsm.v`` 639, caught by ``fsm_rifs_wdog``
       - 5, ``rtl/gdf_fsm.v`` 574, caught by ``fsm_relock_htmf``
       - 9, ``rtl/gdf_fsm.v`` 569, caught by ``fsm_legacy``
       - 12, ``rtl/gdf_fsm.v`` 452, caught by ``fsm_legacy``
       - 15, ``rtl/gdf_fsm.v`` 856, caught by ``fsm_hold``
       - 34, ``rtl/gdf_fsm.v`` 875, caught by ``fsm_legacy``
       - 35, ``rtl/gdf_fsm.v`` 459, caught by ``fsm_legacy``
   * - ``dv/unit/csr/tests.list``
     - - 6, ``rtl/gdf_csr.v`` 199, caught by ``csr_commit``
       - 14, ``rtl/gdf_csr.v`` 262, caught by ``csr_reset``
       - 33, ``rtl/gdf_csr.v`` 167, caught by ``csr_reset``
   * - ``dv/unit/evt/tests.list``
     - - 11, ``rtl/gdf_evt.v`` 436, caught by ``evt_sat``
       - 13, ``rtl/gdf_evt.v`` 135, caught by ``evt_sat``
   * - ``dv/unit/ofd/tests.list``
     - - 16, ``rtl/gdf_ofd_chain.v`` 451, caught by ``ofd_detect_10db``
       - 36, ``rtl/gdf_ofd_chain.v`` 520, caught by ``ofd_detect_10db``
       - 40, ``rtl/gdf_ofd_chain.v`` 137, caught by ``ofd_from_reset``
   * - ``dv/unit/pwr/tests.list``
     - - 17, ``rtl/gdf_pwr_hist.v`` 308, caught by ``pwr_hist``
       - 23, ``rtl/gdf_pwr_hist.v`` 187, caught by ``pwr_hist``
       - 25, ``rtl/gdf_pwr.v`` 419, caught by ``pwr_settle``
   * - ``dv/unit/pwr_model/tests.list``
     - - 21, ``rtl/gdf_pwr_engine.v`` 536, caught by ``pwr-random``
       - 24, ``rtl/gdf_pwr.v`` 635, caught by ``pwr-random``
       - 29, ``rtl/gdf_pwr_hist.v`` 197, caught by ``pwr-random``
   * - ``dv/unit/dss_exact/tests.list``
     - - 28, ``rtl/gdf_dss.v`` 211, caught by ``dssx_sync``
   * - ``dv/unit/chz_streams/tests.list``
     - - 30, ``rtl/gdf_chz_out.v`` 163, caught by ``chz_streams_timing``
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

Rows 18, 37 and 43 change nothing an output can see, so each runs a proof.

- Row 37 (``>`` made ``>=`` where both saturate at 32767) is proved
  equivalent by ``dv/mutants/eqy/run_eqy.sh 37`` with eqy in about 40 s.
- Row 18 sets the p2 sum of a chain outside the build to ones in ``gdf_ofd.v``.
  The line exists only for chains at or above ``NUM_CHAINS``, whose lanes the
  combine stage takes as off.
- Row 43 sets the third-level pads of the rail adder tree to ones. The pads
  exist only in a rail of 17 to 48 multipliers, and the only instances (stages
  B, C and D of ``gdf_chz_tree``) have 14, 4 and 2.

``dv/mutants/netlist/run_netlist.py <row>`` proves rows 18 and 43 in about
four minutes. Yosys reads ``gdf_top`` from the product and a mutated copy at
``NUM_CHAINS`` 4 and 1, runs ``prep`` and ``opt_clean -purge``, and the check
passes only on identical netlists. It fails on a fault that reaches logic (row
44 on ``gdf_chz_tree``). eqy never completed on row 18 (39,004 partitions, SAT
undecided after 500 s). At two and three chains, which no build uses, the
``gdf_ofd`` netlists with and without row 18 were compared once by hand and are
identical.

Reset state
-----------

Row 40 sets the reset value of ``ofd_clean`` to ones. In the block
``CTRL.ENABLE`` resets to 0 and flushes every chain, but the unit takes
``enable`` as a port (OFDM detector notes). ``ofd_from_reset`` leaves reset
with ``enable`` high, no flush and random state, and requires detection at
sample 31 exactly. It passes on the product, and with row 40 none of its 20
trials detects.
