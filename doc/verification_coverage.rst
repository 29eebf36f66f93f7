Coverage
========

``make coverage`` measures code coverage of ``rtl/gdf.f`` at four chains and
the cover points of the test plan. It rebuilds the benches with Verilator
coverage, runs ``dv/coverage/tests.list``, merges the data with
``verilator_coverage``, checks the targets and writes figures, holes and the
cover-point table to ``build/coverage/``.

Targets
-------

- 90% of lines and 90% of branches, for the design and for each unit of the
  results table (set in ``dv/coverage/coverage.mk``).
- Every cover point of ``dv/sva/gdf_cover.sv`` hit at least once.

The run also fails on a test that fails (unless a known failure) or leaves no
data, and on an exclusion that matches nothing.

How the run works
-----------------

The models are built under ``build/cov-tree/`` through the wrapper
``dv/coverage/bin/verilator``, first on ``PATH``. It adds ``--coverage-line
--coverage-user``, the cover groups and ``dv/coverage/cov_dump.cpp`` (one data
file per model in ``GDF_COVERAGE_DIR``), and compiles at ``-O1`` with
``--output-split-cfuncs 2000`` because gcc takes many minutes at ``-O2``.

Verilator 5.052 has no branch coverage of its own. From ``verilator_coverage
--write-info`` a line (``DA``) counts when not zero, and every decision arm
(``BRDA`` not of kind ``block``) is a branch. Points are merged over every
instance and parameter set of a file.

- Toggle and expression coverage are not measured.
- The ``GDF_SYNTH_MACROS`` branch of the RAM wrappers, generate branches not elaborated at four chains and constant assignments have no points.

Cover points
------------

The cover points are ``cover property`` statements of ``dv/sva/gdf_cover.sv``,
counted by label over every instance and bench that binds them.

.. csv-table::
   :header: "group", "bound into", "points"

   "states and legal transitions (``c_state_*``, ``c_arc_*``), a second coarse step", "gdf_fsm", "12 states, 38 transitions, 1"
   "feedback reports in each state that takes them, HT-GF first report, ok = 0 in OFDM_SIG, RX_HOLD, DSSS_SFD and DSSS_HDR, stale, wrong reception number, report without a reception", "gdf_fsm", "19"
   "``rx_end`` reason codes", "gdf_fsm", "6"
   "OBSS-PD termination, other colour at or above the threshold, RIFS taken and refused, saturation at step 3, swap taken, held by an open reception and held by the stream drain", "gdf_fsm", "9"
   "coarse steps 0 to 3, relock at 20, 40, 80 and 160 MHz, late relock", "gdf_gcl", "9"
   "LNA up and down at a fine write, index below and above range, large and small loop steps, settled flag rising", "gdf_gcl_chain", "7"
   "primary, ED (any bit) busy and idle at each width, each ED bit busy and idle, secondary 20, 40 and 80 busy and idle at each width that has them", "gdf_cca", "44"
   "FIFO full, overflow, drop of the START beat, drop of the ``tlast`` beat, sticky tags written after a drop, for each of the five streams", "gdf_chz", "25"
   "band, bandwidth, primary index and the fifteen chain masks while enabled, refused commit", "gdf_csr", "30"
   "every counter but LOCK_DEFER and LOCK_LATE incremented and saturated", "gdf_csr_cnt", "70"

- Busy and idle at a width are the output edges while ``ENABLE`` is set with that width active.
- RIFS refused is RIFS to INIT without loss or disable.
- A swap held by an open reception is a commit pending with the stream-open bit set. One held by the drain is pending in LISTEN or IGNORE with the reception closed and the streams not idle.
- LOCK_DEFER (35) and LOCK_LATE (36) have no cover point.

Test set
--------

``dv/coverage/tests.list`` holds every unit and top-level test, with its own
command and seed, except:

- the sharded ``top-lock``, ``top-detect``, ``top-noise`` and ``top-sweep`` (no new lines);
- the top-level random seeds and the neighbour, review, IGNORE, settle, loss and outside-interferer tests (ordinary build);
- ``chz-*``, ``pwr-*`` and the OFDM and DSSS cases of ``ctl_model``, the longest builds, whose RTL is also run by ``chz_streams_*``, ``pwr_*``, ``ofd_*`` and ``dss_*``;
- ``chz_tree`` (a separate test top) and ``ram_map_*`` (Icarus, no coverage).

Seven state machine cases drive report sequences the demodulator model never
sends. They compare ``gdf_fsm`` with ``FsmModel`` (every registered output
and ``swap``, every cycle) and check that their path was taken.

