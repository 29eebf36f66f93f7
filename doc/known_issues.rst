Known issues
============

This is the one list of failing tests, missed targets, weaknesses and work
not yet done. Every failing test kept in the suite is also named in
``dv/known_failures.txt``, which the test runner reads so that a listed test
is reported apart and does not fail CI.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - ``ofd_at_restart``
     - STF already on the air at restart with PEAKS = 2 (reset value 1): two full template windows at the STF phase end at samples 31 to 46, 12 of 100 trials within 530 cycles, median 657, maximum 881; partial windows after the restart reached 68 of 100 (8-sample floor) and were not kept
   * - ``mutant-18``
     - survives and is waived: the line is only elaborated for chains beyond NUM_CHAINS, whose p2 sums the combine stage zeroes, so no output can see it; the eqy proof did not finish
   * - ``mutant-31``
     - survives and is waived: the line is never elaborated, because only stage A has three adder levels and it has exactly four second-level sums; the eqy proof did not finish
   * - ``top-cca-reaction``
     - 3 of the 68 steps that must hold an ED bit change it: with the level held at ED_THRESH - 1 dB after an idle step, subchannels 0 and 1 of the 2.4 GHz 40 MHz channel (primary 0) and subchannel 7 of the 160 MHz channel (primary 7) go busy once. Every reaction meets the window (busy at ED_THRESH + 1 dB at most 3.90 us). The cause was not isolated. The likely one is the spread of the reading itself: a full window holds about 60 leg samples of a noise-like OFDM signal per chain, common to the chains, so its reading has a standard deviation near 0.55 dB, and a 12 us step gives several independent chances to read 1 dB high. Fewer counted blocks after the gain writes that follow a step widen it further (see the weaknesses below). This is worked from the window length, not measured on its own. The scoreboard reports no divergence

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - target
     - best figure
     - make target
     - reason
   * - post-lock ADC RMS within 1.5 dB of TA
     - 4 of 1,010 packets outside on seed 1000, worst 3.03 dB, all at -24.4
       to -29.9 dBm; 5 of 1,010 on seed 5000, worst 2.62 dB, and 6 of 1,010
       on seed 6000, worst 2.78 dB, at -26.9 to -30.1 dBm except one at
       -54.8 dBm and one at -59.1 dBm (commit a52cb3f)
     - ``make top-lock-full``
     - the DC loop error that caused most outliers (35 of 1,010 before) is
       removed by the hold and restore of the DC estimate. These packets take
       their fine measurement at coarse step 1, where the ADC level sits a few
       dB below full scale. The probable cause is clipping below the
       saturation threshold inside the fine window, which reads the power
       low. It was not confirmed on these packets.
   * - measurement 20 MHz legs at most 0.4 us from the ADC (the architecture's
       first figure, which the second design review rebudgeted to 0.6 us)
     - 0.405 us (129.5 cycles) on every width and leg
     - ``chz-meas-latency``
     - the filter bank has the constant group delay of its symmetric 192-tap
       prototype (95.5 samples) behind 34 cycles of pipeline, and meets the
       0.6 us of the specification with 62.5 cycles to spare.
   * - 30 mutants with at most two waived
     - 28 caught, 2 waived
     - ``make mutants``
     - rows 18 and 31 are waived (lines that no output can see); their eqy
       runs did not finish

Weaknesses found by tests, probes or reasoning
----------------------------------------------

- With ``RFIC.SETTLE`` = 1023 a 40 MHz PPDU at -50 dBm is never locked on
  the current design: the machine goes LISTEN, COARSE, FINE and back to INIT
  4.8 to 5.3 us after entering FINE, twice in the 68 us PPDU. The same test locked at 10.17 us on the design
  before the neighbour-guard, flush and OBSS-PD changes of the state machine
  and event unit and the one-squarer change of the OFDM detector. With
  ``RFIC.SETTLE`` = 640 the lock moved from 7.53 us to 35.7 us. The outcome
  depends on the packet phase: one more register write before the PPDU, which
  moves its start by 2 cycles, gives a lock at 10.96 us. The design with the
  one-squarer change of the OFDM detector taken out behaves the same. Just
  before the first return to INIT, at 10.1 us, ``P20_POWER`` reads -53.75 dBm,
  far above ``LOSS_THRESH``. A short IGNORE entered on the neighbour block and
  left at once on ``nbr_quiet`` also ends in INIT and was not ruled out. The
  cause was not found (``top-review-ed-settle1023``,
  ``top-review-ed-settle640``). ``top-lock-settle-40`` (one packet phase,
  seed 94) locks its 40 MHz PPDU at -50 dBm per 20 MHz with ``SETTLE`` = 1023
  after 10.13 us.
