Synthesis and timing
====================

The block is synthesized for ASAP7 with the stock OpenROAD flow scripts
(yosys, then OpenSTA) at the product clock of 320 MHz. ASAP7 libraries work
in picoseconds, so the clock is 3125 ps. Every figure below was taken at the
slow corner (SS, 0.63 V, 100 C, RVT cells) on the synthesized netlist, before
placement, with ideal clocks and no wire parasitics.

Setup
-----

One configuration serves every run:

- ``syn/config.mk`` reads the file list ``rtl/gdf.f`` and takes the design
  (``SYN_UNIT``, default ``gdf_top``) and the chain count (``NUM_CHAINS``)
  as variables. It defines ``GDF_SYNTH_MACROS``.
- ``syn/constraint.sdc`` sets the clock and separate minimum and maximum
  delays on every port.
- ``syn/syn.mk`` holds the make targets.
- ``syn/timing.tcl`` writes the timing report (see "Timing report" below),
  ``syn/etm.tcl`` times one module alone and writes its timing model, and
  ``syn/strip_modules.py`` copies a netlist without the modelled modules.
- ``syn/stat_summary.py`` condenses the cell statistics, by unit of the top
  with every instance counted, then by module.
- ``syn/pnr_report.tcl`` adds the figures of each corner to the final report
  of a layout run, and ``syn/pnr_table.py`` gathers the layout runs into one
  table.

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

Three settings in ``syn/config.mk`` let the four-chain design map in 25
minutes (yosys step of ``make synth``, four cores, RTL commit a52cb3f):

- ``SYNTH_HIERARCHICAL = 1`` with ``syn/keep_hierarchy.tcl``, which marks
  every design module to keep its hierarchy, so abc maps one module at a
  time instead of one flat netlist of several hundred multipliers. The
  flow's own size rule kept no module with parameters.
- The yosys Verilog frontend (``SYNTH_HDL_FRONTEND`` empty). It derives one
  module per parameter set, where the slang frontend derives one per
  instance. A half-band stage that repeats in every chain, or the eight
  identical 20 MHz stages of a measurement tree, is then mapped once.
- ``ABC_AREA = 1``. The area script maps once against the clock target. The
  speed script repeats its restructuring five times and spent over a minute
  on each small half-band stage.

``make lint`` and ``make elab`` keep reading the design with slang. Because
synthesis reads it with another frontend, ``make synth-frontend-check`` reads
the channelizer with the yosys frontend, writes it back as Verilog and runs
the five bit-exact tests of ``make unit-chz`` on it. All five passed on RTL
commit 9b595b3, before the new measurement tree. The other units are only
covered through the netlist check.

The half-band stages used to read their delay lines with an index computed
from the slot counter (``hb_side_i[tap_new]``), a 2K-way select of the whole
line per multiplier (224 taps in stage A). Each slot of a multiplier reads two
fixed taps, so the select is now a PERIOD-way choice among named taps, and
the coefficient likewise. The outputs are bit-identical (``make unit-chz``,
``unit-chz_tree``, ``unit-chz_streams``).

Timing report
-------------

``syn/timing.tcl`` runs in the standalone OpenSTA on the yosys netlist and
reads the slow-corner libraries only. One timing update gives every figure:

- Every startpoint is placed in one path group, by the unit that holds it
  (``u_csr``, ``u_fsm``, ``u_chz`` and so on, the ADC of every chain as
  ``u_adc``), by the APB inputs or by the other input ports. The groups sort
  the paths and change no slack.
- The endpoints are sorted the same way, with the output ports split into
  the RFIC, MAC and APB ports and the others.
- For each endpoint set one query returns the worst path of every start
  group, which gives the worst path between every pair of units. The
  worst path into a unit is the worst over its pairs.
- The worst path through the swap strobe ``fsm_swap`` (the ``clear`` of every
  unit) is the slack of the cell that drives it, and the endpoint is found
  among the endpoints of equal slack.

A pair without a path is written as ``no path``, and a unit that is not in
the design as ``not in this design``. The log gives the wall-clock time of
every step.

The earlier script asked for each unit pair with ``-from`` the unit's
registers, and for the swap strobe with ``-through``, each twice (once for the
line and once for the full report), and once for the register-to-register
summary. Every such filtered query repeats the arrival search over the fan-out
of its start set, and the next plain query repeats the full search again. On
the OFDM unit alone (86,135 cells) one filtered query took 6 s and the search
after it 11.5 s, against 20 s for the first update. With about 45 such
queries the four-chain design would need many times the time of one update,
which is why the step never finished. Its cell count also listed every
instance (``get_cells -hierarchical *``).

The four-chain design (5,194,205 cells) does not fit in memory flat. In
OpenROAD the loaded database alone took 15 GB before the first update. The
standalone OpenSTA reached 16.8 GB during the update and was stopped before
it ran the machine out of memory. ``make synth-timing-hier``, which ``make
synth`` runs for more than one chain, therefore times the design in two
levels:

