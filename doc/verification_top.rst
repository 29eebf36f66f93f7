Top-level verification
======================

The top-level testbench drives ``gdf_top`` through its ports only. The C++
Verilator harness of ``dv/tb/`` is built by ``make tb-top`` into
``build/tb-top/Vgdf_top`` with ``--assert`` and every bound checker of
``dv/sva/``, and selects a test with ``--test <name>`` and a seed with
``--seed``. Expected values come from the interface specification and the
design notes, never from the RTL.

Harness
-------

Each cycle the harness drives the inputs, lets every monitor sample the
outputs and takes the edge. ADC timestamps count from the first cycle after
reset, the cycle after the third edge with ``rst_n`` high.

.. csv-table::
   :header: "piece", "file", "what it does"

   "APB4 master", "``env.cpp``", "access by register name (map in ``regs.cpp``, from the specification), flags a wait state from the first cycle after reset and a ``pslverr`` the map does not give, polls ``RX_STATUS`` back to back between test transfers"
   "stimulus", "``stim.cpp``", "legacy, HT-MF, HT-GF, VHT, HE-SU, HE-ER-SU and HE-MU field timing, DSSS long preamble, wandering power, CW and modulated interferers, power per 20 MHz part, multipath, CFO"
   "RFIC model", "``rfic.h``", "rho = index + LNA gain, ramped linearly over the settle count, DC offset stepped at every gain write, thermal noise"
   "ADC model", "``adc.h``", "12-bit rounding, clipping at -2048 and 2047, DC offset, dropped ``adc_valid``"
   "demodulator model", "``demod.cpp``", "takes the five streams with seeded ``tready``, checks the stream rules, returns feedback reports"
   "MAC monitor", "``mac.cpp``", "``rx_start`` and ``rx_end`` pairing, timing and reasons, CCA transitions"
   "registry and shards", "``tb_top.cpp``, ``dv/scripts/shard.py``", "runs one test, or merges the records of seeded shards"

Signal levels
~~~~~~~~~~~~~

The antenna signal is complex baseband at 320 Msps in units of sqrt(mW), so
P dBm has a mean \|x\|^2 of 10^(P/10). A 20 MHz leg carries eight times the
ADC amplitude on a 16-bit scale, 6.02 dB below the same signal on the 12-bit
scale. With dBm = dBFS(leg) - rho + CAL, P dBm must read P + rho - CAL +
6.02 dBFS at the ADC, so the RFIC model scales each chain by

    2048 x 10^((rho - CAL + 6.0206) / 20)

Thermal noise is -174 dBm/Hz with a 6 dB noise figure, -82.9 dBm over
320 MHz and -95.0 dBm in 20 MHz. The default steps put -70, -40, -10 and
+5 dBm at -15 dBFS, the default TA.

Stimulus
~~~~~~~~

.. csv-table::
   :header: "part", "model"

   "OFDM PPDU", "each 20 MHz part built at 20 Msps, raised to 320 Msps by a Kaiser-windowed sinc (factor 16, 385 taps, cut at 10.5 MHz), shifted to its subchannel and duplicated with the pre-HT rotation. L-STF the 12-tone sequence (0.8 us period), L-LTF one random QPSK symbol with a 1.6 us guard and two copies, SIG, LTF and data random 4 us symbols, HT, VHT and HE STFs the 0.8 us pattern for 4 us"
   "DSSS PPDU", "1 Mbps long preamble (128 scrambled ones, SFD 0xF3A0, random 48-bit header, PSDU), DBPSK and Barker-11 at 11 Mchip/s, 9 MHz low-pass"
   "field times", "L-SIG end 20 us, HT-SIG or VHT-SIG-A 28 us, HE-SIG-A 32 us (40 us for HE-ER-SU), the next 4 us STF and first LTF sample, SFD and header ends 144 and 192 us after the SYNC start"
   "channel", "per chain, taps 25 ns apart, exponential profile (40 ns by default), fixed first tap and Rayleigh later taps normalised to unit energy, random phase, common CFO uniform within +-100 kHz"
   "DC offset", "per chain and rail after the gain, new within +-10 LSB at every gain write, reached over the settle count with a half-sine bump of one step, on in every test (``--dc=<lsb>`` in the sweep, CCA and random tests, ``--dc=0`` off)"
   "Gaussian DC steps", "``Rfic::dc_rms_lsb`` gives each chain and rail its own rms, and the offset of every gain write is then drawn from that Gaussian in place of the uniform one. ``dc_whole_lsb`` rounds every drawn offset to whole LSB, the input condition of the LISTEN bound (interface specification, RFIC gain port). ``top-recv-dc-cut-short-steps`` draws the rms from 4 to 16 LSB"
   "interferers", "CW at any offset, or random QPSK at 20, 10, 5 or 2.5 Msym/s through the same interpolator with a random phase per chain. ``OperatingChannel::outside_center_hz`` gives the slot just outside the channel, ``sub_dbm`` a power per 20 MHz part"
   "mask splatter", "``PpduSpec::at_mask``: Gaussian noise through a 1025-tap filter on the 802.11 transmit mask from 9.2 MHz out, 0 dBr at the OFDM density (within 0.03 dB of the mask, within 0.4 dB under it from 11 MHz), 23.9 dB under the PPDU in the adjacent 20 MHz. ``power_dbm`` stays the OFDM power"

Use cases 1 and 3 have multipath, CFO and AWGN only. Interferers are added by
``top-cca-reaction`` (-75 dBm outside), the long sweep (-88 to -83 dBm
outside) and the random test (-85 to -55 dBm, scoreboard only).

Demodulator model
~~~~~~~~~~~~~~~~~

The model decodes nothing and knows the PPDUs on the air. A ``START`` beat on
``p20`` is matched to the PPDU on air when the kind agrees and the lock left
at least 1.6 us of L-STF (``min_stf_cycles`` 512, interface specification,
RFIC gain port, Lock latency), or came before the SFD of a DSSS PPDU.
Otherwise L-SIG is reported not found (16 us after the start without a PPDU).
Reports go ``decode_latency`` cycles (640 by default) after the ``p20`` beat
with the field's last sample, and ``tlast`` drops those not yet sent. On every
stream it checks that:

- ``tvalid``, ``tdata``, ``tuser`` and ``tlast`` hold until ``tready``;
- ``TS`` is a multiple of the beat spacing and steps by it unless ``GAP`` is set;
- with ``tready`` never low, each beat is offered in cycle ``TS`` + L;
- ``tlast`` closes the open reception (only an open one), then ``START`` opens reception ``RX_NUM`` with exactly one enable bit (merged-tag rule);
- every beat from ``START`` to ``tlast`` carries the enable bit of its reception, and no beat outside one does;
- ``ABORT`` comes only with ``tlast``, and a number ``RX_NUM`` passes over without a ``START`` is a reception lost whole, at most one per beat without ``GAP``.

Ports and invariants
~~~~~~~~~~~~~~~~~~~~

Every test checks:

- the reset value of every control output in reset and until the first cycle after reset;
- ``rfic_gain_index`` and ``rfic_lna_state`` change only with the strobe;
- no strobe in a lock window, *t0* = rise of ``ofdm_en`` or ``dsss_en`` - L to *t1* = last high cycle - L;
- ``RX_STATUS.SETTLED`` is 1 at *t0* in the poll trace (two-cycle resolution);
- ``START`` and ``tlast`` of every stream within one beat spacing after *t0* and *t1* (later only across a ``GAP``), agreeing on the kind;
- ``ofdm_en`` and ``dsss_en`` never high together;
- no ``rx_end`` without ``rx_start``, ``rx_start`` within 32 cycles of an accepting report (L-SIG, HT-SIG of HT-GF, DSSS header), and a normal ``rx_end`` in the cycle the timestamp reaches the reported PPDU end, or the cycle after ``rx_start`` when that end has passed.

The loss tests check from the poll trace the loss bound of the state machine
notes, 2 cycles after the loss event (measurement latency, short window, one
block and ``LOSS_HOLD`` + 3). Before ``rx_start``, ``top-loss-before-start``
allows the whole hold-off of 6400 + L + ``DECODE_MAX`` + 3 cycles, and
``top-recv-loss-before-sig`` checks the LISTEN bound of a loss that comes
before the L-SIG can have ended.