- The lock time grows by about ``SETTLE`` - 64 cycles for every gain write
  before the lock, while the interface specification (RFIC gain port, Lock
  latency) allows that excess once. With ``SETTLE`` = 256, 640 and 1023 a
  level that needs a coarse step misses the limit on every width
  (``top-lock-settle-20`` to ``-160``), and at 1023 such locks come after the
  8 us L-STF, so the demodulator model finds no L-SIG. At 160 MHz a PPDU
  with every 20 MHz part at -10 dBm (-1 dBm in all) takes three coarse steps
  and locks at 5.19 us even with ``SETTLE`` = 64.
- With ``LOSS_HOLD`` = 0 a packet that saturates at step 0 counts LOSS and is
  taken again from INIT. The update in flight at the coarse step holds mostly
  noise from before the packet, reads below ``LOSS_THRESH`` and arms the
  loss, which is then fresh in COARSE (``top-loss-gain-step``, -57 dBm with
  ``LOSS_THRESH`` 8 dB below). The default hold of 1280 cycles hides it.
- With few counted blocks the long-window reading rests on one or two blocks
  of two samples per chain. The OFDM envelope over 0.1 us is common to the
  chains, so the reading spreads by several dB (one block: 10% below
  -5.8 dB), more than the 3 dB hysteresis. This is worked from the drop rule
  and not measured on its own; ``top-cca-reaction`` shows ED changes inside
  the hysteresis.

- The IGNORE bound of the interface specification (section Ignored packets)
  rests on a premise: the noise alone must read below the IGNORE loss level
  at the gain the packet left. The argument in the state machine notes (the
  packet set the gain, so the ADC noise lies more than 40 dB under it) is
  worked by hand. The bound also takes the leg delay (192 cycles) as the end
  of the packet's trace in the primary leg, while the minimum-phase leg
  response has a tail beyond its group delay that is assumed to be more than
  20 dB down by then. ``top-ignore-strong`` and ``top-ignore-bound`` measured
  the end of IGNORE 5.09 to 5.29 us after the signal end against the 5.49 us
  bound, at 20 MHz only, for SIG failures at -60 to +5 dBm, a SIG timeout, a
  watchdog on a -20 dBm noise burst and a 5 GHz DSSS packet at -20 dBm.
  The runs came within 0.2 us of the bound. Other widths and other register
  settings were not measured.
- The IGNORE reference takes only full short windows outside a settle. A
  transient that reads higher than the packet on such a window (a DC step at
  a gain write seen through the primary leg at 20 MHz, for example) would
  raise the reference, and a packet still on the air could then read 20 dB
  under it. IGNORE would end early and the packet would be acquired again
  from INIT. No test drives that case.
- An acquisition without a full window outside a settle keeps the reference
  at -2048, so its IGNORE is judged against ``LOSS_THRESH`` alone, as before
  the change, and can last until ``IGNORE_MAX``. With the default watchdog
  (24 us) and short window (0.8 us) a full window is expected in every
  acquisition, but this was not checked.
- A weaker packet that starts inside the IGNORE of a strong one and reads
  more than 20 dB under it ends that IGNORE when the strong packet ends. The
  machine then goes to INIT in the middle of the weaker packet, whose
  preamble has passed, so it is not received. Before the change it was not
  received either.
- The lock deferral for event queue room is reached in no top-level test,
  because the detector timing keeps the queue to ten entries. It is tested
  on the state machine bench (``fsm_lock_defer``), against the control
  model with the room drawn at random (``ctlm_fsm_random_1..4``, 8 to 19
  deferrals a run), proven with free detectors (``evq_bound``) and asserted
  in every top-level test.

- The long window drops every block whose measurement reaches a settle, over
  the whole 192-tap leg response. One gain write with the reset settle count
  drops 8 or 9 of the 30 blocks of the default ring, so after a step that
  triggers two writes the reading rests on few blocks (``top-cca-reaction``).
  Counting each dropped slot at the latest clean block instead was built and
  run once on the earlier tree: one block of two samples then weighed up to 13
  slots, and the test gave 25 errors. It was not kept.
