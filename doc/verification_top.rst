Top-level verification
======================

The top-level testbench drives ``gdf_top`` through its ports only. It is a C++
Verilator harness in ``dv/tb/``, built by ``make tb-top`` into
``build/tb-top/Vgdf_top`` with ``--assert`` and every bound checker of
``dv/sva/``. One executable holds every test, selected by ``--test <name>``,
with a seeded generator (``--seed``, printed in the log). Expected values come
from the interface specification and the design notes, never from the RTL.

Harness
-------

Each cycle the harness drives the inputs, evaluates the combinational
outputs, lets every monitor sample them and takes the rising edge. The cycle
after the third edge with ``rst_n`` high is the first cycle after reset, and
ADC timestamps count from it.

.. list-table::
   :header-rows: 1

   * - piece
     - file
     - what it does
   * - APB4 master
     - ``env.cpp``
     - access by register name (map in ``regs.cpp``, from the specification), flags a wait state from the first cycle after reset and a ``pslverr`` the map does not give, polls ``RX_STATUS`` back to back between test transfers
   * - stimulus
     - ``stim.cpp``
     - legacy, HT-MF, HT-GF, VHT, HE-SU, HE-ER-SU and HE-MU field timing, DSSS long preamble, wandering power, CW and modulated interferers, power per 20 MHz part, multipath, CFO
   * - RFIC model
     - ``rfic.h``
     - rho = index + LNA gain, ramped linearly over the settle count, DC offset stepped at every gain write, thermal noise
   * - ADC model
     - ``adc.h``
     - 12-bit rounding, clipping at -2048 and 2047, DC offset, dropped ``adc_valid``
   * - demodulator model
     - ``demod.cpp``
     - takes the five streams with seeded ``tready``, checks the stream rules, returns feedback reports
   * - MAC monitor
     - ``mac.cpp``
     - ``rx_start`` and ``rx_end`` pairing, timing and reasons, CCA transitions
   * - registry and shards
     - ``tb_top.cpp``, ``dv/scripts/shard.py``
     - runs one test, or merges the records of seeded shards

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

.. list-table::
   :header-rows: 1

   * - part
     - model
   * - OFDM PPDU
     - each 20 MHz part built at 20 Msps, raised to 320 Msps by a Kaiser-windowed sinc (factor 16, 385 taps, cut at 10.5 MHz), shifted to its subchannel and duplicated with the pre-HT rotation. L-STF the 12-tone sequence (0.8 us period), L-LTF one random QPSK symbol with a 1.6 us guard and two copies, SIG, LTF and data random 4 us symbols, HT, VHT and HE STFs the 0.8 us pattern for 4 us
   * - DSSS PPDU
     - 1 Mbps long preamble (128 scrambled ones, SFD 0xF3A0, random 48-bit header, PSDU), DBPSK and Barker-11 at 11 Mchip/s, 9 MHz low-pass
   * - field times
     - L-SIG end 20 us, HT-SIG or VHT-SIG-A 28 us, HE-SIG-A 32 us (40 us for HE-ER-SU), the next 4 us STF and first LTF sample, SFD and header ends 144 and 192 us after the SYNC start
   * - channel
     - per chain, taps 25 ns apart, exponential profile (40 ns by default), fixed first tap and Rayleigh later taps normalised to unit energy, random phase, common CFO uniform within +-100 kHz
   * - DC offset
     - per chain and rail after the gain, new within +-10 LSB at every gain write, reached over the settle count with a half-sine bump of one step, on in every test (``--dc=<lsb>`` in the sweep, CCA and random tests, ``--dc=0`` off)
   * - interferers
     - CW at any offset, or random QPSK at 20, 10, 5 or 2.5 Msym/s through the same interpolator with a random phase per chain. ``OperatingChannel::outside_center_hz`` gives the slot just outside the channel, ``sub_dbm`` a power per 20 MHz part
   * - mask splatter
     - ``PpduSpec::at_mask``: Gaussian noise through a 1025-tap filter on the 802.11 transmit mask from 9.2 MHz out, 0 dBr at the OFDM density (within 0.03 dB of the mask, within 0.4 dB under it from 11 MHz), 23.9 dB under the PPDU in the adjacent 20 MHz. ``power_dbm`` stays the OFDM power

