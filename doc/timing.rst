Synthesis and timing
====================

The block is synthesized for ASAP7 with the stock OpenROAD flow scripts
(yosys with the slang frontend, then OpenSTA) at the product clock of
320 MHz. ASAP7 libraries work in picoseconds, so the clock is 3125 ps. Every
figure below was taken at the slow corner (SS, 0.63 V, 100 C, RVT cells)
on the synthesized netlist, before placement, with ideal clocks and no wire
parasitics.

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
  report.

The make targets are:

- ``make synth`` synthesizes the full design (``NUM_CHAINS=4``) and reports
  its timing;
- ``make synth-unit-<unit>`` (for example ``make synth-unit-pwr``)
  synthesizes one unit alone with ``NUM_CHAINS=1``;
- ``make pnr`` runs the full flow on ``gdf_top`` with ``NUM_CHAINS=1``.

Results land under ``build/syn``. The timing report of a run is
``build/syn/reports/asap7/gdf/<unit>_c<chains>/gdf_timing.rpt`` and the
cell statistics are in ``synth_stat.txt`` next to it.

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
placed design and times data pins only.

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

The mapping was compared once with the behavioural model in a random
Icarus simulation at the depth and width pairs the design uses, with no
mismatch, and the comparison did catch a wrapper that dropped the hold
copy. That bench is not in the repository, so no regression covers the
mapping yet.

Unit results
------------

Each unit was synthesized alone with ``NUM_CHAINS=1`` by
``make synth-unit-<unit>``. Cells counts the mapped standard cells and
macros. Slack is the worst setup slack at 3125 ps, over every path. The
last column is the worst path that starts and ends on a flop. A
level is one mapped cell on the path.

.. list-table::
   :header-rows: 1

   * - Unit
     - Make target
     - RTL commit
     - Cells
     - Macros
     - Worst slack (ps)
     - Worst register-to-register path
   * - ``gdf_csr``
     - ``make synth-unit-csr``
     - a105806
     - 15,756
     - 0
     - +1343
     - 12 levels, 641 ps
   * - ``gdf_evt``
     - ``make synth-unit-evt``
     - 600f384
     - 1,310
     - 0
     - +2051
     - 15 levels, 631 ps
   * - ``gdf_cca``
     - ``make synth-unit-cca``
     - 7f2c1c9
     - 1,790
     - 0
     - +1979
     - 15 levels, 495 ps
   * - ``gdf_fsm``
     - ``make synth-unit-fsm``
     - 600f384
     - 2,294
     - 0
     - +1706
     - 19 levels, 859 ps
   * - ``gdf_gcl``
     - ``make synth-unit-gcl``
     - 7f2c1c9
     - 2,508
     - 0
     - +1678
     - 22 levels, 876 ps
   * - ``gdf_ofd``
     - ``make synth-unit-ofd``
     - 4b46207
     - 66,739
     - 1
     - +808
     - 43 levels, 1766 ps
   * - ``gdf_dss``
     - ``make synth-unit-dss``
     - ed081b3
     - 28,989
     - 0
     - +1148
     - 35 levels, 1485 ps
   * - ``gdf_adc``
     - ``make synth-unit-adc``
     - 00d1d6d
     - 4,031
     - 0
     - +1593
     - 22 levels, 939 ps
   * - ``gdf_pwr``
     - ``make synth-unit-pwr``
     - a5594cb
     - 41,124
     - 11
     - +862
     - 39 levels, 1737 ps

Every unit run listed meets 3125 ps at the slow corner. The paths with the
least slack are these:

- ``gdf_pwr``: ``cfg_primary`` to the long-window group sums
  (``eng_group``), 38 levels. The primary-channel decode selects which
  blocks enter the 40 and 80 MHz groups, and the 37-bit accumulate follows
  in the same cycle.
- ``gdf_pwr``: the schedule index (``pwr_seq_index``) to the squares
  (``eng_sq_i_s1``, ``eng_sq_q_s1``), 39 to 41 levels. An 8-to-1 leg select
  feeds a 16 by 16 square in one stage.
- ``gdf_ofd``: ``cfg_ofd_thresh`` to ``ofd_rhs_p``, 41 levels. The 8-bit
  threshold multiplies the 32-bit power product in one stage.
- ``gdf_ofd``: the stage select (``ofd_stage_q``) to the correlator
  products (``ofd_ac``, ``ofd_bd``), 43 levels. The operand select and the
  signed multiply share one stage.
- ``gdf_dss``: ``cfg_dss_thresh`` to ``dss_rhs``, 32 levels. The threshold
  multiplies the 45-bit sum in one stage. Inside the chain engine the
  complex products (``dss_ac``, ``dss_bd``) take 35 levels.

The other units have at least 1.3 ns of slack. Their worst paths start at an
input port, so 625 ps of each is the port budget.

Not yet measured
----------------

- ``make synth-unit-chz`` did not finish. The channelizer tree with one
  chain was still in technology mapping (abc) after 38 minutes and the run
  was stopped, so ``gdf_chz`` has no figure.
- ``make synth`` (the full design, ``NUM_CHAINS=4``) was not run to the
  end, because a unit as large as ``gdf_ofd`` already spends about 12
  minutes in technology mapping. Instead, the full design was elaborated
  once by hand with ``GDF_SYNTH_MACROS`` and passed the flow's check for
  arrays over 4,096 bits. No make target runs that check yet.
- ``make pnr`` was not run, so there are no placed or routed figures, no
  hold figures and no fast-corner figures. Reset recovery and removal are
  only checked after placement.
- No netlist simulation was run. The macro models in ``syn/models`` are
  ready for it.
- Several units changed after their run (the RTL commit column gives the last
  commit the run read). Their figures must be taken again before sign-off.
