Synthesis and timing
====================

The block is synthesized for ASAP7 with the stock OpenROAD flow scripts
(yosys, then OpenSTA) at the product clock of 320 MHz. ASAP7 libraries work
in picoseconds, so the clock is 3125 ps. Every synthesis figure below was
taken at the slow corner (SS, 0.63 V, 100 C, RVT cells) on the synthesized
netlist, before placement, with ideal clocks and no wire parasitics.

Setup
-----

One configuration serves every run. ``syn/config.mk`` reads the file list
``rtl/gdf.f``, takes the design (``SYN_UNIT``, default ``gdf_top``) and the
chain count (``NUM_CHAINS``) as variables and defines ``GDF_SYNTH_MACROS``.
``syn/constraint.sdc`` sets the clock and the port delays, and ``syn/syn.mk``
holds the make targets. The scripts are ``syn/timing.tcl`` (timing report),
``syn/etm.tcl`` (timing model of one module), ``syn/strip_modules.py``
(netlist without the modelled modules), ``syn/stat_summary.py`` (cell
statistics by unit with every instance counted, then by module),
``syn/pnr_report.tcl`` and ``syn/pnr_table.py`` (layout figures and table).

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make synth``
     - the full design (``NUM_CHAINS=4``, or ``SYN_CHAINS``) and its timing report, flat for one chain and hierarchical otherwise
   * - ``make synth-timing``
     - the flat timing report alone, on the netlist of the last ``make synth``
   * - ``make synth-timing-hier``
     - the hierarchical timing report alone (channelizer trees as timing models)
   * - ``make synth-unit-<unit>``
     - one unit alone, ``NUM_CHAINS=1`` unless ``UNIT_CHAINS`` is given
   * - ``make synth-area``
     - the cell summary of the last ``make synth``
   * - ``make gate``
     - the netlist check in Icarus (see below), after ``make synth SYN_CHAINS=1``
   * - ``make gate-short``
     - the same check with a short run after ``ENABLE`` (``GATE_SHORT_CYCLES``)
   * - ``make gate-rtl``
     - the same bench on the RTL
   * - ``make synth-frontend-check``
     - the channelizer as read by the synthesis frontend against the bit-exact tests
   * - ``make pnr``
     - the full flow on each unit of ``PNR_UNITS`` in turn, ``NUM_CHAINS=1``, then ``make pnr-report`` (see "Layout")
   * - ``make pnr-unit-<unit>``
     - the full flow on one unit, ``NUM_CHAINS=1``
   * - ``make pnr-report``
     - the table of the layout runs

None of these run in CI. Results land under ``build/syn``. The flat timing
report of a run is ``build/syn/reports/asap7/gdf/<design>_c<chains>/gdf_timing.rpt``,
the hierarchical one ``gdf_timing_hier.rpt``, and the cell statistics are in
``synth_stat.txt`` next to them.

Synthesis strategy
------------------

Three settings in ``syn/config.mk`` keep the four-chain mapping short:

- ``SYNTH_HIERARCHICAL = 1`` with ``syn/keep_hierarchy.tcl``, which marks
  every design module to keep its hierarchy, so abc maps one module at a
  time. The flow's own size rule would keep no module with parameters.
- The yosys Verilog frontend (``SYNTH_HDL_FRONTEND`` empty). It derives one
  module per parameter set, where the slang frontend derives one per
  instance, so a stage that repeats in every chain is mapped once.
- ``ABC_AREA = 1``. The speed script repeats its restructuring five times
  and spends over a minute on each small half-band stage.

``make lint`` and ``make elab`` keep reading the design with slang. To cover
the frontend difference, ``make synth-frontend-check`` reads the channelizer
with the yosys frontend, writes it back as Verilog and runs the five
bit-exact tests of ``make unit-chz`` on it (all five passed on RTL commit
9b595b3). The other units are covered by the netlist check only.

Timing report
-------------

``syn/timing.tcl`` runs in the standalone OpenSTA on the yosys netlist and
reads the slow-corner libraries only. Startpoints are placed in path groups
by the unit that holds them (the ADC of every chain as ``u_adc``), the APB
inputs or the other input ports, and endpoints are sorted the same way with the outputs split into RFIC, MAC, APB
and other ports. The groups change no slack. One query per endpoint set
returns the worst path of every start group, which gives the worst path
between every pair of units, and the worst path into a unit is the worst over
its pairs. The worst path through the swap strobe ``fsm_swap`` (the
``clear`` of every unit) is the slack of its driver. A pair without a path is
written as ``no path``, and a missing unit as ``not in this design``.