The ``top-recv-dc-ignore-*`` and ``top-recv-dc-loss-*`` tests place the load of
every DC acquisition from the strobes and from the clipped and invalid samples
of the ADC model. When the last load before *e* is first subtracted in a cycle
*d* later than *e* - 240, both bounds run from *d* + 240. They leave out the
*h* term of the interface specification (RFIC gain port), which can only move
the bound later, so they judge at least as tightly. A failing case prints one ``ERROR`` line with
its stimulus, the expected outcome and what the ports showed.

Reference model and scoreboard
------------------------------

Every top-level test runs the whole-block model (``gdf::TopModel``,
``dv/model/gdf_top_model.cpp``) beside the design and compares the ports every
cycle (``dv/tb/scoreboard.cpp``). It joins the unit models of ``dv/model/``
(``AdcModel``, ``ChzModel``, ``PwrModel``, ``EvtModel``, ``OfdModel``,
``DssModel``, ``GclModel``, ``FsmModel``, ``CcaModel``), each written from its
design note and checked on its unit bench, with a register block written from
the specification (copies, commit, swap, sticky bits, the 37 counters,
read-back timing). It takes the inputs in the same cycle, is reset in the
first cycle after reset, and treats the swap as ``clear`` of every unit.

.. csv-table::
   :header: "port", "compared"

   "``p20``, ``s20``, ``p40``, ``p80``, ``w160``", "``tvalid`` in every cycle, and in every valid cycle ``tuser`` (all fields), ``tlast`` and ``tdata`` bit-exact on every lane, under the ``tready`` the harness drove"
   "``rfic_gain_strobe``, ``rfic_gain_index``, ``rfic_lna_state``", "every chain, every cycle"
   "``rx_start``, ``rx_end``, ``ofdm_en``, ``dsss_en``", "every cycle, ``rx_end_reason`` with ``rx_end``"
   "``cca_primary_busy``, ``cca_ed_bitmap``, secondary busy outputs", "every cycle"
   "``pready``, ``pslverr``, ``prdata``", "every access phase, ``prdata`` on every read including the ``RX_STATUS`` poll"
   "counters", "all 37, read at the end of every test that ends out of reset"

Not compared: ``tdata`` of a leg outside the channel, ``tdata`` of beats with
``TS`` within 1300 cycles after the first cycle after reset or of a swap that
changes the route (the specification leaves those samples undefined),
``rx_end_reason`` without ``rx_end``, and the one-chain build.

A divergence fails the test. The first one on each port is printed as an
``ERROR`` line with the cycle, both values, the active ``MODE``, the cycles
since the swap, the model state and the configuration words off reset. Later
ones are counted (``--scoreboard-all=1`` prints up to 200 a port). The model
does not resynchronise, so only the first divergence is a case.
``--scoreboard=0`` turns it off for ``make top-rate`` and the 1,000-packet runs
that say so.

Three mutant rows on copies (deliberate test bugs, "Mutants") fail the
comparison on ``top-plus5``:

- 13 (``gdf_evt``): ``rfic`` in cycle 7387, while the test's checks pass;
- 30 (``gdf_chz_out``): ``p40``, ``p80`` and ``w160`` ``tvalid`` in cycle 1230, and the checks fail too;
- 32 (``gdf_chz_theta``): ``p80`` ``tdata`` at TS 0x514, while the checks pass.

Tests
-----

``make test`` runs ``dv/tb/tests.list``. ``dv/scripts/shard.py`` runs shards
on seeds base + shard and has the executable judge their merged ``REC`` lines
(``--merge``). Corner cases use -72 dBm where the level is not the subject.

