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
