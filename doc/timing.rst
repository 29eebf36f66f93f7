Synthesis and timing
====================

We synthesize the block for ASAP7 with the stock OpenROAD flow scripts (yosys,
then OpenSTA) at the product clock of 320 MHz (3125 ps). Every synthesis
figure is from the slow corner (SS, 0.63 V, 100 C, RVT cells) on the netlist
before placement, with ideal clocks and no wire parasitics.

Setup
-----

One configuration serves every run. ``syn/config.mk`` reads ``rtl/gdf.f``,
takes the design (``SYN_UNIT``, default ``gdf_top``) and ``NUM_CHAINS`` and
defines ``GDF_SYNTH_MACROS``. ``syn/constraint.sdc`` holds the constraints
and ``syn/syn.mk`` the targets below, none of which runs in CI. The scripts
beside them make the timing report (``timing.tcl``), the timing models
(``etm.tcl``, ``strip_modules.py``), the cell summary (``stat_summary.py``)
and the layout table (``pnr_report.tcl``, ``pnr_table.py``).

.. csv-table::
   :header: "Target", "What it runs"

   "``make synth``", "the full design (``NUM_CHAINS=4``, or ``SYN_CHAINS``) and its timing report, flat for one chain and hierarchical otherwise"
   "``make synth-timing``", "the flat timing report alone, on the netlist of the last ``make synth``"
   "``make synth-timing-hier``", "the hierarchical timing report alone (channelizer trees as timing models)"
   "``make synth-unit-<unit>``", "one unit alone, ``NUM_CHAINS=1`` unless ``UNIT_CHAINS`` is given"
   "``make synth-area``", "the cell summary of the last ``make synth``"
   "``make gate``", "the netlist check in Icarus, after ``make synth SYN_CHAINS=1``"
   "``make gate-short``", "the same check with a short run after ``ENABLE`` (``GATE_SHORT_CYCLES``)"
   "``make gate-rtl``", "the same bench on the RTL"
   "``make synth-frontend-check``", "the channelizer as read by the synthesis frontend against the bit-exact tests"
   "``make pnr``", "the full flow on each unit of ``PNR_UNITS`` in turn, ``NUM_CHAINS=1``, then ``make pnr-report``"
   "``make pnr-unit-<unit>``", "the full flow on one unit, ``NUM_CHAINS=1``"
   "``make pnr-report``", "the table of the layout runs"

Results land under ``build/syn``. The reports of a run are in
``build/syn/reports/asap7/gdf/<design>_c<chains>/``: ``gdf_timing.rpt``
(flat), ``gdf_timing_hier.rpt`` and ``synth_stat.txt``.

Three settings keep the four-chain mapping short:

- ``SYNTH_HIERARCHICAL = 1`` with ``syn/keep_hierarchy.tcl``, which keeps
  every design module, so abc maps one module at a time. In the full design
  it first flattens ``gdf_chz_hb_const`` and ``gdf_chz_hb``, so each
  data-tree stage is mapped as one module (see "Channelizer units").
- The yosys Verilog frontend (``SYNTH_HDL_FRONTEND`` empty), which derives one
  module per parameter set where slang derives one per instance, so a stage
  repeated in every chain is mapped once.
- ``ABC_AREA = 1``, because the speed script spends over a minute on each
  small half-band stage.

``make lint`` and ``make elab`` read the design with slang, so ``make
synth-frontend-check`` reads the channelizer with the yosys frontend, writes
it back as Verilog and runs the five bit-exact tests of ``make unit-chz`` on
it (all five passed on RTL commit 9b595b3). The other units are covered by the
netlist check only.

Timing report
-------------

``syn/timing.tcl`` runs in the standalone OpenSTA with the slow-corner
libraries. It groups start points by unit (the ADC of every chain as
``u_adc``), APB inputs and other inputs, and end points by unit and by RFIC,
MAC, APB and other outputs. The groups change no slack. The report gives the
worst path between every pair of groups, ``no path`` where there is none and
``not in this design`` for a missing unit. The row of the swap strobe
``fsm_swap`` (the ``clear`` of every unit) is the slack of its driver.