.. csv-table::
   :header: "test", "stimulus, checks and figures"
   :widths: 24 76

   "``top-regs``", "With ``ENABLE`` = 0: reset value of every field and active copy, RW patterns and unlisted bits, ``pstrb`` per byte, writes to RO and active copies ignored without error, ``pslverr`` and read 0 on unmapped words, ``paddr[1:0]`` ignored, W1C, refused configurations keep the active copy, a pending request kept while ``ENABLE`` is 0 and withdrawn by an invalid MODE write, two COMMITs give one swap that also takes GUARD, MARGIN, LOCK_TIME, DC_ACQ_LEN and SAMPLES with the lowest bit of every field flipped, counter clear against an increment in every cycle (reads 1 two cycles later)"
   "``top-commit-mid-packet``", "COMMIT in RX_HOLD of a 140 us packet: active copy kept, swap only after ``tlast`` entered every FIFO, INIT after the swap, no detect or rise on noise afterwards"
   "``top-reset-traffic``", "reset 10 cycles after a gain strobe of a -30 dBm packet, every ``tready`` low: outputs idle in reset, an APB read issued in reset completes in the first cycle after reset reading TIMESTAMP 0, a clip and an invalid cycle counted only from that cycle, reset values, no beat or strobe with ``ENABLE`` = 0, then a normal packet"
   "``top-reset-random-1``, ``-2``", "the same from random initial state (``+verilator+rand+reset+2``)"
   "``top-reset-points``", "``rst_n`` low for 1 to 7 cycles in LISTEN, a coarse settle, RX_HOLD (``tready`` high 60%) and IGNORE, checked as ``top-reset-traffic``. At two points a write of the LOSS program copy completes in the first cycle after reset"
   "``top-lock``", "100 legacy packets over -82 to -10 dBm with multipath and CFO, 10 at -10 dBm and 10 at +5 dBm, four shards: fraction locked within 4.8 us over the range and at -10 dBm (at least 0.99), post-lock ADC RMS of every chain within 1.5 dB of TA. +5 dBm is outside the range and only reported"
   "``top-lock-40``, ``-80``, ``-160``", "the same at 40, 80 or 160 MHz in 5 GHz with 40 packets over the range and 4 each at -10 and +5 dBm, each drawing the primary (with a swap) and a non-HT duplicate width up to the operating one. The level is the total PPDU power (a 160 MHz PPDU at -10 dBm carries -19 dBm a 20 MHz part), and lock time is also given by PPDU width"
   "``top-dsss``", "6 DSSS packets over -80 to -20 dBm in 2.4 GHz, two shards: lock within 23 us of the SYNC start, normal ``rx_start`` and ``rx_end``, ``tlast`` on the first beat at or after the PPDU end"
   "``top-dsss-5g``", "one 992 us DSSS packet in 5 GHz: no lock or ``rx_start``, DSSS_5G counted once, IGNORE while on air, then LISTEN"
   "``top-detect``, ``top-detect-mask1``", "100 packets at 10 dB SNR, OFDM and DSSS alternating, four shards, and the same with ``CHAIN_MASK`` 0x1 (``--mask``): fraction detected and typed (at least 0.99), misses listed"
   "``top-noise``, ``-mask1``, ``-mask3``, ``-160``", "noise alone, 8 shards of 400,000 cycles, four chains at 20 MHz, ``CHAIN_MASK`` 0x1 and 0x3 (``--mask``) and 160 MHz (``--bw=3``): at most 5 false triggers in 3.2 million cycles. Measured 0 with one chain (design review V-4), two chains and at 160 MHz"
   "``top-plus5``", "+5 dBm burst: coarse steps 1, 2 and 3 in order, lock, normal end"
   "``top-lock-strong-160``", "160 MHz non-HT duplicate at -1 dBm in all, from reset on primaries 0, 3 and 7: lock within the strong-signal bound of 6.3 us, normal ``rx_start`` and ``rx_end``"
   "``top-step3``", "+25 dBm burst: SAT_STEP3 counted, back to LISTEN"
   "``top-sig-not-found``", "420 us PPDU with L-SIG not found: SIG_FAIL once, one lock, no ``rx_start``, IGNORE while on air, abort ``tlast``"
   "``top-sfd-timeout``, ``top-hdr-timeout``", "DSSS PPDU without the SFD or the header report: TIMEOUT once, IGNORE, no ``rx_start``, abort ``tlast``"
   "``top-loss-before-start``, ``top-loss-after-start``", "PPDU cut at 12 us, or at 40 us after L-SIG promised 420 us: no ``rx_start``, or ``rx_end`` LOSS, INIT or IGNORE within the loss bound, abort ``tlast``"
   "``top-disable-hold``", "``ENABLE`` = 0 in RX_HOLD, then 1: ``rx_end`` DISABLE, abort ``tlast`` on the first beat at or after the fall, INIT, PD clear, no strobe until ``ENABLE``, then a step 0 write"
   "``top-secondary-only``", "-40 dBm packet on the secondary 20 of a 40 MHz channel: no lock, primary detect or PD, secondary 20 ED busy"
   "``top-ed-steps``", "primary steps to -61, -66, -40 dBm and back to noise: ED bit 0 follows within one long window of the step at the ADC"
   "``top-wander``", "-62 dBm +-1 dB, 23 us period, 300 us: no ED change after the first 8 us"
   "``top-rifs``", "two packets 2 us and 4 dB apart, RIFS enabled: two normal receptions, RIFS counted once"
   "``top-gf40``", "HT-GF PPDU at 40 MHz: lock, HT-SIG accepted, HT counted, normal end"
   "``top-obss``", "HE-SU of color 9 at -84 dBm (OBSS-PD at -82 dBm), then one of color 5: OBSS counted, ``rx_end`` OBSS-PD, then a normal reception with ``RELOCK`` on the first HE-LTF sample"
   "``top-primary-change``", "PRIMARY 0 to 3 at 80 MHz committed in RX_HOLD: swap after ``tlast`` entered every FIFO, no detect or rise afterwards, primary CCA busy only until flush and refill"
   "``top-short-ack``", "24 us ACK, report 2.5 us after the L-SIG left ``p20``: ``rx_start`` after the ACK ended, ``rx_end`` END one cycle later, ``tlast`` without ABORT on the first beat at or after the end"
   "``top-overflow``", "every ``tready`` low from 3 us before to 1.5 us after the START beat, then for 6 us around the ``tlast`` beat: tags moved to the next accepted beat with ``GAP``, receptions closed, STATUS.OVF and the five OVF counters"
   "``top-backpressure``", "six packets with ``tready`` high 55% of the cycles: every stream rule, six normal receptions"
   "``top-sweep``", "the 270 allowed combinations, 8 shards (Configuration sweep)"
   "``top-cca-reaction``, ``-release``, ``-settle-idle``, ``-settle-arrival``", "CCA steps, release, the idle medium at ``SETTLE`` 1023 and a signal in its INIT settle (CCA reaction)"
   "``top-random-1``, ``-2``, ``-3``", "40 random events on seeds 81, 82 and 83 (Random test)"
   "``top-review-ed-*`` (six lines)", "the cases of design review rows R4-1, R4-2 and R4-5"
   "``top-ignore-strong``", "legacy PPDU of 20 data symbols at -20, 0 and +5 dBm with L-SIG not found, each from reset, then a -80 dBm PPDU 16 us after its end: SIG_FAIL once, IGNORE, the -80 dBm PPDU received normally"
   "``top-ignore-bound``", "from reset each: SIG failure at -20 and -60 dBm, SIG timeout at -20 dBm, watchdog on 60 us of -20 dBm noise in 5 GHz, DSSS in 5 GHz at -20 dBm. The cause is counted and IGNORE ends within the bound of the specification (Ignored packets) after the last signal sample, 1,759 cycles at reset"
   "``top-ignore-bound-40``, ``-80``, ``-160``", "the same causes at 40, 80 or 160 MHz in 5 GHz on a primary from the seed, OFDM PPDUs non-HT duplicates of the operating width"
   "``top-ignore-capture``", "-70 dBm PPDU of 30 data symbols with L-SIG not found, and a -10 dBm PPDU 40 us into it: SIG_FAIL once, IGNORE, then the second PPDU captured, locked within 4.8 us and received normally with no LOCK_LATE, because the capture starts its own deadline"
   "``top-lock-settle-20``, ``-40``, ``-80``, ``-160``", "one legacy PPDU of the operating width per case at -82 and -50 dBm a 20 MHz part and -10 dBm in all, ``RFIC.SETTLE`` 0, 64, 192, 256, 640 and 1023 (the RFIC model settling alike), a swap before each case. Lock within 4.8 us plus *k* settle excesses (*k* strobes on chain 0 up to the lock) with at least 1.6 us of L-STF left and within the 6.4 us deadline, normal ``rx_start`` and ``rx_end``. Only where that limit lies past 6.4 us, instead no lock, LOCK_LATE or WATCHDOG once and LISTEN within the bound of the specification (RFIC gain port, Lock deadline)"
   "``top-lock-settle-strong-160``", "160 MHz PPDU at -1 dBm in all, the same settle counts, with the strong-signal limit of 6.3 us plus *k* settle excesses"
   "``top-loss-gain-step``", "flat-channel legacy PPDU at -80, -57, -10 and +5 dBm (fine write only, then one to three coarse steps) with ``LOSS_THRESH`` 8 dB below it and ``LOSS_HOLD`` 0, at 20 to 160 MHz (primaries 0, 1, 2 and 7, leg 7 the last into the combiner), and one -57 dBm case at 160 MHz with ``LOSS_HOLD`` 1280: no LOSS while on air, the coarse steps of the case, a fine strobe at -80 dBm, lock, normal ``rx_start`` and ``rx_end``"
   "``top-outside-20``, ``-40``, ``-80``", "CW at 5 to 15 MHz in 2.5 MHz steps and 10 Msym/s QPSK centred 10 MHz past each channel edge, -70 dBm, 40 us, the primary at that edge: no DETECT and no lock up to 10 us after the interferer, RISE printed"
   "``top-evq-burst-short-win-8``, ``-4``", "``top-evq-burst`` (stream notes, Reception events) with ``SHORT_WIN`` 8 and 4, both with 10 events pending and locks 288 cycles apart in the release CI"
   "``top-recv-loss-early-bound``", "``LOSS_HOLD`` 640 and ``DECODE_MAX`` 2,000 (``--loss_hold``, ``--decode_max``), so a loss before the first report ends the reception at once before *E* = ``LOSS_HOLD`` + 4416 = 5,056 cycles after *t0* and waits from there to *H* = 6400 + L + ``DECODE_MAX`` = 9,616. 10 legacy PPDUs at -50 to -30 dBm with ``ADC.DC_EN`` 0, cut so that the loss, read from the event model, falls up to 32 cycles before or 47 after *E*, and ``SIG_TO`` raised to max(*E*, *H*) + 1,024 where the reset value is shorter. Each waiting loss in turn gets no report, an L-SIG whose reported end has passed, or one whose end lies ahead, sent L to L + ``DECODE_MAX`` after the L-SIG end. The rule applied to the loss level gives the close time (loss cycle, *t0* + *H*, reported end, or the cycle after ``rx_start``), checked on ``ofdm_en`` and ``tlast``, with ``rx_start``, the ``rx_end`` cycle and reason, the counters, PD busy up to the exit, and LISTEN by the LISTEN bound after *e*, or after a wait by the exit + 16 x ``SHORT_WIN`` + 195 + max(``SETTLE``, 1) (the bound less the least loss latency). At least one loss within 32 cycles on each side of *E*"
   "``top-recv-loss-early-bound-short``", "the same with ``LOSS_HOLD`` 3,359 and ``DECODE_MAX`` 206, a wait of 47 cycles (*E* 7,775, *H* 7,822) too short for an L-SIG, no report. The run has losses at *E* - 1 (at once), *E* + 15 and *E* + 31 (closed at *H*) and at *H* (at once)"
   "``top-recv-loss-early-bound-at``", "``LOSS_HOLD`` 3,615 and ``DECODE_MAX`` 415, *E* = *H* = 8,031, no wait: every loss ends at once"
   "``top-recv-loss-early-bound-beyond``", "``LOSS_HOLD`` 4,000 and ``DECODE_MAX`` 0, *E* 8,416 past *H* 7,616: every loss ends at once"
   "``top-recv-loss-early-bound-wide``", "8 PPDUs at ``LOSS_HOLD`` 62,000 and ``DECODE_MAX`` 65,535, with *E* 66,416 past 16 bits and a wait to *H* 73,151, late reports as in ``top-recv-loss-early-bound``"
   "``top-recv-sat-restart``", "12 cases of a -66 to -58 dBm tone 1.7 MHz off the primary centre held in CLASSIFY, stopped 1,500 to 3,000 cycles after the exit from LISTEN, and a legacy PPDU at -35 to -20 dBm 100 to 1,000 cycles later: CLASSIFY at the PPDU start, a coarse step within 2 us of it, no state outside COARSE, FINE and CLASSIFY from the exit from LISTEN to the lock, the lock past the deadline of the tone's acquisition and within 6.4 us, at least 99% of locks within 4.8 us, normal ``rx_start`` and ``rx_end``, no LOCK_LATE"
   "``top-recv-rifs-range``", "10 RIFS pairs with ``RANGE`` 4 to 12 dB, the first PPDU at -80 to -65 dBm and the second ``RANGE`` + 3 to 8 dB stronger 2 us after it, multipath and CFO: RIFS not counted, RIFS left for INIT no earlier than the ``RIFS_WIN``-th update after the wait and no later than the RIFS bound, no gain write from the first ``rx_end`` to that INIT, then the second PPDU acquired from LISTEN and locked"
   "``top-recv-rifs-wait0``", "10 legacy PPDUs at -70 to -30 dBm with ``RIFS.WAIT`` 0 and ``RIFS_WIN`` 4 to 31, noise after each: RIFS not counted, RIFS left for INIT within the same timing as ``top-recv-rifs-range`` and no gain write from ``rx_end`` to that INIT"
   "``top-recv-loss-before-sig``", "10 legacy PPDUs at -70 to -30 dBm with ``ADC.DC_EN`` 0 whose energy stops 200 to 2,000 cycles after the lock, no report: LISTEN by *e* + ``LOSS_HOLD`` + 16 x ``SHORT_WIN`` + 260 + max(``SETTLE``, 1), OFDM_SIG left for INIT, PD busy clear from the exit from OFDM_SIG, LOSS counted, no ``rx_start``, no TIMEOUT, abort ``tlast``"
   "``top-recv-late-relock``", "12 VHT 20 MHz PPDUs at -60 to -30 dBm with the VHT-SIG-A report at field end + L + 1,100 to 1,275, and two at 1,203 and 1,217: no ``RELOCK`` before the first LTF beat of a stream, LATE_RELOCK counted exactly for the relocks whose ``RELOCK`` misses that beat on some stream, and relocks on both sides of that beat in the run"
   "``top-recv-dsss-typed``", "24 DSSS PPDUs at -57.6 to -55.6 dBm in 2.4 GHz with raised-cosine chips (roll-off 0.5) in the channel of ``top-dsss``, long and short preambles in turn, four and three chains at 20 MHz and two chains at 40 MHz on primary 1: DSSS lock within 23 us of the SYNC start, no OFDM lock, normal ``rx_start`` and ``rx_end``"
   "``top-recv-enable-close``", "``ENABLE`` falling in *t0* of a -70 dBm legacy lock and of a DSSS lock on a p80 and a w160 beat, each from reset, then a legacy PPDU. Lock probes at ``LOOP.N`` 16 and 32 give every OFDM lock at TS 1 mod 16, off every beat: every stream with the reception's START carries an abort ``tlast`` on the first beat at or after *t0* + 1, the next reception starts after it"
   "``top-recv-dc-cut-short``", "six legacy PPDUs at -35 to -15 dBm with multipath and CFO, noise at -101 dBm in 20 MHz and no RFIC DC offset, energy cut 2,000 to 7,000 cycles after the L-SIG left the streams, L-SIG end 20,000 cycles after it: ``rx_end`` LOSS and LISTEN within ``LOSS_HOLD`` + 16 x ``SHORT_WIN`` + 260 + max(``SETTLE``, 1) of the last sample (also with ``--dc_en=0``), with ``RX_STATUS`` read exactly in the bound cycle when the poll has not yet shown LISTEN"
   "``top-recv-dc-cut-short-dc-off``", "the same PPDUs with ``ADC.DC_EN`` 0 and the LISTEN bound of 1,860 (known failure, one PPDU at 1,861)"
   "``top-recv-dsss-chains-4-20``, ``-4-40``, ``-3-40``, ``-2-20``", "6 DSSS PPDUs each, as in ``top-recv-dsss-typed``, from reset in 2.4 GHz with four chains at 20 MHz and at 40 MHz on primary 0, three chains at 40 MHz on primary 1 and two chains at 20 MHz (``--chains``, ``--bw``, ``--primary``, the lowest chains in ``CHAIN_MASK``), noise at -95 dBm in 20 MHz and the default RFIC offsets: DSSS lock within 23 us of the SYNC start, no OFDM lock, normal ``rx_start`` and ``rx_end``. The options ``--flat``, ``--phase``, ``--power`` and ``--offset`` set a probe stimulus and are not used in the list"
   "``top-recv-dc-cut-short-steps``", "8 PPDUs as in ``top-recv-dc-cut-short`` with the L-SIG end 20,000 cycles past the uncut PPDU, and an RFIC offset at the ADC drawn anew at every gain write (Gaussian DC steps, 4 to 16 LSB rms per chain and rail, not rounded). The reset ``ADC`` values (``DC_EN`` 1, ``DC_ACQ`` 1, ``DC_SHIFT`` 10): ``rx_end`` LOSS, not END, and LISTEN within ``LOSS_HOLD`` + 16 x ``SHORT_WIN`` + 260 + max(``SETTLE``, 1) of *e*, worked from the reset fields and read as in ``top-recv-dc-cut-short``. The run waits for ``rx_end`` up to 20 us past the reported end"
   "``top-recv-dc-cut-short-steps-whole``", "the same PPDUs and offset rms on the same seed with every offset rounded to whole LSB (``--dc_whole=1``)"
   "``top-recv-dc-cut-short-chains``", "the same with no RFIC offset, 6 PPDUs with four chains and then 6 with ``CHAIN_MASK`` 0x1, each group from reset, and the same checks"
   "``top-recv-loss-dc-sweep``", "176 cases in 22 configurations, each from reset with every register but ``MODE`` and ``ADC.DC_EN`` at its reset value: every width in 5 GHz and 20 and 40 MHz in 2.4 GHz, primaries that include the two subchannels beside the centre, one to four chains, ``DC_EN`` 0 and 1. A case is an OFDM PPDU (a non-HT duplicate up to the operating width with at least -85 dBm a 20 MHz part) or in 2.4 GHz a DSSS PPDU, at -80 to -15 dBm (a third at -20 to -15 dBm), with noise at -95 or -105 dBm in 20 MHz and an RFIC offset that is none or Gaussian with 4 to 40 LSB rms per chain and rail, new at every gain write (12 LSB at most with ``DC_EN`` 0 where the offset falls in the primary leg, because a larger one reads above ``DET_THRESH`` in LISTEN). The energy ends at *e*, 8 to 3,900 cycles after the lock with no report, 100 to 14,000 cycles after the report in an open reception, or in IGNORE after a failed L-SIG or SFD. ``RX_STATUS`` is read in the cycle of the LISTEN bound and in IGNORE also of the IGNORE bound. Both run from *e* with ``DC_EN`` 0 and from the latest of *e*, *d* + 240 and *h* with ``DC_EN`` 1, *d* the first cycle the last DC load is subtracted and *h* the entry to the first state that holds the gain, taken from the model and checked against the poll samples around it. An open reception must end with ``rx_end`` reason loss and the others with no ``rx_start``. A bound is judged when the reference model's loss power of the noise alone, read once the estimate holds still, is below the loss level in force, or when it is not but the ADC words after *e* hold less than that level over the whole band. Cases whose ADC words hold more are listed as not judged. The slack per setting and the offsets of LISTEN (66) and of the IGNORE exit (-2) from the INIT write, which make the poll exact, are printed. Seed 211 passes: 151 cases judged, every bound met and every one from *e*, because the lock comes 239 to 2,129 cycles after *d*. LISTEN has no slack on 4 of them and the IGNORE exit at least 88 cycles. 25 cases at -20.7 to -15.1 dBm are not judged, their ADC words after *e* holding -82.8 to -72.4 dBm with ``DC_EN`` 0 and 1 alike. 0 divergences"
   "``top-recv-loss-dc-late-load``", "48 legacy PPDUs at -22 to -15 dBm with no report, 24 at 20 MHz in 2.4 GHz and 24 at 80 MHz on primary 1 in 5 GHz, ``DC_EN`` 1, noise and offsets as in ``top-recv-loss-dc-sweep``, the energy ended at *e* = *d* - 64 to *d* + 320 after the fine write, *d* the first sample its estimate is subtracted from. Every such cut falls before or just after the lock, which comes at least 239 cycles after *d*. LISTEN by 1,860 cycles after the latest of *e*, *d* + 240 and *h*, *h* the entry to OFDM_SIG or, when the watchdog ends the acquisition, to IGNORE, read in the bound cycle and judged as in the sweep. LISTEN against *e*, *d* and the lock is printed. Seed 212 passes: 29 of the 48 cases are judged and meet the bound, 46 of the 48 bounds run from *h*. Of the 22 judged cases locked after a cut with *d* > *e* - 240, 15 reach LISTEN after *e* + 1,860 (by up to 673 cycles) and 3 after *d* + 240 + 1,860. 0 divergences"
   "``top-recv-loss-dc-residue``", "legacy PPDUs at -20 to -15 dBm with no RFIC offset and no report, the energy ended 300 to 2,000 cycles after the lock and the thermal noise off from *e* + 1, so that every ADC word after *e* is 0. Eight each at 20 MHz with four chains, at 80 MHz on primary 1 and at 40 MHz on primary 0 with ``CHAIN_MASK`` 0x1, with ``DC_EN`` 1, and four at 20 MHz with ``DC_EN`` 0: LISTEN by the bound of ``top-recv-loss-dc-sweep``, here *e* + 1,860 in every case, read in the bound cycle, and the model's loss power of the zero words printed. Known failure on seed 214: one PPDU at 40 MHz with one chain misses the bound, its zero words reading -88.25 dBm in the loss power (Known issues). The zero words read nothing at 20 MHz, -93.00 to -99.25 dBm in 5 of 8 PPDUs at 80 MHz and -88.25 to -93.25 dBm in 3 of 8 at 40 MHz. 0 divergences"
   "``top-recv-ed-after-acq``", "four chains at 20 MHz from reset, four PPDUs of each kind: legacy at -59.7 and -40 dBm with ``CTRL.ENABLE`` cleared about 170 cycles after the start and set about 1,000 cycles later, so that the PPDU is acquired again in its data, the -40 dBm one also cut 2,000 to 4,000 cycles after its L-SIG report, the same cut -40 dBm PPDU without the toggle, and -40 dBm DSSS PPDUs whole and cut after the header: the ED bit of the primary idle within one long window (1,280 cycles) of the last sample. The largest DC residue of the model's estimate at *e* and the INIT write are printed. Known failure on seed 213: 2 of 24 PPDUs, both -40 dBm legacy after the toggle, go idle at *e* + 2,251 and *e* + 2,176 (Known issues). The others go idle 814 to 1,166 cycles after *e*. 0 divergences"
   "``top-recv-step2-rms``", "48 legacy PPDUs at -30.2 to -29.6 dBm with multipath and 100 to 200 kHz of CFO and eight at -30.7 dBm and -179 kHz, four chains, where coarse step 1 leaves the ADC clipping only on peaks: post-lock ADC RMS of every chain within 1.5 dB of TA as ``top-lock`` measures it, at least one coarse step 2 after the DC acquisition of the step-1 settle"
   "``top-recv-nbr-after-sat``", "``CHAIN_MASK`` 0x1 on the four-chain build, 5 GHz, 80 MHz, primary 3, flat channels with CFO. A legacy 20 MHz PPDU of 12 data symbols at -57.4 dBm on subchannel 0 with no reports from cycle *a*, which saturates at coarse step 0, and a legacy PPDU of six data symbols at -62.4 dBm on the primary from *p* = *a* + 175, with *a* on each of the 16 phases of the update grid. The primary must lock within 4.8 us of *p* with no IGNORE in the poll trace from *a* to its ``rx_end``, and be received (RX_START and LEGACY once, no LOCK_LATE). Then the neighbour ``NBR_MARGIN`` + 6 dB above the primary must stop it: no lock, no ``rx_start`` and IGNORE before the primary ends"
   "``top-recv-nbr-after-sat-sweep``", "20 such pairs, the neighbour at -59 to -55 dBm and 3 to 7 dB above the primary, 100 to 250 cycles ahead, five on each of 40 MHz primaries 1 and 0 (neighbours on 0 and 1) and 80 MHz primaries 3 and 1 (neighbours on 0 and 2): every primary locked within 4.8 us of its start and received as above"
   "``top-recv-nbr-lead``", "Four chains, flat channels with CFO. A legacy 20 MHz PPDU of 12 data symbols at -56.5 to -55.5 dBm on a secondary subchannel with no reports from cycle *a*, which saturates at coarse step 0 and begins an acquisition on its own, and a legacy PPDU of six data symbols on the primary from *p* = *a* + 1 to 8 us at a drawn phase of the update grid. 14 cases at -20 to -60 dBm, three each on 2.4 GHz 40 MHz primaries 0 and 1, 5 GHz 40 MHz primary 0 and 80 MHz primary 3, two on 80 MHz primary 0 (neighbours on 1, 0, 1, 1 and 2), with the neighbour at most 5 dB above the primary: an acquisition begun before *p*, the primary locked within 4.8 us of *p* with no lock before it, received with a normal ``rx_end``, RX_START and LEGACY once, no LOCK_LATE. Two cases with the neighbour ``NBR_MARGIN`` + 6 dB above the primary (-56 over -78 dBm, -40 over -62 dBm): no lock, no ``rx_start`` and IGNORE before the primary ends"
   "``top-recv-rifs-lock``", "``MODE.RIFS_EN`` set and every other register at reset (``RANGE`` 10 dB, ``WAIT`` 640, ``RIFS_WIN`` 28), flat channels. 13 pairs of a legacy or HT-MF 20 MHz PPDU of six data symbols at -61 to -34 dBm, received normally up to its reported end *x*, and a legacy 20 MHz PPDU from *x* + ``WAIT``, 6 to 9 dB weaker or stronger or within 4 dB. The first pair is -57.4 then -65.1 dBm, and the stronger pairs draw the first PPDU up to -40 dBm. RIFS entered at the end and left for FINE no earlier than *x* + 32 x ``SHORT_WIN`` + 448, no gain write in RIFS, no INIT, SETTLE or LISTEN before the second lock, RIFS counted once, the second PPDU locked within 4.8 us of its start and received"
   "``top-recv-dc-ignore-enable``", "Four chains, no RFIC offset. 16 legacy 20 MHz PPDUs of six data symbols, the first at -59.7 dBm and the others at -60.0 to -59.4 dBm, with multipath and CFO. ``ENABLE`` falls in *p* + 170 and rises in *p* + 1,162 to 1,178 (*p* the first L-STF sample), so the INIT write acquires its DC estimate on the packet. INIT with no strobe while ``ENABLE`` is low, one IGNORE cause (SIG_FAIL after a late lock, WATCHDOG or LOCK_LATE), no ``rx_start``, IGNORE at the last sample *e*, IGNORE left for INIT by *e* + ``LOSS_HOLD`` + 16 x ``SHORT_WIN`` + 256 and LISTEN by the LISTEN bound, each read exactly in its bound cycle. Some L-STFs saturate at coarse step 0, so at least four cases must be in FINE at the fall and one of those must take the late lock and the failed L-SIG"
   "``top-recv-dc-ignore-dsss-5g``", "``CHAIN_MASK`` 0x1 on the four-chain build, 5 GHz, no RFIC offset. Four DSSS PPDUs with the short preamble and 20 us of PSDU, at -66.7 dBm and at -67.2 to -66.2 dBm, from LISTEN: DSSS_5G once, no lock or ``rx_start``, IGNORE at *e*, and the IGNORE and LISTEN bounds read as in ``top-recv-dc-ignore-enable``"
   "``top-recv-dc-loss-dsss``", "No RFIC offset, 2.4 GHz. DSSS PPDUs with the long preamble and 40 us of PSDU, cut after *e*. With ``CHAIN_MASK`` 0x1 at -66.2 dBm, *e* is 572, 250, 1,200, 6,000 and 24,000 cycles after the lock (first poll in DSSS_SFD) or 300, 4,000 and 9,000 cycles after the first poll in DSSS_HDR. With four chains at -66.6 to -66.2 dBm, *e* is 572, 1,200 and 6,000 cycles after the lock or 300 and 6,000 into DSSS_HDR. A DSSS reception has no ``rx_start`` before its header, so none is expected. The state at *e* as planned, LOSS counted, no TIMEOUT, the reception closed between *e* and the bound with an abort ``tlast`` on every stream, the DSSS state left for INIT, and LISTEN by the LISTEN bound, read exactly"
   "``top-recv-dc-loss-dropout``", "``CHAIN_MASK`` 0x1, ``LOSS_HOLD`` 2,020, no RFIC offset. Six legacy PPDUs of 16 data symbols at -55.1 dBm with multipath and CFO, with no energy for 2,791 cycles from *e* + 1, where *e* is 1,500, 2,000, 2,500, 3,000 and two drawn counts of 1,500 to 3,000 cycles after the L-SIG left the streams: RX_HOLD at *e*, ``rx_start``, ``rx_end`` with reason LOSS after *e* + ``LOSS_HOLD`` and by the bound, and LISTEN by *e* + 2,600, read exactly"
   "``top-recv-dc-loss-tone``", "Four chains, noise at -105 dBm in 20 MHz, ``LOSS_THRESH`` -88 dBm, no RFIC offset. Five legacy PPDUs of eight data symbols at -63.0 dBm with multipath and CFO, cut 2,000, 2,625, 3,250, 3,875 and 4,500 cycles after the L-SIG left the streams, with an L-SIG end 8,000 cycles past the last sent sample, and a -90.0 dBm tone 1.1 MHz above the primary centre from *e* + 1 to 10 us past that end: ``rx_end`` with reason LOSS and LISTEN by the LISTEN bound, read exactly"
   "``top-recv-dc-loss-tone-sweep``", "the same PPDU and tone, one each at ``LOSS_THRESH`` -94 to -83 dBm in 1 dB steps, cut 2,000 to 4,500 cycles after the L-SIG left the streams. The tone reads at -89.95 dBm on the loss power (its window mean over ``SHORT_WIN`` samples removed and the noise 0.28 dB down, interface specification, Loss power). At -91 dBm and below: no LOSS by the reported end and a normal ``rx_end`` there. At -88 dBm and above: ``rx_end`` LOSS and LISTEN by the bound. -90 and -89 dBm lie within 1 dB of the reading and are left out, because the specification gives the reading on average only and it spreads by a few tenths of a dB on the noise"
   "``top-recv-dc-ignore-ltf``", "Four chains, no RFIC offset. Legacy 20 MHz PPDUs of six data symbols at -65.3 to -64.7 dBm with multipath and CFO. ``ENABLE`` is cleared in a quiet LISTEN and set again a lead before the first L-STF sample *p*, so that the flush ends late in the L-STF, the PPDU is detected on entry to LISTEN and the fine write *s*, read at the RFIC port, falls near the L-STF end. The lead is steered from the earlier cases so that *p* + 2,560 falls inside the acquisition after *s* (cycles *s* + max(``SETTLE``, 1) to that + *A* - 1). Eight cases at the reset configuration aim 12 samples before its end, which leaves the last L-STF periods for a lock (SIG_FAIL, gain held from the lock), and 16 cases with ``WATCHDOG`` 600 aim at its middle, with IGNORE by WATCHDOG some 20 cycles after the load. Every case: no strobe while ``ENABLE`` is low, one IGNORE cause, no ``rx_start``, IGNORE at *e*, and the IGNORE and LISTEN bounds read as in ``top-recv-dc-ignore-enable``. The case line gives per chain the mean the acquisition loaded, the estimate when the gain hold began (the DC loop run on the recorded ADC words) and ``P20_POWER`` at *e* + 1,000. At least 6 of the 8 reset-configuration cases must straddle the L-STF end and 4 of those lock, and at least 12 of the 16 watchdog cases must straddle it"

