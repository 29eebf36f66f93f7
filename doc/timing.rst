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
- ``syn/timing.tcl`` loads the synthesized design and writes the timing
  report, with the worst path into each unit and on the paths that cross
  units.
- ``syn/stat_summary.py`` condenses the cell statistics by module.

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make synth``
     - the full design (``NUM_CHAINS=4``, or ``SYN_CHAINS``) and its timing report
   * - ``make synth-unit-<unit>``
     - one unit alone, ``NUM_CHAINS=1`` unless ``UNIT_CHAINS`` is given
   * - ``make synth-area``
     - the cell summary by module of the last ``make synth``
   * - ``make gate``
     - the netlist check in Icarus (see below), after ``make synth SYN_CHAINS=1``
   * - ``make gate-rtl``
     - the same bench on the RTL
   * - ``make synth-frontend-check``
     - the channelizer as read by the synthesis frontend against the bit-exact tests
   * - ``make pnr``
     - the full flow on ``gdf_top`` with ``NUM_CHAINS=1``

None of these run in CI. Results land under ``build/syn``. The timing report
of a run is ``build/syn/reports/asap7/gdf/<design>_c<chains>/gdf_timing.rpt``
and the cell statistics are in ``synth_stat.txt`` next to it.

Synthesis strategy
------------------

Three settings in ``syn/config.mk`` let the four-chain design map in 38
minutes (``make synth``, two cores):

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

Port budgets
------------

Every port other than the clock gets a maximum delay of 625 ps (a fifth of
the period) and a minimum delay of 20 ps, on inputs and outputs alike. The
ADC, RFIC, demodulator, MAC and APB sides are assumed to register the
signals on their own side.

There is one timing exception. ``rst_n`` is a false path from the port,
because it is asynchronous and enters through the reset synchronizer
(``gdf_reset_sync``). The synchronizer output is timed from its own flop.

In a unit run the unit's ports take the same budgets. The figures then show
the unit's own logic, and a path that crosses a unit boundary in the top is
only seen in ``make synth``.

Before placement the reset nets are unbuffered and drive every flop from
one pin. The report therefore leaves recovery and removal checks to the
placed design and times data pins only. Nets between kept modules are not
buffered by abc either, so a high fan-out net at the top level (the swap
strobe, the configuration fields) is timed with its full load on one driver
and reads pessimistic until placement buffers it.

Full design
-----------

``make synth`` maps ``gdf_top`` with four chains. Before the changes above,
the flat run (slang frontend, speed script, RTL commit 03af850) spent 44
minutes in generic synthesis and was stopped after 18 minutes of technology
mapping, 62 minutes in all, without a netlist. A flat run with the yosys
frontend and the area script (RTL commit 9b595b3) reached technology mapping
after 54 minutes and was stopped there, because no parameterized module had
kept its hierarchy. ``syn/keep_hierarchy.tcl`` fixes that. Neither flat run
gives a before figure.

.. list-table::
   :header-rows: 1

   * - Run
     - RTL commit
     - Cells
     - RAM macros
     - Worst setup slack (ps)
     - Synthesis time
   * - ``make synth`` (four chains)
     - 61daad4
     - 3,428,820
     - 69
     - not finished
     - 38 minutes
   * - ``make synth SYN_CHAINS=1``
     - 1da3991
     - 952,065
     - 28
     - -30435
     - 38 minutes

Both netlists were written. The timing step of the four-chain run was still
running at the time of writing, so it has no slack figure, and the paths by
unit and across units are not reported here. The netlists carry signed port
declarations from the yosys frontend, which the OpenSTA reader refused on
the first attempt. ``make synth`` now drops the keyword before the database
step.

The one-chain run fails setup by 30,435 ps. Its worst path, and the worst
register-to-register path (-30,069 ps), start at the reset synchronizer
output. That net drives 17,970 loads from one INVx3 and takes 27,308 ps
before it enters data logic of ``gdf_csr`` (the gating of ``prdata``,
``pready`` and the counter bank by the synchronized reset). No timing
exception was added. The fix is in the RTL, and it was not made in time:
``gdf_csr`` must take a registered copy of the synchronized reset for its data
logic, so that the reset tree only drives reset pins, which placement
buffers and which are timed as recovery and removal.