The four-chain design does not fit in memory flat (OpenSTA passed 16.8 GB),
so ``make synth-timing-hier`` times it in two levels:

- ``gdf_chz_meas`` and ``gdf_chz_tree`` are each timed alone for their
  register-to-register paths and written as timing models.
- The top-level report runs on a copy of the netlist with the models in
  place of the two modules.
- A first top-level run records the worst slew at every model input, the
  models are extracted again with those slews, and a second run gives the
  figures. A model at zero input slew read up to 76 ps optimistic, so only
  the second run counts.

The second run agreed with flat timing within 1.6 ps on the one-chain
netlist (RTL commit 480ebe1) and within 2.1 ps on the OFDM unit.

Port budgets and reset
----------------------

``syn/constraint.sdc`` defines the clock ``clk`` at 3125 ps and gives every
other port these delays:

.. csv-table::
   :header: "Ports", "Maximum delay (ps)", "Minimum delay (ps)"

   "inputs", "625", "20"
   "outputs", "625", "-20"

- The ADC, RFIC, demodulator, MAC and APB sides are assumed to register the
  signals on their own side, so we leave a fifth of the period for the
  outside flop and wire.
- A unit synthesized or laid out alone takes the same budgets, so its figures
  show its own logic. A setup path across a unit boundary is seen only in
  ``make synth``.
- The delays start at the clock pin of the first register that OpenSTA lists
  (``-reference_pin``), not at the ideal edge. The flop that launches into a
  unit sits on the same clock tree as the unit's own flops, so its data
  leaves after a comparable insertion delay, which the reference pin carries
  once the clock is propagated. With an ideal clock it adds nothing.
- The minimum delays are the hold budget of a boundary. An output holds its
  data until 20 ps after its reference clock and an input assumes exactly
  that, so the budgets of two neighbouring units add up. Skew between their
  reference flops is left to the clock tree of the chip.
- OpenSTA keeps one reference pin for both delays of a port, so the maximum
  delays also start there. That costs an input path the insertion delay and
  gives an output path as much.

The one timing exception is a false path from ``rst_n`` of the top (and from
``rst_n_in`` of ``gdf_reset_sync`` laid out alone), because the reset is
asynchronous and enters through the reset synchronizer, whose output is timed
from its own flop. Every other unit alone takes the synchronized reset on its
``rst_n``, which keeps its budgets and times recovery and removal.

The synchronized reset drives reset pins only. ``gdf_csr`` gates its APB logic
with ``rst_done``, its own copy of the release (register notes, APB4 timing),
and no unit uses the reset as data. In yosys on the four-chain design
(``read_slang``, ``proc``, ``flatten``, ``opt -full``) ``sync_q[2]`` is on the
asynchronous reset of 2,439 flop cells and no other pin, and ``rst_n`` is on
the two synchronizer cells only.

Before placement the reset nets and the nets between kept modules are
unbuffered. The synthesis report therefore leaves recovery and removal to the
placed design, and a high fan-out net of the top (the swap strobe, the
configuration fields) carries its full load on one driver and reads
pessimistic.

Full design
-----------

.. csv-table::
   :header: "Run", "RTL commit", "Cells", "RAM macros", "Worst setup slack (ps)", "Run time"

   "``make synth`` (four chains), report by ``make synth-timing-hier``", "9248615", "2,337,714", "69", "+1184.3", "41 minutes with the report (two cores, beside the CI and a one-chain synthesis)"
   "``make synth SYN_CHAINS=1``", "9248615", "662,259", "28", "+1217.3", "36 minutes with the report (two cores, beside the CI and a four-chain synthesis)"
   "``make synth`` (four chains), report by ``make synth-timing-hier``", "0a72ef7", "2,373,677", "69", "+1003.9", "25 minutes with the report (two cores), peak 7.6 GB"
   "``make synth SYN_CHAINS=1``", "0a72ef7", "676,876", "28", "+1273.0", "14 minutes, report 1 minute (two cores), peak 2.8 GB"
   "``make synth`` (four chains), report by ``make synth-timing-hier``", "9955895 (split channelizer, each data-tree stage mapped as one module)", "2,363,785", "69", "+844.0", "20 minutes with the report (three cores)"
   "``make synth SYN_CHAINS=1``", "8b4ce31", "675,872", "28", "+1237.3", "21 minutes"
   "``make synth SYN_CHAINS=1``, report by ``make synth-timing``", "480ebe1", "1,394,287", "28", "+1261", "synthesis 54 minutes (two cores), report 9 minutes"

