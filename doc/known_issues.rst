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
   * - ``mutant-18``
     - survives and is waived: the line is only elaborated for chains beyond NUM_CHAINS, whose p2 sums the combine stage zeroes, so no output can see it; the eqy proof did not finish
   * - ``mutant-40``
     - survives and is waived: the mutated line is the reset value of ``ofd_clean``, which no sample can see, because the block leaves reset with ``CTRL.ENABLE`` at 0, which flushes every OFDM chain (flush = restart | clear | !enable) and loads the same zeros before the first sample is taken; no eqy proof, because the equivalence holds only with the flush that the top drives
   * - ``top-cca-settle-idle``
     - with ``RFIC.SETTLE`` 1023 the INIT write after each ignored -50 dBm PPDU empties the long window of every chain, and by the Validity rule CCA reads busy with nothing on the air (1,772 busy cycles in six rounds). Holding the last window's state instead (tried on RTL commit 461439e) broke ``top-review-ed-settle1023`` and ``top-review-ed-interferer-settle1023``, whose ED must turn busy within one window while the settles of the packet's own gain steps empty the window, so it was taken out
   * - ``top-cca-reaction``
     - 2 of the 68 steps that must hold an ED bit change it: with the level held at ED_THRESH - 1 dB after an idle step, subchannel 1 of the 2.4 GHz 40 MHz channel (primary 0) and subchannel 7 of the 160 MHz channel (primary 7) go busy once, 9 to 10 us into the step. Every reaction meets the window (busy at ED_THRESH + 1 dB at most 3.90 us). The blocks dumped from the reference model, which the design matches, show all 30 blocks of every chain counted and no gain write in the step. The 3 us reading of the OFDM signal, which is common to the four chains, has a standard deviation of 0.37 to 0.45 dB there and reaches ED_THRESH. A ring long enough to hold the reading does not fit in the one-window reaction (design review row R6-2). The scoreboard reports no divergence

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - target
     - best figure
     - make target
     - reason
   * - measurement 20 MHz legs at most 0.4 us from the ADC (the architecture's
       first figure, which the second design review rebudgeted to 0.6 us)
     - 0.405 us (129.5 cycles) on every width and leg
     - ``chz-meas-latency``
     - the filter bank has the constant group delay of its symmetric 192-tap
       prototype (95.5 samples) behind 34 cycles of pipeline, and meets the
       0.6 us of the specification with 62.5 cycles to spare.

Weaknesses found by tests, probes or reasoning
----------------------------------------------

- The 1,000-packet lock and post-lock RMS runs at 20 MHz (``make
  top-lock-full``) ran on RTL commit 6204321, before the 6.4 us lock
  deadline, the 16 dB neighbour margin and the neighbour-seen rule of the
  state machine. They were not repeated on this revision; the CI shards
  (``top-lock``, ``top-lock-40``, ``-80``, ``-160``) pass on it.
- The 1,000-packet lock runs at 40, 80 and 160 MHz (``make top-lock-full-40``,
  ``-80``, ``-160``) ran on the RTL of commit 5c40962, before the DC
  acquisition. They met the lock target and missed the post-lock RMS target
  on 2 to 7 packets a seed, at -31 to -27 dBm and -61 to -56 dBm, the same
  cause as the earlier 20 MHz misses. With the acquisition the eight shards
  that held the nine packets of seed 1000 (1,012 packets) had none outside
  (worst 0.83 dB). The full runs at these widths were not repeated.
- The lock bound of the interface specification (RFIC gain port, Lock
  latency) was 4.8 us plus one settle excess, (``SETTLE`` - 64) cycles, which
  no design that measures after each gain write can meet because every write
  waits its own settle count. It is now 4.8 us plus (``SETTLE`` - 64) cycles
  for each gain write before the lock, and never more than 6.4 us, which
  leaves the demodulator the 1.6 us of L-STF it needs. A 6.4 us lock
  deadline from the start of the acquisition refuses later packets
  (``top-lock-settle-20`` to ``-160``, ``top-lock-settle-strong-160``).
- The lock deadline cannot see the first L-STF sample, so a lock close to
  it leaves the demodulator 1.6 us less the delay from that sample to the
  start of the acquisition (at least ``SAT_THRESH`` cycles for a saturating
  packet, about 1 us for a weak packet found by detect) and is lost at its
  SIG. Only a PPDU whose limit lies past 6.4 us (``SETTLE`` above 192) can
  come that close. ``top-lock-settle-40`` to ``-160`` show it at
  ``SETTLE`` = 1023 and -82 dBm (locks at 6.77 to 6.93 us, each counted as
  SIG_FAIL). Loading the timer with a fixed lead would not bound a packet
  that clips only on its peaks or a weak one that detect finds late, so it
  was not done.
