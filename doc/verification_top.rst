Top-level verification
======================

The top-level testbench drives ``gdf_top`` through its ports only. It is a C++
Verilator harness in ``dv/tb/``, built once by ``make tb-top`` into
``build/tb-top/Vgdf_top`` with ``--assert`` and every bound checker of
``dv/sva/``. One executable holds every test, selected by name
(``--test <name>``), with a seeded generator (``--seed``, printed in the log).
Every expected value comes from the interface specification and the design
notes, never from the RTL.

Harness
-------

Each clock cycle the harness drives the inputs of that cycle, evaluates the
combinational outputs, lets every monitor sample them, and then takes the
rising edge. The cycle after the third edge with ``rst_n`` high is the first
cycle after reset, and the harness maps its own cycle count to ADC timestamps
from it.

.. list-table::
   :header-rows: 1

   * - piece
     - file
     - what it does
   * - APB4 master
     - ``env.cpp``
     - register access by name from the map in ``regs.cpp``, written from the interface specification; flags wait states (``pready`` must be high in every access phase from the first cycle after reset) and a ``pslverr`` that does not match the map; polls ``RX_STATUS`` back to back whenever no test transfer is pending
   * - stimulus generator
     - ``stim.cpp``
     - legacy, HT-MF, HT-GF, VHT, HE-SU, HE-ER-SU and HE-MU field timing, DSSS long preamble, wandering-power sources, CW and modulated interferers, a power per 20 MHz part, multipath, CFO
   * - RFIC model
     - ``rfic.h``
     - gain rho = index + LNA gain with a linear ramp over the settle count, a DC offset that steps at every gain write, thermal noise
   * - ADC model
     - ``adc.h``
     - 12-bit rounding, clipping at -2048 and 2047, DC offset, dropped ``adc_valid``
   * - demodulator model
     - ``demod.cpp``
     - consumes the five streams with seeded ``tready``, checks the stream rules and returns feedback reports
   * - MAC monitor
     - ``mac.cpp``
     - ``rx_start``/``rx_end`` pairing and timing, reasons, CCA transitions
   * - test registry and shards
     - ``tb_top.cpp``, ``dv/scripts/shard.py``
     - runs one test, or merges the records of seeded shards

Signal levels
~~~~~~~~~~~~~

The antenna signal is complex baseband at 320 Msps in units of sqrt(mW), so a
signal of P dBm has a mean \|x\|^2 of 10^(P/10). A 20 MHz leg carries eight
times the ADC amplitude on a 16-bit scale, which is 6.02 dB below the same
signal on the 12-bit ADC scale. With the block's conversion dBm = dBFS(leg) -
rho + CAL, an antenna signal of P dBm at gain rho must read
P + rho - CAL + 6.02 dBFS at the ADC, which is P + rho - 19.98 dBFS for the
default CAL of 26 dB. The RFIC model therefore multiplies the antenna signal by

    2048 x 10^((rho - CAL + 6.0206) / 20)

per chain, with the chain's CAL. Thermal noise is -174 dBm/Hz plus a noise
figure of 6 dB over 320 MHz (-82.9 dBm), which is -95.0 dBm in a 20 MHz
channel. The default steps then put -70, -40, -10 and +5 dBm at -15 dBFS, the
default TA.

Stimulus
~~~~~~~~

Every 20 MHz subchannel of a PPDU is built at 20 Msps and raised to 320 Msps
by a Kaiser-windowed sinc interpolator (factor 16, 385 taps, cut at 10.5 MHz),
then shifted to its subchannel centre. The L-STF is the 16-sample period of the
standard's frequency-domain sequence (12 tones, 0.8 us period). L-LTF is one
random QPSK symbol with a 1.6 us guard and two copies, and L-SIG, the later SIG
fields, the LTFs and the data are random 4 us symbols. HT, VHT and HE STFs
reuse the 0.8 us pattern for 4 us. Wider PPDUs duplicate each 20 MHz part
with the pre-HT rotation. The PPDU is scaled to unit mean power, then each
chain gets its own channel: taps 25 ns apart with an exponential profile
(40 ns by default), a fixed first tap and Rayleigh later taps, normalised to
unit energy, a random phase and the common CFO (uniform within +-100 kHz).

The DSSS PPDU is the long preamble at 1 Mbps: 128 scrambled ones, the SFD
0xF3A0, a random 48-bit header and the PSDU, DBPSK and Barker-11 spread at
11 Mchip/s, shaped by a 9 MHz low-pass and sampled at 320 Msps.

Field times are kept in ADC time for the demodulator model: the L-SIG end at
20 us, HT-SIG or VHT-SIG-A at 28 us, HE-SIG-A at 32 us (40 us for HE-ER-SU),
the following 4 us STF and the first LTF sample, the SFD end at 144 us and the
header end at 192 us after the SYNC start.

Demodulator model
~~~~~~~~~~~~~~~~~

The model decodes nothing. It knows the PPDUs the test put on air. A ``START``
beat on ``p20`` opens a session, matched to the PPDU on air at that timestamp
when its kind agrees and the lock left at least 1.6 us of the L-STF
(``min_stf_cycles`` = 512, the need stated in the interface specification,
RFIC gain port, Lock latency), or came before the SFD for DSSS. A later OFDM
lock finds no PPDU, so its L-SIG is reported not found. The report of each field is sent ``decode_latency`` cycles (640 by
default) after the ``p20`` beat that carries the field's last sample is taken,
with the reception number of the beats and ADC timestamps. A session without a
PPDU reports L-SIG not found 16 us after its start. ``tlast`` closes the
session, and reports not yet triggered are dropped.

On every stream it checks:

- ``tvalid``, ``tdata``, ``tuser`` and ``tlast`` hold until ``tready``;
- ``TS`` is a multiple of the beat spacing and steps by it unless ``GAP`` is set;
- with ``tready`` never low, each beat is offered in cycle ``TS`` + L;
- ``START`` never comes while a reception is open, carries the next number, and exactly one enable bit;
- every beat from ``START`` to ``tlast`` carries the enable bit of its reception, and no beat outside one does;
- ``RX_NUM`` is the number of the latest reception, ``ABORT`` only comes with ``tlast``.

Ports and invariants
~~~~~~~~~~~~~~~~~~~~

The environment checks, in every test:

- the reset values of every control output while reset is asserted and until the first cycle after reset;
- that ``rfic_gain_index`` and ``rfic_lna_state`` change only with the strobe;
- that no strobe falls inside a lock window, from the lock time *t0* = rise of ``ofdm_en`` or ``dsss_en`` - L to the close time *t1* = last high cycle - L;
- that ``RX_STATUS.SETTLED`` is 1 at *t0*, from the poll trace, whose resolution is two cycles;
- that the ``START`` and ``tlast`` beats of every stream lie within one beat spacing after *t0* and *t1* (later only across a ``GAP``) and agree on the reception kind;
- that ``ofdm_en`` and ``dsss_en`` are never high together;
- that ``rx_end`` never comes without ``rx_start``, ``rx_start`` comes within 32 cycles after an accepting report (L-SIG, HT-SIG of HT-GF, DSSS header), and a normal ``rx_end`` falls in the cycle the timestamp reaches the reported PPDU end, or the cycle after ``rx_start`` when that end has passed.

The loss bound of the state machine notes is checked in the loss tests from
the poll trace: 2 cycles after the loss event, whose own latency is the
measurement latency, the short window, one block and ``LOSS_HOLD`` + 3, and
before ``rx_start`` the hold-off of 6400 + L + ``DECODE_MAX`` + 3 cycles.

Reference model and scoreboard
------------------------------

Every top-level test runs the whole-block reference model (``gdf::TopModel``
in ``dv/model/gdf_top_model.cpp``) beside the design and compares the two at
the ports in every cycle (``dv/tb/scoreboard.cpp``, created by the
environment). The model is built from the unit models of ``dv/model/``, each
written from its design note and compared with its unit in the unit benches:

- ``AdcModel`` per chain, ``ChzModel`` (both trees, theta, the reception
  cursor, tags and the five FIFOs), ``PwrModel``, and the control models
  ``EvtModel``, ``OfdModel``, ``DssModel``, ``GclModel``, ``FsmModel`` and
  ``CcaModel``;
- a register block written from the interface specification and the register
  notes: program and active copies, the commit check and withdrawal, the swap,
  sticky status bits, 35 saturating counters with clear against increment, and
  the read-back timing (status sources of the previous cycle).

The model takes the inputs of the design in the same cycle, read from the pins
the harness drives: ADC samples and ``adc_valid``, the APB signals, the
feedback port and the ``tready`` of every stream. It is reset in the first
cycle after each reset and does not run while reset is asserted, where the
environment checks the reset values instead.

Between units the model uses the port timing of the design notes, with every
input taken from the other unit's output in the same cycle. The swap is the
``clear`` of every unit in the swap cycle, and the new active copy is seen from
the next cycle. The first version of the model gave the units the swap one
cycle later, together with the new copy, and every test with a swap then
diverged on ``cca_primary_busy`` in one cycle after it. The power and ADC notes
describe the configuration as changing in the ``clear`` cycle, which is one
cycle earlier than the design and the register notes have it.

.. list-table::
   :header-rows: 1

   * - port
     - compared
   * - ``p20``, ``s20``, ``p40``, ``p80``, ``w160``
     - ``tvalid`` in every cycle; on every valid cycle ``tuser`` (all fields) and ``tlast``, and ``tdata`` bit-exact on every lane, with the ``tready`` the harness drove, so a lost, duplicated or late beat is a divergence
   * - ``rfic_gain_strobe``, ``rfic_gain_index``, ``rfic_lna_state``
     - every chain in every cycle
   * - ``rx_start``, ``rx_end``, ``ofdm_en``, ``dsss_en``
     - every cycle, and ``rx_end_reason`` in every cycle with ``rx_end``
   * - ``cca_primary_busy``, ``cca_ed_bitmap``, secondary busy outputs
     - every cycle
   * - ``pready``, ``pslverr``, ``prdata``
     - every access phase, and ``prdata`` on every read, including the background ``RX_STATUS`` poll, so the receive state is compared every two cycles
   * - counters
     - all 35 are read at the end of every test that ends out of reset

Not compared:

- ``tdata`` of a leg outside the operating channel, which carries no meaning;
- ``tdata`` of beats with ``TS`` less than 1300 cycles after the first cycle
  after reset or after a swap that changes the route, or less than 1300 cycles
  before such a swap, because the filters then hold samples the specification
  does not define (``tvalid``, ``tuser`` and ``tlast`` are still compared);
- ``rx_end_reason`` while ``rx_end`` is low;
- the one-chain build, which the harness does not run.

A divergence fails the test. The first one on each port is printed once as an
``ERROR`` line with the cycle, the expected and seen values, the active
``MODE``, the cycles since the last swap, and the state and ``ENABLE`` as the
model has them. The first case of a test is followed by the active
configuration words that differ from their reset values. Later divergences are only counted, and the ``scoreboard:``
summary line gives the counts per port. ``--scoreboard-all=1`` prints up to 200
divergences a port. The model does not resynchronise after a divergence, so
everything after the first one is a consequence and only the first is a case.
``--scoreboard=0`` turns the model off, and only ``make top-rate`` uses it, to
give the rate of the design alone.

Every single test of ``tests.list`` and ``directed.list`` (55 tests, 7.1
million cycles, 7.7 million stream beats and 3.5 million register reads
compared) ran without a divergence on the revision before the minimum-phase
measurement tree, except ``top-random-2``. Its divergence (IGNORE entered by
the watchdog left at an end stored by an earlier reception) was fixed in the
state machine, and the test now passes. The sharded ``top-lock``,
``top-dsss``, ``top-detect`` and ``top-noise`` passed without a divergence on
that revision too. After the measurement tree change we reran ten of the tests
(``top-plus5``, ``top-gf40``, ``top-regs``, ``top-primary-change``,
``top-backpressure``, ``top-dir-relock-160``, ``top-obss``,
``top-random-1``, ``top-random-2``, ``top-dsss-5g``) and ``top-dir-obss``,
all without a divergence, and the eight shards of ``top-sweep``. ``top-obss``
and ``top-sweep`` fail on their own checks there (OBSS-PD not applied, and ED
bits of a neighbouring subchannel busy), with no divergence, so the model
predicts the same outcome. The failures of
``top-secondary-only``, ``top-dir-secondary-only``, ``top-cca-release`` (with
the half-band tree) and ``top-cca-reaction`` also come with no divergence, so the model built from the
notes predicts them too.

We checked that the comparisons can fail with three rows of the mutant table
applied to copies of the tree (deliberate test bugs, never in the product):

.. list-table::
   :header-rows: 1

   * - mutant and fault
     - first divergence
   * - 13 (``gdf_evt``, saturation compare ``>=`` made ``>``)
     - ``top-plus5``: ``rfic`` in cycle 7387, coarse step 1 expected on every chain and not written; the test's own checks pass
   * - 30 (``gdf_chz_out``, FIFO written only when the beat is dropped)
     - ``top-plus5``: ``p40``, ``p80`` and ``w160`` ``tvalid`` in cycle 1230, no beat ever written to a FIFO; the test also fails on its own checks
   * - 32 (``gdf_chz_theta``, sign bit of the theta mantissa set)
     - ``top-plus5``: ``p80`` ``tdata`` of the first compared beat (TS 0x514), every lane wrong; the test's own checks pass

Tests
-----