The run times are wall-clock times on a machine that ran other builds. On RTL
9248615 both worst paths run through the stage select of the OFDM detector
(49 levels), and the new loss path of the power unit has +1459.4 ps at four
chains (short pointer into the complex sum). The
four-chain worst path of RTL 0a72ef7 (36 levels) runs from the sample
sequence of the power unit into the squarer of an engine. Inside their timing
models the measurement bank has +1864.1 ps and the data tree +1989.4 ps. The
one-chain worst path (49 levels) runs from the stage select of the OFDM
detector into the product of a chain. Both runs hold the receive-path rules
and the neighbour-seen path.

Slack by unit and across units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The worst setup path into each unit or between two ends, in the flat report
of the one-chain run at RTL commit 480ebe1. Levels count the cells on the
path.

.. csv-table::
   :header: "Path", "Slack (ps)", "Levels", "Start of the worst path"

   "into ``u_adc``, ``u_cca``, ``u_csr``, ``u_dss``, ``u_evt``, ``u_fsm``, ``u_ofd``, ``u_pwr``", "+1894, +1922, +1809, +1508, +1843, +1740, +1665, +1490", "11, 13, 15, 17, 13, 16, 17, 17", "``u_csr/csr_enable``"
   "into ``u_chz``", "+1637", "38", "a measurement stage D' (+1842 from ``u_csr/csr_enable``)"
   "into ``u_gcl``", "+1261", "28", "``u_csr/csr_enable``, through ``fsm_swap``"
   "to the APB outputs", "+1448", "14", "``paddr``"
   "to the stream and other outputs", "+2111", "13", "stream FIFO read pointer to ``p20_tlast``"
   "``u_fsm`` to ``u_gcl``", "+1613", "31", "``u_fsm/fsm_state_q``"
   "``u_gcl`` to the RFIC port", "+2303", "4", "``u_gcl/.../gcl_lna_q``"
   "``u_pwr`` to ``u_evt``", "+2595", "15", "``u_pwr/pwr_p20_dbm_q``"
   "``u_evt`` to ``u_fsm``", "+2463", "15", "``u_evt/evt_sat_s2``"
   "``u_ofd`` and ``u_dss`` to ``u_fsm``", "+2519, +2470", "", "``ofd_detect``, ``dss_detect``"
   "``u_fsm`` to ``u_chz``, ``u_pwr``, ``u_cca``", "+2193, +1842, +2273", "", "``u_fsm/fsm_state_q``"
   "``u_fsm`` to the MAC port", "+2407", "3", "``u_fsm/fsm_reason_q``"
   "``u_gcl`` to ``u_chz`` (theta) and to ``u_pwr``", "+2440, +2232", "", "``gcl_theta_q``, ``gcl_settle_q``"
   "APB inputs to ``u_csr``", "+1832", "15", "``paddr``"
   "swap and clear fan-out (through ``fsm_swap``)", "+1261", "28", "``u_csr/csr_enable`` to ``gcl_rho_q``"

``csr_enable`` drives every unit of every chain and is timed unbuffered with
its full load, so it starts the worst path into nearly every unit and takes
most of the margin lost between one and four chains.

Area
----

The four-chain design at RTL commit eb16b3a (``make synth-area``):