The four-chain design does not fit in memory flat (the standalone OpenSTA
passed 16.8 GB during the update). ``make synth-timing-hier``, which ``make
synth`` runs for more than one chain, therefore times it in two levels:

- The measurement tree (``gdf_chz_meas``) and the data tree
  (``gdf_chz_tree``) are each timed alone, which gives their
  register-to-register paths, and written as timing models.
- The top-level report runs on a copy of the netlist with the models in
  place of the two modules.
- The models' setup values do not depend on the input slew, so a first
  top-level run records the worst slew at every model input, the models are
  extracted again with those slews, and a second run gives the figures.

Against flat runs the models after the second extraction gave the same
figures to within 1.6 ps on the one-chain netlist (``make synth
SYN_CHAINS=1``, RTL commit 480ebe1) and within 2.1 ps on the OFDM unit. A
model at zero input slew read up to 76 ps optimistic, so only figures after
the second extraction are used.

Port budgets and reset
----------------------

Every port other than the clock gets a maximum delay of 625 ps (a fifth of
the period) and a minimum delay of 20 ps on inputs, and a maximum delay of
625 ps and a minimum delay of -20 ps on outputs. The ADC, RFIC, demodulator,
MAC and APB sides are assumed to register the signals on their own side. In
a unit run the unit's ports take the same budgets, so the figures show the
unit's own logic, and a setup path that crosses a unit boundary in the top is
only seen in ``make synth``.

The delays are taken from the clock at one register of the design
(``-reference_pin`` on the clock pin of the first register that OpenSTA
lists), not from the ideal clock edge. In the chip the flop that launches
into a unit sits on the same clock tree as the unit's own flops, so its data
leaves after a comparable insertion delay, and the reference pin carries
that delay at each corner once the clock is propagated. With an ideal clock,
as in every synthesis report, it adds nothing. The minimum delays are the
hold budget of a boundary: an output must hold its data until 20 ps after
the clock of its reference flop, and an input assumes exactly that, so the
budgets of the sending and the receiving unit add up. They assume that the
tree of the chip brings the clock to the reference flops of two neighbouring
units at the same time, and any skew between them is left to the chip's
clock tree. OpenSTA keeps one reference pin for both delays of a port, so the
625 ps maximum delays start at that clock too, which costs an input path the
insertion delay and gives an output path as much.

There is one timing exception. ``rst_n`` is a false path from the port,
because it is asynchronous and enters through the reset synchronizer
(``gdf_reset_sync``), whose output is timed from its own flop. A unit
synthesized or laid out alone receives that synchronized reset on its
``rst_n``, so there the port keeps its budgets and no exception applies.

Before placement the reset nets are unbuffered and drive every flop from one
pin, so the report leaves recovery and removal checks to the placed design
and times data pins only. Nets between kept modules are not buffered by abc
either, so a high fan-out net of the top (the swap strobe, the configuration
fields) is timed with its full load on one driver and reads pessimistic
until placement buffers it.

The synchronized reset drives reset pins only. ``gdf_csr`` gates its APB
logic with ``rst_done``, the copy of the release described in the register
notes (APB4 timing), so no data pin sits on the reset net. In yosys on the
four-chain design after ``read_slang``, ``proc``, ``flatten`` and ``opt
-full``, ``sync_q[2]`` is on the asynchronous reset of 2,439 flop cells and
on no other pin, and ``rst_n`` is on the two synchronizer cells only. No
other unit uses the synchronized reset as data.

Full design
-----------

.. list-table::
   :header-rows: 1

   * - Run
     - RTL commit
     - Cells
     - RAM macros
     - Worst setup slack (ps)
     - Run time
   * - ``make synth`` (four chains), report by ``make synth-timing-hier``
     - 9955895 (split channelizer, each data-tree stage mapped as one module)
     - 2,363,785
     - 69
     - +844.0
     - 20 minutes with the report (three cores)
   * - ``make synth SYN_CHAINS=1``, report by ``make synth-timing``
     - 480ebe1
     - 1,394,287
     - 28
     - +1261
     - synthesis 54 minutes (two cores), report 9 minutes