Use cases 1 and 3 have multipath, CFO and AWGN only. ``top-cca-reaction``
adds a modulated interferer at -75 dBm outside the channel, the long sweep a
CW and a modulated one outside at -88 to -83 dBm, and the random test
interferers inside and outside at -85 to -55 dBm, judged by the scoreboard
only.

Demodulator model
~~~~~~~~~~~~~~~~~

The model decodes nothing and knows the PPDUs on the air. A ``START`` beat on
``p20`` opens a session, matched to the PPDU on air at that timestamp when the
kind agrees and the lock left at least 1.6 us of L-STF (``min_stf_cycles`` =
512, interface specification, RFIC gain port, Lock latency), or came before
the SFD for DSSS. Otherwise its L-SIG is reported not found, 16 us after the
start for a session without a PPDU. Each report is sent ``decode_latency``
cycles (640 by default) after the ``p20`` beat with the field's last sample is
taken. ``tlast`` closes the session and drops the reports not yet sent. On
every stream it checks that:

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

The loss tests check the loss bound of the state machine notes from the poll
trace: 2 cycles after the loss event (measurement latency, short window, one
block and ``LOSS_HOLD`` + 3), and before ``rx_start`` the hold-off of 6400 +
L + ``DECODE_MAX`` + 3 cycles.

Reference model and scoreboard
------------------------------

Every top-level test runs the whole-block reference model (``gdf::TopModel``,
``dv/model/gdf_top_model.cpp``) beside the design and compares the ports in
every cycle (``dv/tb/scoreboard.cpp``). It is built from the unit models of
``dv/model/`` (``AdcModel`` per chain, ``ChzModel`` with both trees, theta, the reception
cursor, tags and the five FIFOs, ``PwrModel``,
``EvtModel``, ``OfdModel``, ``DssModel``, ``GclModel``, ``FsmModel``,
``CcaModel``), each written from its design note and compared with its unit on
the unit benches. A register block written from the specification and the
register notes adds program and active copies, the commit check and
withdrawal, the swap, sticky status bits, the 37 saturating counters with
clear against increment, and the read-back timing.

The model takes the design's inputs in the same cycle. It is reset in the
first cycle after each reset and does not run in reset. Between units it uses
the port timing of the design notes. The swap is the ``clear`` of every unit
in the swap cycle, and the new active copy is seen from the next cycle.

.. list-table::
   :header-rows: 1

   * - port
     - compared
   * - ``p20``, ``s20``, ``p40``, ``p80``, ``w160``
     - ``tvalid`` in every cycle, and in every valid cycle ``tuser`` (all fields), ``tlast`` and ``tdata`` bit-exact on every lane, under the ``tready`` the harness drove
   * - ``rfic_gain_strobe``, ``rfic_gain_index``, ``rfic_lna_state``
     - every chain, every cycle
   * - ``rx_start``, ``rx_end``, ``ofdm_en``, ``dsss_en``
     - every cycle, ``rx_end_reason`` with ``rx_end``
   * - ``cca_primary_busy``, ``cca_ed_bitmap``, secondary busy outputs
     - every cycle
   * - ``pready``, ``pslverr``, ``prdata``
     - every access phase, ``prdata`` on every read including the ``RX_STATUS`` poll
   * - counters
     - all 37, read at the end of every test that ends out of reset

Not compared: ``tdata`` of a leg outside the channel, ``tdata`` of beats with
``TS`` within 1300 cycles after the first cycle after reset or of a swap that
changes the route (the specification leaves those samples undefined),
``rx_end_reason`` without ``rx_end``, and the one-chain build.

A divergence fails the test. The first one on each port is printed as an
``ERROR`` line with the cycle, expected and seen values, the active ``MODE``,
the cycles since the last swap, the model's state and ``ENABLE``, and the
configuration words that differ from reset. Later ones are counted in the
``scoreboard:`` line (``--scoreboard-all=1`` prints up to 200 a port). The
model does not resynchronise, so only the first divergence is a case.
``--scoreboard=0`` turns the model off, for ``make top-rate`` and the
1,000-packet runs that say so.