.. csv-table::
   :header: "Unit (four chains)", "Cells", "Flops", "Macros"

   "``gdf_chz``", "1,783,007", "195,697", "24"
   "``gdf_pwr``", "157,019", "16,330", "41"
   "``gdf_ofd``", "148,547", "7,002", "4"
   "``gdf_dss``", "73,514", "8,271", "0"
   "``gdf_adc`` (four, with the acquisition)", "27,708", "2,208", "0"
   "``gdf_csr``", "21,127", "2,870", "0"
   "``gdf_gcl``, ``gdf_fsm``, ``gdf_evt``, ``gdf_cca``, ``gdf_reset_sync``", "9,830, 2,995, 2,950, 2,173, 10", "607, 293, 205, 168, 4", "0"
   "whole design", "2,228,889", "233,655", "69"

In its own run (RTL commit 6902a2d) the measurement bank is 96,880 cells a
chain (``make synth-unit-chz_meas``) and the data tree 317,393 (``make
synth-unit-chz_tree``):

.. csv-table::
   :header: "Stage (one chain)", "Cells", "Flops"

   "A (constant multipliers)", "140,571", "17,627"
   "B", "75,024", "7,487"
   "C", "41,390", "3,543"
   "D (two)", "59,088", "6,638"
   "data tree", "317,393", "35,300"

The worst setup slack of that run, +1,964.5 ps, is in stage B, and stage A
has +2,211.2 ps from a pre-added pair to its product. Stages B, C and D keep
time-shared generic multipliers, because with four or more cycles per output
they would need 4 to 15 times as many constant multipliers.

RAM macros
----------

With ``GDF_SYNTH_MACROS`` defined, ``gdf_ram_1r1w`` maps onto the ASAP7 fake
macros: ``fakeregfile_128x64`` above a depth of 64, ``fakeregfile_64x64``
for 33 to 64 and ``fakeregfile_32x46`` up to 32. Every simulation and lint
build uses the behavioural model.

- Depth and width are tiled. The upper address bits pick the tile row,
  unused data bits are tied low and the write mask is all ones.
- The macros' read data are undefined after a cycle without a read, so the
  wrapper keeps a copy of its last output and holds ``rd_data`` as the
  behavioural model does.
- A read of a word written on the same edge returns the old word.

The macro simulation models are in ``syn/models``, because the platform's own
do not compile. They return the old word on a read during a write and drive X
after an edge without a read. ``fakeram7_256x32`` is in ``GDF_MACROS`` and
``syn/models`` but instantiated nowhere.

The ``ram_map_*`` tests (``dv/unit/ram_map``, in CI) run each shape in Icarus
with the macros and with the behavioural model on the same 20,000 cycles of
random traffic (a fill, a quarter of the reads on the address being written,
sparse reads so that ``rd_data`` must hold). Each copy is checked against a
reference memory and the two read traces are compared cycle by cycle. The 13
shapes are every depth and width pair of the two builds (1198x41, 1198x11,
128x12, 128x32, 128x84, 186x128, 186x32, 487x128, 487x32, 512x22, 512x32,
63x128) and 20x60 on the 32-word tile. The bench caught deliberate faults
applied to copies of the wrappers and of a macro model (the hold copy
dropped, a macro returning the new word on a collision).

Netlist check
-------------

``make gate`` simulates the one-chain netlist in Icarus with the platform's
RVT cell models, its ``empty.v`` and ``syn/models``, every flop starting at
X. The four-chain netlist is too large for Icarus. The bench
(``dv/gate/tb_gate.v``) takes its expected values from the interface
specification and checks:

- the reset value of every output that has one, while reset is asserted
- from the first cycle after reset, that every control output is known
  (``tvalid`` and ``tlast`` of all five streams, the RFIC strobe,
  ``rx_start``, ``rx_end`` and its reason, the CCA outputs, ``ofdm_en``,
  ``dsss_en``, ``pready``, ``pslverr``)
- APB from the first cycle after reset: ``ID``, ``VERSION`` and reset values,
  ``PSLVERR`` and a zero read on an unmapped address, a write to a read-only
  register, ``TIMESTAMP`` counting, byte strobes on a program copy, and a
  ``COMMIT`` that swaps the program copy into the active copy