The directed, neighbour and cover tests are in "Directed top-level tests",
the events notes and "Coverage".

Definitions
~~~~~~~~~~~

- **Lock time** is *t0* minus the ADC time of the first L-STF (or SYNC) sample.
- **Post-lock ADC RMS** is the mean \|x\|^2 of the quantized ADC samples of each
  chain from the later of *t0* and the L-LTF start to the L-SIG end, in dBFS.
- **False trigger** in noise is an increment of DETECT or RISE, or a lock,
  summed over all shards.
- **Detected and typed** means a lock of the packet's kind between its start
  and end, not preceded by a lock of the other kind.

Targeted runs outside CI
~~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "make target", "run"

   "``top-lock-full``", "use case 1 with 1,000 packets over the range, 8 shards"
   "``top-lock-full-40``, ``-80``, ``-160``", "the same at 40, 80 and 160 MHz with the draws of ``top-lock-40``"
   "``top-detect-full``", "use case 3 with 1,000 packets, 8 shards"
   "``top-rate``", "simulation rate of the full top, with and without the scoreboard"
   "``top-sweep-full``", "the 270 combinations with relock formats, interferers outside the channel and 40 us of noise each, 8 shards"
   "``top-random-full``", "the random test on 20 seeds of 80 events"
   "``top-neighbour-full``", "the neighbour guard at 40, 80 and 160 MHz on every primary, a legacy packet on every other subchannel at -82 to -20 dBm, 14 shards"
   "``top-neighbour-wide-full``", "every primary at 40, 80 and 160 MHz with each bordering 20, 40 and 80 MHz neighbour, 1 ms at -55 dBm a 20 MHz part"