- When every block of every active chain in the ring is dropped (settles
  following each other for 3 us), ``ed_dbm`` reads -2048 and gdf_cca reads
  the subchannel idle until a block is counted again. No test reaches it.
- The drop span is generated from ``dv/tests/cases/meas_coef.json`` by
  ``scripts/gen_pwr_tab.py``, and the detector spans and output centre are
  printed by ``scripts/meas_step_span.py``. A change of the prototype needs
  both rerun, and nothing checks that ``gdf_pwr_tab.vh``,
  ``gdf_det_defs.vh``, ``GDF_MEAS_LAT`` and the model constants follow.

- ``make top-neighbour-full`` (outside CI) was not run on the filter bank.
- The onset rules of the neighbour guard act on the rise only. A neighbour
  turn-on whose splatter alone lifts the primary window above the detect
  threshold while the neighbour still leads by less than the margin would
  count a DETECT. The directed neighbour tests at -82 to -20 dBm did not show
  it, and no test drives a turn-on steeper than the generator's.
- At a neighbour's abrupt turn-on the primary and neighbour legs are formed
  from the same short head of the shared prototype for about 100 cycles, so
  the neighbour's lead stays below the margin while the primary window has
  already risen. A float model of the bank and the event rules (40 MHz,
  primary 0, legacy OFDM on subchannel 1, 40 trials) gave RISE in 8 of 40 at
  -65 dBm and DETECT in 17 of 40 at -60 dBm. The directed neighbour tests at
  -82 to -20 dBm on the RTL counted no DETECT or RISE, and no rule was changed
  for it.
- With ``SHORT_WIN`` above 16 the neighbour hold (24 updates) was not
  derived. ``scripts/meas_step_span.py`` gives 21 updates at the default
  window, and only the default window was run.
- The update in flight in ``gdf_pwr`` at a gain write is referred with the new
  rho, so ``sub_dbm`` and ``p20_dbm`` of that one update read low by the gain
  step while ``short_full`` is high. ``gdf_evt`` waits it out for the rise. Loss
  can arm on it, and no test checks that.
- The adjacent measurement leg leaks a full OFDM neighbour about 28 dB down
  (``top-dir-neighbour-160``, subchannel 4 at -62 dBm, lead 24 dB on the
  primary), not the 35 dB of the band-noise figure, so the level guard alone
  does not block it. The rise reference rule does, as long as the neighbour
  started after the primary's reference.
- With ``SHORT_WIN`` above 24, the neighbour hold (24 updates) ends
  before the first post-settle samples have left the window. Only the default
  window (16) was run.
- The measurement-leg delay is 189.3 cycles against 192 (``chz-meas-latency``),
  so the tree has under three cycles of margin. Another pipeline stage in B',
  C' or D' would miss the target.
- A transmitter at the 802.11 spectral mask puts roughly -29 dB of its power
  into the adjacent 20 MHz (an estimate from the mask, not a run). The guard
  then sees the neighbour about 29 dB above the primary, 4 dB above the default
  margin. The test stimulus has no spectral shaping beyond its subcarriers.
- The measurement tree uses 88 multipliers per rail and chain, against 34 for
  the half-band tree it replaced. It maps to 715,907 cells a chain, against
  270,570 before (``make synth``, RTL commit a52cb3f).
- The p80 leg meets the -60 dBc error target with 0.15 dB to spare.
- Through a settle blank the OFDM plateau test runs on as few as a quarter of
  its window terms (4 of 16 at the defaults). Its noise rejection is weaker
  there than on a half-valid window, and the template test and the plateau
  length are what keep a settle from adding up to a false detection.
- The detectors' settle span assumes a monotone gain change inside the
  settle count. An RFIC transient that overshoots would disturb more
  samples.
- ``a_fill`` of the power engine checker fails after a swap to a shorter
  ``SHORT_WIN``, because the fill counts restart only at the next
  ``meas_valid`` while the new window length applies at once. The engine
  itself restarts its windows, so this looks like a checker fault. It was
  seen from ``top-evq-burst`` with ``--short_win=8`` and ``--short_win=4``.
- Two relock pulses must be at least L apart, because a relock pulse replaces
  a relock window that is still open.
- The stream rules merge tags. A reception whose lock and close fall in the
  window of one beat, or whose beats are all dropped under backpressure,
  shares its ``START`` and ``tlast`` beat with the tags of the neighbouring
  reception, and a demodulator cannot tell the two apart on that beat. This
  follows from the interface rules, not from an RTL fault.