Apart from that net every unit meets 3125 ps in the one-chain run. The
figures are the worst path ending in each unit and on the crossing paths
that ``gdf_timing.rpt`` had written when these notes were written (``make
synth SYN_CHAINS=1``, RTL commit 1da3991). The configuration fan-out
starts at ``csr_enable`` in most units.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack (ps)
     - Levels
     - Start
   * - into ``u_adc`` and top-level flops
     - +2019
     - 9
     - ``u_csr/csr_enable``
   * - into ``u_cca``
     - +2004
     - 12
     - ``u_csr/csr_enable``
   * - into ``u_chz``
     - +1935
     - 12
     - ``u_csr/csr_enable``
   * - into ``u_csr``
     - -30069
     - 18
     - ``u_reset_sync/sync_q[1]``
   * - into ``u_dss``
     - +1630
     - 17
     - ``u_csr/csr_enable``
   * - into ``u_evt``
     - +1932
     - 13
     - ``u_csr/csr_enable``
   * - into ``u_fsm``
     - +1788
     - 17
     - ``fb_rx_num`` (port)
   * - into ``u_gcl``
     - +1389
     - 27
     - ``u_csr/csr_enable``
   * - into ``u_ofd``
     - +1744
     - 16
     - ``u_csr/csr_enable``
   * - into ``u_pwr``
     - +1522
     - 36
     - ``u_pwr/pwr_seq_index``
   * - to output ports
     - -30435
     - 13
     - ``u_reset_sync/sync_q[1]``
   * - ``u_fsm`` to ``u_gcl`` (state machine to gain control)
     - +1722
     - 31
     - ``u_fsm/fsm_state_q``
   * - ``u_pwr`` to ``u_evt`` (power to events)
     - +2619
     - 11
     - ``u_pwr/pwr_p20_dbm_q``
   * - ``u_evt`` to ``u_fsm`` (events to state machine)
     - +2376
     - 15
     - ``u_evt/evt_loss_s2``
   * - ``u_ofd`` to ``u_fsm``
     - +2421
     - 15
     - ``u_ofd/ofd_detect``
   * - ``u_dss`` to ``u_fsm``
     - +2489
     - 13
     - ``u_dss/dss_detect``
   * - ``u_fsm`` to ``u_chz``, ``u_pwr``, ``u_cca``
     - +2268, +1979, +2337
     - 16, 20, 16
     - ``u_fsm/fsm_state_q``
   * - ``u_gcl`` to ``u_chz`` (theta)
     - +2440
     - 4
     - ``u_gcl/gcl_theta_q``

The ``u_csr`` fan-out rows of the report give the same paths as the rows
above, plus +1913 ps into ``u_fsm`` and +1646 ps into ``u_pwr``. Its
``u_csr`` to ``u_adc`` row reads "unit not in this design", because the ADC
instances sit in a generate block and ``syn/timing.tcl`` groups them with the
top-level flops (first row). The gain control to RFIC port path has
+2303 ps (4 levels, ``gcl_lna_q`` to ``rfic_lna_state``), the state machine
to MAC port path +2403 ps, and the worst path through the swap strobe
``fsm_swap`` +1389 ps (27 levels, into ``u_gcl``).

Area
----

The channelizer is most of the design. In the one-chain run the data tree
takes 396,271 cells and the measurement tree 270,570, together 70% of the
952,065 cells, and each further chain adds both again. The architecture's
estimate of several hundred thousand cells for four chains is exceeded
several times over.