- The measurement tree (``gdf_chz_meas``) and the data tree (``gdf_chz_tree``)
  of the channelizer, 4,453,928 of the 5,194,205 cells, are each timed alone.
  Their paths from register to register are reported from that run, and each
  is written as a timing model (``write_timing_model``).
- A copy of the netlist without the two modules takes the models in their
  place, and the top-level report above runs on it (740,285 cells).
- The models hold setup values that do not depend on the input slew. A first
  top-level run records the worst slew at every model input, the models are
  extracted again with those slews, and the second top-level run gives the
  figures.

We checked the method against flat runs of the same netlist:

.. list-table::
   :header-rows: 1

   * - Path
     - Flat (ps)
     - Models at zero slew (ps)
     - Models after the second extraction (ps)
   * - OFDM unit, stage select into the chain (``make synth-unit-ofd`` netlist)
     - +1735.6
     - +1749.3
     - +1733.5
   * - one chain, ``u_csr`` into ``u_chz`` (``make synth SYN_CHAINS=1``, RTL commit 480ebe1)
     - +1841.8
     - +1917.4
     - +1841.8
   * - one chain, ``u_fsm`` into ``u_chz``
     - +2193.3
     - +2269.0
     - +2191.7
   * - one chain, worst path of the design
     - +1261.2
     - +1261.2
     - +1261.2

The paths that do not enter a tree, and the trees' own register-to-register
paths, equal the flat figures. A model at zero input slew reads up to 76 ps
optimistic, so only figures after the second extraction are used. The
one-chain hierarchical report took 25 minutes on the loaded machine, against
9 minutes flat.

Port budgets and reset
----------------------

Every port other than the clock gets a maximum delay of 625 ps (a fifth of
the period) and a minimum delay of 20 ps, on inputs and outputs alike. The
ADC, RFIC, demodulator, MAC and APB sides are assumed to register the
signals on their own side.

There is one timing exception. ``rst_n`` is a false path from the port,
because it is asynchronous and enters through the reset synchronizer
(``gdf_reset_sync``). The synchronizer output is timed from its own flop.
A unit synthesized or laid out alone receives that synchronized reset on
its ``rst_n``, so there the port keeps its budgets and no exception applies
(see "Layout").

In a unit run the unit's ports take the same budgets. The figures then show
the unit's own logic, and a path that crosses a unit boundary in the top is
only seen in ``make synth``.

Before placement the reset nets are unbuffered and drive every flop from
one pin. The report therefore leaves recovery and removal checks to the
placed design and times data pins only. Nets between kept modules are not
buffered by abc either, so a high fan-out net at the top level (the swap
strobe, the configuration fields) is timed with its full load on one driver
and reads pessimistic until placement buffers it.

The synchronized reset drives reset pins only. ``gdf_csr`` used to gate its
APB logic (``prdata``, ``pready``, ``pslverr`` and every write enable,
the counter clear among them) with it, which put the whole reset net, 17,970
loads on one driver in the one-chain netlist, in front of data logic. It now
gates them with ``rst_done``, a copy of the release. The synchronizer has
three stages. The third drives the reset net, and the copy is a flop that
samples the second stage on the same edge, so both rise together and the D
pin of the copy is not on the reset net. The copy holds itself once set,
which keeps yosys from merging it into the third stage. It must not sample
the first stage, which can go metastable at the release. With a two-stage
synchronizer and the copy behind its second stage, the four-chain report of
``make synth`` failed by -69,921 ps on ``u_reset_sync/sync_q[1]`` to
``u_reset_sync/done_q/D``, because that net carried 40,279 reset loads.

The structure was checked in yosys on the four-chain design after
``read_slang``, ``proc``, ``flatten`` and ``opt -full``. ``sync_q[2]`` is on
the asynchronous reset of 2,439 flop cells (multi-bit cells, so far fewer
than the bits) and on no other pin. ``rst_n`` is on the reset of the two
synchronizer cells only. ``sync_q[1]`` feeds the third stage and the OR that
forms the D input of ``done_q`` with ``done_q`` itself, so ``done_q`` was
not merged. The block-level checker asserts that the copy equals the
synchronized reset in every cycle. No other unit uses the synchronized reset
as data (search of ``rtl/``). The timing figures below were taken with the
copy on the first stage of a two-stage synchronizer, and ``make synth`` was
not run on the three-stage one.

Full design
-----------