- on every stream with ``tready`` high, each beat offered exactly L = 1216
  cycles after its ``TS``, ``TS`` stepping by the beat spacing and never
  before ``ENABLE``, no tag or ``tlast`` without a reception, and zero lanes
  for the zero ADC input once the filters hold only post-reset samples
  (``TS`` from 2600 on)

The data check is weak (zero in, zero out), so it catches unknown or stuck
lanes but not a wrong coefficient. ``make gate-short`` runs with
``+run_cycles=300``, skips the swap after ``COMMIT`` and the beat counts and
ends with ``PASS gate-short``. ``+progress`` prints the cycle every 100
cycles.

.. csv-table::
   :header: "Run", "Result"

   "``make gate``, one-chain netlist of RTL commit 9248615 (662,259 cells, 28 RAM macros, worst setup slack +1217.3 ps)", "``PASS gate``: reset values held, every control output known in every cycle of the 4,100 after reset, APB checks pass, the swap follows ``COMMIT``, and every stream gives its beats one spacing apart at ``TS`` + L (p20 174, s20 174, p40 348, p80 696, w160 1392), in 39 minutes on a loaded machine"
   "``make gate``, one-chain netlist of RTL commit 0a72ef7 (676,876 cells, 28 RAM macros, worst setup slack +1273.0 ps)", "``PASS gate``: reset values held, every control output known in every cycle of the 4,100 after reset, APB checks pass, the swap follows ``COMMIT``, and every stream gives its beats one spacing apart at ``TS`` + L (p20 174, s20 174, p40 348, p80 696, w160 1392)"
   "``make gate``, one-chain netlist of RTL commit 8b4ce31 (675,872 cells, 28 RAM macros, worst setup slack +1237.3 ps)", "``PASS gate``: reset values held, every control output known in every cycle of the 4,100 after reset, APB checks pass, the swap follows ``COMMIT``, and every stream gives its beats one spacing apart at ``TS`` + L (p20 174, s20 174, p40 348, p80 696, w160 1392)"
   "``make gate-short``, one-chain netlist of RTL commit 480ebe1 (1,394,287 cells, before the area work)", "passes over 390 cycles after reset (no stream beat in so short a run)"
   "``make gate-rtl`` (RTL commit 480ebe1)", "passes, in about 15 seconds"

On the netlist of RTL 0a72ef7 ``make gate`` took 30 minutes in Icarus, with
a peak of 2.9 GB.

Unit results
------------

Each unit was synthesized alone with ``NUM_CHAINS=1`` by ``make
synth-unit-<unit>`` (for example ``make synth-unit-pwr``). Cells include the
macros (11 RAM macros in ``gdf_pwr``). Worst slack is over every path, ports
included, and the last two columns give the worst path from flop to flop.

.. csv-table::
   :header: "Unit", "RTL commit", "Cells", "Worst slack (ps)", "Register to register (ps)", "Worst register-to-register path"

   "``gdf_csr``", "1da3991", "19,387", "+1412", "+2519", "counter bank increment"
   "``gdf_evt``", "c73e52e", "2,847", "+2049", "+2526", "hold counter"
   "``gdf_cca``", "86b0fe7", "2,173", "+2075", "+2742", "threshold difference"
   "``gdf_fsm``", "c73e52e", "2,888", "+1635", "+2164", "lock level to the state timer"
   "``gdf_gcl``", "1da3991", "3,290", "+1294", "+1770", "LNA state to the fine index"
   "``gdf_adc``", "1da3991", "5,283", "+1768", "+2282", "DC accumulator to the conditioned sample"
   "``gdf_ofd``", "bac3677", "45,365 (``gdf_ofd_chain`` 27,886)", "+1270.5", "+1270.5", "stage select through the pre-add to ``ofd_k2``"
   "``gdf_dss``", "4f595b8", "24,873 (own cells 9,187)", "+1465.3", "+1826.9", "stage select to the chain's complex product ``dss_prod``"
   "``gdf_pwr``", "3a37249", "50,252", "+1373.6", "+1575.8", "leg schedule index to the square ``eng_sq_q_s1``"