.. csv-table::
   :header: "test", "what it drives"

   "``fsm_hold_htsig``, ``fsm_hold_vhtsiga``, ``fsm_hold_hesiga``", "an L-SIG reported with format legacy, so the reception waits in RX_HOLD with no relock done, then an HT-SIG, VHT-SIG-A or HE-SIG-A (HE-SU) of the same reception: relock with the reported bandwidth and STF, then a second relock report counts STALE"
   "``fsm_hold_hesigb``", "the same with an HE-SIG-A of HE-MU, which waits in RX_HOLD, then an HE-SIG-B that relocks with the stored bandwidth"
   "``fsm_hold_fail``", "a commit requested after the lock, then an HT-SIG with ok = 0 in RX_HOLD: SIG_FAIL, ``rx_end`` SIG error, IGNORE, and the swap held for the whole reception is taken in the first IGNORE cycle"
   "``fsm_hdr_fail``", "a DSSS lock, an SFD with ok = 1 and a header with ok = 0: SIG_FAIL, abort close without ``rx_start`` or ``rx_end``, IGNORE"
   "``fsm_hold_gf_relock``", "a VHT-SIG-A in RX_HOLD after the HT-SIG of an HT-GF reception, which counts as relocked, so the report must not relock and counts STALE"

The cover tests of ``dv/tb/cover.list`` (``dv/tb/test_cover.cpp``) reach
points no other test reached, checked against the interface specification.

.. csv-table::
   :header: "test", "what it drives and checks"

   "``top-cover-masks``", "one packet under each of the fifteen chain masks: lock, ``rx_start``, normal ``rx_end``, no gain strobe on an inactive chain"
   "``top-cover-cca``", "-50 dBm on one 20 MHz subchannel at a time at every width: ``cca_ed_bitmap`` and the secondary 20, 40 and 80 outputs take the expected pattern within one long window, hold it, and return to idle within one window after the burst"
   "``top-cover-formats``", "legacy, HT-MF, HT-GF, VHT, HE-SU, HE-ER-SU and HE-MU at 20 MHz: ``rx_start``, normal ``rx_end``, the format's counter and RX_START counted once"
   "``top-cover-invalid``", "``adc_valid`` low for 200 cycles on one chain at a time: that chain's ADC_INVALID counts 200, the others 0"
   "``top-cover-watchdog``", "``WDOG`` = 200 with a detected packet (FINE) and a saturating one (COARSE): WATCHDOG counted, IGNORE entered, no ``rx_start``"

Use in CI
---------

``make ci`` runs coverage in its first stage, and those results stand as the
CI results of ``dv/coverage/tests.list`` (same RTL, checkers and testbench).
A cover point never fails a test. ``make ci`` deletes
``build/coverage/run.txt`` first, and a test left without a result runs on the
ordinary build in the second stage.

CI time
-------

The CI must pass within 120 minutes on two cores, and we aim at about 30
minutes on eight (measured time of ``.ci/run`` in the README). The release
run took 11,084 CPU seconds on a loaded machine, of which 2,693 went to the
coverage check and 1,829 to the 32 mutant rows, so two cores need about 92
minutes. The run of code commit 2b65cd2 on an idle machine took 6,394 CPU
seconds, about 53 minutes on two cores. The run of code commit 208864f took
11,777 CPU seconds beside four layouts and a synthesis, and that of code
commit 1ddb238 12,370 CPU seconds beside two syntheses, both of which inflate
CPU time, so the 103 minutes the later one gives for two cores are an upper
estimate. The table gives the CPU time (user and system) of each part of ``make ci`` on an earlier
revision, measured apart with at most two processes on a shared 8-core machine
loaded 12 to 20, so the figures are, if anything, high.

.. csv-table::
   :header: "stage", "part", "CPU seconds, earlier revision", "measured by"

   "1", "coverage builds of the coverage-set benches and the top, from a clean tree", "1,720", "``make coverage COV_JOBS=2``, ccache on with an empty cache"
   "1", "the tests of the coverage set in the coverage build", "1,677 (194 tests)", "the same run"
   "1", "ordinary builds for the tests outside the coverage set", "905 (``tb-top`` 454, ``chz`` 176, ``chz_tree`` 236, ``pwr_model`` 38, ``ram_map`` 1)", "``make <target>`` one at a time, ``tb-top`` without ccache, the others through an empty cache"
   "1", "elab, the proofs, lint", "80, 74, 17, not measured again", "runs of ``.ci/run`` and ``make coverage`` with ``JOBS=2``, commit ``880e561`` and before"
   "2", "``top-lock``, ``top-detect``, ``top-noise``, ``top-sweep``", "1,379 (``top-lock`` 197, ``top-detect`` 198, ``top-noise`` 322, ``top-sweep`` 662)", "``run_tests.py --jobs 2``, one sharded run at a time"
   "2", "the 24 top-level tests outside the coverage set that do not shard", "696", "``run_tests.py --jobs 2``"
   "2", "the mutants of that run (30 rows), each built in its own copy", "1,262", "``run_tests.py --jobs 1 dv/mutants/tests.list``, ccache on with an empty cache"
   "2", "unit tests outside the coverage set", "237, not measured again", "as for elab, the proofs and lint"
   "both", "total", "8,047, of which 408 not measured again", ""