Three mutant rows applied to copies of the tree (deliberate test bugs, never
in the product) show that the comparison fails, each on ``top-plus5``:

- 13 (``gdf_evt``, saturation compare ``>=`` made ``>``): ``rfic`` in cycle
  7387, coarse step 1 not written, while the test's own checks pass;
- 30 (``gdf_chz_out``, FIFO written only when the beat is dropped): ``p40``,
  ``p80`` and ``w160`` ``tvalid`` in cycle 1230, and the test's checks fail too;
- 32 (``gdf_chz_theta``, sign bit of the theta mantissa set): ``p80``
  ``tdata`` of the first compared beat (TS 0x514), while the test's checks pass.

Tests
-----

The commands are in ``dv/tb/tests.list`` and run from the repository root by
``make test``. Sharded tests run through ``dv/scripts/shard.py``, which starts
the shards with seeds base + shard, collects their ``REC`` lines and has the
executable judge the merged records (``--merge``), so a sharded test passes on
the same code as a single run. Corner cases use -72 dBm where the level is
not the subject, so that detect finds the packet without a coarse step.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - stimulus, checks and figures
   * - ``top-regs``
     - With ``ENABLE`` = 0: reset value of every field and active copy, RW patterns and unlisted bits, ``pstrb`` per byte, writes to RO and active copies ignored without error, ``pslverr`` and read 0 on unmapped words, ``paddr[1:0]`` ignored, W1C, refused configurations keep the active copy, a pending request kept while ``ENABLE`` is 0 and withdrawn by an invalid MODE write, two COMMITs give one swap that also takes GUARD, MARGIN, LOCK_TIME, DC_ACQ_LEN and SAMPLES with the lowest bit of every field flipped, counter clear against an increment in every cycle (reads 1 two cycles later)
   * - ``top-commit-mid-packet``
     - COMMIT in RX_HOLD of a 140 us packet: active copy kept, swap only after ``tlast`` entered every FIFO, INIT after the swap, no detect or rise on noise afterwards
   * - ``top-reset-traffic``
     - reset 10 cycles after a gain strobe of a -30 dBm packet, every ``tready`` low: outputs idle in reset, an APB read issued in reset completes in the first cycle after reset reading TIMESTAMP 0, a clip and an invalid cycle counted only from that cycle, reset values, no beat or strobe with ``ENABLE`` = 0, then a normal packet
   * - ``top-reset-random-1``, ``-2``
     - the same from random initial state (``+verilator+rand+reset+2``)
   * - ``top-reset-points``
     - ``rst_n`` low for 1 to 7 cycles in LISTEN, a coarse settle, RX_HOLD (``tready`` high 60%) and IGNORE, checked as ``top-reset-traffic``. At two points a write of the LOSS program copy completes in the first cycle after reset
   * - ``top-lock``
     - 100 legacy packets over -82 to -10 dBm with multipath and CFO, 10 at -10 dBm and 10 at +5 dBm, four shards: fraction locked within 4.8 us over the range and at -10 dBm (at least 0.99), post-lock ADC RMS of every chain within 1.5 dB of TA. +5 dBm is outside the range and only reported
   * - ``top-lock-40``, ``-80``, ``-160``
     - the same at 40, 80 or 160 MHz in 5 GHz with 40 packets over the range and 4 each at -10 and +5 dBm, each drawing the primary (with a swap) and a non-HT duplicate width up to the operating one. The level is the total PPDU power (a 160 MHz PPDU at -10 dBm carries -19 dBm a 20 MHz part), and lock time is also given by PPDU width
   * - ``top-dsss``
     - 6 DSSS packets over -80 to -20 dBm in 2.4 GHz, two shards: lock within 23 us of the SYNC start, normal ``rx_start`` and ``rx_end``, ``tlast`` on the first beat at or after the PPDU end
   * - ``top-dsss-5g``
     - one 992 us DSSS packet in 5 GHz: no lock or ``rx_start``, DSSS_5G counted once, IGNORE while on air, then LISTEN
   * - ``top-detect``, ``top-detect-mask1``
     - 100 packets at 10 dB SNR, OFDM and DSSS alternating, four shards, and the same with ``CHAIN_MASK`` 0x1 (``--mask``): fraction detected and typed (at least 0.99), misses listed
   * - ``top-noise``, ``-mask1``, ``-mask3``, ``-160``
     - noise alone, 8 shards of 400,000 cycles, four chains at 20 MHz, ``CHAIN_MASK`` 0x1 and 0x3 (``--mask``) and 160 MHz (``--bw=3``): at most 5 false triggers in 3.2 million cycles. Measured 0 with one chain (design review V-4), two chains and at 160 MHz
   * - ``top-plus5``
     - +5 dBm burst: coarse steps 1, 2 and 3 in order, lock, normal end
   * - ``top-lock-strong-160``
     - 160 MHz non-HT duplicate at -1 dBm in all, from reset on primaries 0, 3 and 7: lock within the strong-signal bound of 6.3 us, normal ``rx_start`` and ``rx_end``
   * - ``top-step3``
     - +25 dBm burst: SAT_STEP3 counted, back to LISTEN
   * - ``top-sig-not-found``
     - 420 us PPDU with L-SIG not found: SIG_FAIL once, one lock, no ``rx_start``, IGNORE while on air, abort ``tlast``
   * - ``top-sfd-timeout``, ``top-hdr-timeout``
     - DSSS PPDU without the SFD or the header report: TIMEOUT once, IGNORE, no ``rx_start``, abort ``tlast``
   * - ``top-loss-before-start``, ``top-loss-after-start``
     - PPDU cut at 12 us, or at 40 us after L-SIG promised 420 us: no ``rx_start``, or ``rx_end`` LOSS, INIT or IGNORE within the loss bound, abort ``tlast``
   * - ``top-disable-hold``
     - ``ENABLE`` = 0 in RX_HOLD, then 1: ``rx_end`` DISABLE, abort ``tlast`` on the first beat at or after the fall, INIT, PD clear, no strobe until ``ENABLE``, then a step 0 write
   * - ``top-secondary-only``
     - -40 dBm packet on the secondary 20 of a 40 MHz channel: no lock, primary detect or PD, secondary 20 ED busy
   * - ``top-ed-steps``
     - primary steps to -61, -66, -40 dBm and back to noise: ED bit 0 follows within one long window of the step at the ADC
   * - ``top-wander``
     - -62 dBm +-1 dB, 23 us period, 300 us: no ED change after the first 8 us
   * - ``top-rifs``
     - two packets 2 us and 4 dB apart, RIFS enabled: two normal receptions, RIFS counted once
   * - ``top-gf40``
     - HT-GF PPDU at 40 MHz: lock, HT-SIG accepted, HT counted, normal end
   * - ``top-obss``
     - HE-SU of color 9 at -84 dBm (OBSS-PD at -82 dBm), then one of color 5: OBSS counted, ``rx_end`` OBSS-PD, then a normal reception with ``RELOCK`` on the first HE-LTF sample
   * - ``top-primary-change``
     - PRIMARY 0 to 3 at 80 MHz committed in RX_HOLD: swap after ``tlast`` entered every FIFO, no detect or rise afterwards, primary CCA busy only until flush and refill
   * - ``top-short-ack``
     - 24 us ACK, report 2.5 us after the L-SIG left ``p20``: ``rx_start`` after the ACK ended, ``rx_end`` END one cycle later, ``tlast`` without ABORT on the first beat at or after the end
   * - ``top-overflow``
     - every ``tready`` low from 3 us before to 1.5 us after the START beat, then for 6 us around the ``tlast`` beat: tags moved to the next accepted beat with ``GAP``, receptions closed, STATUS.OVF and the five OVF counters
   * - ``top-backpressure``
     - six packets with ``tready`` high 55% of the cycles: every stream rule, six normal receptions
   * - ``top-sweep``
     - the 270 allowed combinations, 8 shards (Configuration sweep)
   * - ``top-cca-reaction``, ``-release``, ``-settle-idle``, ``-settle-arrival``
     - CCA steps, release, the idle medium at ``SETTLE`` 1023 and a signal in its INIT settle (CCA reaction)
   * - ``top-random-1``, ``-2``, ``-3``
     - 40 random events on seeds 81, 82 and 83 (Random test)
   * - ``top-review-ed-*`` (six lines)
     - the cases of design review rows R4-1, R4-2 and R4-5
   * - ``top-ignore-strong``
     - legacy PPDU of 20 data symbols at -20, 0 and +5 dBm with L-SIG not found, each from reset, then a -80 dBm PPDU 16 us after its end: SIG_FAIL once, IGNORE, the -80 dBm PPDU received normally
   * - ``top-ignore-bound``
     - from reset each: SIG failure at -20 and -60 dBm, SIG timeout at -20 dBm, watchdog on 60 us of -20 dBm noise in 5 GHz, DSSS in 5 GHz at -20 dBm. The cause is counted and IGNORE ends within the bound of the specification (Ignored packets) after the last signal sample, 1,759 cycles at reset
   * - ``top-ignore-bound-40``, ``-80``, ``-160``
     - the same causes at 40, 80 or 160 MHz in 5 GHz on a primary from the seed, OFDM PPDUs non-HT duplicates of the operating width
   * - ``top-ignore-capture``
     - -70 dBm PPDU of 30 data symbols with L-SIG not found, and a -10 dBm PPDU 40 us into it: SIG_FAIL once, IGNORE, then the second PPDU captured, locked within 4.8 us and received normally with no LOCK_LATE, because the capture starts its own deadline
   * - ``top-lock-settle-20``, ``-40``, ``-80``, ``-160``
     - one legacy PPDU of the operating width per case at -82 and -50 dBm a 20 MHz part and -10 dBm in all, ``RFIC.SETTLE`` 0, 64, 192, 256, 640 and 1023 (the RFIC model settling alike), a swap before each case. Lock within 4.8 us plus *k* settle excesses (*k* strobes on chain 0 up to the lock) with at least 1.6 us of L-STF left and within the 6.4 us deadline, normal ``rx_start`` and ``rx_end``. Only where that limit lies past 6.4 us, instead no lock, LOCK_LATE or WATCHDOG once and LISTEN within the bound of the specification (RFIC gain port, Lock deadline)
   * - ``top-lock-settle-strong-160``
     - 160 MHz PPDU at -1 dBm in all, the same settle counts, with the strong-signal limit of 6.3 us plus *k* settle excesses
   * - ``top-loss-gain-step``
     - flat-channel legacy PPDU at -80, -57, -10 and +5 dBm (fine write only, then one to three coarse steps) with ``LOSS_THRESH`` 8 dB below it and ``LOSS_HOLD`` 0, at 20 to 160 MHz (primaries 0, 1, 2 and 7, leg 7 the last into the combiner), and one -57 dBm case at 160 MHz with ``LOSS_HOLD`` 1280: no LOSS while on air, the coarse steps of the case, a fine strobe at -80 dBm, lock, normal ``rx_start`` and ``rx_end``
   * - ``top-outside-20``, ``-40``, ``-80``
     - CW at 5 to 15 MHz in 2.5 MHz steps and 10 Msym/s QPSK centred 10 MHz past each channel edge, -70 dBm, 40 us, the primary at that edge: no DETECT and no lock up to 10 us after the interferer, RISE printed
   * - ``top-evq-burst-short-win-8``, ``-4``
     - ``top-evq-burst`` (stream notes, Reception events) with ``SHORT_WIN`` 8 and 4 (``-4`` is a known failure)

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

