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

- the sharded runs ``top-lock``, ``top-detect``, ``top-noise`` and
  ``top-sweep``, which add run time but no new lines over the shorter tests;
- the top-level tests added after the set was drawn up (the random seeds, the
  neighbour, review, IGNORE, settle, loss and outside-interferer tests), which
  run on the ordinary build;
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

The CI must pass within 120 minutes on two cores, and we aim at about 30
minutes on eight and at most 100 CPU minutes. We measure the CPU time (user
and system, the check and every process it waited for) of each part of
``make ci`` apart, with at most two processes at a time on a shared 8-core
machine that carried a load of 12 to 20 throughout. The wall times of these
runs say little, and the CPU times are, if anything, high.

Three changes cut the CPU time:

- Every Verilator build compiles through ccache (``OBJCACHE=ccache``, set by
  the top ``Makefile`` when ccache is installed, with the cache in
  ``build/ccache`` and the tree as its base directory). A mutant copy then
  takes the testbench, reference model and Verilator runtime objects from
  the cache, and the benches share the runtime objects among themselves.
- ``top-lock`` and ``top-detect`` run 100 packets over the range in CI instead
  of 200. Each shard still checks every output against the whole-block model,
  and the merged run still measures the lock, RMS and detection figures
  against their targets, on fewer packets. The 1,000-packet runs stay as
  ``make top-lock-full`` and ``make top-detect-full``.
- The nine tests of the event, state machine and power unit benches that were
  outside the coverage set (``evt_rise_wait``, ``evt_nbr_quiet``,
  ``evt_nbr_rise``, ``evt_ign_loss``, ``fsm_obss_level``, ``fsm_nbr_quiet``,
  ``fsm_ignore_level``, ``fsm_lock_defer`` and ``pwr_gain_in_flight``) joined
  it, so those three benches are built once, with coverage, and no longer a
  second time as ordinary builds.

``top-noise`` keeps its 3.2 million cycles and ``top-sweep`` its 270
combinations, because those counts are figures that the tests check.

.. list-table::
   :header-rows: 1

   * - stage
     - part
     - earlier, CPU seconds
     - this revision, CPU seconds
     - measured by
   * - 1
     - coverage builds of the coverage-set benches and the top, from a clean tree
     - 1,454
     - 1,720
     - ``make coverage COV_JOBS=2``, ccache on with an empty cache
   * - 1
     - the tests of the coverage set in the coverage build
     - 1,813 (185 tests)
     - 1,677 (194 tests)
     - the same run
   * - 1
     - ordinary builds for the tests outside the coverage set
     - 606
     - 905 (``tb-top`` 454, ``chz`` 176, ``chz_tree`` 236, ``pwr_model`` 38, ``ram_map`` 1), where the tree before the change also built ``evt`` (24), ``fsm`` (14) and ``pwr`` (65)
     - ``make <target>`` one at a time, ``tb-top`` without ccache, the others through an empty cache
   * - 1
     - elab, the proofs, lint
     - 80, 74, 17
     - not measured again
     -
   * - 2
     - ``top-lock``, ``top-detect``, ``top-noise``, ``top-sweep``
     - 1,707
     - 1,379 (``top-lock`` 197, ``top-detect`` 198, ``top-noise`` 322, ``top-sweep`` 662), where ``top-lock`` took 282 and ``top-detect`` 374 with 200 packets
     - ``run_tests.py --jobs 2``, one sharded run at a time
   * - 2
     - other top-level tests outside the coverage set
     - 316
     - 696 (the 24 top-level tests outside the coverage set that do not shard)
     - ``run_tests.py --jobs 2``
   * - 2
     - the thirty mutants, each built in its own copy
     - 1,236
     - 1,262 (28 caught, rows 18 and 31 survive as waived)
     - ``run_tests.py --jobs 1 dv/mutants/tests.list``, ccache on with an empty cache
   * - 2
     - unit tests outside the coverage set
     - 237
     - not measured again
     -
   * - both
     - total
     - 7,540
     - 8,047, of which 408 not measured again
     -