Every unit meets 3125 ps. The worst path of each unit starts at an input
port, so 625 ps of it is the port budget, except in ``gdf_ofd``, where it is
the 17-bit pre-add in front of the multiplier. The port paths are ``paddr``
to ``prdata`` (``gdf_csr``), ``cfg_lna_gain`` to the fine index (``gdf_gcl``,
32 levels), ``cfg_dss_thresh`` through the nibble select and the multiplier
into ``dss_rhs`` (``gdf_dss``) and ``cfg_long_win`` into the long-window
offset of the engine (``gdf_pwr``).

With four chains (``make synth-unit-pwr UNIT_CHAINS=4``, RTL commit 3a37249)
the power unit is 154,233 cells with a worst slack of +1019.9 ps, from the
leg schedule index that selects the operands of all four engines to the
square ``eng_sq_i_s1``.

``gdf_ofd``, ``gdf_dss`` and ``gdf_pwr`` spread the arithmetic on operands
that change once per 20 MHz sample over its 16 cycles (detector notes,
Timing, and power notes, section "Resources"), with every output unchanged
cycle for cycle and no path exception. The ADC power path of ``gdf_pwr``
takes a sample every cycle and is not shared.

Channelizer units
-----------------

One chain of the channelizer is far above what routes on our machines, so it
is laid out by the modules that hold its logic (channelizer tree notes,
Module structure). Each row was mapped alone by ``make synth-unit-<unit>``
with ``NUM_CHAINS=1`` at RTL commit 7683db2. ``gdf_chz_a_*``,
``gdf_chz_b_*``, ``gdf_chz_c``, ``gdf_chz_d`` and ``gdf_chz_meas_out`` are
wrappers in ``syn/units`` holding one instance with the parameters of the
one-chain build, and the other rows are design modules whose defaults are
those of the build. The columns are those of "Unit results", and the layout
of each unit is in "Layout".

.. csv-table::
   :header: "Unit", "Content", "Instances a chain", "Cells", "Worst slack (ps)", "Register to register (ps)"

   "``gdf_chz_a_line``", "stage A delay lines and pre-add, one rail", "2", "31,485", "+2249.5", "+2771.7"
   "``gdf_chz_a_sum0``", "stage A products and subtree of pairs 0 to 63, one rail", "2", "37,399", "+1737.1", "+2429.0"
   "``gdf_chz_a_sum1``", "stage A products and subtree of pairs 64 to 111 and the centre tap, one rail", "2", "23,600", "+1847.5", "+2497.6"
   "``gdf_chz_a_out``", "stage A strobes, root and output words", "1", "1,683", "+2220.3", "+2627.5"
   "``gdf_chz_b_seq``", "stage B slot sequence", "1", "48", "+2333.8", "+2923.1"
   "``gdf_chz_b_rail``", "stage B, one rail", "2", "54,676", "+1751.7", "+2024.5"
   "``gdf_chz_c``", "stage C", "1", "44,751", "+2101.5", "+2101.5"
   "``gdf_chz_d``", "stage D", "2", "31,741", "+2121.8", "+2121.8"
   "``gdf_chz_tree_rot``", "data tree phase and rotations", "1", "1,319", "+1527.7", "+2865.1"
   "``gdf_chz_meas_seq``", "bank phase, schedule and clear", "1", "40", "+1845.1", "+2861.2"
   "``gdf_chz_meas_rot``", "bank rotation", "1", "8,522", "+1875.8", "+2206.9"
   "``gdf_chz_meas_seg``", "one segment of the bank's sample line", "12", "1,294", "+2363.9", "+2979.1"
   "``gdf_chz_meas_branch``", "branch sums", "1", "39,338", "+1490.2", "+2332.6"
   "``gdf_chz_meas_out``", "DFT with its twiddle multiplier, leg mapping and primary leg", "1", "33,575", "+1545.6", "+2170.0"
   "``gdf_chz_streams``", "output stage of the one-chain build", "1", "58,799", "+1785.4", "+2130.3"