The times are wall-clock times on a machine that ran other builds. The
four-chain run meets with +844.0 ps (35 levels, the sample sequence of the
power unit into the squarer of an engine), +1864.1 ps inside the measurement
bank and +1989.4 ps inside the data tree (their timing models). Its
channelizer is 1,933,605 cells. A leaf of the data tree mapped alone comes
out larger than its stage mapped whole (section "Channelizer units"), so this
run maps each stage as one module while the layout units are synthesized one
by one. The later neighbour-seen path of ``gdf_evt`` and ``gdf_fsm`` was not
synthesized.

Slack by unit and across units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each row is the worst setup path ending in the unit, or the worst path
between the two named ends, in the flat report of the one-chain run (RTL
commit 480ebe1). Levels count the cells on the path.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack (ps)
     - Levels
     - Start of the worst path
   * - into ``u_adc``, ``u_cca``, ``u_csr``, ``u_dss``, ``u_evt``, ``u_fsm``, ``u_ofd``, ``u_pwr``
     - +1894, +1922, +1809, +1508, +1843, +1740, +1665, +1490
     - 11, 13, 15, 17, 13, 16, 17, 17
     - ``u_csr/csr_enable``
   * - into ``u_chz``
     - +1637
     - 38
     - a measurement stage D' (+1842 from ``u_csr/csr_enable``)
   * - into ``u_gcl``
     - +1261
     - 28
     - ``u_csr/csr_enable``, through ``fsm_swap``
   * - to the APB outputs
     - +1448
     - 14
     - ``paddr``
   * - to the stream and other outputs
     - +2111
     - 13
     - stream FIFO read pointer to ``p20_tlast``
   * - ``u_fsm`` to ``u_gcl``
     - +1613
     - 31
     - ``u_fsm/fsm_state_q``
   * - ``u_gcl`` to the RFIC port
     - +2303
     - 4
     - ``u_gcl/.../gcl_lna_q``
   * - ``u_pwr`` to ``u_evt``
     - +2595
     - 15
     - ``u_pwr/pwr_p20_dbm_q``
   * - ``u_evt`` to ``u_fsm``
     - +2463
     - 15
     - ``u_evt/evt_sat_s2``
   * - ``u_ofd`` and ``u_dss`` to ``u_fsm``
     - +2519, +2470
     -
     - ``ofd_detect``, ``dss_detect``
   * - ``u_fsm`` to ``u_chz``, ``u_pwr``, ``u_cca``
     - +2193, +1842, +2273
     -
     - ``u_fsm/fsm_state_q``
   * - ``u_fsm`` to the MAC port
     - +2407
     - 3
     - ``u_fsm/fsm_reason_q``
   * - ``u_gcl`` to ``u_chz`` (theta) and to ``u_pwr``
     - +2440, +2232
     -
     - ``gcl_theta_q``, ``gcl_settle_q``
   * - APB inputs to ``u_csr``
     - +1832
     - 15
     - ``paddr``
   * - swap and clear fan-out (through ``fsm_swap``)
     - +1261
     - 28
     - ``u_csr/csr_enable`` to ``gcl_rho_q``

The worst path into nearly every unit starts at ``csr_enable``, which drives
every unit of every chain and is timed unbuffered with its full load before
placement. Most of the margin between one and four chains goes there.

Area
----

The four-chain design at RTL commit eb16b3a (``make synth-area``):

.. list-table::
   :header-rows: 1

   * - Unit (four chains)
     - Cells
     - Flops
     - Macros
   * - ``gdf_chz``
     - 1,783,007
     - 195,697
     - 24
   * - ``gdf_pwr``
     - 157,019
     - 16,330
     - 41
   * - ``gdf_ofd``
     - 148,547
     - 7,002
     - 4
   * - ``gdf_dss``
     - 73,514
     - 8,271
     - 0
   * - ``gdf_adc`` (four, with the acquisition)
     - 27,708
     - 2,208
     - 0
   * - ``gdf_csr``
     - 21,127
     - 2,870
     - 0
   * - ``gdf_gcl``, ``gdf_fsm``, ``gdf_evt``, ``gdf_cca``, ``gdf_reset_sync``
     - 9,830, 2,995, 2,950, 2,173, 10
     - 607, 293, 205, 168, 4
     - 0
   * - whole design
     - 2,228,889
     - 233,655
     - 69