.. list-table::
   :header-rows: 1

   * - Module (one chain)
     - Cells
     - Flops
     - What dominates
   * - data stage A (``u_stage_a`` of ``gdf_chz_tree``)
     - 220,124
     - 14,557
     - 112 multipliers of 13 by 18 bits (two a multiplier slot, I and Q), the adder tree, and the 224-tap delay lines in flops
   * - data stage B
     - 75,669
     - 7,487
     - 28 multipliers of 17 by 18 bits and the 112-tap delay lines
   * - data stages C, D (primary), D (secondary)
     - 41,390 and 2 x 29,544
     - 3,543 and 2 x 3,319
     - 8 and 4 multipliers, delay lines and the slot selects
   * - measurement stage A
     - 56,380
     - 3,732
     - multipliers and delay lines, as in the data tree
   * - measurement stages B, C, D (2, 4 and 8 instances)
     - 33,399, 13,322, 11,763 each
     - 2,072, 980, 685 each
     - one stage per 40 and 20 MHz leg, mostly multipliers and delay lines
   * - ``gdf_ofd_chain``
     - 51,744
     - 2,063
     - the 16-tap template tree (64 small products every cycle) and the shared complex multiplier
   * - ``gdf_ofd``
     - 33,712
     - 1,090
     - normalizing shifters and four wide products of the decision
   * - ``gdf_dss_chain``
     - 34,022
     - 2,167
     - four parallel 18 by 18 products, the Barker tree, the sample and lag lines
   * - ``gdf_pwr_engine``
     - 29,477
     - 2,831
     - window sums, captured legs and group sums in flops, two squarer pairs
   * - ``gdf_csr`` with its counter bank
     - 9,948 and 10,740
     - 1,598 and 1,120
     - program and active copies and the read multiplexer; 35 counters of 32 bits with their incrementers
   * - ``gdf_chz_delay`` (p20 line), stream FIFOs, ``gdf_chz_theta``
     - 11,106, 6,153, 7,931
     - 2,063, 1,085, 414
     - delay lines and FIFO words in flops (arrays under 4,096 bits stay in flops); the theta multipliers

Arith counts full adders, half adders, XOR and majority cells. The per-module
counts, flops, arithmetic cells and flop share of every module come from
``make synth-area`` (``syn/stat_summary.py`` over ``synth_stat.txt``).

The stage A time-sharing factor is only two (``PERIOD = 2``), because stage A
runs at the full sample rate. The largest area lever is therefore the
measurement tree (a 35 dB tree per 20 MHz leg, eight D stages a chain) and
the polyphase stage A structure, not the flops. The measurement tree is
being redesigned by its owner and was not changed here.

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
   * - ``gdf_ram_sp``
     - ``fakeram7_256x32``
     - every depth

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
128x32, 128x84, 186x128, 186x32, 487x128, 487x32, 512x22, 512x32, 63x128),
one shape on the 32-word tile (20x60) and three shapes of ``gdf_ram_sp``
(256x32, 600x40, 100x16), which no unit instantiates today. The bench caught
each of three faults applied to copies of the wrapper and of a macro model
(the hold copy dropped, a macro returning the new word on a collision, the
single-port wrapper loading its hold copy on a write).

Netlist check
-------------

``make gate`` simulates the synthesized netlist of the one-chain build
(``make synth SYN_CHAINS=1``, the ``make pnr`` size) in Icarus with the
platform's RVT cell models, its ``empty.v`` and the macro models of
``syn/models``. The four-chain netlist is too slow for Icarus. Every flop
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

``make gate`` was started on the one-chain netlist of RTL commit 1da3991 and
had not finished at the time of writing, so the netlist check has no result
yet. ``make gate-rtl`` passes on the RTL (RTL commit 4cd3913).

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
     - 1da3991
     - 1,513
     - 0
     - +2130
     - +2630
     - hold counter
   * - ``gdf_cca``
     - 86b0fe7
     - 2,173
     - 0
     - +2075
     - +2742
     - threshold difference
   * - ``gdf_fsm``
     - 1da3991
     - 2,729
     - 0
     - +1707
     - +2228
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
figures are taken from the full-design runs below.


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