``LOCK_SEED`` selects the seed set of a lock run. A 20 MHz channel has no
subchannel besides the primary, so the neighbour guard has no case there.

Configuration sweep
-------------------

``sweep`` runs all 270 allowed combinations, the 15 chain masks (varying
fastest) with the 3 (BW, PRIMARY) pairs of 2.4 GHz and the 15 of 5 GHz. Each
runs:

#. the commit, ``STATUS`` polled until ``SWAPPED``, ``SWAP`` counted once, the active ``MODE`` as written;
#. the refill, every CCA output of the width busy from the swap to two 32-cycle blocks short of one long window;
#. noise, no DETECT, RISE or lock inside ``FLUSH``, every CCA output idle from the swap plus ``FLUSH``, one long window and 2 us for 3 us, DETECT and RISE after the flush tallied;
#. one full-width PPDU (non-HT duplicate in CI, HT-MF in 2.4 GHz and VHT or HE-SU in 5 GHz in the long run), the primary 4 dB or more over the ED threshold, other subchannels 3 dB or more from it and at most 6 dB over the primary, every ED and secondary decision 2 dB or more from its threshold. It must lock and end normally, put ``START`` and ``tlast`` on the right beats, keep inactive lanes zero and chains unstrobed, put ``RELOCK`` on the first LTF sample, and give exactly the CCA word of its powers from one long window after its start;
#. one 20 MHz PPDU alone on another subchannel, 2 dB over the secondary 80 threshold: no lock, ``rx_start`` or PD, its ED bit and the secondaries that hold it busy (at 20 MHz just outside the channel, all idle).

