Directed top-level tests
========================

The directed tests drive ``gdf_top`` through its ports on the top-level
harness of the top-level verification notes. They take the corner cases of the
requirements, the cases of the design review and the configuration sweep, one
test each, and measure every figure against the requirement's target. Expected
values come from the interface specification and the design notes, not from
the RTL bodies.

The tests are in ``dv/tb/test_directed.cpp`` (second-review cases),
``dv/tb/test_directed_corner.cpp`` (requirement and architecture cases),
``dv/tb/test_directed_drain.cpp`` (swap against a full stream FIFO) and
``dv/tb/test_directed_sweep.cpp`` (configuration sweep), listed in
``dv/tb/directed.list`` under names starting with ``top-dir-``, each with a
fixed seed. ``make test`` runs them with the other lists, and one test runs
alone with::

    make tb-top
    build/tb-top/Vgdf_top --test dir-relock-80 --name top-dir-relock-80 --seed 49

The list also holds ``top-evq-burst`` (stream notes, Reception events) and
``top-dir-neighbour-40``, ``-80``, ``-160`` and ``-onset`` (events notes),
which are described with their units.

Times are ADC times in ``clk`` cycles, 320 per microsecond, and L = 1216. "The
first beat at or after *t*" on a stream of beat spacing *s* is the beat whose
``TS`` is the smallest multiple of *s* not below *t*, where the interface
specification puts ``START``, ``tlast`` and ``RELOCK``. Every test also runs
under the monitors of the harness (stream handshake and ``TS`` steps, tag order
and ``RX_NUM``, the enable bits, ``rx_start`` and ``rx_end`` pairing and the
normal end cycle, no RFIC strobe inside a lock window) and every bound checker
of ``dv/sva``. An assertion stops the simulation and fails the test. Most tests
enable the front end and then commit their configuration, so the swap is taken
from LISTEN (``bring_up_running``).

Second-review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - test
     - stimulus
     - checks
   * - ``dir-primary-swap``
     - 80 MHz, primary 0, a duplicated legacy packet at -68 dBm of 100 us.
       ``MODE.PRIMARY`` = 3 is committed 40 us into the packet (RX_HOLD). A
       second model runs the same seed and schedule without the commit.
     - The swap (``STATUS.SWAPPED`` polled every 3 cycles) comes at or after
       the cycle the last ``tlast`` beat entered its FIFO (``TS`` + L) and
       within 40 cycles of it. Every ``p20`` and ``p80`` beat up to ``tlast``
       equals the reference run (data, tags, ``RX_NUM``). On the quiet channel
       that follows, no DETECT, RISE or SAT count and no lock. The primary CCA
       is busy from the swap and changes once, to idle, within the long window
       plus 0.4 us. Measured: swap 1 cycle after the last ``tlast`` entered its
       FIFO, 2001 ``p20`` and 8001 ``p80`` beats equal, CCA idle from 4.08 us
       (limit 4.4 us).
   * - ``dir-sig-not-ok``, ``dir-sig-timeout``, ``dir-loss-before-sig``
     - A -78 dBm legacy packet that locks and then fails before ``rx_start``:
       L-SIG report with ok = 0, no report at all (an 80 us PPDU, so the SIG
       timer expires first), or the signal cut at 12 us. A -66 dBm packet
       starts 0.5 us after the machine leaves OFDM_SIG, while the aborted
       ``tlast`` is still in the delay line.
     - No ``rx_start`` for the first packet. ``ABORT`` and ``tlast`` on every
       stream, at ``SIG_TO`` after the lock for the timeout. The next
       reception's ``START`` comes after that ``tlast`` on every stream with
       the next ``RX_NUM``, and it ends normally. SIG_FAIL or TIMEOUT counted
       once, LOSS at least once. Measured: abort ``tlast`` at the decision and
       the next ``START`` 5.75 us later (``dir-sig-not-ok``), OFDM_SIG left
       10240 cycles after entry and the next ``START`` 5.15 us after the abort
       (``dir-sig-timeout``), abort 27.8 us after entering OFDM_SIG and the
       next ``START`` 4.4 us later (``dir-loss-before-sig``).
   * - ``dir-late-ack``
     - A 24 us legacy ACK at -70 dBm, demodulator decode latency 2 us, so the
       L-SIG report arrives after the PPDU ended.
     - ``rx_start``, then ``rx_end`` with reason 0 in the next cycle. On every
       stream ``tlast`` without ``ABORT`` on the first beat at or after the
       PPDU end. Measured: L-SIG report 1.76 us after the ACK ended.
   * - ``dir-lock-extremes``
     - Four legacy packets at -10 dBm and four at +5 dBm with multipath and
       CFO, each from a fresh reset.
     - Lock time from the first L-STF sample to the lock (``ofdm_en`` rise
       minus L), each packet received normally. The worst packet of each level
       is printed against 4.8 us. Measured: 3.91 to 4.10 us at -10 dBm, 4.37 to
       4.43 us at +5 dBm.
   * - ``dir-enable-backpressure``
     - A -68 dBm legacy packet with ``tready`` low on every stream from
       0.6 us before to 0.2 us after the cycle the ``tlast`` beat is offered,
       then a second packet with a 3 us hold, each from a fresh reset.
     - ``OFDM_EN`` on every accepted beat from ``START`` to ``tlast`` and on no
       other beat. ``ofdm_en`` is one interval, rising within one ``w160`` beat
       of the ``START`` beat's ``TS`` + L and last high at PPDU end + L. The
       long hold drops beats on every stream and ``tlast`` still arrives on the
       first accepted beat at or after the PPDU end. Measured: ``ofdm_en`` from
       ``START`` ``TS`` + L - 1 to PPDU end + L in both holds.
   * - ``dir-relock-40``, ``dir-relock-80``, ``dir-relock-160``
     - VHT 40 MHz (primary 1), HE-SU 80 MHz (primary 2) and VHT 160 MHz
       (primary 5) at -68 dBm, demodulator decode latency 3.0 us. From its
       STF on, the packet is 4 dB stronger, as a beamformed portion would be.
     - ``RELOCK`` on the first beat at or after the first LTF sample on every
       stream, no LATE_RELOCK, no strobe in the lock window, normal end. The
       STF at the old theta must read at least 2.5 dB over TD, which shows the
       boost reached the leg. After relock the RMS of the reported leg
       (``p40``, ``p80``, ``w160``) is within 1.5 dB of TD on every chain.
       Measured: RMS error at most 0.02, 0.04 and 0.04 dB at 40, 80 and 160
       MHz, STF at the old theta 3.98 to 4.24 dB over TD at 40 MHz, report at
       field end + L + 952.

