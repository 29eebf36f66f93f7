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
return from RIFS to INIT without loss or disable.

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

Results
-------

Measured by ``make coverage`` on the RTL and tests of main at commit
``8152571`` with the coverage changes on top. The run was made on a shared,
heavily loaded machine: the coverage builds took 29 minutes with two jobs and
the tests about 35 minutes with two and later six jobs. The aim of about
8 minutes on 8 cores was not shown. ``top-random-1`` to ``-3`` were in the set
for that run, ran for more than 9 minutes each without finishing and were cut,
so they left no data and were taken out of the list. ``csr_timestamp`` alone
runs 5 minutes (24-bit wrap).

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
     - 468 of 474, 98.7%
     - 209 of 212, 98.6%
     - 18
   * - gdf_pwr (``gdf_pwr*``)
     - 748 of 751, 99.6%
     - 264 of 274, 96.4%
     - 0
   * - gdf_evt
     - 85 of 85, 100.0%
     - 32 of 32, 100.0%
     - 0
   * - gdf_ofd (``gdf_ofd*``)
     - 477 of 477, 100.0%
     - 180 of 182, 98.9%
     - 0
   * - gdf_dss (``gdf_dss*``)
     - 275 of 275, 100.0%
     - 131 of 132, 99.2%
     - 0
   * - gdf_gcl (``gdf_gcl*``)
     - 170 of 170, 100.0%
     - 95 of 95, 100.0%
     - 0
   * - gdf_fsm
     - 370 of 370, 100.0%
     - 138 of 140, 98.6%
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
     - 11 of 11, 100.0%
     - 6 of 6, 100.0%
     - 0
   * - gdf_top
     - no points (no procedural code)
     -
     -
   * - design
     - 2862 of 2871, 99.7%
     - 1160 of 1178, 98.5%
     - 20

Every unit and the design meet both targets. ``gdf_ram_sp`` is listed in
``rtl/gdf.f`` but no shipped module instantiates it, so it has no points and
is not counted. The remaining holes are saturation arms of the dB converters
(``gdf_pwr``, ``gdf_pwr_comb``, ``gdf_pwr_log`` above 2047), empty or
negative history spans in ``gdf_pwr_hist``, the ``clear`` arms of the third
adder level and the fine output of ``gdf_chz_hb``, the lost-event arm of
``gdf_chz_evq``, the clamps below 0 of the detector scale index, and two arms
of ``gdf_fsm`` (saturation at step 3 on entry from LISTEN or IGNORE, and the CLASSIFY
arm below the lock rules). ``build/coverage/holes.txt`` lists them by line.

Of the 270 cover points, 236 were hit, 28 are excluded and 6 were missed:

.. list-table::
   :header-rows: 1

   * - missed point
     - reason
   * - ``c_report_RX_HOLD_HTSIG``, ``c_report_RX_HOLD_VHTSIGA``, ``c_report_RX_HOLD_HESIGA``, ``c_report_RX_HOLD_HESIGB``
     - no test sends a relock report while an OFDM reception waits in RX_HOLD before its relock; the demodulator model sends them only in OFDM_SIG
   * - ``c_arc_RX_HOLD_IGNORE``
     - follows from the above: only a relock report with ok = 0 in RX_HOLD leads there
   * - ``c_report_hdr_not_ok``
     - no test returns a DSSS header report with ok = 0

The misses fail ``make coverage``, which is therefore listed in
``dv/known_failures.txt``. A gdf_fsm unit case is the natural place for
them.

Exclusions
----------

``dv/coverage/exclusions.txt`` is the one list, each entry with its reason:

- the constant functions ``clog2`` and ``levels`` of ``gdf_chz_delay`` and
  ``gdf_chz_hb``, evaluated only at elaboration (18 line points);
- the ``default`` arm of the state machine's case, which only recovers the
  four unused state codes (a line and an arm);
- the saturation points of the 35 counters, except the eight reached at
  4 bits (27 points);
- ``c_swap_held_rx``, written on LISTEN and IGNORE with the stream-open bit
  set, which cannot occur because every exit to those states closes the
  stream in the same cycle. The point must be rewritten as a commit pending
  while a reception is open. Until then a swap held by an open reception is
  not covered.
