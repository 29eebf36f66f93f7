Coverage
========

We measure code coverage on the shipped design, the files of ``rtl/gdf.f``
built with four chains, and the cover points of the test plan. Both come from
one run of ``make coverage``, which builds every testbench it needs a second
time with Verilator coverage, runs a chosen set of unit and top-level tests,
merges their data with ``verilator_coverage`` and checks the result against
the targets. The figures, the holes and the cover-point table are written to
``build/coverage/``.

Targets
-------

- 90% of lines and 90% of branches, for the design as a whole and for each
  unit of the table below.
- Every cover point of ``dv/sva/gdf_cover.sv`` hit at least once.

A unit below either figure, a cover point never hit, a test that fails in the
coverage build (other than one listed in ``dv/known_failures.txt``) or a test
that passes but leaves no coverage data fails the target. So does an entry of
``dv/coverage/exclusions.txt`` that no longer matches anything. The targets
are set in ``dv/coverage/coverage.mk``.

How the run works
-----------------

The coverage builds are made by the ordinary unit and top-level makefiles in a
tree of links under ``build/cov-tree/``, so their binaries land in
``build/cov-tree/build/`` and never replace the normal test binaries. A
wrapper placed first on ``PATH`` (``dv/coverage/bin/verilator``) adds to every
model build:

- ``--coverage-line --coverage-user``;
- the cover groups of ``gdf_cover.sv`` that belong to the bench's top module,
  when the bench is one of gdf_fsm, gdf_gcl, gdf_cca, gdf_chz, gdf_csr or
  gdf_csr_cnt (the top-level build reads every checker already);
- ``dv/coverage/cov_dump.cpp``, which writes the counters of a model when the
  model is deleted.

The benches never write coverage themselves. ``cov_dump.cpp`` therefore wraps
the base destructor of the Verilator symbol table at link time
(``-Wl,--wrap``) and writes one data file per model into the folder named by
``GDF_COVERAGE_DIR``, which the runner sets per test. A bench that leaves
through ``exit()`` without deleting its model writes nothing, and the run
fails if that test passed.

The wrapper also splits large functions (``--output-split-cfuncs 2000``) and
compiles the coverage builds at ``-O1``, because gcc spends many minutes at
``-O2`` on the coverage set-up functions of the larger units.

Line and branch figures
-----------------------

Verilator 5.052 has no separate branch coverage. Its line coverage places a
point on every procedural block (``block``) and on every arm of an ``if``,
``else``, ``else if`` and ``case`` statement, and ``verilator_coverage
--write-info`` turns the merged points into lcov records. We read those
records and define:

- **line**: a source line with at least one point (lcov ``DA``) is covered when
  its count is not zero;
- **branch**: every point that is an arm of a decision (lcov ``BRDA`` with a
  kind other than ``block``) is a branch, covered when its count is not zero.

Both figures count points merged over every instance and every parameter set
of a file, so a line is covered when any instance reached it. Toggle and
expression coverage are not measured. Code outside the simulated build
carries no points and is not measured at all: the ``GDF_SYNTH_MACROS`` branch
of the RAM wrappers, which instantiates the PDK macros, and generate branches
not elaborated with four chains. Constant assignments have no points either.

Cover points
------------

The cover points are ``cover property`` statements in ``dv/sva/gdf_cover.sv``,
bound into the units. Verilator counts them with ``--coverage-user`` and
writes them into the same data files, so they are merged with the code
coverage. A point is named by its label and summed over every instance and
every bench that binds it.