Requirement corner cases
------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - test
     - stimulus
     - checks
   * - ``dir-rifs``
     - ``RIFS_EN`` = 1, legacy packets at -72 and -68 dBm, the second 2 us
       after the first ends.
     - Two ``rx_start`` with reason 0, RIFS counted once, no strobe inside the
       2 us hold, no coarse step 0 between the packets, the second lock within
       4.8 us of its start, and its ``START`` after the first ``tlast`` with
       the next ``RX_NUM`` on every stream. Measured: second lock 3.23 us after
       its start, the late report of the first packet counted in STALE.
   * - ``dir-plus5``
     - A +5 dBm legacy burst without multipath.
     - Coarse steps 1, 2 and 3 written once each, in order, on all four chains
       in one cycle, then a lock within 4.8 us and a normal reception.
       Measured: steps at 0.02, 0.34 and 0.66 us, lock at 3.22 us.
   * - ``dir-greenfield40``
     - HT-GF 40 MHz at -68 dBm, 40 MHz channel with primary 1.
     - ``rx_start`` on the HT-SIG report, ``rx_end`` reason 0 at the PPDU end,
       HT counted and LEGACY not, ``tlast`` at the PPDU end on every stream and
       no ``RELOCK``. Measured: ``rx_start`` 5.8 us after the HT-SIG end.
   * - ``dir-obss``
     - ``COLOR_EN``, ``OBSS_EN``, own color 5, ``OBSS_THRESH`` = -62 dBm. An
       HE-SU packet of color 9 at -75 dBm and 160 us, then an own-color HE-SU
       packet at -72 dBm.
     - ``rx_end`` reason 2 within 8 cycles of the HE-SIG-A report, OBSS counted
       once, one lock on the PPDU, ``ABORT`` and ``tlast`` on every stream, the
       primary CCA idle within 4 cycles of the termination and not busy again
       while the PPDU is on air. The own-color packet ends normally with
       ``RELOCK`` on the first HE-LTF beat. Measured: ``rx_end`` one cycle
       after the HE-SIG-A report.
   * - ``dir-wander``
     - A continuous OFDM-like signal on the primary, 8 us at -60.5 dBm and
       150 us of a seeded random walk between -63 and -61 dBm, then 70 us
       between -69 and -67 dBm.
     - The primary CCA goes busy once and never idle while the power wanders
       around -62 dBm, goes idle once after the drop, and PD never sets.
       Measured: busy 3.19 us after the start, no change while wandering, one
       to idle after the drop.

The primary-channel change requested mid-packet is ``dir-primary-swap``.