The CCA word is checked every cycle from the MAC monitor's transitions. After
a reception or gain write the idle check starts one settle count and one block
after one long window (known issues). The merge needs all 270 passed.
``top-sweep`` runs the short form in 8 shards, about 27,000 cycles a
combination. Long-run interferers end with their combination (design review
L-1).

``dir-sweep-carry`` carries one on purpose. The -80 dBm modulated
interferer of a 2.4 GHz 20 MHz combination (mask 0x9) stays on across the swap
to 40 MHz, primary 0, mask 0x2. It must be acquired, be in IGNORE at its last
sample and leave IGNORE within ``LOSS_HOLD`` + 16 x ``SHORT_WIN`` + 223 cycles
(interface specification, Ignored packets), then the 40 MHz combination runs.

CCA reaction
------------

``cca-reaction`` runs the 18 channels of both bands. The primary and secondary
20 step together through six levels of three long windows each, with a
-75 dBm modulated interferer outside. Threshold + 1 dB must read busy,
threshold - 1 dB stay busy, threshold - hysteresis - 1 dB read idle,
threshold - 1 dB stay idle, -40 dBm read busy and noise idle, each change
within one long window (reset threshold, hysteresis and window). Reaction runs
from the step at the ADC to the first cycle the ED bit holds, and a second
change in a step is chatter. ``cca_primary_busy`` (without PD) and
``cca_sec20_busy`` must match ED at each step end. Median and maximum are
printed per step kind.

- ``cca-release``: one full-width PPDU at -55 to -45 dBm a subchannel per channel, timed from its end to every CCA output idle, the INIT write included.
- ``cca-settle-idle``: ``SETTLE`` 1023, six -50 dBm PPDUs whose L-SIG fails, INIT about 5.2 us after each. ``cca_primary_busy`` and ``cca_ed_bitmap`` stay 0 from the first idle cycle to 60 us after, with at least one gain write.
- ``cca-settle-arrival``: the same with a 30 us modulated interferer 0, 0.8, 1.6, 2.4 and 3.1 us after each INIT strobe at -55 dBm (saturating at step 0) and -59 dBm. Primary ED must be set by ``SETTLE`` + 326 cycles after the strobe and stay set from then (or one long window after the interferer start, if later) to its end.
- ``neighbour-wide-40``, ``-80``, ``-160``: a 1 ms 20, 40 or 80 MHz legacy PPDU next to the primary (primaries 0, 1 and 3) at -55 dBm a 20 MHz part with splatter at its mask. No primary DETECT, RISE, lock or PD, and the ED bitmap follows the threshold rule on the model's long-window powers.

Random test
-----------

``random`` draws events from its seed (40 by default, ``--packets``):