.. list-table::
   :header-rows: 1

   * - group
     - bound into
     - points
   * - states and legal transitions (``c_state_*``, ``c_arc_*``, a second coarse step)
     - gdf_fsm
     - 12 states, 38 transitions, 1
   * - feedback reports in each state that takes them, HT-GF first report, ok = 0 in OFDM_SIG, RX_HOLD, DSSS_SFD and DSSS_HDR, stale, wrong reception number, report without a reception
     - gdf_fsm
     - 19
   * - ``rx_end`` reason codes
     - gdf_fsm
     - 6
   * - OBSS-PD termination, other colour at or above the threshold, RIFS taken and refused, saturation at step 3, swap taken, held by an open reception and held by the stream drain
     - gdf_fsm
     - 9
   * - coarse steps 0 to 3, relock at 20, 40, 80 and 160 MHz, late relock
     - gdf_gcl
     - 9
   * - LNA up and down at a fine write, index below and above range, large and small loop steps, settled flag rising
     - gdf_gcl_chain
     - 7
   * - primary, ED (any bit) busy and idle at each width, each ED bit busy and idle, secondary 20, 40 and 80 busy and idle at each width that has them
     - gdf_cca
     - 44
   * - FIFO full, overflow, drop of the START beat, drop of the ``tlast`` beat, sticky tags written after a drop, for each of the five streams
     - gdf_chz
     - 25
   * - band, bandwidth, primary index and the fifteen chain masks while enabled, refused commit
     - gdf_csr
     - 30
   * - every counter incremented and saturated
     - gdf_csr_cnt
     - 70

"Busy" and "idle" at a width are the rising and falling edges of the output
while ``ENABLE`` is set with that width active. RIFS refused is the
return from RIFS to INIT without loss or disable. A swap held by an open
reception is a commit pending while the stream-open bit is set, in any state,
and a swap held by the drain is one pending in LISTEN or IGNORE with the
reception closed and the streams not yet idle.

Counters at saturation
~~~~~~~~~~~~~~~~~~~~~~

The 35 counters of the register block are 32 bits wide. The register map has
no path that presets a counter (the counters are read-only and
``CTRL.CNT_CLEAR`` only clears them), so saturation needs 2^32 events, about
13 s of block time and far beyond any simulation. The 35 saturation points
of the top-level build are therefore excluded. The same RTL
(``gdf_csr_cnt``) is run to saturation at 4 bits by ``csr_counter_saturation``,
and that bench binds the same counter points, so the first eight counters'
saturation points are hit at 4 bits.

Test set
--------

``dv/coverage/tests.list`` names the tests of the coverage run. They are the
tests of the ordinary lists, run with their own commands and seeds. The set
is every unit and top-level test except:

- the 1,000-packet style runs ``top-lock``, ``top-detect``, ``top-noise`` and
  ``top-sweep``, which add run time but no new lines over the shorter tests;
- the second benches of the channelizer and power units (``chz-*`` and
  ``pwr-*`` against the C++ models), and the OFDM and DSSS cases of
  ``ctl_model``, because their builds are the longest and the same RTL is run
  by ``chz_streams_*``, ``pwr_*``, ``ofd_*`` and ``dss_*``;
- ``chz_tree``, a filter-response run of a separate test top;
- the ``ram_map_*`` cases, which compare the macro mapping in Icarus and
  carry no Verilator coverage.

Six cases of the state machine bench were added for points that only a
report sequence outside the demodulator model's reaches. They run the control
model (``FsmModel``) beside gdf_fsm and compare every registered output and
``swap`` in every cycle, so their expected values come from the model. Each
also checks that its path was taken.

.. list-table::
   :header-rows: 1

   * - test
     - what it drives
   * - ``fsm_hold_htsig``, ``fsm_hold_vhtsiga``, ``fsm_hold_hesiga``
     - an L-SIG reported with format legacy (the format found so far), so the
       reception waits in RX_HOLD with no relock done, then an HT-SIG,
       VHT-SIG-A or HE-SIG-A (HE-SU) of the same reception: relock with the
       reported bandwidth and STF, then a second relock report counts STALE
   * - ``fsm_hold_hesigb``
     - the same with an HE-SIG-A of HE-MU, which waits in RX_HOLD, then an
       HE-SIG-B that relocks with the stored bandwidth
   * - ``fsm_hold_fail``
     - a commit requested after the lock, then an HT-SIG with ok = 0 in
       RX_HOLD: SIG_FAIL, ``rx_end`` SIG error, IGNORE, and the swap held for
       the whole reception is taken in the first IGNORE cycle
   * - ``fsm_hdr_fail``
     - a DSSS lock, an SFD with ok = 1 and a header with ok = 0: SIG_FAIL,
       abort close without ``rx_start`` or ``rx_end``, IGNORE

A seventh case, ``fsm_hold_gf_relock``, sends a VHT-SIG-A in RX_HOLD after the
HT-SIG of an HT-GF reception, which counts as relocked, so the report must not
relock and counts STALE.