.. list-table::
   :header-rows: 1

   * - Run
     - RTL commit
     - Cells
     - RAM macros
     - Worst setup slack (ps)
     - Synthesis time
     - Timing report time
   * - ``make synth`` (four chains), report by ``make synth-timing-hier``
     - a52cb3f
     - 5,194,205
     - 69
     - -86,459 (+340 apart from the reset net)
     - 25 minutes (four cores)
     - about 28 minutes
   * - ``make synth SYN_CHAINS=1``, report by ``make synth-timing``
     - 480ebe1
     - 1,394,287
     - 28
     - +1261
     - 54 minutes (two cores)
     - 9 minutes
   * - ``make synth`` (four chains), yosys step, then ``make synth-timing-hier``
     - d810f34
     - 5,019,773
     - 69
     - +325
     - 40 minutes (two cores)
     - 9 minutes
   * - ``make synth`` (four chains), report by ``make synth-timing-hier``
     - filter bank, time-shared stage A, two-stage reset release
     - 2,535,153
     - 69
     - -69,921 (+827 apart from the reset release copy)
     - 43 minutes with the report (two cores)
     - included
   * - ``make synth`` (four chains), report by ``make synth-timing-hier``
     - this revision, see below
     - 2,228,889
     - 69
     - +982.2
     - 31 minutes with the report (three cores)
     - included

The machine ran other builds during every run, so the times are wall-clock
times under load. The earlier figures (3,428,820 cells at RTL commit 61daad4,
952,065 cells at one chain at RTL commit 1da3991) predate the measurement tree
redesign. The timing report time of the four-chain run adds the two model
extractions of each tree (6 and 3 minutes) and the two top-level runs (5
minutes each). Its steps ran in two parts, because the first top-level run
stopped on a script fault that was then fixed.

The four-chain netlist predates the reset fix above. Its worst path, -86,459
ps, starts at the reset synchronizer, whose output drives every flop of the
design, and ends at ``prdata`` through the APB gating of ``gdf_csr``. The
worst register-to-register path (-86,032 ps) is the same net into the counter
bank. The one-chain netlist carries the fix, and its worst path is +1261 ps.
The four-chain netlist of main commit d810f34 carries it too, and its worst
path is +325 ps (29 levels, ``u_csr/csr_enable`` through ``fsm_swap`` into
``gcl_rho_q`` of a chain). Its report ran as one ``make
synth-timing-hier`` on a quieter machine. On that netlist the other
requested figures are +2319 ps from the gain control to the RFIC port, +729
ps from the state machine to the gain control, +2577 ps from power to
events, +2405 ps from events to the state machine, +1147 ps into the
channelizer and +325 ps for the swap and clear fan-out. The table below is
from the a52cb3f netlist.

Two four-chain runs were made on the filter bank. The first netlist, still
with the time-shared stage A, had the
release copy of ``gdf_reset_sync`` on the second synchronizer stage, which is
also the reset net, so its data pin hung on 40,279 unbuffered loads
(-69,921 ps). The three-stage release now in the design takes the copy from
its own flop, and the second run meets with +982.2 ps (worst path from the
ADC conditioning into the power engine), +1834 ps inside the measurement bank
and +1966 ps inside the data tree (their timing models). The second run's RTL
also held an earlier DC acquisition in ``gdf_adc``, which put ``gdf_adc`` at
27,708 cells against 25,312 without it. The acquisition now in the design
(a 256-sample mean after every settle) was not synthesized.

Slack by unit and across units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each row is the worst setup path ending in the unit, or the worst path
between the two named ends. Levels count the cells on the path. The
one-chain column is flat (RTL commit 480ebe1). The four-chain column is the
hierarchical report (RTL commit a52cb3f), where a path into a tree ends at the
tree's model, and the trees' own paths are the last two rows.