- a PPDU (55%), legacy, HT-MF, HT-GF, VHT (5 GHz), HE-SU, HE-MU or DSSS of any width, -88 to 0 dBm, 1 to 6 taps, CFO within +-100 kHz, 1 to 6 symbols, 40% with one disturbance: a commit (30%, four in five valid), ``ENABLE`` low for L + 1 to L + 11 us (15%), a reset of 1 to 40 cycles (10%), a wrong reception number (20%) or a SIG failure (25%);
- a RIFS pair (10%), HT-MF or VHT then HT-GF 2 us later within +-10 dB;
- a refused (10%) or valid (10%) commit at idle, RIFS_EN set in 70% of configurations;
- a CW or modulated interferer (10%) inside or outside, -85 to -55 dBm for 20 to 120 us;
- noise alone (5%).

``IGN_MAX`` is 100 to 400 us. Each stream gets its own ``tready`` probability
(always high in 40%, else 0.4 to 1) and sometimes a low window, and decode
latency is 100 to 960 cycles, or 961 to 1400 one time in five. Besides the
invariants and scoreboard it checks that:

- a refused commit sets ``STATUS.REFUSED``, counts once, leaves nothing pending and keeps the active copy, and a valid one swaps in exactly the value written;
- ``ENABLE`` low with ``rx_start`` open gives ``rx_end`` DISABLE, and a wrong-number report alone counts once in ``STALE``;
- ``RX_START`` equals the ``rx_start`` pulses since reset, and LISTEN returns within ``IGN_MAX`` plus 400 us of every event;
- a clean PPDU (-72 to -20 dBm, on-time reports) locks with the right kind and ends normally.

A reset closes the monitor's open reception without a ``tlast`` beat.

Results
-------

The acceptance figures are in the README. The runs below add to them, with
the scoreboard on unless stated. The CCA, random, IGNORE capture, lock-settle,
loss, outside and reset-point lines were run again on the RTL of commit 8b4ce31
(``run_tests.py --jobs 2``, 17 passed, three known failures, 626 CPU seconds)
with the same figures. The runs on deliberate test bugs were not repeated.
``top-dir-sweep-carry`` is in "Directed top-level tests".

.. csv-table::
   :header: "test or target", "result"

   "``make top-sweep-full``", "on RTL commit 5c40962: 270 of 270, 0 divergences, 6 DETECT or RISE and 1 lock in 3,975,750 cycles of noise after the flush (the README gives the later run)"
   "``top-cca-reaction``", "known failure, no chatter, 0 divergences (figures in the README and the known issues)"
   "``top-cca-settle-idle``", "pass, no busy cycle through the INIT writes (5.18 to 5.33 us after each PPDU)"
   "``top-cca-settle-arrival``", "ED set 3.56 to 3.61 us after the strobe at -55 dBm (a coarse step) and 4.06 to 4.17 us at -59 dBm (the first counted block), against 4.22 us, with one block idle at -59 dBm, 0 divergences. The test passes on RTL commit 3d6e26d, whose figures were not recorded"
   "``top-random-1`` to ``-3``", "pass (``make top-random-full`` not run)"
   "``top-ignore-capture``", "pass, the -10 dBm PPDU locked at 3.95 us. On a copy whose deadline timer was loaded only from LISTEN (a deliberate test bug, scoreboard off) it failed, as did ``top-dir-rifs``"
   "``top-lock-settle-20`` to ``-160``, ``top-lock-settle-strong-160``", "at ``SETTLE`` 192 every PPDU locked (3.71 to 5.36 us, the strong one at 5.99 us). At 640 the -82 dBm PPDUs locked at 5.2 to 5.6 us and the -50 and -10 dBm ones were refused with LOCK_LATE. At 1023 the -82 dBm PPDU locked at 6.26 us at 20 MHz and at 6.77 to 6.93 us at 40 to 160 MHz, where the demodulator failed its L-SIG. On a copy without the deadline (a deliberate test bug) ``top-lock-settle-20`` failed on three cases and the strong test on one"
   "``top-loss-gain-step``", "pass, 0 divergences. With the power unit of main commit 7f716c0 put back on a copy (a deliberate test bug) the 160 MHz -57 dBm case counted LOSS 16 times and did not lock"
   "``top-outside-20``, ``-40``, ``-80``, ``top-reset-points``", "pass, 0 divergences"
   "``top-dir-neighbour-mask-40``, ``-80``, ``-160``", "the primary reads 32 to 39 dB under a neighbour that is not adjacent"
   "``top-cca-release``", "median 3.18 us"
   "``make top-detect-full``", "seed 2000"

On RTL commit 0a72ef7 the nine ``top-recv-*`` tests pass with 0 divergences.
``top-recv-sat-restart`` locked at 3.75 to 4.15 us, every lock past the
deadline of the tone's acquisition. ``top-recv-rifs-range`` left RIFS for INIT
1,074 to 1,088 cycles after the first end against 1,073 to 1,538, and
``top-recv-rifs-wait0`` 358 to 442 cycles after it within its own bounds.
``top-recv-late-relock`` counted 9 of 14 relocks late, including both at 1,203
and 1,217, and the eight PPDUs of ``top-recv-step2-rms`` at -30.7 dBm and
-179 kHz stayed within 0.53 dB of TA without a late step 2.

``top-recv-nbr-after-sat``, ``-sweep`` and ``top-recv-rifs-lock`` fail on
the RTL and model of commit 4471369, with 0 divergences:

- 4 of the 16 phases at -57.4 and -62.4 dBm (``TIMESTAMP``\ (*a*) mod 16 = 1, 9, 14 and 15) leave FINE for INIT 1,154 to 1,162 cycles after *p* with LOSS counted, lock again 7.46 to 7.60 us after *p* and end in SIG_FAIL. The other 12 lock at 3.58 to 3.72 us, and the neighbour 22 dB above the primary goes to IGNORE 651 cycles after *p* with no lock.
- 3 of the 20 swept pairs fail the same way (7.43 to 7.65 us). The others lock at 2.82 to 3.85 us.
- The five pairs whose second PPDU is 7.0 to 8.9 dB weaker lock at 4.93 to 5.15 us (-57.4 then -65.1 dBm at 4.97 us), and the other eight at 3.61 to 4.66 us.

With the state machine of commit 8e2e6ae and the control model of commit
e90b217 merged in, all three pass with 0 divergences. The primaries lock at
3.59 to 3.84 us (directed) and 2.89 to 3.86 us (swept), the blocked case still goes to IGNORE
653 cycles after *p*, and the RIFS pairs lock at 2.81 to 4.30 us. The
four-chain build runs these with ``CHAIN_MASK`` 0x1, because ``make tb-top``
has no one-chain build. A RIFS follower outside ``RANGE`` on either side and
the tail of the ended PPDU are left to ``top-probe-rifs-range`` (13 dB
weaker), ``top-probe-rifs-strong`` and ``top-recv-rifs-range`` (stronger),
and ``top-probe-rifs-tail`` and ``top-recv-rifs-wait0`` (the tail), which
pass on both trees. In the two probe cases the follower is taken from LISTEN
after the INIT and locks 6.58 us after its start.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

Each row below is a deliberate test bug, a one-line fault applied to a copy of
the tree at RTL commit 0a72ef7 (the last row at commit 77e11f7), never to the
product. Where a bound checker
stopped the run first, the copy was built again without the checkers
(``TB_TOP_SVA=`` empty) to show the test's own checks.