The cover tests of ``dv/tb/cover.list`` (``dv/tb/test_cover.cpp``) were
written for points that no other test reached. They check what they do
against the interface specification, not only reach it.

.. list-table::
   :header-rows: 1

   * - test
     - what it drives and checks
   * - ``top-cover-masks``
     - one packet under each of the fifteen chain masks: lock, ``rx_start``, normal ``rx_end``, no gain strobe on an inactive chain
   * - ``top-cover-cca``
     - -50 dBm on one 20 MHz subchannel at a time at every width: ``cca_ed_bitmap`` and the secondary 20, 40 and 80 outputs take the expected pattern within one long window, hold it, and return to idle within one window after the burst
   * - ``top-cover-formats``
     - legacy, HT-MF, HT-GF, VHT, HE-SU, HE-ER-SU and HE-MU at 20 MHz: ``rx_start``, normal ``rx_end``, the format's counter and RX_START counted once
   * - ``top-cover-invalid``
     - ``adc_valid`` low for 200 cycles on one chain at a time: that chain's ADC_INVALID counts 200, the others 0
   * - ``top-cover-watchdog``
     - ``WDOG`` = 200 with a detected packet (FINE) and a saturating one (COARSE): WATCHDOG counted, IGNORE entered, no ``rx_start``

Use in CI
---------

``make ci`` makes the coverage run in its first stage, and the results of the
tests of ``dv/coverage/tests.list`` in that run are their CI results. The
runner does not run them again on the ordinary builds. This holds because the
coverage build compiles the same RTL, the same bound checkers and the same
testbench as the ordinary build. The wrapper only adds the coverage counters,
the cover points of the bench's own units (the top-level build reads them
already) and the data dump at model deletion, and it compiles at ``-O1``. A
cover point never fails a test. A test that fails in the coverage run is a CI
failure, and one listed in ``dv/known_failures.txt`` is reported as known, as
it would be on the ordinary build.

``make ci`` deletes ``build/coverage/run.txt`` when it starts, so results left
by an earlier run never stand for this one. A test that the coverage run
leaves without a result, because the run was cut or a coverage build failed,
is run on the ordinary build in the second stage, and its bench is built
there first.

CI time
-------

The CI must pass within 120 minutes on two cores. We measured the CPU time
(user and system, the check and every process it waited for) of each part of
``make ci`` with ``JOBS=2`` on a shared, heavily loaded 8-core machine, so
the wall times of these runs say little and the CPU times are, if anything,
high. The coverage builds and the first-stage checks come from one run of
``.ci/run`` from a clean tree, whose coverage check was cut by the old
30-minute limit of the first stage (now 2 hours). The coverage tests come
from the ``make coverage`` run on commit ``23cc1af`` (the run of the results
below took 1,513 s after the detector rework), and the second stage
from one run of its tests and mutants. That run counts for its CPU time
only, because its top-level binary was built before the last RTL changes of
the detectors and the power unit.

.. list-table::
   :header-rows: 1

   * - stage
     - part
     - CPU seconds
   * - 1
     - coverage builds of the benches of the coverage set and the top, from a clean tree
     - 1,454
   * - 1
     - the 185 tests of the coverage set in the coverage build
     - 1,813
   * - 1
     - ordinary builds of ``tb-top``, ``chz``, ``chz_tree``, ``pwr_model`` and ``ram_map``, from a clean tree
     - 606
   * - 1
     - elab, the nine proofs, lint
     - 80, 74, 17
   * - 2
     - ``top-lock``, ``top-detect``, ``top-noise``, ``top-sweep`` (4, 4, 8 and 8 shards)
     - 1,707
   * - 2
     - ``top-random-1`` to ``-3`` and the three ``top-dir-neighbour-*`` tests
     - 316
   * - 2
     - the thirty mutants, each built in its own copy
     - 1,236
   * - 2
     - 52 unit tests outside the coverage set, with the detector builds of ``ctl_model``
     - 237
   * - both
     - total
     - 7,540

On two cores both workers stay busy through each stage. In the first stage
the coverage run keeps two jobs of its own while the other checks run beside
it, and its longest test starts first. In the second stage the sharded runs
start first and short unit tests come last. So each
stage takes about half its CPU time, 34 and 29 minutes, about 65 minutes in
all. By the same reckoning the flow before this change, which ran the 185
tests again on ordinary builds of every bench (1,036 s of tests in the last
8-core run, builds not measured apart), would take at least 72 minutes on
two cores.