Architecture review cases
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - test
     - stimulus
     - checks
   * - ``dir-secondary-only``
     - 40 MHz channel, primary 0, a -50 dBm 20 MHz packet on subchannel 1.
     - No lock, DETECT and RISE not counted, PD never set, ``cca_sec20_busy``
       and ED bit 1 busy from 40 us into the packet to its end. Measured: no
       DETECT, RISE, lock or PD, secondary 20 and ED bit 1 busy over the whole
       packet (``ED_POWER1`` -50.00 dBm).
   * - ``dir-ed-reaction``
     - Steps on the primary at the ADC: noise to -61 dBm, -61 to -66 dBm,
       -66 to -40 dBm and -40 dBm to noise, 30 us apart.
     - ED bit 0 follows each step within one long window (4 us), measured from
       the step to the output. Measured: busy after 3.09 us at -61 dBm, idle
       after 2.79 us at -66 dBm, busy after 1.19 us at -40 dBm, idle after 3.49
       us on the fall to noise.
   * - ``dir-late-relock``
     - VHT 20 MHz at -68 dBm with a decode latency 1 us beyond the on-time
       limit.
     - LATE_RELOCK counted once, ``RELOCK`` on every stream no earlier than the
       report cycle - L and no later than 83 cycles plus one beat after it (the
       history read takes at most 59 cycles), a normal end and no strobe in the
       lock window. Measured: report 308 cycles past the limit, ``RELOCK`` 96
       cycles after report - L.
   * - ``dir-stale-report``
     - An L-SIG report in LISTEN, then an L-SIG report with ok = 0 and the
       previous ``RX_NUM`` 1 us into OFDM_SIG of a -68 dBm packet.
     - STALE +1 for each, no state change, no SIG_FAIL, and the packet is
       then received normally with no further STALE count.
   * - ``dir-commit-before-enable``
     - 40 MHz, primary 1, committed while ``ENABLE`` is 0, then enabled, then a
       -70 dBm packet.
     - The swap takes the program copy, SWAP counts once, the packet is
       received normally.

Swap against a full stream FIFO
-------------------------------

``dir-swap-drain`` runs six cases in 5 GHz, each swapped in from LISTEN and
then given a -68 dBm legacy PPDU of four data symbols at the full width:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - cases
     - stimulus
   * - 20 MHz mask 0xF to 0xD, 40 MHz primary 0 to 1, 80 MHz primary 1 to 2,
       160 MHz primary 5 to 2
     - The new ``MODE`` is committed in RX_HOLD. Every ``tready`` is low from
       3 us before the cycle the ``tlast`` beat would be offered (PPDU end +
       L) to 10 us after it, so every FIFO is full when ``tlast`` arrives.
       After the hold ``tready`` is high, or high 30% of the cycles for 8 us
       (40 and 160 MHz).
   * - 20 MHz mask 0xF to 0xD, 160 MHz primary 2 to 7
     - Every ``tready`` is low from 1 us after the ``tlast`` offer for 8 us,
       and the commit is made 2 us into that hold, in LISTEN with every FIFO
       full. The drain after it is as above.

The checks follow the Shadowing and FIFO rules of the interface
specification:

- in RX_HOLD cases, no swap inside the hold, with the machine in LISTEN or
  IGNORE and the MAC reception closed by its end. The swap comes no earlier
  than the cycle the ``tlast`` beat enters its FIFO (``TS`` + L) on every
  stream and within 40 cycles of the last entry. At 20 MHz that beat is
  written under the old mask, so its p20 lane of the masked chain is not
  zero;
- in the drain cases, the swap within 40 cycles of the commit and before the
  hold ends, since the ``tlast`` beat has entered;
- on every stream, exactly 16 beats without ``GAP`` after the hold, then a
  ``GAP`` beat that carries ``tlast`` and ``OFDM_EN`` without ``ABORT`` (no
  reception tag in the drain cases), and no earlier than the end of the
  hold;
- every OVF counter equal to the beats missing from its ``TS`` sequence,
  ``STATUS.OVF`` set for every stream and cleared by W1C, SWAP counted once,
  the active ``MODE`` equal to the one written;
- at 20 MHz, p20 beats written before the swap and taken after it keep the
  lane of the chain the swap masks, and every beat written after the swap
  reads zero there on every stream;
- a normal ``rx_start`` and ``rx_end`` for the first PPDU, and a legacy PPDU
  on the new configuration after the flush, received normally with the next
  ``RX_NUM`` on every stream.