.. list-table::
   :header-rows: 1

   * - Path
     - One chain (ps, levels)
     - Four chains (ps, levels)
     - Start of the worst path
   * - into ``u_adc``
     - +1894, 11
     - +1264, 11
     - ``u_csr/csr_enable``
   * - into ``u_cca``
     - +1922, 13
     - +1354, 13
     - ``u_csr/csr_enable``
   * - into ``u_chz``
     - +1637, 38
     - +1154, 5
     - a measurement stage D' (one chain), ``u_csr/csr_enable`` to the measurement tree's ``clear`` (four chains)
   * - into ``u_csr``
     - +1809, 15
     - -86,032, 18
     - ``u_csr/csr_enable`` (one chain), ``u_reset_sync/sync_q[1]`` (four chains)
   * - into ``u_dss``
     - +1508, 17
     - +866, 18
     - ``u_csr/csr_enable``
   * - into ``u_evt``
     - +1843, 13
     - +1100, 15
     - ``u_csr/csr_enable``
   * - into ``u_fsm``
     - +1740, 16
     - +1100, 16
     - ``u_csr/csr_enable``
   * - into ``u_gcl``
     - +1261, 28
     - +340, 28
     - ``u_csr/csr_enable``, through ``fsm_swap``
   * - into ``u_ofd``
     - +1665, 17
     - +990, 15
     - ``u_csr/csr_enable``
   * - into ``u_pwr``
     - +1490, 17
     - +844, 20
     - ``u_csr/csr_enable``
   * - to the APB outputs
     - +1448, 14
     - -86,459, 13
     - ``paddr`` (one chain), ``u_reset_sync/sync_q[1]`` (four chains)
   * - to the stream and other outputs
     - +2111, 13
     - +2094, 13
     - stream FIFO read pointer to ``p20_tlast``
   * - ``u_fsm`` to ``u_gcl`` (state machine to gain control)
     - +1613, 31
     - +716, 31
     - ``u_fsm/fsm_state_q``
   * - ``u_gcl`` to the RFIC port
     - +2303, 4
     - +2303, 4
     - ``u_gcl/.../gcl_lna_q``
   * - ``u_pwr`` to ``u_evt`` (power to events)
     - +2595, 15
     - +2577, 14
     - ``u_pwr/pwr_p20_dbm_q``
   * - ``u_evt`` to ``u_fsm`` (events to state machine)
     - +2463, 15
     - +2463, 15
     - ``u_evt/evt_sat_s2``
   * - ``u_ofd`` and ``u_dss`` to ``u_fsm``
     - +2519, +2470
     - +2519, +2470
     - ``ofd_detect``, ``dss_detect``
   * - ``u_fsm`` to ``u_chz``, ``u_pwr``, ``u_cca``
     - +2193, +1842, +2273
     - +1530, +1220, +1730
     - ``u_fsm/fsm_state_q``
   * - ``u_fsm`` to the MAC port
     - +2407, 3
     - +2407, 3
     - ``u_fsm/fsm_reason_q``
   * - ``u_gcl`` to ``u_chz`` (theta) and to ``u_pwr``
     - +2440, +2232
     - +2440, +2254
     - ``gcl_theta_q``, ``gcl_settle_q``
   * - ``u_csr`` to ``u_adc``, ``u_chz``, ``u_pwr``, ``u_evt``
     - +1894, +1842, +1490, +1843
     - +1264, +1154, +844, +1100
     - ``u_csr/csr_enable``
   * - ``u_csr`` to ``u_ofd``, ``u_dss``, ``u_gcl``, ``u_fsm``, ``u_cca``
     - +1665, +1508, +1261, +1740, +1922
     - +990, +866, +340, +1100, +1354
     - ``u_csr/csr_enable``
   * - APB inputs to ``u_csr``
     - +1832, 15
     - +1394, 16
     - ``paddr`` (one chain), ``penable`` (four chains)
   * - swap and clear fan-out (through ``fsm_swap``)
     - +1261, 28
     - +340, 28
     - ``u_csr/csr_enable`` to ``gcl_rho_q``
   * - measurement tree, register to register
     - inside ``u_chz`` above
     - +1637
     - stage D' slot counter to its product register
   * - data tree, register to register
     - inside ``u_chz`` above
     - +1966
     - stage B pre-add to its product register

Apart from the reset net of the four-chain netlist, every path meets 3125 ps.
The configuration fan-out starts at ``csr_enable`` in nearly every unit. It
drives every unit of every chain from one flop, and before placement that net
is timed unbuffered with its full load, which is where most of the margin
between one and four chains goes. The worst of these, +340 ps, goes from
``csr_enable`` through the swap strobe of the state machine into the gain
control of a chain.

Area
----

The four-chain design after the filter bank and the constant stage A
(``make synth-area``, second run above):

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

The measurement bank is 96,880 cells a chain in its own run (``make
synth-unit-chz_meas``), against 715,907 for the tree it replaced, and the
data tree 317,393 a chain with stage A on constant multipliers (``make
synth-unit-chz_tree``). The figures below are those of earlier revisions.

The channelizer is most of the design, and its measurement tree is now
the larger of its two trees. The table gives each unit of the four-chain
netlist with all its instances (``make synth-area``, RTL commit a52cb3f).
Arith counts full adders, half adders, XOR and majority cells.