Every unit is below 60,000 cells and meets 3125 ps, and its worst path starts
at an input port. The register-to-register paths of the largest units run
from a coefficient or twiddle register into its product. With its instances
the data tree adds up to 405,603 cells, the measurement bank to 97,003 and
the output stage to 58,799, 561,405 in all for one chain.

The bank is as large in parts as whole (96,880 cells, see "Area"), but the
data tree is not. Stage A maps to 140,490 cells as one module and 186,651 in
its parts, stage B to 75,070 and 110,389 (wrappers of each stage at RTL
commit 5c40962). The logic is the same, and the difference comes from the
area recovery of the delay-driven abc mapping (``map -B 0.9``), which depends
on what else is in the module. At four chains the parts would add about
350,000 cells, above the 2.5 million cell target, so ``make synth`` maps each
stage whole (known issues).

Layout
------

The one-chain top (676,876 cells at RTL commit 0a72ef7) is far above what
routes on our machines, where about 60,000 cells take 18 GB, so ``make pnr``
takes the units of ``PNR_UNITS`` one after the other, smallest first, each
through the stock flow with ``NUM_CHAINS=1`` and the config and SDC of
synthesis. The channelizer goes as the units of "Channelizer units". A
failing unit does not stop the others, and ``make pnr`` fails at the end if a
flow failed or a unit misses a check in the table.

- The floorplan takes a core utilization of 40% and a placement density of
  0.55.
- Every step after synthesis loads both corners (``CORNERS = WC BC``, SS at
  0.63 V and 100 C, FF at 0.77 V and 25 C), so ``repair_timing`` after clock
  tree synthesis and after global routing repairs setup and hold at both
  together, with the platform's hold buffers and no extra margin. Nothing is
  repaired after detailed routing.
- The figures are those of the routed design with OpenRCX parasitics.
- A unit's ports take the budgets of "Port budgets and reset", and its
  ``rst_n`` times the recovery and removal checks of every flop. Only the top
  and the synchronizer alone keep the false path.

``syn/pnr_report.tcl`` writes ``gdf_pnr.rpt`` with the worst setup and hold
slack at each corner, the violating endpoints and the signal nets of two or
more pins without routing. ``make pnr-report`` checks in the final SDC that
every bit of every port but the clock has a minimum and a maximum delay, and
``syn/pnr_table.py`` adds the flow's final metrics (cells with tap cells,
utilization, worst slacks that must agree with ours to 0.1 ps), the
violations of the last detailed-routing pass and the step times. A run
without all of these is written as not finished, with the step it reached.
Run time is the sum of the step times on a machine with a load of about 20
on 8 cores, with the flow threads in brackets.

Results
~~~~~~~