In its own run the measurement bank is 96,880 cells a chain (``make
synth-unit-chz_meas``) and the data tree 317,393 (``make
synth-unit-chz_tree``, RTL commit 6902a2d), by stage:

.. list-table::
   :header-rows: 1

   * - Stage (one chain)
     - Cells
     - Flops
   * - A (constant multipliers)
     - 140,571
     - 17,627
   * - B
     - 75,024
     - 7,487
   * - C
     - 41,390
     - 3,543
   * - D (two)
     - 59,088
     - 6,638
   * - data tree
     - 317,393
     - 35,300

The worst setup slack of that run, +1,964.5 ps, is in stage B, and stage A
has +2,211.2 ps from a pre-added pair to its product. Stages B, C and D keep
their time-shared generic multipliers, because with four or more cycles per
output they would need 4 to 15 times as many constant multipliers.

RAM macros
----------

With ``GDF_SYNTH_MACROS`` defined, the RAM wrappers map onto the ASAP7 fake
macros and leave no inferred array. Without it they keep their behavioural
model, which every simulation and lint build uses.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macro
     - Used for
   * - ``gdf_ram_1r1w``
     - ``fakeregfile_128x64``
     - depth above 64
   * - ``gdf_ram_1r1w``
     - ``fakeregfile_64x64``
     - depth 33 to 64
   * - ``gdf_ram_1r1w``
     - ``fakeregfile_32x46``
     - depth up to 32

Depth and width are tiled as needed. The upper address bits pick the tile
row, unused data bits are tied low and the write mask is all ones. The
macros' read data are undefined after a cycle without a read, so each
wrapper keeps a copy of its last output and holds ``rd_data`` as the
behavioural model does. A read of a word written on the same edge returns
the old word, as in the behavioural model.

Simulation models of the macros are in ``syn/models``, because the platform's
own models do not compile. They return the old word on a read during a write
and drive X after an edge without a read. ``GDF_MACROS`` and ``syn/models``
still hold ``fakeram7_256x32``, which nothing instantiates.

The tests of ``dv/unit/ram_map`` (``ram_map_*``, in CI) build each shape
twice in Icarus, with the macros and with the behavioural model, drive both
with the same 20,000 cycles of random traffic (a fill, random accesses with a
quarter of the reads on the address being written, sparse reads so that
``rd_data`` must hold), check each against a reference memory and compare
the two read-data traces cycle by cycle. The 13 shapes are every depth and width pair that the
four-chain and the one-chain builds instantiate (1198x41, 1198x11, 128x12,
128x32, 128x84, 186x128, 186x32, 487x128, 487x32, 512x22, 512x32, 63x128)
and one shape on the 32-word tile (20x60). The bench caught the deliberate
faults applied to copies of the wrappers and of a macro model (the hold copy
dropped, a macro returning the new word on a collision).

Netlist check
-------------

``make gate`` simulates the synthesized netlist of the one-chain build
(``make synth SYN_CHAINS=1``) in Icarus with the platform's RVT cell models,
its ``empty.v`` and the macro models of ``syn/models``. The four-chain
netlist is too large for Icarus. Every flop starts at X. The bench
(``dv/gate/tb_gate.v``) checks, with expected values from the interface
specification:

- while reset is asserted, every output that the specification gives a
  reset value;
- from the first cycle after reset on, that every control output is known in
  every cycle (``tvalid`` and ``tlast`` of all five streams, the RFIC
  strobe, ``rx_start``, ``rx_end`` and its reason, the CCA outputs,
  ``ofdm_en``, ``dsss_en``, ``pready`` and ``pslverr``);
- APB accesses from the first cycle after reset: ``ID``, ``VERSION`` and
  reset values, ``PSLVERR`` and a zero read on an unmapped address, a write to
  a read-only register, ``TIMESTAMP`` counting cycles, byte strobes on a
  program copy, and a ``COMMIT`` that swaps the program copy into the active
  copy;
- on every stream, with ``tready`` high, that each beat is offered exactly
  L = 1216 cycles after its ``TS``, that ``TS`` steps by the beat spacing and
  never precedes ``ENABLE``, that no tag or ``tlast`` appears without a
  reception, and that every beat whose filters hold only post-reset samples
  (``TS`` from 2600 on) carries zero lanes for the zero ADC input.