.. list-table::
   :header-rows: 1

   * - Unit (four chains)
     - Cells
     - Flops
     - Macros
     - Arith
     - What dominates
   * - ``gdf_chz``
     - 4,578,419
     - 254,937
     - 24
     - 440,413
     - the four measurement trees (2,863,628) and the four data trees (1,590,300), then the five stream outputs (71,535)
   * - ``gdf_ofd``
     - 244,982
     - 9,490
     - 4
     - 63,173
     - four correlator chains of 51,909 cells (template tree and complex multiplier), then the decision stages (36,786)
   * - ``gdf_pwr``
     - 160,972
     - 17,185
     - 41
     - 15,937
     - four engines of 29,695 cells (window sums, captured legs and group sums in flops, two squarer pairs)
   * - ``gdf_dss``
     - 147,162
     - 9,779
     - 0
     - 17,698
     - four chains of 33,224 cells (four parallel 18 by 18 products, the Barker tree, sample and lag lines)
   * - ``gdf_adc`` (four)
     - 25,312
     - 2,008
     - 0
     - 576
     - DC accumulator, clip window history
   * - ``gdf_csr``
     - 20,940
     - 2,838
     - 0
     - 576
     - program and active copies with the read multiplexer (10,200), the 35 counters of 32 bits (10,740)
   * - ``gdf_gcl``
     - 9,822
     - 607
     - 0
     - 1,161
     - four gain chains of 2,156 cells
   * - ``gdf_fsm``, ``gdf_cca``, ``gdf_evt``
     - 2,647, 2,174, 1,763
     - 253, 168, 168
     - 0
     - 148, 237, 224
     - control logic
   * - whole design
     - 5,194,205
     - 297,435
     - 69
     - 540,143
     -

The detector and power rework (time-shared correlator, multiplier and
Barker filter, shared decision multiplier, RTL at main commit d810f34, which
also carries the reset fix) took the four-chain design from 5,194,205 to
5,019,773 cells (yosys step of ``make synth``, then ``make synth-area``):

.. list-table::
   :header-rows: 1

   * - Unit (four chains)
     - Cells at a52cb3f
     - Cells at d810f34
     - Change
   * - ``gdf_ofd``
     - 244,982
     - 148,742
     - -96,240
   * - ``gdf_dss``
     - 147,162
     - 73,470
     - -73,692
   * - ``gdf_pwr``
     - 160,972
     - 156,304
     - -4,668
   * - ``gdf_chz``
     - 4,578,419
     - 4,578,419
     - 0
   * - other units
     - 62,670
     - 62,838
     - +168
   * - whole design
     - 5,194,205
     - 5,019,773
     - -174,432 (-3.4%)

One chain of the channelizer holds:

.. list-table::
   :header-rows: 1

   * - Module (one chain)
     - Cells
     - What dominates
   * - measurement tree (``gdf_chz_meas``)
     - 715,907
     - eight 20 MHz stages D' of 36,666 cells, two stages B' of 110,547 (15 multipliers a rail), four stages C' of 37,561, the half-band stage A' of 46,799 (10 multipliers a rail)
   * - data tree (``gdf_chz_tree``)
     - 397,575
     - stage A 220,124 (112 multipliers of 13 by 18 bits, the adder tree, the 224-tap delay lines in flops), stage B 75,669, stage C 41,390, two stages D of 29,544
   * - theta line and rotator (``gdf_chz_theta``)
     - 7,931
     - the theta multipliers

Against the one-chain figures of the last notes (RTL commit 1da3991) the
measurement tree grew from 270,570 to 715,907 cells a chain with its
minimum-phase redesign, while the data tree kept its count. The measurement
tree belongs to its own notes, and its area was not changed here. The four
chains of trees hold 86% of the 5,194,205 cells, far above the architecture's
estimate of several hundred thousand cells for four chains.

The stage A time-sharing factor is only two (``PERIOD = 2``), because stage A
runs at the full sample rate. The largest area levers are therefore the
measurement tree and the polyphase stage A structure, not the flops.

Stage A on constant multipliers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stage A was rebuilt with one constant multiplier per pair
(``gdf_chz_hb_const``, described in the channelizer tree notes) in place of
56 time-shared generic multipliers a rail, with bit-identical outputs and the
same latency. The data tree of one chain was mapped alone before and after
(``make synth-unit-chz_tree``, cells by submodule from
``syn/stat_summary.py``):

.. list-table::
   :header-rows: 1

   * - Stage (one chain)
     - Cells, time-shared A (7f716c0)
     - Cells, constant A (6902a2d)
     - Flops before / after
   * - A
     - 186,142
     - 140,571
     - 14,557 / 17,627
   * - B
     - 75,905
     - 75,024
     - 7,487 / 7,487
   * - C
     - 41,390
     - 41,390
     - 3,543 / 3,543
   * - D (two)
     - 59,088
     - 59,088
     - 6,638 / 6,638
   * - data tree
     - 363,837
     - 317,393
     - 32,230 / 35,300

Stage A is 45,571 cells (24%) smaller and the data tree 46,444 cells (13%).
Stage B is the same RTL in both runs, so its change of 881 cells is the
spread of the mapping itself. The worst setup slack of the unit run (1,964.5 ps
at the slow corner) stays in stage B. The worst path inside stage A, from a
pre-added pair to its product, has 2,211.2 ps.

Two forms of the products were compared with stage A mapped alone, by the
same flow on a wrapper that holds only the stage. Both had the same tree of
127 leaves, and neither variant is kept in the repository:

.. list-table::
   :header-rows: 1

   * - Product form
     - Cells
   * - shift-and-add of canonical signed digits, terms of at most four digits
     - 185,474
   * - constant product per term (``*`` by a constant)
     - 159,714