.. csv-table::
   :header: "fault", "test", "result"

   "no new acquisition at coarse step 1 from FINE or CLASSIFY (``gdf_fsm``)", "``top-recv-sat-restart``", "``a_late_quit`` fires. Without the checkers, none of the 12 PPDUs locked, each counted LOCK_LATE, and the scoreboard diverges"
   "no early-loss window before the first report (``gdf_fsm``)", "``top-recv-loss-before-sig``", "scoreboard and ``a_loss_fast``. Without the checkers, LISTEN at *e* + 7,474 to 8,594 against 1,860 on all 10 PPDUs"
   "RIFS match without the clean condition (``gdf_fsm``)", "``top-recv-rifs-wait0``", "RIFS left for FINE on the tail, RIFS +1, a gain write. ``top-recv-rifs-range`` does not reach this fault"
   "RIFS match without the run of *W* + 13 updates (``gdf_fsm``)", "``top-recv-rifs-range``", "RIFS left for FINE on the window filling with the second PPDU, RIFS +1, gain writes"
   "RIFS left on the first update out of range after the wait, whatever ``RIFS_WIN`` (``gdf_fsm``)", "``top-recv-rifs-range``, ``top-recv-rifs-wait0``", "INIT at 642 to 656 cycles after the end against at least 1,073 (range) and at 338 and 362 against 417 and 433 (wait0), seen only by the RIFS exit bounds and the scoreboard"
   "plateau evaluated without a new term (``gdf_ofd``)", "``top-recv-dsss-typed``, ``ofd_blank_plateau``", "``a_run_needs_term`` fires. Without the checkers, 6 of 24 DSSS PPDUs locked as OFDM, and the unit test detected 50 of 50"
   "a new term on any active chain in place of every one (``gdf_ofd``)", "``ofd_blank_plateau_chain``", "50 of 50 detected. ``ofd_blank_plateau``, ``top-recv-dsss-typed`` and ``a_run_needs_term`` pass"
   "LATE_RELOCK only for a relock that is dropped (``gdf_gcl``)", "``top-recv-late-relock``", "LATE_RELOCK +0 against +1 on 9 PPDUs"
   "LATE_RELOCK only when the tag is 16 or more cycles late (``gdf_gcl``)", "``top-recv-late-relock``", "LATE_RELOCK +0 against +1 on the three relocks late on ``p40``, ``p80`` or ``w160`` only (1,200, 1,203 and 1,207)"
   "close beat not admitted after ``ENABLE`` falls (``gdf_chz_out``)", "``top-recv-enable-close``, ``chz_streams_enable_lock``", "``a_close_admitted`` fires. Without the checkers, no ``tlast`` on ``p80`` and ``w160``"
   "DC estimate kept through a gain write (``gdf_adc``)", "``top-recv-step2-rms``", "``a_settle_zero`` fires. Without the checkers, 2 of 56 PPDUs outside 1.5 dB (1.79 and 1.50 dB, both after a late step 2)"
   "loss judged on ``p20_dbm`` in place of the loss power (``gdf_evt``)", "``top-recv-dc-cut-short``, ``top-recv-dc-loss-dsss``, ``-dropout``, ``-tone``, ``-tone-sweep``, ``top-recv-dc-ignore-dsss-5g``, ``top-recv-dc-ignore-enable``", "the scoreboard diverges in all seven. The tests' own checks fail in ``top-recv-dc-cut-short`` (LISTEN 20,068 cycles after *e*, reason end), ``top-recv-dc-loss-dsss``, ``-dropout``, ``-tone`` (reason end at the reported end) and ``top-recv-dc-ignore-dsss-5g``, and not in ``-tone-sweep`` and ``top-recv-dc-ignore-enable``"

The tests of the later receive-path mends were run on the RTL before each
mend, which acts as a fault for them: ``top-recv-rifs-lock`` failed 5 of 13
pairs (locks at 4.93 to 5.15 us), ``top-recv-nbr-after-sat`` 4 of 17 cases and
``-sweep`` 3 of 20 pairs (primary lost after an IGNORE), ``top-recv-nbr-lead``
9 of 16 cases, ``top-recv-dc-cut-short-steps`` 6 of 8 PPDUs (three ran to their
reported end) and ``-steps-whole`` 1 of 8, each with 0 divergences. The
``top-recv-dsss-chains`` lines and ``top-recv-dc-cut-short-chains`` passed on
that RTL as well, so they do not show their faults (known issues).

The six ``top-recv-dc-ignore-*`` and ``top-recv-dc-loss-*`` tests were run
on the RTL and model of commit d6ca037, before the loss-power mend, which acts
as a fault for them (``run_tests.py --jobs 2``, 0 divergences):

- ``top-recv-dc-ignore-enable`` passes. Every IGNORE is left 77 to 130 cycles before its bound, 9 of the 16 cases fall in FINE and two of those take the late lock and the failed L-SIG.
- ``top-recv-dc-ignore-dsss-5g`` fails 1 of 4 cases (-67.11 dBm), whose IGNORE is still held in its bound cycle and past 400 us.
- ``top-recv-dc-loss-dsss`` fails 12 of 13 cases. Ten find no loss, take the SFD and header reports after the energy has stopped, give ``rx_start`` and run in RX_HOLD to the end of the PPDU, and two lose the reception late (*e* + 3,442 and *e* + 10,316 against 1,860). Only the four-chain cut 572 cycles after the lock passes.
- ``top-recv-dc-loss-dropout`` fails 1 of 6 cases (2,500 cycles after the L-SIG), which ends with reason END at the reported end.
- ``top-recv-dc-loss-tone`` fails 5 of 5 cases, each ending with reason END at the reported end 8,001 cycles after *e*.
- ``top-recv-dc-loss-tone-sweep`` fails 2 of 10 cases, at -88 and -87 dBm, the same way. The other thresholds give the expected outcome.

With the power unit of commit ea42bb1, the events and ADC units of commit
edc440e and the model of commit 2449b47 merged in, all six pass with 0
divergences:

- ``top-recv-dc-ignore-enable`` leaves IGNORE 77 to 130 cycles before its bound and reaches LISTEN 77 to 130 cycles before the LISTEN bound, with the same cases in FINE and the same two late locks as before the mend.
- ``top-recv-dc-ignore-dsss-5g`` leaves IGNORE at *e* + 1,683 to 1,691.
- ``top-recv-dc-loss-dsss`` closes every reception at *e* + 1,676 to 1,702 and reaches LISTEN at *e* + 1,746 to 1,772.
- ``top-recv-dc-loss-dropout`` gives ``rx_end`` LOSS at *e* + 2,457 to 2,480 and LISTEN by *e* + 2,549 against 2,600.
- ``top-recv-dc-loss-tone`` gives ``rx_end`` LOSS at *e* + 1,694 to 1,739 and LISTEN by *e* + 1,808.
- ``top-recv-dc-loss-tone-sweep`` ends at the reported end with reason END from -94 to -91 dBm and with LOSS by *e* + 1,720 from -88 to -83 dBm.

In no case of the six tests did the last DC load fall later than *e* - 240,
so the *d* + 240 rule was not reached. The cuts 250 and 572 cycles after a DSSS
lock lie 2,283 to 2,589 cycles after the last load.

``top-recv-dc-ignore-ltf`` was run on the same two revisions
(``run_tests.py --jobs 1``, 0 divergences on both). Every one of its 24 cases
took L-LTF samples into the acquisition after the last gain write, 3 to 16 in
the reset-configuration cases and 60 to 188 in the watchdog cases, and no last
load fell later than *e* - 240.

- On commit d6ca037 it fails 13 of the 16 watchdog cases. The largest estimate held on a chain was 59 to 143 LSB in each, ``P20_POWER`` read -81.50 to -74.75 dBm at *e* + 1,000, and IGNORE was still held in its bound cycle and 400 us after *e*. The three that pass held at most 23 to 61 LSB and read -90.25 to -86.75 dBm. The eight reset-configuration cases pass (IGNORE left by *e* + 1,700), with estimates of 12 to 43 LSB at the gain hold (known issues).
- On the merged RTL every case passes, IGNORE is left at *e* + 1,676 to 1,709 and LISTEN is reached by *e* + 1,777, in 42 s.

The 1,000-packet lock runs (``make top-lock-full``, ``-40``, ``-80``,
``-160``, seeds 1000, 5000, 6000, figures in the README) ran with
``--scoreboard=0`` except 160 MHz on seed 1000, which gave no divergence. No
shard reported a check error.

- Late locks at 20 MHz fall at -30.4 to -27.9 or -59.4 to -59.3 dBm (4.80 to 5.40 us), at wider widths at -30.1 to -28.5, -60.8 to -59.1 and once -81.6 dBm, as do the packets outside 1.5 dB of TA.
- The unlocked packet (160 MHz, seed 6000, packet 507) is at -80.42 dBm, about 5.6 dB above the primary noise.
- By PPDU width the fractions within 4.8 us were 0.987 to 1.000.

Simulation rate and shard plan
------------------------------

A CI lock packet takes about 14,500 cycles, other tests 0.1 to 0.5 million
cycles, and a 1,000-packet run about 15 million (outside CI). ``top-lock``,
``top-detect`` and ``top-noise`` run in 4, 4 and 8 shards. The model takes
about 16% of the run time, mostly in the bit-exact trees (``ChzLine::get``,
``ChzTree::run``). ``make top-rate`` gives the rate with and without it.

Not covered
-----------

A STATUS W1C write in the same cycle as a new overflow is not tested. The
other limits of these tests (counter saturation, short ``ENABLE`` pulses, the
ports the scoreboard leaves out) are in the known issues.