The data check is weak (zero in, zero out) and catches unknown or stuck
lanes, not a wrong coefficient. ``make gate-short`` runs the same bench with
``+run_cycles=300``. It skips the wait for the swap after ``COMMIT`` and the
beat counts, keeps every other check, and ends with ``PASS gate-short``.
``+progress`` prints the cycle every 100 cycles.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make gate``, one-chain netlist of RTL commit 8dc4ec3 (672,702 cells, 28 RAM macros, worst setup slack +1223.7 ps)
     - ``PASS gate``: reset values held, every control output known in every cycle of the 4,100 after reset, APB checks pass, the swap follows ``COMMIT``, and every stream gives its beats one spacing apart at ``TS`` + L (p20 174, s20 174, p40 348, p80 696, w160 1392), with zero lanes on the 17, 17, 35, 69 and 137 beats past the filter fill
   * - ``make gate-short``, one-chain netlist of RTL commit 480ebe1 (1,394,287 cells, before the area work)
     - passes over 390 cycles after reset (no stream beat in so short a run)
   * - ``make gate-rtl`` (RTL commit 480ebe1)
     - passes, in about 15 seconds

On the 672,702-cell netlist, ``make synth SYN_CHAINS=1`` took 24 minutes
(2.8 GB), and ``make gate`` one hour of wall time for the compile and the
4,100-cycle run together, at 7.7 GB, on a loaded machine.

Unit results
------------

Each unit was synthesized alone with ``NUM_CHAINS=1`` by ``make
synth-unit-<unit>`` (for example ``make synth-unit-pwr``). Cells counts the
mapped standard cells and macros (11 RAM macros in ``gdf_pwr``). Slack is the
worst setup slack at 3125 ps over every path, ports included, and the last two
columns give the worst path that starts and ends on a flop.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL commit
     - Cells
     - Worst slack (ps)
     - Register to register (ps)
     - Worst register-to-register path
   * - ``gdf_csr``
     - 1da3991
     - 19,387
     - +1412
     - +2519
     - counter bank increment
   * - ``gdf_evt``
     - c73e52e
     - 2,847
     - +2049
     - +2526
     - hold counter
   * - ``gdf_cca``
     - 86b0fe7
     - 2,173
     - +2075
     - +2742
     - threshold difference
   * - ``gdf_fsm``
     - c73e52e
     - 2,888
     - +1635
     - +2164
     - lock level to the state timer
   * - ``gdf_gcl``
     - 1da3991
     - 3,290
     - +1294
     - +1770
     - LNA state to the fine index
   * - ``gdf_adc``
     - 1da3991
     - 5,283
     - +1768
     - +2282
     - DC accumulator to the conditioned sample
   * - ``gdf_ofd``
     - bac3677
     - 45,365 (``gdf_ofd_chain`` 27,886)
     - +1270.5
     - +1270.5
     - stage select through the pre-add to ``ofd_k2``
   * - ``gdf_dss``
     - 4f595b8
     - 24,873 (own cells 9,187)
     - +1465.3
     - +1826.9
     - stage select to the chain's complex product ``dss_prod``
   * - ``gdf_pwr``
     - 3a37249
     - 50,252
     - +1373.6
     - +1575.8
     - leg schedule index to the square ``eng_sq_q_s1``

Every unit meets 3125 ps at the slow corner. Apart from ``gdf_ofd``, whose
worst path is the 17-bit pre-add in front of its multiplier, the worst path
of each unit starts at an input port, so 625 ps of it is the port budget:
``paddr`` to ``prdata`` in ``gdf_csr``, ``cfg_lna_gain`` to the fine index in
``gdf_gcl`` (32 levels), ``cfg_dss_thresh`` through the nibble select and the
multiplier into ``dss_rhs`` in ``gdf_dss``, and ``cfg_long_win`` into the
long-window offset of the engine in ``gdf_pwr``.

With four chains (``make synth-unit-pwr UNIT_CHAINS=4``, RTL commit 3a37249)
the power unit is 154,233 cells. Its worst slack is +1019.9 ps, from the leg
schedule index of ``gdf_pwr``, which drives the operand select of all four
engines, to the square ``eng_sq_i_s1``.

Time-shared arithmetic in the detectors and the power unit
----------------------------------------------------------