- Not in the totals: ``top-lock-40``, ``-80`` and ``-160`` (66, 75 and 72 CPU seconds, load about 20) and ``top-ignore-bound-40``, ``-80`` and ``-160`` (12 to 19 s each), added to CI later.
- Not in the totals either: ``top-recv-loss-early-bound`` and its four variants, 75 CPU seconds together (``-wide`` 39), ``run_tests.py --jobs 2`` on a machine loaded about 9.
- With both workers busy, each stage takes about half its CPU time on two cores.
- The mutant run hit the cache on 157 of 304 compiles. Channelizer copies gain little, because their model files hold absolute checker paths (rows 20, 30, 31 and 32 took 771 of the 1,262 s).
- The top coverage build took 1,239 s of the 1,564 s of coverage builds. 48,996 of its 63,208 points are in the generated ``gdf_pwr_tab.vh``, not a file of ``rtl/gdf.f`` and left out.

Results
-------

From the coverage run of the last ``.ci/run`` (README) on a clean clone, code
commit 1ddb238: 198 of 199 tests passed and ``top-cca-reaction`` failed as
listed.

.. csv-table::
   :header: "unit", "lines", "branches"

   "gdf_adc", "134 of 134, 100.0%", "52 of 52, 100.0%"
   "gdf_chz (``gdf_chz*``)", "668 of 687, 97.2%", "252 of 269, 93.7%"
   "gdf_pwr (``gdf_pwr*``)", "861 of 864, 99.7%", "332 of 342, 97.1%"
   "gdf_evt", "171 of 171, 100.0%", "73 of 73, 100.0%"
   "gdf_ofd (``gdf_ofd*``)", "504 of 504, 100.0%", "245 of 247, 99.2%"
   "gdf_dss (``gdf_dss*``)", "336 of 336, 100.0%", "167 of 168, 99.4%"
   "gdf_gcl (``gdf_gcl*``)", "171 of 171, 100.0%", "95 of 95, 100.0%"
   "gdf_fsm", "426 of 426, 100.0%", "172 of 174, 98.9%"
   "gdf_cca", "65 of 65, 100.0%", "18 of 18, 100.0%"
   "gdf_csr (``gdf_csr*``)", "117 of 117, 100.0%", "55 of 55, 100.0%"
   "RAM wrappers and reset synchronizer", "16 of 16, 100.0%", "8 of 8, 100.0%"
   "gdf_top", "no points (no procedural code)", ""
   "design", "3469 of 3491, 99.4%", "1469 of 1501, 97.9%"

Every unit and the design meet both targets. 72 code points are excluded (70
in gdf_chz, 2 in gdf_fsm). Of the 270 cover points 243 were hit, 27 are
excluded and none was missed. The holes (``build/coverage/holes.txt``) are:

- the ``clear`` arms of the half-band rails and their rounding
  (``gdf_chz_hb_rail``, ``gdf_chz_hb_round``, 31 of the 53 holes);
- the saturation arms of the measurement DFT and of the dB converters
  (``gdf_pwr``, ``gdf_pwr_comb``, ``gdf_pwr_log`` above 2047);
- empty or negative history spans in ``gdf_pwr_hist``;
- the lost-event arm of ``gdf_chz_evq``, the clamp of the detector scale
  index and one arm of the DSSS chain;
- two arms of ``gdf_fsm`` (lines 301 and 462).

Exclusions
----------

``dv/coverage/exclusions.txt`` gives each entry with its reason:

- the constant functions of ``gdf_chz_delay`` (``clog2``), ``gdf_chz_hb``
  (``clog2``, ``levels``) and ``gdf_chz_hb_const`` (``level_count``,
  ``levels``, ``node_index``), evaluated only at elaboration;
- the ``default`` arm of the state machine's case, which only recovers the four
  unused state codes (a line and an arm);
- the saturation points of the counters, except the eight reached at 4 bits
  (27 points).

The 32-bit counters have no preset, so saturation needs 2^32 events (about
13 s of block time). ``csr_counter_saturation`` runs ``gdf_csr_cnt`` at 4 bits
and hits the saturation points of the first eight counters.