The shift-and-add form does not pay in this flow. Every registered sum ends in
its own carry-propagate adder, which the flow builds as a Kogge-Stone adder,
while a constant product is reduced in carry-save form and propagates a carry
once. The kept form has one constant product per pair and a tree of 113
leaves. Stages B, C and D were neither rebuilt nor measured in this form. With four or
more cycles per output they would need 4 to 15 times their present number of
multipliers. The stage A figure of the four-chain table
above (220,124) comes from the full-design run and is not comparable with the
one-chain unit run.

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
wrapper keeps a copy of its last output and holds ``rd_data`` exactly as
the behavioural model does. A read of a word written on the same edge
returns the old word, which is the behavioural model's rule.

Simulation models of the four macros are in ``syn/models``. They are needed
only for a netlist simulation, because the platform's own models do not
compile. They return the old word on a read during a write and drive X
after an edge without a read, so a wrapper that relied on a held macro
output would show it.

The unit folder ``dv/unit/ram_map`` runs in CI and compares the mapping with
the behavioural model in Icarus. Each test builds one shape twice, once with
``GDF_SYNTH_MACROS`` and the macro models and once with the behavioural
model, drives both with the same 20,000 cycles of random traffic (a fill,
then random accesses with a quarter of the reads on the address written in
the same cycle, then sparse reads so that ``rd_data`` must hold), checks each
against a reference memory in the bench, and compares the two read-data
traces cycle by cycle. The shapes are every depth and width pair that the
four-chain and the one-chain builds instantiate (1198x41, 1198x11, 128x12,
128x32, 128x84, 186x128, 186x32, 487x128, 487x32, 512x22, 512x32, 63x128)
and one shape on the 32-word tile (20x60). The bench caught each of three
faults applied to copies of the wrappers and of a macro model (the hold copy
dropped, a macro returning the new word on a collision, and a fault in the
single-port wrapper ``gdf_ram_sp``, which has since been removed because no
unit used it).

The flow's macro list (``GDF_MACROS`` in ``syn/config.mk``) and
``syn/models`` still hold ``fakeram7_256x32``, the macro of the removed
single-port wrapper. Nothing instantiates it.

Netlist check
-------------

``make gate`` simulates the synthesized netlist of the one-chain build
(``make synth SYN_CHAINS=1``, the ``make pnr`` size) in Icarus with the
platform's RVT cell models, its ``empty.v`` and the macro models of
``syn/models``. The four-chain netlist is too large for Icarus. Every flop
starts at X. The bench (``dv/gate/tb_gate.v``) checks:

- while reset is asserted, every output that the interface specification
  gives a reset value;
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

The expected values come from the interface specification. The data check
is weak (zero in, zero out) and catches unknown or stuck lanes, not a wrong
coefficient. ``make gate-rtl`` runs the same bench on the RTL in about 15
seconds. The target needs a synthesis run first and therefore stays out of CI.


``make gate-short`` runs the same bench with ``+run_cycles=300``: it skips the
wait for the swap after ``COMMIT`` and the beat counts, keeps every other
check, and ends with ``PASS gate-short``. ``+progress`` prints the cycle every
100 cycles.

``make gate-short`` passes on the one-chain netlist (1,394,287 cells, RTL
commit 480ebe1). Every output held its reset value during reset, every
control output was known in each of the 390 cycles after reset, and the APB
checks and the ``ENABLE`` and ``COMMIT`` writes passed. No stream beat falls
in a run this short (L = 1216 cycles), so the stream checks saw none, and the
swap and the zero lanes were not checked on the netlist.

Icarus is slow here because it interprets every cell instance. The netlist
took 11 minutes and 15 GB to compile, the run 45 minutes and 6.1 GB, of which
about 20 minutes went to loading, and then about 100 cycles took 5 to 10
minutes on the loaded machine. The full ``make gate`` (about 4,100 cycles)
would take several hours and was not run. ``make gate-rtl`` passes on the
RTL (RTL commit 480ebe1).

Unit results
------------