A referred sample reaches ``gdf_ofd`` and ``gdf_dss`` once every 16 cycles,
and the measurement legs reach ``gdf_pwr`` at the same rate, so arithmetic on
operands that change once per sample is spread over the 16 cycles of a sample
(detector notes, Timing; power notes, section "Resources"). The ADC power
path of ``gdf_pwr`` takes a sample in every cycle and is not shared. Every
output keeps its latency and its values cycle for cycle, and no path
exception was added. All three units are below the 60,000 cells that route
as one layout run, so none was split.

Channelizer units
-----------------Channelizer units
-----------------

One chain of the channelizer is far above what routes on our machines, so it
is laid out by the modules that hold its logic (channelizer tree notes,
Module structure). Each row below was mapped alone by ``make
synth-unit-<unit>`` (for example ``make synth-unit-chz_a_sum0``) with
``NUM_CHAINS=1``, RTL commit 7683db2. A ``gdf_chz_a_*`` or ``gdf_chz_b_*``
unit, ``gdf_chz_c``, ``gdf_chz_d`` and ``gdf_chz_meas_out`` are wrappers in
``syn/units`` that hold one instance with the parameters of the one-chain
build. Every other row is a design module whose defaults are those of the
build. Slack is the worst setup slack at 3125 ps at the slow corner, ports
included, and the last column the worst path from flop to flop.

.. list-table::
   :header-rows: 1

   * - Unit
     - Content
     - Instances a chain
     - Cells
     - Worst slack (ps)
     - Register to register (ps)
   * - ``gdf_chz_a_line``
     - stage A delay lines and pre-add, one rail
     - 2
     - 31,485
     - +2249.5
     - +2771.7
   * - ``gdf_chz_a_sum0``
     - stage A products and subtree of pairs 0 to 63, one rail
     - 2
     - 37,399
     - +1737.1
     - +2429.0
   * - ``gdf_chz_a_sum1``
     - stage A products and subtree of pairs 64 to 111 and the centre tap, one rail
     - 2
     - 23,600
     - +1847.5
     - +2497.6
   * - ``gdf_chz_a_out``
     - stage A strobes, root and output words
     - 1
     - 1,683
     - +2220.3
     - +2627.5
   * - ``gdf_chz_b_seq``
     - stage B slot sequence
     - 1
     - 48
     - +2333.8
     - +2923.1
   * - ``gdf_chz_b_rail``
     - stage B, one rail
     - 2
     - 54,676
     - +1751.7
     - +2024.5
   * - ``gdf_chz_c``
     - stage C
     - 1
     - 44,751
     - +2101.5
     - +2101.5
   * - ``gdf_chz_d``
     - stage D
     - 2
     - 31,741
     - +2121.8
     - +2121.8
   * - ``gdf_chz_tree_rot``
     - data tree phase and rotations
     - 1
     - 1,319
     - +1527.7
     - +2865.1
   * - ``gdf_chz_meas_seq``
     - bank phase, schedule and clear
     - 1
     - 40
     - +1845.1
     - +2861.2
   * - ``gdf_chz_meas_rot``
     - bank rotation
     - 1
     - 8,522
     - +1875.8
     - +2206.9
   * - ``gdf_chz_meas_seg``
     - one segment of the bank's sample line
     - 12
     - 1,294
     - +2363.9
     - +2979.1
   * - ``gdf_chz_meas_branch``
     - branch sums
     - 1
     - 39,338
     - +1490.2
     - +2332.6
   * - ``gdf_chz_meas_out``
     - DFT with its twiddle multiplier, leg mapping and primary leg
     - 1
     - 33,575
     - +1545.6
     - +2170.0
   * - ``gdf_chz_streams``
     - output stage of the one-chain build
     - 1
     - 58,799
     - +1785.4
     - +2130.3

Every unit is below 60,000 cells and meets 3125 ps. With its instances the
data tree adds up to 405,603 cells, the measurement bank to 97,003 and the
output stage to 58,799, 561,405 in all for one chain. The worst path of
every unit starts at an input port, so 625 ps of it is the port budget. The
register-to-register paths of the largest units run from a coefficient or
twiddle register into its product.