The test is a known failure on RTL commit 8dc4ec3. In the four RX_HOLD cases
the swap came 5 to 19 cycles after the ``tlast`` beat met the full FIFO, about
10 us before that ``tlast`` entered a FIFO on the first beat accepted after
the hold. The p20 ``tlast`` beat of the 20 MHz case read zero on chain 1.
Every other check passed: 16 beats held on every stream of the six cases,
every OVF count equal to the dropped beats, both drain cases saw the swap 3
cycles after the commit, and the scoreboard reported no divergence in 263,338
cycles, because the reference model swaps in the same cycle.

Configuration sweep
-------------------

``dir-sweep`` takes every valid (BW, BAND, PRIMARY) with the chain masks 0xF,
0x1, 0x5 and 0x8, which is 72 combinations, in four list lines of every fourth
combination. Each is committed with the front end running, then a legacy
packet of 24 us at -70 dBm on the antenna, duplicated over the width, is sent
on the primary 20. The checks are the swap (SWAP count and the active
``MODE``), a lock, ``rx_start`` and a normal ``rx_end``, no strobe on an
inactive chain, ``START`` on the first ``p20`` beat at or after the lock, the
OFDM tag, ``RX_NUM`` against ``RX_STATUS``, ``tlast`` at the PPDU end on every
stream, and ``p20`` lanes that are zero exactly for the inactive chains.

``dir-sweep-carry`` is kept with the long sweep in ``dv/tb/test_sweep.cpp``.
It carries an interferer of a 20 MHz combination over the swap into the
primary of 40 MHz, primary 0, and checks that the IGNORE that follows ends
within the bound of the interface specification (see the top-level notes,
section "Configuration sweep").

``top-dir-sweep-neighbour-end`` runs the sweep shard of seed 602 that ends
with the 160 MHz channel of primary 7 on chain 2 and a -48.7 dBm packet on
subchannel 2 alone. That packet saturates, and it ends in the empty windows
after the fine write, so its hold ran out before the lock decision and the
machine locked on the primary. The seed is pinned here because the case
needs the random draws of the combinations before it. A subset of the
shard (every 128th or 256th combination) draws other values and does not
show it.

``dir-sweep-invalid`` commits all 46 invalid (BW, BAND, PRIMARY) with every
chain on, and ``CHAIN_MASK`` = 0, and expects each to be refused
(``STATUS.REFUSED``, REFUSED +1, no pending request, active ``MODE`` kept and
no swap). A valid commit must then go through.

Results
-------

Every line of the list passed in a run of ``make tb-top`` and ``python3
dv/scripts/run_tests.py --jobs 2 dv/tb/directed.list`` on the RTL of commit
5c40962, on a shared machine with a load near 20. The 30 lines took 344 s of
wall time and 416 s of CPU, the sweep lines 34 to 43 s each and the neighbour
tests 22 to 179 s. None is listed in ``dv/known_failures.txt``. The measured
figures of that run are given with each test above.

``dir-sweep`` locked and received 72 of 72 combinations, at 2.13 to 2.28 us,
and ``dir-sweep-invalid`` refused 47 of 47 with the active copy kept.
``top-evq-burst`` held 10 events at once, with locks 288 cycles apart in the
RIFS burst. ``top-dir-neighbour-40``, ``-80``, ``-160`` and ``-onset`` sent
7, 21, 49 and 36 neighbour packets, none with a DETECT, RISE, lock or PD on
the primary, each with its ED bit.

Limits of these tests
---------------------

- The swap cycle is known only between two ``STATUS`` reads, 3 cycles apart.
  The reference comparison covers ``p20`` and ``p80``, not the other legs.
- The bound on the CCA refill after a swap (long window plus 0.4 us) is our
  reading of "until the long window has refilled". The specification gives
  no cycle.
- ``dir-lock-extremes`` takes four packets per level, so its figures are
  worst cases of a small sample, not a 99% figure.
- Relock RMS is measured without multipath, on the beats from the first LTF
  to the PPDU end.
- ED reaction is timed from the first sample of the new waveform. The
  stimulus interpolator ramps the new level in over about 0.3 us, and that
  time counts against the design.
- The ``dir-wander`` walk stays 2 dB from the idle threshold, because the
  spread of a 4 us estimate of this signal (about 0.5 dB) makes a closer walk
  an unsound expectation. The test does not show whether the design chatters
  within 1 dB of the threshold.
- Greenfield, OBSS, RIFS, stale, relock and sweep packets are kept below
  about -66 dBm so that they do not saturate at coarse step 0. Saturating
  packets are the subject of ``dir-lock-extremes``, ``dir-plus5``,
  ``dir-wander`` and ``dir-ed-reaction``.
- The sweep sends OFDM only. DSSS in every 2.4 GHz combination is not swept.
- ``dir-late-relock`` allows 83 cycles plus one beat from report - L to the
  ``RELOCK`` tag. That allowance is ours and is not in the specification.
