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

The run of ``make mutants`` with ``JOBS=3`` on the current RTL caught 28 of
the 30 rows. Rows 18 and 31 survive and are the two waivers: no output of the
product build can see either line (see the Survivors section). Fixes made
since the draw moved many lines. Each row keeps its old text, and the runner
applies it to the line with the same text nearest the recorded number, which
is the line the row was drawn on in every case. The text of rows 2, 7 and 8
occurs more than once in ``gdf_fsm.v``, and for these the lines around the
chosen one were compared with those at the draw. No row failed to build and no line is gone, so every
row stays in the table. Each log under ``build/logs/mutants`` names the
catching test.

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
   * - 2
     - ``rtl/gdf_fsm.v``
     - 512
     - ``dv/unit/fsm/tests.list``
     - caught by ``fsm_timeouts``
   * - 3
     - ``rtl/gdf_cca.v``
     - 152
     - ``dv/unit/cca/tests.list``
     - caught by ``cca_wander``
   * - 4
     - ``rtl/gdf_fsm.v``
     - 532
     - ``dv/unit/fsm/tests.list``
     - caught by ``fsm_rifs_wdog``
   * - 5
     - ``rtl/gdf_fsm.v``
     - 468
     - ``dv/unit/fsm/tests.list``
     - caught by ``fsm_relock_htmf``
   * - 6
     - ``rtl/gdf_csr.v``
     - 180
     - ``dv/unit/csr/tests.list``
     - caught by ``csr_commit``
   * - 7
     - ``rtl/gdf_fsm.v``
     - 469
     - ``dv/unit/fsm/tests.list``
     - caught by ``fsm_sig_reload``
   * - 8
     - ``rtl/gdf_fsm.v``
     - 278
     - ``dv/unit/fsm/tests.list``
     - caught by ``fsm_swap_coarse``
   * - 9
     - ``rtl/gdf_fsm.v``
     - 463
     - ``dv/unit/fsm/tests.list``
     - caught by ``fsm_legacy``
   * - 10
     - ``rtl/gdf_gcl.v``
     - 109
     - ``dv/unit/gcl/tests.list``
     - caught by ``gcl_coarse``
   * - 11
     - ``rtl/gdf_evt.v``
     - 239
     - ``dv/unit/evt/tests.list``
     - caught by ``evt_sat``
   * - 12
     - ``rtl/gdf_fsm.v``
     - 355
     - ``dv/unit/fsm/tests.list``
     - caught by ``fsm_legacy``
   * - 13
     - ``rtl/gdf_evt.v``
     - 72
     - ``dv/unit/evt/tests.list``
     - caught by ``evt_sat``
   * - 14
     - ``rtl/gdf_csr.v``
     - 243
     - ``dv/unit/csr/tests.list``
     - caught by ``csr_reset``
   * - 15
     - ``rtl/gdf_fsm.v``
     - 694
     - ``dv/unit/fsm/tests.list``
     - caught by ``fsm_hold``
   * - 16
     - ``rtl/gdf_ofd_chain.v``
     - 409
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
     - waived
   * - 20
     - ``rtl/gdf_chz_hb.v``
     - 212
     - ``dv/unit/chz/tests.list``
     - caught by ``chz-bitexact-bw20``
   * - 21
     - ``rtl/gdf_pwr_engine.v``
     - 405
     - ``dv/unit/pwr_model/tests.list``
     - caught by ``pwr-random``
   * - 22
     - ``rtl/gdf_dss_chain.v``
     - 382
     - ``dv/unit/dss_exact/tests.list``
     - caught by ``dssx_sync``
   * - 23
     - ``rtl/gdf_pwr_hist.v``
     - 187
     - ``dv/unit/pwr/tests.list``
     - caught by ``pwr_hist``
   * - 24
     - ``rtl/gdf_pwr.v``
     - 552
     - ``dv/unit/pwr_model/tests.list``
     - caught by ``pwr-random``
   * - 25
     - ``rtl/gdf_pwr.v``
     - 339
     - ``dv/unit/pwr/tests.list``
     - caught by ``pwr_settle``
   * - 27
     - ``rtl/gdf_dss_chain.v``
     - 311
     - ``dv/unit/dss_exact/tests.list``
     - caught by ``dssx_sync``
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
     - waived
   * - 32
     - ``rtl/gdf_chz_theta.v``
     - 180
     - ``dv/unit/chz_streams/tests.list``
     - caught by ``chz_streams_theta``