.. list-table::
   :header-rows: 1

   * - make target
     - run
   * - ``top-lock-full``
     - use case 1 with 1,000 packets over the range, 8 shards
   * - ``top-lock-full-40``, ``-80``, ``-160``
     - the same at 40, 80 and 160 MHz with the draws of ``top-lock-40``
   * - ``top-detect-full``
     - use case 3 with 1,000 packets, 8 shards
   * - ``top-rate``
     - simulation rate of the full top, with and without the scoreboard
   * - ``top-sweep-full``
     - the 270 combinations with relock formats, interferers outside the channel and 40 us of noise each, 8 shards
   * - ``top-random-full``
     - the random test on 20 seeds of 80 events
   * - ``top-neighbour-full``
     - the neighbour guard at 40, 80 and 160 MHz on every primary, a legacy packet on every other subchannel at -82 to -20 dBm, 14 shards
   * - ``top-neighbour-wide-full``
     - every primary at 40, 80 and 160 MHz with each bordering 20, 40 and 80 MHz neighbour, 1 ms at -55 dBm a 20 MHz part

``LOCK_SEED`` selects the seed set of a lock run. A 20 MHz channel has no
subchannel besides the primary, so the neighbour guard has no case there.

Configuration sweep
-------------------

``sweep`` runs every combination the specification allows: the 15 chain masks
with the 3 (BW, PRIMARY) pairs of 2.4 GHz and the 15 of 5 GHz, 270 in all,
the masks varying fastest so that every shard sees every mask. Each
combination runs:

#. the commit, with ``STATUS`` read back to back until ``SWAPPED``, ``SWAP``
   counted once and the active ``MODE`` equal to the written one;
#. the refill, where every CCA output of the width reads busy from the swap to
   two 32-cycle blocks short of one long window (the release cycle is left to
   the scoreboard);
#. noise, with no DETECT, RISE or lock inside ``FLUSH`` and every CCA output
   idle from the swap plus ``FLUSH``, one long window and 2 us for 3 us;
   DETECT and RISE after the flush are tallied;
#. one PPDU of the full width (non-HT duplicate in CI, HT-MF in 2.4 GHz and
   VHT or HE-SU in 5 GHz in the long run) with its own power in every
   subchannel: the primary 4 dB or more over the ED threshold, each other
   subchannel 3 dB or more from it, none more than 6 dB over the primary, and
   every ED and secondary decision 2 dB or more from its threshold. It must
   lock, give ``rx_start`` and a normal ``rx_end``, put ``START`` and
   ``tlast`` on the right beats of every stream, keep inactive lanes zero,
   strobe no inactive chain, put ``RELOCK`` on the first LTF sample of a
   relock format, and give exactly the CCA word of the powers from one long
   window after its start to its end;
#. one 20 MHz PPDU alone on a random other subchannel, 2 dB or more over the
   secondary 80 threshold: no lock, ``rx_start`` or PD, and the ED bit of its
   subchannel and the secondaries that hold it busy. At 20 MHz it sits on the
   slot just outside the channel, and the ED bitmap and secondaries stay idle.