The earlier column is the breakdown of commit ``880e561`` and before, from
runs of ``.ci/run`` and ``make coverage`` with ``JOBS=2``. Parts marked as not
measured again are carried over from it into the total. The earlier figure of
316 s for the other top-level tests covered the random seeds and three
neighbour tests only. The measured figure also holds the 18 tests added since
(the review, reset-point, IGNORE, settle, loss, outside-interferer and
neighbour onset tests).

The lock and IGNORE runs at 40, 80 and 160 MHz joined CI after that
measurement and are not in the totals. On a machine loaded at about 20,
``top-lock-40``, ``-80`` and ``-160`` took 66, 75 and 72 CPU seconds, and
``top-ignore-bound-40``, ``-80`` and ``-160`` 12 to 19 s each, about 270 s
in all.

The mutant run hit the cache on 157 of 304 compiles. The small control
benches gain most. ``mutant-4`` (``gdf_fsm``) took 30.2 CPU seconds with the
cache off and 10.0 s after ``mutant-2`` had filled it, when only the model
file that holds ``gdf_fsm`` was compiled again. The channelizer benches gain
little, because Verilator writes the absolute path of every checker source
into the assertion messages of the model files, so no model file of a copy
matches one of the tree or of another copy. Rows 20, 30, 31 and 32 took 771
of the 1,262 s.

The top-level coverage build alone took 1,239 s of the 1,564 s wall time of
the coverage builds. Of the 63,208 coverage points of that model, 48,996
(78%) are lines of the generated table include ``gdf_pwr_tab.vh``, which
the figures never count, because only the files of ``rtl/gdf.f`` are
measured. The same include takes the coverage model of the power unit bench
from 1.3 MB of C++ to 9.0 MB (582 s wall, against 38 s for its ordinary
build). A Verilator control file with ``coverage_off -file`` for the include
left its ``case`` and ``block`` points in place, so these points are still
built.

On two cores both workers stay busy through each stage. In the first stage
the coverage run keeps two jobs of its own while the other checks run beside
it, and in the second the sharded runs start first and short unit tests come
last. So each stage takes about half its CPU time. By that reckoning this
revision takes about 37 minutes for the first stage and 30 for the second on
two cores, about 67 minutes against 120. It takes 134 CPU minutes, above the
100 we aim at. The coverage builds are now the largest part, and most of the
points of the top-level coverage model belong to the table include described
above.

Results
-------

Measured by the coverage run of the last ``.ci/run`` of this revision, on a
clean clone with an empty HOME. Of the 194 tests, 192 passed and two failed as
listed (``top-cca-reaction``, ``ofd_at_restart``).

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
     - 683 of 712, 95.9%
     - 256 of 278, 92.1%
     - 34
   * - gdf_pwr (``gdf_pwr*``)
     - 750 of 753, 99.6%
     - 266 of 276, 96.4%
     - 0
   * - gdf_evt
     - 127 of 127, 100.0%
     - 52 of 52, 100.0%
     - 0
   * - gdf_ofd (``gdf_ofd*``)
     - 528 of 528, 100.0%
     - 242 of 243, 99.6%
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
     - 398 of 398, 100.0%
     - 155 of 157, 98.7%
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
     - 3259 of 3291, 99.0%
     - 1340 of 1376, 97.4%
     - 36

Every unit and the design meet both targets. The holes are the ``clear``
arms of ``gdf_chz_hb`` (46 line and branch points, the largest group), the
saturation arms of the measurement DFT and of the dB converters (``gdf_pwr``,
``gdf_pwr_comb``, ``gdf_pwr_log`` above 2047), empty or negative history spans
in ``gdf_pwr_hist``, the lost-event arm of ``gdf_chz_evq``, the clamp of the
detector scale index, one arm of the DSSS chain, and two arms of ``gdf_fsm``
(lines 301 and 462).
``build/coverage/holes.txt`` lists them by line.

Of the 270 cover points, 243 were hit, 27 are excluded and none was missed.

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

