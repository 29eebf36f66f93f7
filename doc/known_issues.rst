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
     - survives and is waived: the line is never elaborated, because no instance of gdf_chz_hb has three adder levels since stage A moved to gdf_chz_hb_const; the eqy proof did not finish
   * - ``top-lock-settle-20``, ``-40``, ``-80``, ``-160``
     - every gain write waits its own settle count, so with ``RFIC.SETTLE`` at 256, 640 and 1023 a level that needs a coarse step misses 4.8 us plus one settle excess, the limit of the interface specification (5 of 15 cases at 20, 40 and 80 MHz, 6 at 160 MHz, where a -10 dBm PPDU per 20 MHz takes three coarse steps and locks at 5.19 us even at the reset settle count); see the weaknesses below
   * - ``top-loss-gain-step``
     - with ``LOSS_HOLD`` = 0 a -57 dBm packet that saturates at step 0 counts LOSS and is taken again from INIT, because the update in flight at the coarse step holds mostly noise from before the packet; see the weaknesses below
   * - ``top-cca-reaction``
     - 3 of the 68 steps that must hold an ED bit change it: with the level held at ED_THRESH - 1 dB after an idle step, subchannels 0 and 1 of the 2.4 GHz 40 MHz channel (primary 0) and subchannel 7 of the 160 MHz channel (primary 7) go busy once. Every reaction meets the window (busy at ED_THRESH + 1 dB at most 3.90 us). The cause was not isolated. The likely one is the spread of the reading itself: a full window holds 60 leg samples per chain, and the envelope is common to the chains. For complex Gaussian samples a 60-sample mean read once a block has a standard deviation of 0.48 dB, and it reads 1 dB high at least once in a 12 us step in 37% of 4,000 NumPy trials. The testbench's OFDM steps spread less, since a window of nearly a whole symbol has nearly constant power. Fewer counted blocks after the gain writes that follow a step widen the spread (see the weaknesses below). This was worked in NumPy, not measured on the design. The scoreboard reports no divergence

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - target
     - best figure
     - make target
     - reason
   * - post-lock ADC RMS within 1.5 dB of TA
     - 3 of 1,010 packets outside on seed 1000 (max 2.31 dB), 7 of 1,010 on
       seed 5000 (max 3.58 dB) and 4 of 1,010 on seed 6000 (max 2.62 dB), most
       at -27 to -30 dBm, this revision, scoreboard off. At 40, 80 and
       160 MHz 3, 4 and 2 of 1,010 on seed 1000 (max 2.23, 2.13 and
       2.11 dB), 7, 0 and 5 on seed 5000 (max 3.88, 1.42 and 2.03 dB) and
       6 of 1,010, none and 2 of 1,009 on seed 6000 (max 2.66, 1.32 and
       2.06 dB), at -31.4 to -27.3 dBm and -60.6 to -56.3 dBm, all but four
       on 20 MHz PPDUs
     - ``make top-lock-full``, ``make top-lock-full-40``, ``-80``, ``-160``
     - every gain write steps the analog DC offset, and the DC loop keeps an
       estimate made at the old gain until the fine write. At coarse step 2
       the ADC sits at -31 to -38 dBFS, so the residual reads as signal in the
       fine window, Ca reads high (by up to 1.3 dB on a probe of 160 packets)
       and the fine gain lands below TA. A DC acquisition after every settle
       (the mean of the next 256 samples loaded into the loop) left none of
       1,010 packets outside on seeds 1000, 5000 and 6000, but its load step
       raised DETECT counts on the primary at a neighbour's turn-on
       (``top-dir-neighbour-onset``, ``top-dir-neighbour-80``), so it was not
       kept.
   * - measurement 20 MHz legs at most 0.4 us from the ADC (the architecture's
       first figure, which the second design review rebudgeted to 0.6 us)
     - 0.405 us (129.5 cycles) on every width and leg
     - ``chz-meas-latency``
     - the filter bank has the constant group delay of its symmetric 192-tap
       prototype (95.5 samples) behind 34 cycles of pipeline, and meets the
       0.6 us of the specification with 62.5 cycles to spare.
   * - CI at most 100 CPU minutes and about 30 minutes on 8 cores
     - 125 CPU minutes (7,494 CPU seconds) and 24 min 17 s on 8 cores in the
       last ``.ci/run``, so about 63 minutes on two cores against the
       120-minute limit
     - ``.ci/run``, and the parts of ``make ci``, see the coverage notes,
       section "CI time"
     - the compiler cache, shorter CI shards of ``top-lock`` and
       ``top-detect`` and a coverage set that builds three benches once saved
       about 700 CPU seconds, but the tests added since the last measurement
       cost more. Most of the rest is the coverage build of the top, where
       78% of the coverage points sit in the generated table include
       ``gdf_pwr_tab.vh``, which the figures do not count. Leaving those points
       out of the build was not done.
   * - 30 mutants with at most two waived
     - 27 caught by a test, row 37 proved equivalent by eqy, rows 18 and 31
       waived (last ``.ci/run``)
     - ``make mutants``
     - rows 18 and 31 are waived (lines that no output can see); their eqy
       runs did not finish