The CCA word is checked in every cycle of each interval from the transitions
the MAC monitor records. After a reception or a gain write the idle check
starts one settle count and one block after one long window (known issues).
The merge step requires all 270 combinations present and passed. ``top-sweep``
runs the short form in 8 shards, about 27,000 cycles a combination. The
interferers of the long run end with their combination, because the slots
just outside a narrow channel lie inside the wider one that follows it in a
shard (design review L-1).

``dir-sweep-carry`` keeps that case on purpose. The modulated interferer of a
2.4 GHz 20 MHz combination (mask 0x9) stays on the air at -80 dBm across the
swap to 40 MHz, primary 0, mask 0x2. It must be acquired, the machine must be
in IGNORE at its last sample and leave IGNORE within ``LOSS_HOLD`` + 16 x
``SHORT_WIN`` + 223 cycles after it (interface specification, section
"Ignored packets"), and the 40 MHz combination then runs as in the long
sweep.

CCA reaction
------------

``cca-reaction`` takes every width and primary of both bands (18 channels).
After the swap and refill the primary and the secondary 20 step together
through six levels held for three long windows each, with a modulated
interferer at -75 dBm outside the channel. From noise, threshold + 1 dB must
read busy within one long window, threshold - 1 dB stay busy (inside the
hysteresis), threshold - hysteresis - 1 dB read idle within one long window,
threshold - 1 dB stay idle, -40 dBm read busy and noise idle within one long
window each. Threshold, hysteresis and window are the reset values. The
reaction runs from the step at the ADC to the first cycle the ED bit holds the
new state, and a second change inside a step counts as chatter.
``cca_primary_busy`` and ``cca_sec20_busy`` must agree with the ED state at
the end of each step, the primary only while the poll shows no PD. The test
prints the median and maximum of every step kind.