- A PPDU whose L-STF ends inside the settles of its coarse steps is never
  detected, so it is given up on the watchdog (24 us at reset) and counts
  WATCHDOG, not at the lock deadline with LOCK_LATE. ``top-lock-settle-strong-160``
  shows it at ``SETTLE`` = 640. Giving up every 5 GHz acquisition at the
  deadline would end it sooner, but it would also count a late DSSS detection
  in 5 GHz or a noise burst as LOCK_LATE, so it was not done.
- The lock deadline runs from the start of each acquisition, so an
  acquisition restarted inside a PPDU (INIT after an IGNORE that ended early)
  can still lock on an OFDM detection of the data and end on SIG failure. No
  current test shows it. On an earlier tree it happened at ``SETTLE`` = 640
  (design review R4-5).
- A level held 1 dB under ``ED_THRESH`` sets its ED bit on a reading at the
  threshold (about 0.4 dB standard deviation, so Q(2.5) = 0.6% a reading and
  some 333 independent readings a millisecond) and keeps it to the end of the
  signal, because clearing needs a reading ``HYST`` (3 dB) under the threshold.
  By that estimate about 87% of 1 ms signals at ``ED_THRESH`` - 1 dB latch
  busy, and a level at ``ED_THRESH`` - 2 dB entered from busy latches idle
  alike. This is the cause of the ``top-cca-reaction`` failures. A rule taking a
  state change only after two consecutive updates past the threshold was not
  tried, because busy at ``ED_THRESH`` + 1 dB already takes up to 3.90 us of
  the 4 us window (one 0.1 us block to spare) and 4.075 us on seed 271.
- The spread of the long-window reading also shows on other seeds of
  ``top-cca-reaction`` (this revision): seed 171 gave one ED change in a
  hold, and seed 271 gave three and one busy reaction at ED_THRESH + 1 dB of
  4.075 us (5 GHz, 80 MHz, primary 0, subchannel 0), past the 4 us window. The
  reaction and the holds both sit at the edge of what a 3 us reading of the
  testbench OFDM allows (design review row R6-2).
- With few counted blocks the long-window reading rests on one or two blocks
  of two samples per chain. The OFDM envelope over 0.1 us is common to the
  chains, so the reading spreads by several dB (one block: 10% below
  -5.8 dB), more than the 3 dB hysteresis. This is worked from the drop rule
  and not measured on its own. The ED changes of ``top-cca-reaction`` come
  with every block counted, so they do not show it.

- The IGNORE bound of the interface specification (section Ignored packets)
  rests on a premise: the noise alone must read below the IGNORE loss level
  at the gain the packet left. The argument in the state machine notes (the
  packet set the gain, so the ADC noise lies more than 40 dB under it) is
  worked by hand. The bound also takes the leg delay (192 cycles) as the end
  of the packet's trace in the primary leg, while the minimum-phase leg
  response has a tail beyond its group delay that is assumed to be more than
  20 dB down by then. ``top-ignore-strong`` and ``top-ignore-bound`` measured
  the end of IGNORE 5.15 to 5.31 us after the signal end against the 5.49 us
  bound at 20 MHz, for SIG failures at -60 to +5 dBm, a SIG timeout, a
  watchdog on a -20 dBm noise burst and a 5 GHz DSSS packet at -20 dBm.
  ``top-ignore-bound-40``, ``-80`` and ``-160`` measured 5.20 to 5.30 us for
  the same causes (without the 0 and +5 dBm SIG failures), each on one
  primary drawn from the seed. Every run came within 0.2 us of the bound.
  Other register settings were not measured.
- The IGNORE reference takes only full short windows outside a settle. A
  transient that reads higher than the packet on such a window (a DC step at
  a gain write or at the DC load after it, seen through the primary leg at
  20 MHz, for example) would raise the reference, and a packet still on the air could then read 20 dB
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
  drops 8 or 9 of the 30 blocks of the default ring. Counting each dropped
  slot at the latest clean block instead was built and run once on the
  earlier tree: one block of two samples then weighed up to 13 slots, and
  ``top-cca-reaction`` gave 25 errors. It was not kept.
- When every block of every active chain in the ring is dropped (settles
  following each other for 3 us), ``ed_dbm`` reads -2048 and gdf_cca reads
  the subchannel idle until a block is counted again. No test reaches it.