The bank is as large in its parts as in one piece (96,880 cells, see "Area"),
but the data tree is not: the same flow maps stage A as one module to 140,490
cells and stage B to 75,070 (wrappers of each stage at RTL commit 5c40962),
against 186,651 and 110,389 in their parts. The logic is the same, and the
difference comes from the area recovery of the flow's delay-driven abc
mapping (``map -B 0.9``), which depends on what else is in the module. At
four chains the growth would be about 350,000 cells, above the 2.5 million
cell target, so ``make synth`` maps each stage whole (known issues).

Layout
------Layout
------

The one-chain top (1,394,287 cells) is far above what routes on our
machines, where about 60,000 cells take 18 GB, so ``make pnr`` lays out the
one-chain build unit by unit. Each unit of ``PNR_UNITS`` goes through the
stock flow from synthesis to the final report with ``NUM_CHAINS=1`` and the
same ``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis, one unit
after the other. The channelizer goes as the units of "Channelizer units".
The README says which units are in the list and why the others are not yet.

Every step after synthesis loads both corners (``CORNERS = WC BC``, SS at
0.63 V and 100 C, FF at 0.77 V and 25 C). The flow's ``repair_timing`` after
clock tree synthesis and again after global routing therefore repairs setup
and hold at both corners together, with the platform's hold buffers and no
extra margin. Nothing is repaired after detailed routing. The figures below
are those of the routed design with parasitics extracted by OpenRCX.

A unit's ports take the budgets of the top (see "Port budgets and reset"),
and ``make pnr-report`` checks in the final SDC of each run that every bit of
every port other than the clock has both a minimum and a maximum delay. In a
unit, ``rst_n`` keeps its budgets, and the recovery and removal checks of
every flop are timed from it. Only the top and the synchronizer alone keep
the false path.

``syn/pnr_report.tcl`` writes ``gdf_pnr.rpt`` beside the flow's final report
with the worst setup and hold slack at each corner, the violating endpoints
and the signal nets of two or more pins without routing. ``syn/pnr_table.py``
adds the flow's final metrics (cells with tap cells, utilization, and worst
slacks that must agree with ours to 0.1 ps), the violations of the last
detailed-routing pass and the step times. A run without all of these is
written as not finished, with the step it reached. Run time is the sum of the
step times on a machine that ran other long jobs (a load of about 20 on 8
cores), with the flow threads given in the table.

Results
~~~~~~~

Each row is one ``make pnr-unit-<unit>`` run with the port delays of "Port
budgets and reset", with the figures of ``make pnr-report``. The RTL is that of this revision, except in the row of
``gdf_evt``, which is of RTL commit 8dc4ec3, before its new register
fields. Peak
memory is the largest resident size of one flow step.

.. list-table::
   :header-rows: 1

   * - Unit
     - State
     - Cells
     - Setup WC (ps)
     - Setup BC (ps)
     - Hold WC (ps)
     - Hold BC (ps)
     - DRC
     - Routed nets
     - Run time
     - Peak memory
   * - ``gdf_reset_sync``
     - meets
     - 34
     - +2348.3
     - +2431.0
     - +70.3
     - +31.6
     - 0
     - 22 of 22
     - 3 min (1 core)
     - 0.9 GB
   * - ``gdf_chz_meas_seq``
     - meets
     - 88
     - +1777.6
     - +1830.7
     - +14.8
     - +15.5
     - 0
     - 67 of 67
     - 3 min (1 core)
     - 0.9 GB
   * - ``gdf_chz_b_seq``
     - meets
     - 110
     - +2284.0
     - +2401.8
     - +15.7
     - +19.4
     - 0
     - 81 of 81
     - 3 min (1 core)
     - 0.9 GB
   * - ``gdf_chz_meas_seg``
     - meets
     - 1,523
     - +1837.6
     - +2232.9
     - +27.5
     - +24.9
     - 0
     - 1,363 of 1,363
     - 12 min (1 core)
     - 1.1 GB
   * - ``gdf_chz_tree_rot``
     - meets
     - 1,633
     - +1265.5
     - +1610.3
     - +12.3
     - +14.5
     - 0
     - 1,601 of 1,601
     - 8 min (1 core)
     - 0.9 GB
   * - ``gdf_chz_a_out``
     - meets
     - 1,939
     - +2157.3
     - +2344.0
     - +8.0
     - +11.4
     - 0
     - 1,899 of 1,899
     - 10 min (1 core)
     - 1.1 GB
   * - ``gdf_cca``
     - meets
     - 2,741
     - +1829.4
     - +2203.7
     - +9.9
     - +14.2
     - 0
     - 2,681 of 2,681
     - 24 min (1 core)
     - 3.2 GB
   * - ``gdf_evt``
     - meets
     - 3,611
     - +1949.6
     - +2264.5
     - +9.0
     - +14.5
     - 0
     - 3,565 of 3,565
     - 25 min (1 core)
     - 1.4 GB
   * - ``gdf_fsm``
     - meets
     - 4,180
     - +1266.0
     - +1784.2
     - +7.4
     - +12.6
     - 0
     - 4,225 of 4,225
     - 19 min (1 core)
     - 1.5 GB
   * - ``gdf_gcl``
     - meets
     - 4,207
     - +943.7
     - +1819.0
     - +24.8
     - +24.8
     - 0
     - 4,165 of 4,165
     - 16 min (1 core)
     - 1.4 GB
   * - ``gdf_adc``
     - meets
     - 7,572
     - +1247.1
     - +1937.1
     - +9.4
     - +17.1
     - 0
     - 7,176 of 7,176
     - 49 min (1 core)
     - 2.5 GB
   * - ``gdf_chz_meas_rot``
     - meets
     - 8,902
     - +1804.7
     - +2174.4
     - +37.2
     - +23.3
     - 0
     - 8,472 of 8,472
     - 42 min (1 core)
     - 2.5 GB
   * - ``gdf_chz_a_sum1``
     - meets
     - 25,142
     - +1678.7
     - +2134.5
     - +3.4
     - +10.9
     - 0
     - 24,627 of 24,627
     - 98 min (2 cores)
     - 6.7 GB