- ``cca-release`` sends one full-width PPDU at -55 to -45 dBm a subchannel on
  each of the 18 channels and measures the time from its end to the cycle in
  which every CCA output is idle again, the INIT gain write included.
- ``cca-settle-idle`` sets ``SETTLE`` to 1023 and sends, six times, a -50 dBm
  legacy PPDU whose L-SIG fails. IGNORE ends at loss and INIT writes step 0
  about 5.2 us after the PPDU, with nothing on the air. From the first idle
  cycle after the PPDU until 60 us after it, ``cca_primary_busy`` and
  ``cca_ed_bitmap`` must stay 0, with at least one gain write in that time.
- ``cca-settle-arrival`` repeats those rounds with a 30 us modulated
  interferer started 0, 0.8, 1.6, 2.4 and 3.1 us after each INIT strobe, at
  -55 dBm (which saturates at step 0) and -59 dBm. The primary's ED bit must
  be set no later than ``SETTLE`` + 326 cycles after the strobe and stay set
  from then, or from one long window after the interferer start if later, to
  its end.
- ``neighbour-wide-40``, ``-80`` and ``-160`` send a 1 ms legacy PPDU of 20,
  40 and 80 MHz next to the primary (40 MHz primary 0, 80 MHz primary 1,
  160 MHz primary 3) at -55 dBm a 20 MHz part, with splatter at the mask of
  its width. They expect no primary DETECT, RISE, lock or PD, and compare the
  ED bitmap with the threshold rule on the model's long-window powers.

Random test
-----------

``random`` draws events from its seed (40 by default, ``--packets`` sets the
count):

- a PPDU (55%): legacy, HT-MF, HT-GF, VHT (5 GHz), HE-SU, HE-MU or DSSS, any
  width up to the operating one, -88 to 0 dBm, 1 to 6 taps, CFO within
  +-100 kHz, 1 to 6 data symbols. 40% carry one disturbance: a commit (30%,
  valid in four of five), ``ENABLE`` cleared for L + 1 us to L + 11 us (15%),
  a reset of 1 to 40 cycles (10%), a wrong reception number (20%) or a SIG
  failure (25%);
- a RIFS pair (10%), HT-MF or VHT then HT-GF 2 us later within +-10 dB;
- a refused commit (10%) and a valid commit at idle (10%), RIFS_EN set in 70%
  of the configurations;
- an interferer (10%), CW or modulated, on another subchannel or outside the
  channel, -85 to -55 dBm for 20 to 120 us;
- noise alone (5%).

``IGN_MAX`` is 100 to 400 us, because a weak detection without a loss holds
IGNORE for all of it. Before each PPDU every stream gets its own ``tready``
probability (always high in 40% of cases, else 0.4 to 1), sometimes a window
with ``tready`` low, and the demodulator model a decode latency of 100 to 960
cycles, or 961 to 1400 (late relock) one time in five. Besides the invariants
and the scoreboard the test checks that:

- a refused commit sets ``STATUS.REFUSED``, counts once, leaves no request
  pending and keeps the active copy, and a valid one swaps in exactly the
  value written;
- ``ENABLE`` cleared with ``rx_start`` open gives ``rx_end`` with reason disable;
- a wrong-number report alone counts once in ``STALE``;
- ``RX_START`` equals the ``rx_start`` pulses since the last reset;
- the machine is back in LISTEN within ``IGN_MAX`` plus 400 us after every event;
- a clean PPDU (no interferer or disturbance, on-time reports, -72 to
  -20 dBm) locks with the right kind and ends normally.

A reset in mid-reception closes the monitor's open reception without a
``tlast`` beat.

Results
-------

The acceptance figures are in the README, each with its make target. The
runs below add what the README does not give, with the scoreboard on unless
stated. The CCA, random, IGNORE capture, lock-settle, loss, outside and
reset-point lines were run again on the RTL of commit 8b4ce31 (``python3
dv/scripts/run_tests.py --jobs 2``, 17 passed and the three known failures as
listed, 626 CPU seconds) with the same figures. The runs on deliberate test
bugs were not repeated.