- The drop span is generated from ``dv/tests/cases/meas_coef.json`` by
  ``scripts/gen_pwr_tab.py``, and the detector spans and output centre are
  printed by ``scripts/meas_step_span.py``. A change of the prototype needs
  both rerun, and nothing checks that ``gdf_pwr_tab.vh``,
  ``gdf_det_defs.vh``, ``GDF_MEAS_LAT`` and the model constants follow.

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
  -65 dBm and DETECT in 17 of 40 at -60 dBm. On the RTL,
  ``top-dir-neighbour-onset`` (36 turn-ons at -65, -60 and -55 dBm) and the
  directed neighbour tests at -82 to -20 dBm counted no DETECT or RISE, so no
  rule was changed for it. The testbench packets may start less abruptly
  than the model's, which was not checked.
- With ``SHORT_WIN`` above 16 the neighbour hold (24 updates) was not
  derived. ``scripts/meas_step_span.py`` gives 15 updates at the default
  window and margin, and only the default window was run.
- A transmitter at the limit of the 802.11 transmit spectrum mask reads 25.75
  dB above its splatter in the adjacent subchannel's leg for a 20 MHz PPDU,
  23.0 dB for 40 MHz and 21.5 dB for 80 MHz, against one 20 MHz part
  (``top-dir-neighbour-wide-160``). The default margin of 16 dB leaves 5.5 dB
  for the 80 MHz case, about 3.4 standard deviations of the difference of two
  short-window readings. A neighbour with more splatter than the mask allows,
  or one that clips the ADC at a high gain, can come within the margin. A
  primary packet next to a neighbour more than 16 dB stronger is not
  received.
- The neighbour hold counts down through the refilling windows after a gain
  write, and only a running hold is restarted by a refilling window over the
  margin. A neighbour whose hold has run out before its refilling windows
  hold a sample, and which ends before they are full, is blocked only by the
  level rule on the full windows that follow.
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
- On the earlier measurement tree an interferer just outside the operating
  channel at -80 to -70 dBm raised DETECT on noise. The filter bank rejects
  anything 10.47 MHz or more from a leg centre by at least 41.3 dB, and
  ``top-outside-20``, ``-40`` and ``-80`` (CW every 2.5 MHz from 5 to 15 MHz
  past the edge and QPSK at 10 Msym/s centred 10 MHz past it, -70 dBm) count
  no DETECT, RISE or lock.
- With ``OFDM.PEAKS`` = 2 the template needs a second full window at the STF
  phase after every restart, so detection after a coarse step comes up to
  0.8 us later than with the reset value 1 (samples 31 to 46 after the
  restart, ``ofd_at_restart``), and it can come after the digital loop has
  settled. The ``top-lock`` line of ``dv/tb/tests.list`` with ``--peaks=2``
  locked 99 of 100 packets of the range within 4.8 us (one at 5.04 us,
  -30.7 dBm), against 100 of 100 at ``PEAKS`` = 1 on the same seeds. That
  meets the 99% target only at its edge, and no larger run was made.
- A signal in the primary that is acquired but never received (an
  interferer above ``DET_THRESH``, for example) holds IGNORE for as long as it
  reads at or above the IGNORE loss level, up to ``IGNORE_MAX`` (5.5 ms).
  Only a saturation edge or a relative rise 6 dB over the capture reference
  takes a packet in that time. This follows from the interface specification
  (section "Ignored packets"). ``top-dir-sweep-carry`` shows it with a
  -80 dBm interferer carried into the primary, and IGNORE then ends 5.16 us
  after the interferer, within the 5.49 us bound.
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

- The DC load after a settle is skipped by detect, rise and loss of
  ``gdf_evt`` only. The OFDM and DSSS detectors, the digital gain loop, the
  IGNORE reference and the long-window ED blocks take the windows around the
  load as they come. No test showed an effect, but none measured one either.
- With CFO the L-STF leaks into the 256-sample DC acquisition. At ``BW`` = 20
  and -236 kHz the residual offset at the lock is -19.8 dBc of TA on average
  (at most -16.0 dBc), against -27.2 dBc with ``DC_ACQ`` = 0, while the
  post-lock RMS error does not change (ADC notes, Limits of the acquisition).
  Skipping the acquisition after the fine write was not done.
- The fine window after a coarse step still holds samples from before the DC
  load (``cmd_fine`` at *e* + 496, first clean window near *e* + 753). Waiting
  for a clean window would cost about 270 cycles per coarse step of the lock
  budget, so it was not done (ADC notes, Limits of the acquisition).