Every finished run has every net routed, no violation left after detailed
routing, no negative slack at either corner, and both a minimum and a
maximum delay on every port bit. The least setup slack is +943.7 ps
(``gdf_gcl``, slow corner), the least hold slack +3.4 ps
(``gdf_chz_a_sum1``, slow corner).

Clock tree synthesis is where the reference pin matters. In the earlier run
of ``gdf_chz_a_sum1`` (RTL commit 23e1f9c), whose minimum input delay of
20 ps was taken from the ideal edge, the first adder level of the sum tree
missed hold at 931 endpoints by up to 201 ps after clock tree synthesis, and
the flow stopped at its limit on inserted buffers (RSZ-0060) after 5,027 hold
buffers. With the delays taken from the reference flop the same step found
19 endpoints and closed them with 19 buffers.

When these notes were written, the run of the OFDM detector (``gdf_ofd``,
45,365 cells at synthesis) was in detailed routing and had not finished.
Queued behind it, in this order, are the channelizer units
``gdf_chz_a_line``, ``gdf_chz_d``, ``gdf_chz_meas_out``, ``gdf_chz_a_sum0``,
``gdf_chz_meas_branch``, ``gdf_chz_c``, ``gdf_chz_b_rail`` and
``gdf_chz_streams``, then ``gdf_csr``, ``gdf_dss``, the power unit and
``gdf_evt`` on this revision. None of them has a run with these port delays
yet.

The last runs on the earlier constraint file, whose port delays were taken
from the ideal edge, are given below for the two units that were not laid
out again. Their figures do not hold for this revision.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL commit
     - State
     - Cells
     - Setup WC (ps)
     - Setup BC (ps)
     - Hold WC (ps)
     - Hold BC (ps)
     - DRC
     - Routed nets
     - Run time
   * - ``gdf_csr``
     - 5c40962
     - met
     - 28,464
     - +809.3
     - +1319.1
     - +82.8
     - +37.2
     - 0
     - 27,523 of 27,523
     - 122 min (2 cores)
   * - ``gdf_dss``
     - 23e1f9c
     - met
     - 29,209
     - +1099.6
     - +1895.5
     - +74.1
     - +27.4
     - 0
     - 27,964 of 27,964
     - 86 min (2 cores)



The fast library of the simple cells is a later release than the slow one.
For XOR, XNOR and half-adder cells it has a third, non-unate timing arc from
each input that the slow library lacks. OpenSTA reports this (STA-1111) and
drops that arc at the fast corner, keeping the two unate arcs. In a test of
one XOR2xp5 between flops, the fast-corner hold path read 1.2 ps longer with
both corners loaded than with the fast library alone, so a hold slack of a
few picoseconds on a path through such cells can read slightly optimistic.