Each row is one ``make pnr-unit-<unit>`` run with the port delays of "Port
budgets and reset", as ``make pnr-report`` gives it, on RTL that this
revision holds unchanged. ``gdf_adc``, ``gdf_evt`` and ``gdf_pwr`` were laid
out on the RTL of this revision (9248615), ``gdf_fsm`` and ``gdf_ofd`` on RTL
410b72e with ``gdf_chz_meas_out`` beside them, on a machine with a load of
about 8 to 20. ``gdf_gcl`` and
``gdf_chz_streams`` (which holds ``gdf_chz_out``) were laid out after the
earlier receive-path changes, and ``gdf_chz_a_line`` and ``gdf_chz_d`` beside
them. Peak memory
is the largest resident size of one flow step.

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
     - 4,773
     - +1282.9
     - +1962.0
     - +12.0
     - +14.3
     - 0
     - 4,734 of 4,734
     - 18 min (1 core)
     - 1.7 GB
   * - ``gdf_gcl``
     - meets
     - 4,120
     - +948.6
     - +1816.1
     - +14.7
     - +18.2
     - 0
     - 4,080 of 4,080
     - 8 min (1 core)
     - 1.5 GB
   * - ``gdf_fsm``
     - meets
     - 5,176
     - +1255.0
     - +1765.2
     - +0.1
     - +7.6
     - 0
     - 5,234 of 5,234
     - 51 min (1 core)
     - 1.7 GB
   * - ``gdf_adc``
     - meets
     - 7,897
     - +1199.2
     - +1906.2
     - +18.6
     - +18.3
     - 0
     - 7,496 of 7,496
     - 31 min (2 cores)
     - 3.9 GB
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
   * - ``gdf_csr``
     - meets
     - 27,249
     - +713.3
     - +1304.3
     - +5.4
     - +8.3
     - 0
     - not recorded
     - 79 min
     - not recorded
   * - ``gdf_dss``
     - meets
     - 28,680
     - +1103.3
     - +1873.2
     - +10.0
     - +8.3
     - 0
     - 27,435 of 27,435
     - 76 min
     - not recorded
   * - ``gdf_chz_d``
     - meets
     - 29,186
     - +1494.4
     - +2038.4
     - +16.0
     - +11.4
     - 0
     - 27,751 of 27,751
     - 43 min (3 cores)
     - 9.1 GB
   * - ``gdf_chz_a_line``
     - meets
     - 33,546
     - +689.0
     - +1717.1
     - +90.0
     - +38.2
     - 0
     - 31,698 of 31,698
     - 56 min (3 cores)
     - 10.3 GB
   * - ``gdf_chz_meas_out``
     - meets
     - 34,830
     - +1042.7
     - +1480.6
     - +12.9
     - +12.8
     - 0
     - 33,244 of 33,244
     - 93 min (2 cores)
     - 9.5 GB
   * - ``gdf_ofd``
     - meets
     - 48,956
     - +864.5
     - +1760.5
     - +10.4
     - +8.6
     - 0
     - 47,387 of 47,387
     - 102 min (4 cores)
     - 12.4 GB
   * - ``gdf_pwr``
     - meets
     - 67,317
     - +1012.1
     - +1744.0
     - +11.1
     - +14.6
     - 0
     - 65,157 of 65,157
     - 114 min (4 cores)
     - 19.5 GB
   * - ``gdf_chz_streams``
     - meets
     - 64,274
     - +1445.4
     - +1773.9
     - +0.0
     - +0.0
     - 0
     - 61,371 of 61,371
     - 71 min (4 cores)
     - 20.6 GB

Every run has no violation left after detailed routing, no negative slack at
either corner, and a minimum and a maximum delay on every port bit (63 of 63
on ``gdf_dss``, 1,248 of 1,248 on ``gdf_csr``, 1,121 of 1,121 on
``gdf_chz_streams``). Every net is routed in every run that records the
count, and the routed-net count of ``gdf_csr`` was not recorded. The least
setup slack is +689.0 ps (``gdf_chz_a_line``, slow corner).

The hold slack of ``gdf_chz_streams`` is 0.0 ps at both corners on one path, a
wire from the input ``meas_chain_valid[0]`` to the output ``meas_valid``. Its
input minimum delay (20 ps) equals the hold budget of the output, so the two
budgets meet exactly, as they do in the chip, where the path runs from a flop
of the measurement bank to flops of the power unit and the detectors. The
least hold slack through logic is +0.1 ps (``gdf_fsm``, slow corner).

The channelizer units ``gdf_chz_a_sum0``,
``gdf_chz_meas_branch``, ``gdf_chz_c`` and ``gdf_chz_b_rail`` have no layout
run on the release RTL or later. The ``gdf_pwr`` run peaked at 19.5 GB in
detailed routing.

The fast library of the simple cells is a later release than the slow one,
and its XOR, XNOR and half-adder cells have a third, non-unate arc from each
input. OpenSTA drops that arc at the fast corner (STA-1111). One XOR2xp5
between flops read a fast-corner hold path 1.2 ps longer with both corners
loaded than with the fast library alone, so a hold slack of a few
picoseconds through such cells can read slightly optimistic.