Survivors
---------

Eleven rows survived the test lists they were drawn against. The rows of
``gdf_fsm`` (4, 7 and 15) are handled with the state machine tests. The others
stand as follows.

.. list-table::
   :header-rows: 1

   * - row
     - line
     - outcome
   * - 22, 27, 28
     - ``gdf_dss_chain.v`` lag product and Barker filter, ``gdf_dss.v`` threshold product
     - caught by ``dssx_sync`` (``unit-dss_exact``)
   * - 20
     - ``gdf_chz_hb.v`` pad term of the Q adder tree
     - caught by ``chz-bitexact-bw20`` (``unit-chz``)
   * - 18
     - ``gdf_ofd.v`` p2 sum of a chain outside the build
     - equivalence run written, not yet completed
   * - 31
     - ``gdf_chz_hb.v`` third-level pad of the I adder tree
     - equivalence run written, not yet completed
   * - 24, 29
     - ``gdf_pwr.v`` dB rounding, ``gdf_pwr_hist.v`` history step
     - survive, no power model test passes yet

The DSSS detector tests in ``dv/unit/dss_exact/`` compare ``detect`` cycle by
cycle against a C++ model written from the DSSS detector notes (per-chain
datapath, settle mask, gain reference, bins and symbols, timing). The model
predicts the rise in cycle 17 after the ``meas_valid`` of the last sample of
the detecting symbol and the fall in the cycle after a restart. Thresholds,
symbol counts and chain masks are drawn at random, and ``dssx_thresh``
replays one SYNC over a threshold sweep. ``dssx_gain`` drives rho steps and
settle pulses on random chains at random times.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - dssx_sync
     - 400 Barker SYNCs at -6 to 16 dB SNR, one in 20 near full scale
   * - dssx_thresh
     - 12 SYNCs, each at thresholds 0 to 252 in steps of 9
   * - dssx_noise
     - 300 noise bursts of 240 samples at thresholds 0 to 40
   * - dssx_restart
     - 200 restarts 0 to 16 cycles after a sample, including the sample's own cycle
   * - dssx_gain
     - 300 SYNCs with one to three rho steps of -24 to +18 dB on random chains, half
       with a settle pulse of up to 80 cycles, some close to the restart

The pad of row 20 is elaborated in the product, so it is no equivalence
case. Stages with 14 or 2 multipliers sum two pad terms into the Q
accumulator, which moves an output by one LSB only near a rounding boundary.
The bit-exact channelizer test sees 12 such words, while the tolerance checks
of ``unit-chz_tree`` do not.

The line of row 18 is elaborated only for chains at or above ``NUM_CHAINS``,
so not in the product build. In the one-chain build it is elaborated, but the
chain's enable is 0 there and the combine stage zeroes its p2 sum. The line of
row 31 is never elaborated, because the only tree with three adder levels
(stage A, 56 multipliers) has exactly four second-level sums. Both are to be
proved with ``dv/mutants/eqy/run_eqy.sh <row>``, which applies the row to a
copy under ``build/mutant-verif/eqy/`` and runs every ``<row>*.eqy`` against
the product RTL (``18.eqy`` at four chains, ``18_one_chain.eqy`` at one). A
run passes only when eqy proves every partition. Neither run has completed
yet. eqy splits ``gdf_ofd`` into 39,004 partitions, about 8 a second at two
jobs, and grouping each module into one partition left the SAT step undecided
after 500 s. Rows 18 and 31 are therefore the two waived survivors, with the
reasons above.

Rows 21, 24 and 29 point at the bit-exact power model tests
(``dv/unit/pwr_model/``), which pass on the product, and ``pwr-random``
catches each of them. The statistical power tests of ``unit-pwr`` did not.