Weaknesses found by tests, probes or reasoning
----------------------------------------------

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
  the end of IGNORE 5.15 to 5.31 us after the signal end against the 5.49 us
  bound at 20 MHz, for SIG failures at -60 to +5 dBm, a SIG timeout, a
  watchdog on a -20 dBm noise burst and a 5 GHz DSSS packet at -20 dBm.
  ``top-ignore-bound-40``, ``-80`` and ``-160`` measured 5.20 to 5.30 us for
  the same causes (without the 0 and +5 dBm SIG failures), each on one
  primary drawn from the seed. Every run came within 0.2 us of the bound.
  Other register settings were not measured.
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

- ``make top-neighbour-full`` (outside CI, 490 packets over every primary at
  40, 80 and 160 MHz) counts two primary DETECTs on this revision, both with a
  packet at -52 dBm on subchannel 2 next to primary 3 (80 and 160 MHz), with
  no lock, PD or RISE.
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
  derived. ``scripts/meas_step_span.py`` gives 21 updates at the default
  window, and only the default window was run.
- A transmitter at the 802.11 spectral mask puts roughly -29 dB of its power
  into the adjacent 20 MHz (an estimate from the mask, not a run). The guard
  then sees the neighbour about 29 dB above the primary, 4 dB above the default
  margin. The test stimulus has no spectral shaping beyond its subcarriers.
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
  channel at -80 to -70 dBm raised DETECT on noise, and ``make
  top-sweep-full`` failed on one combination (80 MHz, primary 0, QPSK at
  -50 MHz and -83.4 dBm with a CW at +51.49 MHz). The filter bank rejects
  anything 10.47 MHz or more from a leg centre by at least 41.3 dB, and
  ``top-outside-20``, ``-40`` and ``-80`` (CW every 2.5 MHz from 5 to 15 MHz
  past the edge and QPSK at 10 Msym/s centred 10 MHz past it, -70 dBm) count
  no DETECT, RISE or lock. ``make top-sweep-full`` (outside CI, with the
  interferers at -88 to -83 dBm, relock and 40 us of noise) fails 23 of the
  270 combinations on this revision, every one at 40 or 80 MHz with primary
  0, where the machine is not back in LISTEN after the swap. The cause was not
  looked for.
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
- The four-chain margin is +982.2 ps before placement (``make
  synth-timing-hier``, RTL with a DC acquisition in ``gdf_adc`` that was not
  kept). It was not checked after placement.
- The arithmetic of ``gdf_pwr`` and the two parallel multipliers of the
  detectors are not time-shared (below), and the data tree stages B to D keep
  their time-shared generic multipliers.
- ``make pnr`` lays out the one-chain build unit by unit. ``gdf_gcl``,
  ``gdf_cca`` and ``gdf_adc`` meet every layout check at both corners (see
  the synthesis and timing notes, section "Layout"). The run of ``gdf_csr``
  had not finished when the notes were written, and ``gdf_evt``, ``gdf_fsm``
  and ``gdf_reset_sync`` have not been laid out on their current RTL.
- The channelizer, the power unit and the two detectors have no layout run
  and are not in ``make pnr``. One chain of the channelizer, and even its
  largest kept submodule (stage A of the data tree, 220,124 cells), is above
  what routes on our machines, so a reduced size must be defined for it. The
  one-chain sizes of the power unit and the detectors after their rework are
  not known yet.
- The fast library of the simple cells has a non-unate arc on XOR, XNOR and
  half-adder cells that the slow library lacks, and OpenSTA drops it at the
  fast corner. A fast-corner hold slack of a few picoseconds on a path
  through such cells can read slightly optimistic (about 1 ps per cell in a
  one-cell test).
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