.. list-table::
   :header-rows: 1

   * - test or target
     - result
   * - ``make top-sweep-full``
     - on RTL commit 5c40962: 270 of 270, 0 divergences, 6 DETECT or RISE and 1 lock in 3,975,750 cycles of noise after the flush (the README gives the later run)
   * - ``top-dir-sweep-carry``
     - pass (seed 67), IGNORE left 5.16 us after the interferer against 5.49 us
   * - ``top-cca-reaction``
     - known failure, no chatter, 0 divergences (figures in the README and the known issues)
   * - ``top-cca-settle-idle``
     - pass, no busy cycle through the INIT writes (5.18 to 5.33 us after each PPDU), where the RTL before the hold of design review R7-8 gave 1,772
   * - ``top-cca-settle-arrival``
     - known failure (one block idle at -59 dBm). ED set 3.56 to 3.61 us after the strobe at -55 dBm (a coarse step) and 4.06 to 4.17 us at -59 dBm (the first counted block), against 4.22 us, 0 divergences
   * - ``top-random-1`` to ``-3``
     - pass (``make top-random-full`` not run)
   * - ``top-ignore-capture``
     - pass, the -10 dBm PPDU locked at 3.95 us. On a copy whose deadline timer was loaded only from LISTEN (a deliberate test bug, scoreboard off) it failed, as did ``top-dir-rifs``
   * - ``top-lock-settle-20`` to ``-160``, ``top-lock-settle-strong-160``
     - at ``SETTLE`` 192 every PPDU locked (3.71 to 5.36 us, the strong one at 5.99 us). At 640 the -82 dBm PPDUs locked at 5.2 to 5.6 us and the -50 and -10 dBm ones were refused with LOCK_LATE. At 1023 the -82 dBm PPDU locked at 6.26 us at 20 MHz and at 6.77 to 6.93 us at 40 to 160 MHz, where the demodulator failed its L-SIG. On a copy without the deadline (a deliberate test bug) ``top-lock-settle-20`` failed on three cases and the strong test on one
   * - ``top-loss-gain-step``
     - pass, 0 divergences. With the power unit of main commit 7f716c0 put back on a copy (a deliberate test bug) the 160 MHz -57 dBm case counted LOSS 16 times and did not lock
   * - ``top-outside-20``, ``-40``, ``-80``, ``top-reset-points``
     - pass, 0 divergences
   * - ``top-dir-neighbour-mask-40``, ``-80``, ``-160``
     - the primary reads 32 to 39 dB under a neighbour that is not adjacent
   * - ``top-cca-release``
     - median 3.18 us
   * - ``make top-detect-full``
     - seed 2000

The 1,000-packet lock runs (``make top-lock-full``, ``-40``, ``-80``,
``-160``, seeds 1000, 5000 and 6000) ran two shards at a time with
``--scoreboard=0``, except the 160 MHz run on seed 1000. Their figures are in
the README. Every late lock at 20 MHz falls at -30.4 to -27.9 dBm or -59.4 to
-59.3 dBm (4.80 to 5.40 us). At the wider widths they fall at -30.1 to
-28.5 dBm, -60.8 to -59.1 dBm and once at -81.6 dBm, and the packets outside
1.5 dB of TA in the same two level bands. The unlocked packet (160 MHz, seed
6000, packet 507) is a 160 MHz PPDU at -80.42 dBm in all, about 5.6 dB above
the primary noise. By PPDU width the fractions within 4.8 us were 0.987 to
1.000. No shard reported a check error, and the run with the scoreboard on no
divergence.

Simulation rate and shard plan
------------------------------

A CI lock packet takes about 14,500 cycles. ``top-lock``, ``top-detect`` and
``top-noise`` run in four, four and eight shards, and the other tests take
0.1 to 0.5 million cycles each. The 1,000-packet runs are about 15 million
cycles each and stay outside CI. The model takes about 16% of the run time,
most of it in the bit-exact trees (``ChzLine::get``, ``ChzTree::run``), and
allocates nothing per cycle beyond the short queues of the power and stream
models. ``make top-rate`` gives the rate with and without the scoreboard.

Not covered
-----------

A STATUS W1C write in the same cycle as a new overflow is not tested. The
other limits of these tests (counter saturation, short ``ENABLE`` pulses, the
ports the scoreboard leaves out) are in the known issues.