Commands are in ``dv/tb/tests.list`` and run from the repository root by
``make test``. Sharded tests run through ``dv/scripts/shard.py``, which starts
the shards with seeds base + shard, collects their ``REC`` lines and has the
executable evaluate the merged records (``--merge``), so the pass criterion of
a sharded test is the same code as that of a single run.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks and figures
   * - ``top-regs``
     - register sweep with ``ENABLE`` = 0, then one swap
     - reset value of every field and of every active copy, RW patterns and unlisted bits, ``pstrb`` per byte, RO and active copies ignore writes without error, ``pslverr`` and read 0 on unmapped words, ``paddr[1:0]`` ignored, W1C, refused configurations (no chain, 80 and 160 MHz in 2.4 GHz, primary beyond the width) with the active copy kept, a pending request kept while ``ENABLE`` is 0 and withdrawn by an invalid MODE write, two COMMITs giving one swap, counter clear against a counter that increments in every cycle (reads 1 two cycles later)
   * - ``top-commit-mid-packet``
     - COMMIT written in RX_HOLD of a 140 us packet
     - active copy kept during the packet, swap only after ``tlast`` entered every FIFO, INIT after the swap, no detect or rise on noise afterwards
   * - ``top-reset-traffic``
     - reset 10 cycles after a gain strobe of a -30 dBm packet, every ``tready`` held low
     - outputs idle during reset, an APB read issued in reset has its access phase in the first cycle after reset and completes there reading TIMESTAMP 0, a clip and an invalid cycle are counted only from the first cycle after reset, registers and counters at reset values, no beat or strobe with ``ENABLE`` = 0, then a normal packet
   * - ``top-reset-random-1``, ``-2``
     - the same from random initial state (``+verilator+rand+reset+2``, two seeds)
     - as above
   * - ``top-reset-points``
     - ``rst_n`` low for 1 to 7 cycles in LISTEN, in a coarse settle, in RX_HOLD with ``tready`` high 60% of the cycles, and in IGNORE
     - as ``top-reset-traffic``, with the transfer that completes in the first cycle after reset a write of the LOSS program copy (read back after) in two of the four points
   * - ``top-lock``
     - 100 legacy packets uniform over -82 to -10 dBm with multipath and CFO, plus 10 at -10 dBm and 10 at +5 dBm, four shards (``make top-lock-full`` runs 1,000)
     - fraction locked within 4.8 us over the range and at -10 dBm (target at least 0.99), post-lock ADC RMS of every chain over the L-LTF and L-SIG within 1.5 dB of TA; +5 dBm is outside the requirement's range and only reported
   * - ``top-lock-40``, ``-80``, ``-160``
     - ``top-lock`` at an operating width of 40, 80 or 160 MHz in 5 GHz (``--bw=1`` to ``3``), 40 packets over the range, 4 at -10 dBm and 4 at +5 dBm, four shards; every packet draws the primary (with a swap when it changes) and a PPDU width from 20 MHz up to the operating width, non-HT duplicate above 20 MHz (``make top-lock-full-40``, ``-80``, ``-160`` run 1,000)
     - as ``top-lock``; every level is the total PPDU power at the antenna, so a 160 MHz PPDU at -10 dBm carries -19 dBm in each 20 MHz part. The merge step also gives the lock time by PPDU width
   * - ``top-dsss``
     - 6 DSSS packets over -80 to -20 dBm in 2.4 GHz, two shards
     - lock within 23 us of the SYNC start, normal ``rx_start``/``rx_end``, ``tlast`` on the first beat at or after the PPDU end
   * - ``top-dsss-5g``
     - one 992 us DSSS packet in 5 GHz
     - no lock, no ``rx_start``, DSSS_5G counted exactly once, IGNORE held while the signal is on air, then back to LISTEN
   * - ``top-detect``
     - 100 packets at 10 dB SNR in 20 MHz, OFDM and DSSS alternating, four shards (``make top-detect-full`` runs 1,000)
     - fraction detected and typed correctly (target at least 0.99), misses listed
   * - ``top-noise``
     - noise alone, 8 shards of 400,000 cycles
     - false triggers in 3.2 million cycles, at most 5
   * - ``top-noise-mask1``, ``top-detect-mask1``
     - ``top-noise`` and ``top-detect`` with ``CHAIN_MASK`` 0x1 committed (option ``--mask``)
     - the same figures on one chain
   * - ``top-plus5``
     - +5 dBm burst
     - coarse steps 1, 2 and 3 in order, lock, normal end; lock time reported
   * - ``top-lock-strong-160``
     - 160 MHz non-HT duplicate at -10 dBm in every 20 MHz part (-1 dBm in total, above the range of use case 1), from reset on primaries 0, 3 and 7
     - lock within 6.3 us (the strong-signal bound of the interface specification at the reset settle count), normal ``rx_start`` and ``rx_end``; the lock time and the chain 0 gain writes are printed
   * - ``top-step3``
     - +25 dBm burst
     - SAT_STEP3 counted, machine back to LISTEN
   * - ``top-sig-not-found``
     - 420 us PPDU with L-SIG reported not found
     - SIG_FAIL once, one lock, no ``rx_start``, IGNORE held while on air, abort ``tlast``
   * - ``top-sfd-timeout``, ``top-hdr-timeout``
     - DSSS PPDU without the SFD, or without the header report
     - TIMEOUT once, IGNORE, no ``rx_start``, abort ``tlast``
   * - ``top-loss-before-start``, ``top-loss-after-start``
     - PPDU cut at 12 us, or at 40 us after L-SIG promised 420 us
     - no ``rx_start``, or ``rx_end`` with reason LOSS, back to INIT or IGNORE within the loss bound, abort ``tlast``
   * - ``top-disable-hold``
     - ``ENABLE`` = 0 in RX_HOLD, then 1
     - ``rx_end`` DISABLE, abort ``tlast`` on the first beat at or after the fall, INIT, PD clear, no strobe until ``ENABLE`` is set, then a step 0 write
   * - ``top-secondary-only``
     - -40 dBm packet on the secondary 20 of a 40 MHz channel
     - no lock, no primary detect, no PD busy, secondary 20 ED busy
   * - ``top-ed-steps``
     - primary steps to -61, -66, -40 dBm and back to noise
     - ED bit 0 follows within one long window (4 us) of the step at the ADC
   * - ``top-wander``
     - -62 dBm +-1 dB, 23 us period, 300 us
     - no ED change after the first 8 us
   * - ``top-rifs``
     - two packets 2 us apart, 4 dB apart, RIFS enabled
     - two normal receptions, RIFS counted once
   * - ``top-gf40``
     - HT-GF PPDU at 40 MHz
     - lock, HT-SIG accepted, HT counted, normal end
   * - ``top-obss``
     - HE-SU of color 9 at -84 dBm (OBSS-PD at -82 dBm), then one of color 5
     - OBSS counted, ``rx_end`` reason OBSS-PD, then a normal reception with ``RELOCK`` on the first HE-LTF sample
   * - ``top-primary-change``
     - PRIMARY 0 to 3 at 80 MHz committed in RX_HOLD
     - swap after ``tlast`` entered every FIFO, no detect or rise afterwards, primary CCA busy only until flush and refill
   * - ``top-short-ack``
     - 24 us ACK, report 2.5 us after the L-SIG left ``p20``
     - ``rx_start`` after the ACK ended, ``rx_end`` END one cycle later, ``tlast`` without ABORT on the first beat at or after the end
   * - ``top-overflow``
     - every ``tready`` low from 3 us before to 1.5 us after the START beat (so the demodulator keeps its last 1.6 us of L-STF), then for 6 us around the ``tlast`` beat
     - the tag moves to the next accepted beat with ``GAP``, receptions closed, STATUS.OVF and the five OVF counters
   * - ``top-backpressure``
     - six packets with ``tready`` high 55% of the cycles on every stream
     - every stream rule above, six normal receptions
   * - ``top-sweep``
     - the 270 allowed combinations of chain mask, band, width and primary, 8 shards
     - per combination: swap and refill, noise, a full-width PPDU with a power per subchannel, a PPDU on one other subchannel alone (below)
   * - ``top-cca-reaction``
     - steps around the ED threshold and hysteresis on every width and primary
     - ED reaction within one long window, no change inside the hysteresis (below)
   * - ``top-cca-release``
     - one full-width PPDU per width and primary
     - every CCA output idle within one long window of the PPDU end
   * - ``top-random-1``, ``-2``, ``-3``
     - 40 random events on each of three seeds
     - below
   * - ``top-ignore-strong``
     - legacy PPDU of 20 data symbols at -20, 0 and +5 dBm with its L-SIG reported not found, each from a fresh reset, then a -80 dBm legacy PPDU 16 us after its end, ``IGNORE_MAX`` at its reset value
     - SIG_FAIL once, IGNORE entered, the -80 dBm PPDU locked with a normal ``rx_start`` and ``rx_end``
   * - ``top-ignore-bound``
     - from a fresh reset each: SIG failure at -20 and -60 dBm, SIG timeout at -20 dBm, watchdog on a 60 us burst of white noise at -20 dBm in 5 GHz, DSSS in 5 GHz at -20 dBm
     - the cause counted, and every IGNORE over within the bound of the interface specification (Ignored packets) after the last signal sample at the ADC, 1,759 cycles at reset; entry, exit, the state left to and the counters are printed
   * - ``top-ignore-capture``
     - -70 dBm legacy PPDU of 30 data symbols with its L-SIG reported not found, and a -10 dBm legacy PPDU 40 us into it
     - SIG_FAIL once and IGNORE at the start of the second PPDU, which saturates, is captured and locks within 4.8 us with a normal ``rx_start`` and ``rx_end`` and no LOCK_LATE, because the capture starts its own lock deadline
   * - ``top-ignore-bound-40``, ``-80``, ``-160``
     - the causes of ``top-ignore-bound`` at an operating width of 40, 80 or 160 MHz in 5 GHz, each on a primary drawn from the seed, the OFDM PPDUs non-HT duplicates of the operating width at the same total level
     - as ``top-ignore-bound``
   * - ``top-lock-settle-20``, ``-40``, ``-80``, ``-160``
     - one legacy PPDU of the operating width per case, every 20 MHz part at -82 and -50 dBm, and -10 dBm in all, one data symbol, multipath and CFO, ``RFIC.SETTLE`` 0, 64, 192, 256, 640 and 1023 with the RFIC model settling over the same count, a swap before each case
     - lock within 4.8 us plus *k* settle excesses, *k* the strobes on chain 0 up to the lock, with at least 1.6 us of the L-STF left and within the 6.4 us lock deadline after the first coarse strobe less two cycles, normal ``rx_start`` and ``rx_end``; or, only where that limit lies past 6.4 us, no lock and no ``rx_start``, LOCK_LATE or WATCHDOG counted once and LISTEN within the bound of the interface specification (RFIC gain port, Lock deadline) after the packet end
   * - ``top-lock-settle-strong-160``
     - 160 MHz legacy PPDU at -10 dBm in every 20 MHz part (-1 dBm in all), one data symbol, multipath and CFO, the same settle counts
     - as ``top-lock-settle-160`` with the strong-signal limit of 6.3 us plus *k* settle excesses
   * - ``top-loss-gain-step``
     - flat-channel legacy PPDU on the primary 20 at -80 dBm (fine write only), -57, -10 and +5 dBm (one, two and three coarse steps, then the fine write) with ``LOSS_THRESH`` 8 dB below it and ``LOSS_HOLD`` 0, at 20, 40, 80 and 160 MHz (PRIMARY 0, 1, 2 and 7; leg 7 is the last into the combiner, so every write meets the update in flight); one -57 dBm case at 160 MHz with ``LOSS_HOLD`` 1280
     - no LOSS counted while the PPDU is on air, the coarse steps of the case taken (strobes with the step table's index and LNA state), a fine strobe at -80 dBm, lock, normal ``rx_start`` and ``rx_end``
   * - ``top-outside-20``, ``-40``, ``-80``
     - CW at 5 to 15 MHz in 2.5 MHz steps and 10 Msym/s QPSK centred 10 MHz past each channel edge, -70 dBm, 40 us, the primary at that edge, a swap before each case
     - no DETECT and no lock up to 10 us after the interferer ends; RISE is printed

The corner cases use -72 dBm where the level is not the subject of the test,
so that the packet is found by detect without a coarse step.

Definitions
~~~~~~~~~~~

- **Lock time** is *t0* (rise of ``ofdm_en`` or ``dsss_en`` minus L) minus the
  ADC time of the first L-STF (or SYNC) sample of the PPDU. The ``START`` beat
  of every stream is checked to lie at or up to one beat spacing after *t0*.
- **Post-lock ADC RMS** is the mean \|x\|^2 of the quantized ADC samples of each
  chain from the later of *t0* and the L-LTF start to the L-SIG end, in dBFS.
- **False trigger** in noise is an increment of the DETECT or RISE counter, or a
  lock; the figure is their sum over all shards.
- **Detected and typed correctly** means a lock of the packet's kind between
  the packet start and its end, not preceded by a lock of the other kind.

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
     - simulation rate of the full top
   * - ``top-sweep-full``
     - the 270 combinations with relock formats, interferers outside the channel and 40 us of noise each, 8 shards
   * - ``top-random-full``
     - the random test on 20 seeds of 80 events
   * - ``top-neighbour-full``
     - the neighbour guard at 40, 80 and 160 MHz with every primary index, a legacy packet on every other subchannel at -82 to -20 dBm, one placement in each of 14 shards

A 20 MHz channel has no subchannel other than the primary, so the neighbour
guard has no case there. We ran the 1,000-packet lock runs with two shards at
a time, each on its own seed set:

.. list-table::
   :header-rows: 1

   * - run
     - commit
     - within 4.8 us
     - median, 99th percentile, max
     - -10 dBm / +5 dBm max
     - post-lock RMS outside 1.5 dB
   * - ``top-lock-full``, ``LOCK_SEED=1000``
     - 880e561
     - 996 of 1,000
     - 3.87, 4.64, 5.50 us
     - 4.37 / 4.72 us
     - 4 of 1,010, worst 3.03 dB
   * - ``top-lock-full``, ``LOCK_SEED=6000``
     - 880e561
     - 993 of 1,000
     - 3.85, 4.64, 5.48 us
     - 4.36 / 4.69 us
     - 6 of 1,010, worst 2.78 dB
   * - ``top-lock-full``, ``LOCK_SEED=5000``
     - a52cb3f
     - 995 of 1,000
     - 3.87, 4.57, 5.17 us
     - 4.35 / 4.79 us
     - 5 of 1,010, worst 2.62 dB
   * - ``top-lock-full``, ``LOCK_SEED=6000``
     - a52cb3f
     - 993 of 1,000
     - 3.85, 4.64, 5.48 us
     - 4.36 / 4.69 us
     - 6 of 1,010, worst 2.78 dB
   * - ``top-lock-full``, ``LOCK_SEED=1000``
     - bb5b8c7
     - 998 of 1,000
     - 3.94, 4.49, 5.40 us
     - 4.14 / 4.58 us
     - none of 1,010, worst 1.29 dB
   * - ``top-lock-full``, ``LOCK_SEED=5000``
     - bb5b8c7
     - 996 of 1,000
     - 3.92, 4.54, 5.13 us
     - 4.48 / 4.57 us
     - none of 1,010, worst 1.40 dB
   * - ``top-lock-full``, ``LOCK_SEED=6000``
     - bb5b8c7
     - 995 of 1,000
     - 3.90, 4.53, 5.17 us
     - 4.25 / 4.44 us
     - none of 1,010, worst 1.20 dB

The runs on 880e561 used four and three shards at a time. The runs on
bb5b8c7 (the DC acquisition after every settle) used two shards at a time
with ``--scoreboard=0``, and every late lock falls at -30.4 to -27.9 dBm or
at -59.4 to -59.3 dBm, between 4.80 and 5.40 us. Every late lock of the two runs on a52cb3f falls at -30.4 to -27.9 dBm or at -60.2 to
-59.2 dBm, between 4.87 and 5.48 us. No shard reported a check error or a
scoreboard divergence.

At 40, 80 and 160 MHz every packet draws the primary and the PPDU width, and
its level is the total power (``top-lock-40``). The 160 MHz run on seed 1000
had the scoreboard on, the others off:

.. list-table::
   :header-rows: 1

   * - run
     - commit
     - within 4.8 us
     - median, 99th percentile, max
     - -10 dBm / +5 dBm max
     - post-lock RMS outside 1.5 dB
   * - ``top-lock-full-40``, ``LOCK_SEED=1000``
     - b3f278f
     - 997 of 1,000
     - 3.92, 4.49, 4.88 us
     - 4.08 / 4.39 us
     - 3 of 1,010, worst 2.23 dB
   * - ``top-lock-full-80``, ``LOCK_SEED=1000``
     - b3f278f
     - 996 of 1,000
     - 3.92, 4.54, 5.19 us
     - 4.46 / 4.44 us
     - 4 of 1,010, worst 2.13 dB
   * - ``top-lock-full-160``, ``LOCK_SEED=1000``
     - 2f15a17
     - 998 of 1,000
     - 3.95, 4.54, 4.91 us
     - 4.49 / 4.47 us
     - 2 of 1,010, worst 2.11 dB
   * - ``top-lock-full-40``, ``LOCK_SEED=5000``
     - b3f278f
     - 995 of 1,000
     - 3.92, 4.57, 5.27 us
     - 4.49 / 4.43 us
     - 7 of 1,010, worst 3.88 dB
   * - ``top-lock-full-80``, ``LOCK_SEED=5000``
     - b3f278f
     - 998 of 1,000
     - 3.79, 4.53, 5.04 us
     - 4.46 / 4.35 us
     - none, worst 1.42 dB
   * - ``top-lock-full-160``, ``LOCK_SEED=5000``
     - b3f278f
     - 998 of 1,000
     - 3.88, 4.51, 5.18 us
     - 4.47 / 4.46 us
     - 5 of 1,010, worst 2.03 dB
   * - ``top-lock-full-40``, ``LOCK_SEED=6000``
     - b3f278f
     - 995 of 1,000
     - 3.94, 4.53, 5.30 us
     - 4.16 / 4.47 us
     - 6 of 1,010, worst 2.66 dB
   * - ``top-lock-full-80``, ``LOCK_SEED=6000``
     - b3f278f
     - 998 of 1,000
     - 3.84, 4.50, 5.60 us
     - 4.16 / 4.53 us
     - none, worst 1.32 dB
   * - ``top-lock-full-160``, ``LOCK_SEED=6000``
     - b3f278f
     - 994 of 1,000, one not locked
     - 3.95, 4.55 us
     - 4.16 / 4.47 us
     - 2 of 1,009, worst 2.06 dB

The late locks were at -30.1 to -28.5 dBm (4.81 to 5.60 us), -60.8 to
-59.1 dBm (4.83 to 5.27 us) and one at -81.6 dBm (4.90 us, a 160 MHz PPDU).
Packet 507 of the 160 MHz run on seed 6000 (shard 3), a 160 MHz PPDU at
-80.42 dBm in total (-89.4 dBm in each 20 MHz part, about 5.6 dB above the
noise of the primary), was not locked at all. Within 4.8 us by PPDU width
the fractions were 0.987 to 1.000, the lowest on 40 MHz PPDUs at 160 MHz
on seed 6000 (3 late of 238). The packets outside 1.5 dB of TA:

.. list-table::
   :header-rows: 1

   * - run
     - packet
     - level, PPDU width, primary
     - RMS error
   * - ``top-lock-full-40``, seed 1000
     - 185, 434, 828
     - -57.12 dBm, 20 MHz, 0; -28.60 dBm, 20 MHz, 1; -59.33 dBm, 20 MHz, 1
     - 1.74, 2.23, 1.52 dB
   * - ``top-lock-full-40``, seed 6000
     - 277, 427, 545, 606, 672, 788
     - -27.86 dBm, 20 MHz, 1; -57.07 dBm, 20 MHz, 0; -28.07 dBm, 40 MHz, 1; -27.84 dBm, 20 MHz, 1; -57.93 dBm, 20 MHz, 1; -58.13 dBm, 20 MHz, 0
     - 1.89, 1.51, 1.51, 2.66, 1.69, 1.62 dB
   * - ``top-lock-full-80``, seed 1000
     - 32, 196, 465, 504
     - -28.35 dBm, 20 MHz, 3; -29.04 dBm, 20 MHz, 2; -28.54 dBm, 20 MHz, 2; -27.78 dBm, 20 MHz, 2
     - 2.13, 1.68, 2.06, 1.83 dB
   * - ``top-lock-full-160``, seed 1000
     - 536, 627
     - -60.58 dBm, 160 MHz, 7; -58.19 dBm, 20 MHz, 5
     - 1.52, 2.11 dB
   * - ``top-lock-full-40``, seed 5000
     - 96, 214, 260, 706, 758, 919, 933
     - -29.22 dBm, 20 MHz, 1; -29.26 dBm, 20 MHz, 1; -27.81 dBm, 20 MHz, 1; -30.05 dBm, 20 MHz, 1; -60.53 dBm, 20 MHz, 1; -29.47 dBm, 20 MHz, 0; -29.64 dBm, 20 MHz, 0
     - 2.05, 3.88, 1.58, 2.32, 1.84, 1.88, 2.88 dB
   * - ``top-lock-full-160``, seed 5000
     - 91, 888, 931, 934, 966
     - -29.50 dBm, 20 MHz, 4; -27.32 dBm, 20 MHz, 0; -29.75 dBm, 20 MHz, 1; -31.37 dBm, 160 MHz, 5; -56.31 dBm, 20 MHz, 5
     - 2.03, 1.76, 1.65, 1.59, 1.66 dB
   * - ``top-lock-full-160``, seed 6000
     - 436, 541
     - -30.54 dBm, 160 MHz, 0; -28.21 dBm, 20 MHz, 7
     - 1.72, 2.06 dB

They fall in the two level bands of the 20 MHz misses (see the known issues,
post-lock ADC RMS). Their cause at the wider widths was not analysed apart.
No shard of the nine runs reported a check error, and the run with the
scoreboard on no divergence. The CI shards ``top-lock-40``, ``-80`` and ``-160``
(scoreboard on) locked 48 of 48 within 4.8 us each, max 4.39, 4.53 and
4.47 us, post-lock RMS at most 0.70, 0.85 and 1.24 dB.

``top-neighbour-full`` on commit ae38a22, before the neighbour guard acted at
a neighbour's turn-on and end, gave no lock, no PD and every ED bit in its 490
packets, but a primary DETECT or RISE count in 220 of them (9 of 14 at 40 MHz,
43 of 84 at 80 MHz, 168 of 392 at 160 MHz), all from -62 dBm up. The machine
was still in IGNORE before 56 of the packets (see the known issues). On
commit 880e561, with the guard rules of the interface specification and the
hold counting every update, 489 of the 490 packets were clean. One DETECT
was counted (160 MHz, primary 6, packet on subchannel 7 at -62 dBm), the
settle-transient case of ``top-dir-neighbour-80``, so the target fails.

On the measurement filter bank, with the power unit counting a leg sample
from its oldest tap after a settle, we reran the tests that depend on the
measurement timing, two processes at a time. None reported a scoreboard
divergence:

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - ``top-lock`` (200 packets, the list's count before it was cut to 100)
     - 200 of 200 locked within 4.8 us, median 3.94 us, 99th percentile
       4.50 us, max 4.56 us; -10 dBm max 4.15 us; +5 dBm max 4.53 us;
       post-lock ADC RMS at most 1.28 dB from TA
   * - ``top-detect`` (200 packets), ``top-noise``
     - 200 of 200 detected and typed; 0 false triggers in 3,200,560 cycles
   * - ``top-sweep``
     - 270 of 270 combinations pass
   * - ``top-cca-reaction``
     - reaction within the window (max 3.90, 3.28, 1.21 and 3.57 us), 3 ED
       changes in 68 steps that must hold (known failure)
   * - ``top-cca-release``
     - max 3.21 us, median 3.18 us
   * - ``top-dir-neighbour-40``, ``-80``, ``-160``, ``-onset``
     - no DETECT, RISE, PD or lock on the primary
   * - ``top-secondary-only``, ``top-dir-secondary-only``, ``top-obss``,
       ``top-rifs``, ``top-random-1``
     - pass

``top-neighbour-full`` was not run on the bank.

With the default ``NBR_MARGIN`` at 20 dB:

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - ``top-dir-neighbour-mask-40``, ``-80``, ``-160``
     - a neighbour with splatter at the transmit spectrum mask, -62 to
       -20 dBm, on every other subchannel (40 MHz primary 0, 80 MHz primary
       1, 160 MHz primary 6): no DETECT, RISE, PD or lock on the primary; the
       ED bitmap is compared block by block with the threshold and hysteresis
       rule applied to the long-window powers of the reference model, with
       no difference in 195,964 block comparisons. The primary reads 25.25 to
       26.5 dB under a neighbour next to it and 32 to 39 dB under one further
       away.
   * - ``make top-neighbour-full``
     - 490 packets (14 at 40 MHz, 84 at 80 MHz, 392 at 160 MHz): no lock,
       PD, DETECT or RISE on the primary, every ED bit set where wanted, with
       a refilling window restarting a running neighbour hold. Without that
       rule one DETECT remained (160 MHz, primary 3, -52 dBm on subchannel 2).

With the default ``NBR_MARGIN`` at 16 dB:

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - ``top-dir-neighbour-wide-40``, ``-80``, ``-160``
     - 1 ms neighbours of 20, 40 and 80 MHz at -55 dBm per 20 MHz next to
       the primary (seven cases): no DETECT, RISE, PD or lock on the
       primary, and no ED bitmap difference in 384,560 block comparisons.
       The primary reads 25.75 to 26.0 dB under one 20 MHz part of a 20 MHz
       neighbour, 23.0 dB for 40 MHz and 21.5 dB for 80 MHz (median of the
       model's long-window power). At 20 dB the 80 MHz case counted one
       primary DETECT in 1 ms
   * - ``top-cca-settle-idle``
     - known failure: busy on 1,772 cycles (290 to 322 a round, from 3.2 us
       after the INIT write), with the reference model agreeing. With the
       hold of an emptied window (RTL commit 461439e, taken out again) it
       passed, but ``top-review-ed-settle1023`` and
       ``top-review-ed-interferer-settle1023`` failed
   * - ``top-dir-neighbour-40``, ``-80``, ``-160``, ``-onset``,
       ``-mask-40``, ``-80``, ``-160``, ``top-secondary-only``,
       ``top-ed-steps``, ``top-cca-release``, ``top-outside-20``, ``-40``,
       ``-80``, ``top-lock``, ``top-random-1``
     - pass
   * - ``top-cca-reaction``
     - known failure, unchanged: 2 ED changes in 68 steps that must hold,
       busy at threshold + 1 dB at most 3.90 us
   * - ``make top-neighbour-full``
     - 490 packets (14 at 40 MHz, 84 at 80 MHz, 392 at 160 MHz): no lock,
       PD, DETECT or RISE on the primary, every ED bit set where wanted
   * - ``make top-neighbour-wide-full``
     - every primary at 40, 80 and 160 MHz with each 20, 40 and 80 MHz
       neighbour that borders it, 1 ms at -55 dBm per 20 MHz (22, 8 and 2
       cases): none reached the primary, and no ED bitmap difference in
       2,145,440 block comparisons

``top-detect-full`` (seed 2000, two shards at a time) detected and typed
1,000 of 1,000 packets at commit ae38a22, which has the time-shared OFDM and
DSSS detectors.

Configuration sweep, stimulus and random test
---------------------------------------------

Analog impairments
~~~~~~~~~~~~~~~~~~

The RFIC model adds a DC offset per chain and rail at the ADC input, after the
gain. Every gain write draws a new offset, uniform within +-10 LSB on each
rail, and the offset moves to it over the settle count along the same ramp as
the gain, with a half-sine bump of one step on top. A DC loop that kept
learning while the gain settles would therefore take up a wrong estimate, and
the top-level tests see the offset step at every coarse, fine and INIT write.
The offset is on by default in every test. ``--dc=<lsb>`` sets its range in the
sweep, CCA and random tests (``--dc=0`` turns it off).

The generator also makes interferers that are not PPDUs:

- a CW tone at any offset from the LO;
- a modulated interferer, random QPSK at 20, 10, 5 or 2.5 Msym/s through the
  same Kaiser interpolator as the PPDUs, so its width is about the symbol rate,
  with one symbol stream on all chains and a random phase per chain.

A 20 MHz legacy PPDU can also carry splatter at the limit of the 802.11
transmit spectrum mask (``PpduSpec::at_mask``). Complex Gaussian noise, on for
the PPDU, goes through a 1025-tap filter whose power response follows the mask
from 9.2 MHz outward, with 0 dBr at the spectral density of the PPDU's OFDM.
The filter meets the mask to within 0.03 dB, lies within 0.4 dB under it from
11 MHz out, and puts 23.9 dB under the PPDU power into the 20 MHz next to it
(worked in NumPy from the same taps). ``power_dbm`` stays the power of the
OFDM part.

``OperatingChannel::outside_center_hz`` places an interferer on the 20 MHz slot
just above or below the operating channel (at +-100 MHz for 160 MHz). A PPDU
can also be built with its own power in each 20 MHz part (``sub_dbm``).

The DC offset moves the CI figures of use cases 1 and 3 a little, because the
loop (time constant 2^10 cycles, 3.2 us) has not removed the new offset when
the fine measurement starts after a coarse step. Both columns come from the
same design revision and seeds, run with the offset off and on:

.. list-table::
   :header-rows: 1

   * - figure (CI run)
     - offset off
     - offset on
     - target
   * - lock within 4.8 us, -82 to -10 dBm (``top-lock``)
     - 0.990, 99th percentile 4.58 us
     - 0.990, 99th percentile 4.77 us
     - at least 0.99
   * - lock at -10 dBm (``top-lock``)
     - max 4.52 us
     - max 4.52 us
     - 4.8 us
   * - lock at +5 dBm, reported only (``top-lock``)
     - max 4.79 us, 10 of 10 within 4.8 us
     - max 4.91 us, 9 of 10
     - 4.8 us
   * - post-lock ADC RMS more than 1.5 dB from TA (``top-lock``)
     - 9 of 210, max 2.20 dB
     - 12 of 210, max 2.94 dB
     - none
   * - detected and typed at 10 dB SNR (``top-detect``)
     - 200 of 200
     - 200 of 200
     - at least 0.99
   * - false triggers in 3.2 million cycles (``top-noise``)
     - 0
     - 0
     - at most 5

``top-lock`` was a known failure on the post-lock RMS in that revision. On
the latest revision run, with the offset and the scoreboard on, ``top-lock``
passes (1.000 within 4.8 us, median 3.87 us, max 4.65 us, max 4.36 us at
-10 dBm and 4.72 us at +5 dBm, no packet outside 1.5 dB of TA),
``top-detect`` finds and types 200 of 200 and ``top-noise`` counts 0 false
triggers. The 1,000-packet figures in the README were measured without the
offset.

Interferers are used only where the test allows them. Use cases 1 and 3 keep
multipath, CFO and AWGN only. ``top-cca-reaction`` has a modulated interferer
at -75 dBm outside the channel. The long sweep has a CW and a modulated one
outside the channel at -88 to -83 dBm, because the measurement legs reject a
whole-subchannel neighbour by only about 22 dB and a stronger one next to the
channel edge is detected on the primary (a trial at -80 to -70 dBm gave DETECT
and one lock on noise, before the interferers ended with their combination). The random test puts them inside and outside the
channel at -85 to -55 dBm, where only the scoreboard judges the outcome.

Configuration sweep
~~~~~~~~~~~~~~~~~~~

``sweep`` runs every combination the specification allows: the 15 chain masks
with the 3 (BW, PRIMARY) pairs of 2.4 GHz and the 15 of 5 GHz, 270 in all. The
masks vary fastest, so every shard sees every mask. Each combination runs:

#. the commit, with ``STATUS`` read back to back until ``SWAPPED`` so that the
   swap cycle is known to within one read, ``SWAP`` counted once and the active
   ``MODE`` equal to the written one;
#. the refill, where every CCA output of the width reads busy from the swap to
   two 32-cycle blocks short of one long window. The ring refills block by
   block, so the exact release cycle is left to the scoreboard;
#. noise, where nothing may count DETECT or RISE or lock inside ``FLUSH``
   after the swap, and every CCA output must be idle from the swap plus
   ``FLUSH``, one long window and 2 us for 3 us. DETECT and RISE after the
   flush are tallied, and the merge step prints the total with the noise
   cycles. The rate of use case 3 is measured by ``top-noise`` on four chains,
   while ten of the fifteen masks have one or two chains, where the short
   window is noisier;
#. one PPDU of the full width (non-HT duplicate in CI, HT-MF in 2.4 GHz and
   VHT or HE-SU in 5 GHz in the long run) with its own power in every 20 MHz
   subchannel. The primary is 4 dB or more above the ED threshold, each other
   subchannel is either 3 dB or more above it or below it, none is more than
   6 dB above the primary, and every ED, secondary 20, 40 and 80 decision lies
   2 dB or more from its threshold. The PPDU must lock, give ``rx_start`` and a
   normal ``rx_end``, put ``START`` on the first ``p20`` beat at or after the
   lock and ``tlast`` on the first beat at or after the end on every stream,
   keep the lanes of inactive chains zero on every stream and strobe no
   inactive chain. With a relock format, ``RELOCK`` must fall on the first LTF
   sample. From one long window after its start to its end the CCA word must
   be exactly the one the powers give (primary busy through PD), and idle again
   after the end;
#. one 20 MHz PPDU on a random other subchannel alone, 2 dB or more above the
   secondary 80 threshold. It must give no lock, no ``rx_start`` and no PD, and
   the ED bit of its subchannel and the secondaries that contain it must be
   busy. At 20 MHz it sits on the slot just outside the channel, where the
   neighbour block does not apply, so only the ED bitmap and the secondaries
   are checked (all idle).

The CCA word is checked in every cycle of each interval from the transitions
the MAC monitor records. After a reception or a gain write the idle check
starts one settle count and one long-window block (32 cycles) after one long
window, because the release waits out the INIT gain write (see
``top-cca-release`` in the known issues).

Each shard records one line per combination, and the merge step requires all
270 combinations to be present and passed. ``top-sweep`` in CI runs the short
form in 8 shards. ``make top-sweep-full`` runs the relock formats with
interferers outside the channel and 40 us of noise per combination. The
interferers end with their combination, because the slots just outside a
20 or 40 MHz channel lie inside the wider channel that follows it in a
shard. ``dir-sweep-carry`` keeps that case on purpose: the modulated
interferer of a 2.4 GHz 20 MHz combination (mask 0x9) stays on the air at
-80 dBm across the swap to 40 MHz, primary 0, mask 0x2, where half of it
falls in the primary. It must be acquired (DETECT or RISE), the machine must
be in IGNORE at its last sample and leave IGNORE within
``LOSS_HOLD`` + 16 x ``SHORT_WIN`` + 223 cycles after it (interface
specification, section "Ignored packets"), and the 40 MHz combination then
runs as in the long sweep. ``dir-sweep`` and ``dir-sweep-invalid`` remain as
they are, and ``dir-sweep-invalid`` is the check of the 46 refused
combinations.

A combination takes about 27,000 cycles, so ``top-sweep`` is 7.2 million
cycles in 8 shards of about 900,000. With the scoreboard on and the machine
shared with other builds it ran at 6,000 to 6,600 cycles/s, 1,170 core seconds
in all. That is above the 8 core minutes planned for it, and the share of
the scoreboard in it has not been measured on a quiet machine.

CCA reaction (use case 5)
~~~~~~~~~~~~~~~~~~~~~~~~~

``cca-reaction`` takes every width and primary of both bands (18 channels).
After the swap and refill, the primary and the secondary 20 (where the width
has one) step together through six levels held for three long windows each,
while a modulated interferer at -75 dBm sits outside the channel:

.. list-table::
   :header-rows: 1

   * - level
     - ED state required
   * - threshold + 1 dB, from noise
     - busy within one long window
   * - threshold - 1 dB
     - stays busy (inside the hysteresis)
   * - threshold - hysteresis - 1 dB
     - idle within one long window
   * - threshold - 1 dB
     - stays idle
   * - -40 dBm
     - busy within one long window
   * - noise
     - idle within one long window

The threshold, hysteresis and window are the reset values of ``CCA_ED`` and
``WINDOW``. The reaction is taken from the step at the ADC to the first cycle
the ED bit holds the new state, and a second change inside a step counts as
chatter. ``cca_primary_busy`` and ``cca_sec20_busy`` must agree with the ED
state at the end of each step, the primary only while the poll shows no PD.
The test prints the median and the maximum of every step kind and checks
the maximum against the window.

``cca-release`` sends one full-width PPDU at -55 to -45 dBm per subchannel on
each of the 18 channels and measures the time from its end to the cycle in
which every CCA output is idle again. Its end is followed by ``rx_end`` and
the INIT gain write, which the wandering-power steps never see.

``cca-settle-idle`` sets ``SETTLE`` to 1023 and sends a -50 dBm legacy PPDU
whose L-SIG fails, six times. IGNORE ends at loss and INIT writes step 0
about 5.2 us after the PPDU, with nothing on the air. That settle drops
every block of the ED ring. From the first cycle after the PPDU in which CCA
is idle until 60 us after it, ``cca_primary_busy`` and ``cca_ed_bitmap``
must stay 0, and at least one gain write must fall in that time.

``neighbour-wide-40``, ``-80`` and ``-160`` send a 1 ms legacy PPDU of 20,
40 and 80 MHz next to the primary (40 MHz primary 0, 80 MHz primary 1,
160 MHz primary 3 with the neighbours above it) at -55 dBm per 20 MHz, with
splatter shaped to the transmit spectrum mask of its own width. They expect
no primary DETECT, RISE, lock or PD, and compare the ED bitmap with the
threshold rule on the model's long-window powers. ``make
top-neighbour-wide-full`` runs every primary of every width.

Random test
~~~~~~~~~~~

``random`` draws a sequence of events from its seed (40 by default,
``--packets`` sets the count):

- a PPDU (55%): legacy, HT-MF, HT-GF, VHT (5 GHz), HE-SU, HE-MU or DSSS, of
  any width up to the operating one, at -88 to 0 dBm, with 1 to 6 multipath
  taps, CFO within +-100 kHz and 1 to 6 data symbols. 40% of them carry one
  disturbance at a random point inside the PPDU: a commit (30%, valid in four
  of five), ``ENABLE`` cleared for L + 1 us to L + 11 us and set again (15%), a
  reset of 1 to 40 cycles (10%), a report with a wrong reception number (20%),
  or a SIG failure on one of its reports (25%);
- a RIFS pair (10%), HT-MF or VHT then HT-GF 2 us later within +-10 dB;
- a refused commit (10%) and a valid commit at idle (10%), with RIFS_EN set
  in 70% of the configurations;
- an interferer (10%), CW or modulated, on another subchannel of the channel
  or outside it, at -85 to -55 dBm for 20 to 120 us;
- noise alone (5%).

``IGN_MAX`` is programmed to 100 to 400 us at the start and after every reset,
because a weak detection without a loss holds IGNORE for the whole of it.

Before each PPDU every stream gets its own ``tready`` probability (always high
in 40% of cases, else 0.4 to 1) and sometimes a window with ``tready`` low, and
the demodulator model a decode latency of 100 to 960 cycles, or 961 to 1400
(late relock) in one case of five.

The test checks:

- every invariant of the environment, and the scoreboard;
- a refused commit sets ``STATUS.REFUSED``, counts once, leaves no request
  pending and keeps the active copy, and a valid one is not refused and
  swaps in exactly the value written;
- ``ENABLE`` cleared with ``rx_start`` open gives ``rx_end`` with reason disable;
- a wrong-number report alone on the port counts once in ``STALE``;
- ``RX_START`` equals the ``rx_start`` pulses seen since the last reset;
- the machine is back in LISTEN within the programmed ``IGN_MAX`` plus 400 us
  after every event;
- a clean PPDU (no interferer on air, no disturbance, on-time reports,
  -72 to -20 dBm) locks with the right kind and ends normally.

``top-random-1`` to ``-3`` run three seeds in CI, and ``make top-random-full``
runs 20 seeds of 80 events.

A short ``ENABLE`` pulse (low for less than L) is not drawn, because the stream
monitor allows one ``TS`` jump per fall of ``ENABLE`` and would flag the
resumed beats. A reset in mid-reception closes the monitor's open reception
without a ``tlast`` beat.

Results
~~~~~~~

Results of the last runs, with the scoreboard on. A long run that was only
partly made says so.

.. list-table::
   :header-rows: 1

   * - test or target
     - result
   * - ``top-sweep``
     - with the half-band measurement tree, 270 of 270 combinations passed, 0
       divergences, and after the flush 1 RISE in 778,950 cycles of noise
       (mask 0x4, one chain, 160 MHz) and no lock. With the minimum-phase
       tree it is a known failure: 105 check errors in the eight shards
       (ED bits next to a lone packet read busy), still with 0 divergences
   * - ``top-cca-reaction``
     - known failure. With the half-band measurement tree: busy at threshold
       + 1 dB max 4.56 us (4 of 34 steps beyond 4 us), idle at threshold -
       hysteresis - 1 dB max 3.66 us, busy at -40 dBm max 1.36 us, idle to
       noise max 3.96 us, 2 ED changes in 68 steps that must hold. With the
       minimum-phase tree in the last ``.ci/run``: 3.56, 3.16, 1.26 and
       3.66 us, all within the window, but 9 ED changes in the 68 steps.
       No chatter. With the filter bank and the DC acquisition: 3.90, 3.28,
       1.21 and 3.57 us, 2 ED changes in the 68 steps, 0 divergences
   * - ``top-cca-release``
     - failed with the half-band measurement tree (idle 3.68 to 4.19 us after
       the PPDU end). Passes with the minimum-phase tree in the last
       ``.ci/run``, at most 3.55 us
   * - ``top-random-1``, ``-3``
     - passed (seeds 81 and 83)
   * - ``top-random-2``
     - known failure (seed 82, IGNORE after a watchdog entry, see the known
       issues)
   * - ``make top-sweep-full``
     - 270 of 270 combinations passed, 0 divergences, 6 DETECT or RISE and
       1 lock in 3,975,750 cycles of noise after the flush. Before the
       interferers ended with their combination, 23 failed (the machine held
       in IGNORE on the interferers of the combination before, see the design
       review, row L-1), with 473 DETECT or RISE and 12 locks in the noise
   * - ``top-dir-sweep-carry``
     - passed (seed 67), IGNORE left 5.16 us after the carried interferer
       ended against 5.49 us, 0 divergences
   * - ``make top-random-full``
     - not run
   * - ``top-ignore-strong``, ``top-ignore-bound``
     - fail on main commit 7f716c0 (IGNORE after a -20 dBm SIG failure still
       held 56 us after the end, the -80 dBm PPDU 16 us later not locked).
       With the IGNORE loss level: pass, IGNORE left 5.09 to 5.29 us after the
       signal end against 5.49 us, the -80 dBm PPDU locked at 3.41 to 3.51 us,
       0 divergences
   * - ``top-ignore-capture``
     - pass, the -10 dBm PPDU locked at 3.95 us, 0 divergences. On a copy of
       the tree whose deadline timer is loaded only from LISTEN (a deliberate
       test bug, never in the product), built without the bound checkers and
       run with the scoreboard off, it failed (LOCK_LATE counted twice, the
       PPDU not captured), and so did ``top-dir-rifs`` (second PPDU not
       received)
   * - ``top-lock-settle-20`` to ``-160``, ``top-lock-settle-strong-160``
     - passed with the per-write limit, the 1.6 us of L-STF left at the lock and the 6.4 us lock deadline, 0 divergences. At ``SETTLE`` = 192 every PPDU locked, at 3.71 to 5.36 us. At 640 the -82 dBm PPDUs locked at 5.2 to 5.6 us and every -50 and -10 dBm PPDU was refused with LOCK_LATE. At 1023 the -82 dBm PPDU locked at 6.26 us at 20 MHz, and at 40 to 160 MHz it locked 6.77 to 6.93 us after its start, inside the deadline but too late for the demodulator, which failed its L-SIG (SIG_FAIL once each). LISTEN followed at most 8.53 us after the packet end (bound 8.71 us at 1023). The -1 dBm PPDU locked at 4.80 us at ``SETTLE`` = 64 and 5.99 us at 192, and was refused with LOCK_LATE from 256 up. On a copy of an earlier tree (7.8 us deadline, 1023 the largest count tested) with the deadline taken out of the RTL and the model and its two bound-checker assertions removed (a deliberate test bug, never in the product), ``top-lock-settle-20`` failed on three cases (locks at 9.45 to 13.08 us, after the L-STF, two of them counted as SIG failures within the case) and ``top-lock-settle-strong-160`` on one (13.14 us), with 0 divergences
   * - ``top-ignore-bound-40``, ``-80``, ``-160``
     - pass, IGNORE left 5.25 to 5.30, 5.20 to 5.30 and 5.30 us after the
       signal end against 5.49 us (primaries 0 and 1, 0 to 2, and 0, 1, 2, 5
       and 7), 0 divergences. ``top-ignore-bound`` and ``top-ignore-strong``
       on the same build: 5.15 to 5.31 us
   * - ``top-reset-points``
     - passed, 0 divergences, with the APB port released in the second cycle
       after reset
   * - ``top-loss-gain-step``
     - passed on every width and level since detect and loss skip the
       updates in flight at a write, 0 divergences. Before that, the five
       cases of the earlier test failed on the -57 dBm cases with
       ``LOSS_HOLD`` = 0 (2 LOSS counts each at 20 and 160 MHz, then a lock).
       On a copy of the tree with the power unit of main commit 7f716c0 put
       back (a deliberate test bug, never in the product) the 160 MHz -57 dBm
       case counted LOSS 16 times and was not locked
   * - ``top-outside-20``, ``-40``, ``-80``
     - passed on main commit 7f716c0 and with this round's state machine and
       power changes, no DETECT, RISE or lock, 0 divergences
   * - ``top-lock`` shards 0 and 1, ``top-regs``, ``top-sig-not-found``, ``top-dsss-5g``
     - passed with the IGNORE loss level, the lock deferral and the in-flight
       rho of the power unit in the design and the model, 0 divergences
       (1.54 million cycles in the two lock shards)

Simulation rate and shard plan
------------------------------

``make top-rate`` measured 13,300 cycles per second for the full top with four
chains at 20 MHz, streams running and the status poll on (one core, with other
builds running on the machine). A CI lock packet takes about 14,500 cycles, so
the 220 packets of ``top-lock`` are about 3.2 million cycles, 240 s of one
core, and four shards bring it near one minute. ``top-detect`` and
``top-noise`` are of the same size, with four and eight shards. The other
tests are 0.1 to 0.5 million cycles each. The suite is about 1,300 core
seconds, under three minutes of wall time on eight cores. The 1,000-packet
runs are about 15 million cycles each and stay outside CI.

With the scoreboard on, the reference model runs in the same process as the
design. A perf profile of ``make top-rate`` puts about 16% of the run time in
the model, most of it in the bit-exact trees (``ChzLine::get`` and
``ChzTree::run``). The model allocates nothing per cycle beyond the short
queues of the power and stream models. ``make top-rate`` runs the rate test
twice, back to back:

.. list-table::
   :header-rows: 1

   * - run
     - cycles per second
   * - ``top-rate``, scoreboard on
     - 10,338
   * - ``top-rate-bare``, ``--scoreboard=0``
     - 12,733

Both were measured on a machine loaded at about 25 on its eight cores, so the
absolute figures are low and the ratio (0.81) is the useful one. In a loaded
state (about 25) the 55 single top-level tests of ``tests.list`` and
``directed.list`` took 1,185 core seconds for 7.1 million cycles, and the
sharded ``top-lock``, ``top-dsss``, ``top-detect`` and ``top-noise`` 871 s of
wall time at two shards at a time, about 1,740 core seconds.

Not covered
-----------

- The relock tests (HT-MF, VHT, HE-SU at the maximum decode latency, at 40, 80
  and 160 MHz) are not written. The generator and the demodulator model carry
  the field timing they need, and only ``top-obss`` checks a relock tag.
- A STATUS W1C write in the same cycle as a new overflow, and the late-report
  case across a RIFS burst, are not tested.
- A counter at saturation is not reached in simulation.