- The settle blank of the detectors is derived from a turn-on step (design
  review row R3-8). A -30 dB coarse step was not run against it on the
  filter bank.
- The leg power reading depends on the spectrum (``scripts/gen_meas_coef.py``
  and ``chz-filters-meas``, rows R3-4 and R3-6). Legacy OFDM reads 0.00 dB and
  L-STF tones +0.04 dB, but HE-STF tones read -0.44 dB and a filled HE
  subchannel -0.47 dB, because the prototype is in its transition from
  7.5 MHz. An HE relock therefore reads about 0.48 dB differently from the
  L-STF lock at the same power, and an HE step to the ED threshold plus 1 dB
  reads about 0.47 dB short. The testbench sends no HE tone set, so no test
  shows either.
- The neighbour guard can open at the onset of a strong neighbour packet,
  because only the end is covered by the 1.2 us hold (design review row
  R3-1).
- The settle mask of ``gdf_dss_chain`` treats a gain event exactly 15
  cycles after a restart as near the restart, so the samples ahead of its
  blank are tainted. The DSSS note and the control model stop one cycle
  earlier, because the flush loads the age counter with 0 where 1 would count
  that cycle (``gdf_ofd_chain`` loads 1). No test sees a different ``detect``.

- The channelizer split costs area where a leaf is mapped on its own: stage
  A maps to 186,651 cells in its parts against 140,490 as one module, and
  stage B to 110,389 against 75,070. With every leaf kept the four-chain
  design came to 2,551,123 cells (``make synth``, RTL commit 4c77337), so the
  full design now maps each data-tree stage as one module (2,363,785 cells at
  9955895), while the layout units are still mapped one by one. The growth
  comes from the delay-driven mapping step of the abc script; an area-only
  mapping, tried by hand on flat netlists, left the split within 4% to 8% of
  one module, but it was not adopted because it changes every unit.

- The port delays of a unit laid out alone are taken from the clock of the
  first register that OpenSTA lists, wherever the clock tree puts it. A flop
  of the unit whose clock arrives earlier than that reference sees its input
  hold check read optimistic by the difference, which is bounded by the
  spread of clock arrival over the unit's flops. In the routed
  ``gdf_chz_a_sum1``, ``report_clock_latency`` over both corners together
  gives 90.2 ps to 180.2 ps. The spread within one corner was not measured.
  The skew between the reference flops of two neighbouring units in the chip
  is not budgeted and is left to the clock tree of the chip.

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
- The four-chain margin is +844.0 ps before placement (``make
  synth-timing-hier``, RTL commit 9955895). It was not checked after
  placement, and the neighbour-seen path added after that commit was not
  synthesized.
- The data tree stages B to D keep their time-shared generic multipliers.
- ``make pnr`` lays out the one-chain build unit by unit. On this revision
  13 units meet every layout check at both corners: ``gdf_reset_sync``,
  ``gdf_cca``, ``gdf_evt``, ``gdf_fsm``, ``gdf_gcl``, ``gdf_adc`` and the
  channelizer units ``gdf_chz_meas_seq``, ``gdf_chz_b_seq``,
  ``gdf_chz_meas_seg``, ``gdf_chz_tree_rot``, ``gdf_chz_a_out``,
  ``gdf_chz_meas_rot`` and ``gdf_chz_a_sum1`` (synthesis and timing notes,
  section "Layout"). ``gdf_csr`` and ``gdf_dss`` met on earlier RTL with the
  earlier port delays and were not laid out again. The power unit, the OFDM
  detector and the eight larger channelizer units have no layout run.
- The fast library of the simple cells has a non-unate arc on XOR, XNOR and
  half-adder cells that the slow library lacks, and OpenSTA drops it at the
  fast corner. A fast-corner hold slack of a few picoseconds on a path
  through such cells can read slightly optimistic (about 1 ps per cell in a
  one-cell test).
- The two chain combiners of ``gdf_pwr`` are not shared, because one
  combiner would move ``long_valid`` by three cycles, and the two log
  converters of an engine are not shared, because a sample that closes a
  long block needs 17 conversions in its 16 cycles (power notes, section
  "Resources"). The engine's flops (window sums, captured legs, group sums)
  stay in flops.
- The complex multiplier of ``gdf_ofd_chain`` keeps three real 16 by 17 bit
  products, because the 18 real products of a sample must end in cycle 9
  for the window sums and two multipliers would not fit.
- The eqy proofs of mutant rows 18 and 31 (``dv/mutants/eqy/``) did not
  finish in the time tried.