Each unit was synthesized alone with ``NUM_CHAINS=1`` by
``make synth-unit-<unit>`` with the settings above. Cells counts the mapped
standard cells and macros. Slack is the worst setup slack at 3125 ps over
every path, ports included, and the last two columns give the worst path that
starts and ends on a flop. These figures replace those of the earlier flat
runs with the slang frontend and the speed script, which are not comparable
cell for cell.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL commit
     - Cells
     - Macros
     - Worst slack (ps)
     - Register to register (ps)
     - Worst register-to-register path
   * - ``gdf_csr``
     - 1da3991
     - 19,387
     - 0
     - +1412
     - +2519
     - counter bank increment
   * - ``gdf_evt``
     - c73e52e
     - 2,847
     - 0
     - +2049
     - +2526
     - hold counter
   * - ``gdf_cca``
     - 86b0fe7
     - 2,173
     - 0
     - +2075
     - +2742
     - threshold difference
   * - ``gdf_fsm``
     - c73e52e
     - 2,888
     - 0
     - +1635
     - +2164
     - lock level to the state timer
   * - ``gdf_gcl``
     - 1da3991
     - 3,290
     - 0
     - +1294
     - +1770
     - LNA state to the fine index
   * - ``gdf_adc``
     - 1da3991
     - 5,283
     - 0
     - +1768
     - +2282
     - DC accumulator to the conditioned sample
   * - ``gdf_ofd``
     - 1da3991
     - 85,608
     - 1
     - +1483
     - +1732
     - stage select to the correlator product ``ofd_bd``
   * - ``gdf_dss``
     - 1da3991
     - 46,228
     - 0
     - +1623
     - +1864
     - stage select to the complex product ``dss_bc``
   * - ``gdf_pwr``
     - 1da3991
     - 49,132
     - 11
     - +1353
     - +1577
     - leg schedule index to the square ``eng_sq_q_s1``

The make target of each row is ``make synth-unit-<unit>`` (for example
``make synth-unit-pwr``). Every unit meets 3125 ps at the slow corner. The
worst path of each unit starts at an input port, so 625 ps of it is the port
budget: ``paddr`` to ``prdata`` in ``gdf_csr``, ``cfg_lna_gain`` to the fine
index in ``gdf_gcl`` (32 levels), ``cfg_long_win`` to the long-window sums in
``gdf_pwr`` (31 levels) and ``cfg_ofd_thresh`` to ``ofd_rhs_p`` in
``gdf_ofd`` (24 levels).

``make synth-unit-chz`` was started with these settings and stopped to free
the cores for the one-chain netlist of ``make gate``, so the channelizer's
figures are taken from the full-design runs above.


Layout
------

The one-chain top (1,394,287 cells) is far above what routes on our
machines, where about 60,000 cells take 18 GB, so ``make pnr`` lays out the
one-chain build unit by unit. Each unit of ``PNR_UNITS`` goes through the
stock flow from synthesis to the final report with ``NUM_CHAINS=1`` and the
same ``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis, one unit
after the other. The README says which units are in the list and why the
others are not yet.

Every step after synthesis loads both corners (``CORNERS = WC BC``, SS at
0.63 V and 100 C, FF at 0.77 V and 25 C). The flow's ``repair_timing`` after
clock tree synthesis and again after global routing therefore repairs setup
and hold at both corners together, with the platform's hold buffers and no
extra margin. Nothing is repaired after detailed routing. The figures below
are those of the routed design with parasitics extracted by OpenRCX.

A unit's ports take the budgets of the top (see "Port budgets and reset"),
and ``make pnr-report`` checks in the final SDC of each run that every bit of
every port other than the clock has both a minimum and a maximum delay. In a
unit, ``rst_n`` carries the reset that the synchronizer has already released
in the top, so it is not a false path there. It keeps its budgets, and the
recovery and removal checks of every flop are timed from it. Only the top and
the synchronizer alone keep the exception.

``syn/pnr_report.tcl`` runs at the end of the flow's final report and writes
``gdf_pnr.rpt`` beside it: the worst setup and hold slack at each corner, the
count of violating endpoints and the count of signal nets with two or more
pins and no routing. ``syn/pnr_table.py`` reads that file, the flow's final
metrics (cells including tap cells, utilization, and the worst slacks, which
must agree with ours to 0.1 ps), the violation count of the last
detailed-routing pass and the wall-clock time of every step. A run without
all of these is written as not finished, with the step it reached. Run time
is the sum of the step times with two cores on a shared machine.

Results
~~~~~~~

RTL commit 7f716c0, ``make pnr-unit-<unit>`` for each row and the table by
``make pnr-report``:

.. list-table::
   :header-rows: 1

   * - Unit
     - State
     - Routed nets
     - DRC
     - Setup WC (ps)
     - Setup BC (ps)
     - Hold WC (ps)
     - Hold BC (ps)
     - Cells
     - Utilization
     - Run time
     - Port bits with both delays
   * - ``gdf_gcl``
     - meets
     - 4,298 of 4,298
     - 0
     - +1029.6
     - +1811.8
     - +7.3
     - +6.2
     - 4,343
     - 46.9%
     - 19 min
     - 342 of 342
   * - ``gdf_cca``
     - meets
     - 2,791 of 2,791
     - 0
     - +1946.2
     - +2260.1
     - +5.6
     - +8.0
     - 2,851
     - 46.9%
     - 19 min
     - 199 of 199
   * - ``gdf_adc``
     - meets
     - 6,638 of 6,638
     - 0
     - +1346.4
     - +1966.5
     - +16.6
     - +11.3
     - 7,016
     - 41.9%
     - 49 min
     - 78 of 78
   * - ``gdf_csr``
     - not finished (in step 3_4_place_resized, no 6_report.log)
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
   * - ``gdf_evt``
     - not started
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
   * - ``gdf_fsm``
     - not started
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
   * - ``gdf_reset_sync``
     - not started
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -

The three finished runs have every net routed, no violation left after
detailed routing and no negative slack at either corner. In each the worst
setup path starts at a configuration port (``cfg_lna_gain`` into the fine
index ``gcl_index_s2`` of the chain, ``cfg_primary`` into ``cca_diff_s1``,
``cfg_dc_shift`` into the DC accumulator ``adc_acc_i``), so 625 ps of it is
the port budget. The worst hold paths also start at an input port (``ts_now``
into ``gcl_relock_ts_q``, ``ed_dbm`` into ``cca_diff_s1``, ``dc_restore``
into ``adc_acc_i``), because the minimum input delay of 20 ps is shorter than
the clock latency at the flop. The flow closed them with hold buffers (267
in ``gdf_gcl`` after clock tree synthesis). Removal from ``rst_n`` has at
least 16.6 ps of slack in the three units.

``gdf_csr`` was started after ``gdf_adc`` and had not finished when this
table was written. The row of ``gdf_gcl`` is from its first complete run,
whose constraint file differed from the final one only in the exception for
the reset synchronizer alone. A second run of the unit on the final file was
stopped after clock tree synthesis, so its run directory now holds the early
steps of the second run beside the routing and final report of the first, and
``make pnr-report`` adds the stopped steps to its run time. ``make pnr``
runs the unit again from synthesis.

``gdf_evt``, ``gdf_fsm`` and ``gdf_reset_sync`` are in ``PNR_UNITS`` but
were not laid out, because their RTL is being changed. Routing took most of each run time (14 of the 19 minutes of ``gdf_gcl``),
with two cores on a machine shared with other builds.

The fast library of the simple cells is a later release than the slow one.
For XOR, XNOR and half-adder cells it has a third, non-unate timing arc from
each input that the slow library lacks. OpenSTA reports this (STA-1111) and
drops that arc at the fast corner, and the two unate arcs are kept. In a test
of one XOR2xp5 between flops, the fast-corner hold path read 1.2 ps longer
with both corners loaded than with the fast library alone. A hold slack of a
few picoseconds on a path through such cells can therefore read slightly
optimistic.

Time-shared arithmetic in the detectors and the power unit
----------------------------------------------------------

A referred sample reaches ``gdf_ofd`` and ``gdf_dss`` once every 16 cycles
(20 Msps per chain), so arithmetic that runs in parallel on operands that
change once per sample can be spread over the 16 cycles of a sample. The
cell counts below are from the one-chain unit runs (``make
synth-unit-<unit>``, RTL commit 1da3991). The savings are our estimates from
the operator sizes in the RTL, taking 150 to 200 cells for a 4 by 16 bit
product and 1,000 to 1,500 cells for an 18 by 18 bit product. No reworked
unit was synthesized. The rework belongs to the owners of these units and is
listed in the known issues.

- ``gdf_ofd`` (85,608 cells, 52,102 of them in ``gdf_ofd_chain``, flops 12%
  of the area). The template tree of each chain forms 16 taps of 4 by 16 bit
  complex products (64 real products), their pairwise sums and a 16-term
  sum in every cycle, while the template line shifts once per sample. With
  the 32 tap registers of 21 bits this is about 17,000 cells, a third of
  the chain. One complex tap on a 16-cycle schedule does the same work. The
  decision stages of ``gdf_ofd`` (33,506 cells) hold four wide products
  (``ofd_kx``, ``ofd_pp``, ``ofd_rhs_x``, ``ofd_rhs_p``) that are each used
  once per sample and could share one multiplier.
- ``gdf_dss`` (46,228 cells, 32,739 in ``gdf_dss_chain``, flops 23% of the
  area). The chain forms its four 18 by 18 bit products in parallel, and
  they are used in two cycles of each sample (gain scaling and lag
  product). One real multiplier over four cycles per use saves three of
  them, about 3,000 to 4,500 cells a chain. The 20-tap Barker sum is enabled
  once per sample but built as a full tree of about 40 adders of 21 bits,
  which a sign-and-accumulate over the sample would replace.
- ``gdf_pwr`` (49,132 cells and 11 RAM macros, 31,948 in ``gdf_pwr_engine``,
  flops 24% of the area). The engine is already scheduled over the eight
  legs, with one squarer pair for the legs and one for the ADC sample, which
  arrives in every cycle. Time-sharing saves little here. The largest item
  is the 3,342 flops of each engine (window sums, captured legs, group
  sums), part of which could move into the RAMs that already hold the
  rings.