- The pairing of ``rx_start`` and ``rx_end`` is proven as safety, and an
  open reception is proven to end when ``ENABLE`` falls (``fsm_pair``).
  That it ends at the reported PPDU end is not proven, because that end has
  no bound in cycles.
- Verilator 5.052 reads the first instance's signal for ``$past()`` inside a
  generate loop. The checkers keep explicit previous-value registers instead.
- Counter saturation is tested at 4 bits on the counter bank, not on the
  32-bit counters of the register block, which have no preset path. Their
  saturation cover points are excluded.
- ``make ci`` runs the tests of the coverage set only in the coverage build,
  which is compiled at ``-O1`` with coverage counters. A fault that shows only
  in the ``-O2`` ordinary build, such as a compiler or Verilator optimisation
  fault, would not be seen there. ``make test`` still runs every test on the
  ordinary builds.
- The top-level scoreboard does not compare ``tdata`` of legs outside the
  operating channel, nor of beats within 1300 cycles of a reset or a change of
  width or primary, because the specification leaves those samples undefined.
  It runs on the four-chain build only.
- The whole-block model is composed from the unit models and shares their
  reading of the design notes. A fault that a unit note and its unit model
  share is not caught at the top. ``top-cca-reaction`` and the neighbour
  tests are such cases: the model predicts the same CCA transitions as the
  design, so that failure comes from the notes, not from a unit that departs
  from its note.

- ``top-sweep`` starts its idle checks after a reception or a secondary-only
  packet one settle count and one 32-cycle block past one long window, because
  of a release delay that ``top-cca-release`` showed with the half-band
  measurement tree. With the minimum-phase tree ``top-cca-release`` passes
  (at most 3.55 us), and the sweep check was not tightened again. Its busy checks and the refill
  check use the plain window.
- At 20 MHz the sweep's packet on the slot outside the channel is only checked
  for an idle ED bitmap and idle secondaries. The neighbour block covers only
  in-channel subchannels, and the specification says nothing about a
  preamble that leaks through from outside the channel.
- An interferer just outside the operating channel at -80 to -70 dBm (CW 7 to
  12 MHz past the edge, or QPSK at 10 Msym/s centred 10 MHz past it) raised
  DETECT on the primary on noise, and once a lock, although DET_THRESH is
  -85 dBm. The leg rejection of such a signal looks nearer 10 to 15 dB than the
  22 dB above. The long sweep keeps its interferers at -88 to -83 dBm, and
  even there one combination of nine tried (80 MHz, primary 0, QPSK at
  -50 MHz and -83.4 dBm with a CW at +51.49 MHz) counted DETECT three times on
  noise and never settled in LISTEN, so ``make top-sweep-full`` fails there.
  The model agrees with the design in both cases. ``top-outside-20``, ``-40``
  and ``-80`` (one interferer at a time, -70 dBm, CW 5 to 15 MHz past the
  edge and QPSK centred 10 MHz past it, primary at that edge, gain at step 0
  after a swap) saw no DETECT, RISE or lock, with CW at 5, 10 and 15 MHz on
  main commit 7f716c0 and every 2.5 MHz after this round's state machine
  and power changes, so the case above needs something these tests lack.
- The random test keeps ``ENABLE`` low for at least L + 1 us, because the
  stream monitor allows one ``TS`` jump per fall of ``ENABLE``. Short
  ``ENABLE`` pulses are not drawn.
- The RFIC model draws a new DC offset at every gain write, whether or not the
  gain setting changed, rather than one offset per gain setting.
- The sweep, CCA and random tests compare ports against the whole-block model
  only through the scoreboard of the environment. Without it they check the
  rules listed in the top-level verification notes.

- Synthesis reads the design with the yosys Verilog frontend, while lint,
  elaboration and every simulation read it with slang and Verilator. Only the
  channelizer's reading was compared bit-exact (``make
  synth-frontend-check``). The other units are covered only by the netlist
  check. The yosys frontend reports a latch on the loop variable ``state`` of
  ``gdf_gcl_chain``, which nothing reads after the loop.
- The netlist check (``make gate``) checks zero lanes on a zero ADC input, so
  it catches unknown or stuck lanes in the netlist but not a wrong
  coefficient. It runs on the one-chain netlist only. Only its short form
  (``make gate-short``, 390 cycles after reset) was run on the netlist, so the
  swap after ``COMMIT`` and the stream beats were not checked at gate level.
  The full run would take several hours in Icarus.