Results
-------

Measured by ``make coverage`` with two jobs on a shared, heavily loaded
machine, on the RTL and tests of commit ``4c793f1``. The coverage build of
the OFDM bench left from an interrupted run was older than its RTL, so it was
deleted and its 14 tests run again (``run_coverage.py --resume``) before the
figures below were read. Of the 185 tests, 180 passed, 4 failed as listed and
``top-cca-release`` failed (listed since, see the known issues), so ``make
coverage`` reported that failure and no other error. The coverage builds of
that run were incremental, so its build time is not a from-scratch figure
(see "CI time" above). An earlier run on commit ``23cc1af``, before the
detector rework, gave 2954 of 2963 lines and 1207 of 1223 branches with the
same cover-point result.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
     - excluded points
   * - gdf_adc
     - 76 of 76, 100.0%
     - 32 of 32, 100.0%
     - 0
   * - gdf_chz (``gdf_chz*``)
     - 545 of 551, 98.9%
     - 245 of 248, 98.8%
     - 28
   * - gdf_pwr (``gdf_pwr*``)
     - 741 of 744, 99.6%
     - 263 of 273, 96.3%
     - 0
   * - gdf_evt
     - 127 of 127, 100.0%
     - 52 of 52, 100.0%
     - 0
   * - gdf_ofd (``gdf_ofd*``)
     - 510 of 510, 100.0%
     - 232 of 233, 99.6%
     - 0
   * - gdf_dss (``gdf_dss*``)
     - 329 of 329, 100.0%
     - 161 of 162, 99.4%
     - 0
   * - gdf_gcl (``gdf_gcl*``)
     - 170 of 170, 100.0%
     - 95 of 95, 100.0%
     - 0
   * - gdf_fsm
     - 380 of 380, 100.0%
     - 144 of 146, 98.6%
     - 2
   * - gdf_cca
     - 65 of 65, 100.0%
     - 18 of 18, 100.0%
     - 0
   * - gdf_csr (``gdf_csr*``)
     - 117 of 117, 100.0%
     - 55 of 55, 100.0%
     - 0
   * - RAM wrappers and reset synchronizer
     - 16 of 16, 100.0%
     - 8 of 8, 100.0%
     - 0
   * - gdf_top
     - no points (no procedural code)
     -
     -
   * - design
     - 3076 of 3085, 99.7%
     - 1305 of 1322, 98.7%
     - 30

Every unit and the design meet both targets. ``gdf_ram_sp``, listed in
``rtl/gdf.f`` at the time of that run but instantiated by no shipped module,
had no points and was not counted. It has since been removed. The remaining holes are saturation arms of the dB converters
(``gdf_pwr``, ``gdf_pwr_comb``, ``gdf_pwr_log`` above 2047), empty or
negative history spans in ``gdf_pwr_hist``, the ``clear`` arms of the third
adder level and the fine output of ``gdf_chz_hb``, the lost-event arm of
``gdf_chz_evq``, the clamp below 0 of the detector scale index, one arm of the DSSS chain, and two arms
of ``gdf_fsm`` (saturation at step 3 on entry from LISTEN or IGNORE, and the
CLASSIFY arm below the lock rules). ``build/coverage/holes.txt`` lists them by
line.

Of the 270 cover points, 243 were hit, 27 are excluded and none was missed.
The six state machine points missed before (the relock reports in RX_HOLD,
RX_HOLD to IGNORE and the DSSS header with ok = 0) are hit by the
``fsm_hold_*`` and ``fsm_hdr_fail`` cases, and ``c_swap_held_rx`` by
``fsm_hold_fail`` and by top-level tests (211,028 cycles in all).

Exclusions
----------

``dv/coverage/exclusions.txt`` is the one list, each entry with its reason:

- the constant functions ``clog2`` and ``levels`` of ``gdf_chz_delay``,
  ``gdf_chz_hb`` and ``gdf_chz_meas_fir``, evaluated only at elaboration
  (28 line points);
- the ``default`` arm of the state machine's case, which only recovers the
  four unused state codes (a line and an arm);
- the saturation points of the 35 counters, except the eight reached at
  4 bits (27 points);