- Timing before placement sees nets between kept modules unbuffered. A high
  fan-out net at the top level (the swap strobe, the configuration fields)
  carries its full load on one driver until placement buffers it.

- The measurement-tree review found cases that are not fixed (design review
  rows R3-3 and R3-7 to R3-10): content at a subchannel edge leaks at
  24 to 28 dB, the template loses 0.5 to 1.0 dB on outer 160 MHz legs, the
  settle blank is derived from a turn-on step, and the leg delay exceeds 192 cycles under a
  40 ppm offset at 5.8 GHz. These figures come from a rebuild of the earlier
  levels, not from runs of the filter bank. The bank's legs are symmetric, so
  the relock history places each block at the centre of its energy and needs
  no window offset.
- The leg power reading depends on the spectrum (``scripts/gen_chz_coef.py``
  and ``chz-filters-meas``, rows R3-4 and R3-6). Legacy OFDM reads +0.00 to
  +0.10 dB and L-STF tones +0.08 to +0.18 dB, but HE-STF tones read -0.28 to
  -0.44 dB and a filled HE subchannel -0.36 to -0.49 dB. An HE relock therefore
  reads 0.46 to 0.52 dB differently from the L-STF lock at the same power, and
  an HE step to the ED threshold plus 1 dB reads about 0.45 dB short. The
  testbench sends no HE tone set, so no test shows either.
- The neighbour guard can open at the onset of a strong neighbour packet,
  because only the end is covered by the 1.2 us hold (design review row
  R3-1).
- The settle mask of ``gdf_dss_chain`` treats a gain event exactly 15
  cycles after a restart as near the restart, so the samples ahead of its
  blank are tainted. The DSSS note and the control model stop one cycle
  earlier, because the flush loads the age counter with 0 where 1 would count
  that cycle (``gdf_ofd_chain`` loads 1). No test sees a different ``detect``.

Not yet done
------------

- The four-chain design is not timed flat, because it does not fit in the
  machine's memory (the standalone OpenSTA was stopped at 16.8 GB in the
  timing update). ``make synth-timing-hier`` times the two channelizer trees
  alone and the rest of the design with timing models in their place. The
  models take one input slew per pin, the worst seen in the top. On the
  one-chain netlist the method gave the flat figures to within 1.6 ps, but
  a path into a tree whose input sees a better slew than the worst one is
  read slightly pessimistic.
- The least four-chain margin after the reset fix is +325 ps (main commit
  d810f34, ``make synth-timing-hier``), from ``csr_enable`` through the swap
  strobe into the gain control of a chain, with both nets unbuffered before
  placement. It was not checked after placement.
- The four-chain design is 5.0 million cells (5,019,773 at main commit
  d810f34) against the architecture's estimate of several hundred thousand.
  The measurement and data trees are 4.45 million of them (see the synthesis
  and timing notes, section "Area").
- ``make pnr``, the slow and fast corners after routing, hold and reset
  recovery checks were not run.
- ``make coverage`` and ``make ci`` were not run from a clean tree on 8 cores
  after the CI changes. The CI time of the README is an estimate from the CPU
  time of each stage, measured with two jobs on a loaded machine (see the
  coverage notes, section "CI time").
- ``make synth-unit-chz`` with the current settings was stopped before it
  finished, to free the cores for the full-design runs. The channelizer has
  no one-unit figure.
- The arithmetic of ``gdf_pwr`` is not yet time-shared over the 16 cycles of
  a sample. The analysis and the estimated savings are in the synthesis and
  timing notes, section "Time-shared arithmetic in the detectors and the
  power unit". The template correlation of ``gdf_ofd_chain``, the multiplier
  and Barker filter of ``gdf_dss_chain`` and the decision stages of
  ``gdf_ofd`` are time-shared (``gdf_ofd`` from 33,506 to 17,339 cells at one
  chain, ``make synth-unit-ofd``, the whole unit from 86,135 to 46,852).
- Two multipliers of the detectors stay parallel. The complex multiplier of
  ``gdf_ofd_chain`` keeps four real 16 by 16 bit products, because its 18
  real products a sample must end in cycle 9 for the window sums. Three
  multipliers would fit that schedule and two would not, and three were not
  tried. The 8 by 45 bit threshold product of ``gdf_dss`` is used once a
  symbol but falls one cycle after the symbol sum is final.
- The eqy proofs of mutant rows 18 and 31 (``dv/mutants/eqy/``) did not
  finish in the time tried.
