Registers (gdf_csr)
===================

``gdf_csr`` is the APB4 slave of the block. It holds the program and active
copies of the configuration registers, the control and sticky status bits, the
timestamp counter and the 37 event counters, and it reads back the status of
the other units. The register map, the commit check and the meeting cases are
in the interface specification, section "APB4 register port", and the cycle
timing is given below.

APB4 timing
-----------

Every transfer has zero wait states, with ``pready`` = ``psel`` & ``penable``
& ``rst_done``. ``rst_done`` is a flop of ``gdf_reset_sync`` beside the third
synchronizer stage, which drives the reset of every register. Both sample the
second stage on the same edge, so ``rst_done`` rises with the synchronized
reset, and an access phase in the first cycle after reset (cycle 3 after
``rst_n`` rises) completes in that cycle.

The copy keeps data logic off the reset net. It must not sample the first
stage, because two flops that sample a metastable stage can resolve a cycle
apart, and it holds itself once set to keep synthesis from merging it into the
third stage. A bound checker asserts that it equals the synchronized reset in
every cycle.

``prdata`` is 0 outside the access phase of a read. A write takes effect at
the end of its access phase, so a read in the next cycle returns the new value.
Every bit of CTRL and STATUS lies in byte 0, so a write there with ``pstrb[0]``
low has no effect.

Read-back timing
----------------

===================================================================  ========================================================
register                                                             value returned in an access phase in cycle *c*
===================================================================  ========================================================
TIMESTAMP                                                            the counter in cycle *c*, the ADC timestamp of cycle *c*
RX_STATUS, CCA_STATUS, P20_POWER, CHAIN_GAIN, CHAIN_POWER, ED_POWER  the source signal in cycle *c* - 1
STATUS, CTRL, counters, program and active copies                    the register in cycle *c*
===================================================================  ========================================================

The status sources are registered once on entry to keep the read mux on short
paths. Their capture registers reset to the reset values of the map, which
puts 1 in ``CCA_STATUS.PRIMARY``. ``CHAIN_GAIN[n]`` and ``CHAIN_POWER[n]`` read
0 for *n* >= ``NUM_CHAINS``. ``ts_now`` is 0 in the first cycle after reset,
adds 1 in every cycle, wraps at 2^24 and keeps counting while ``CTRL.ENABLE``
is 0.

Commit and swap
---------------

The commit check is made on the program copy of MODE, with ``NUM_CHAINS`` a
parameter of ``gdf_csr`` (default 4). For an APB write in cycle *c*:

- ``COMMIT`` (``pwdata[1]`` with ``pstrb[0]``) with a valid program copy sets
  ``commit_pending`` from *c* + 1. An invalid one sets ``STATUS.REFUSED`` and
  pulses the REFUSED counter, both seen from *c* + 1, and leaves
  ``commit_pending`` as it was.
- A write to MODE while ``commit_pending`` is high and ``swap`` is low checks
  the merged value (old value with the written bytes replaced). If it fails,
  ``commit_pending`` is 0 from *c* + 1 and REFUSED is set and counted as above.

``swap`` is a one-cycle input from the state machine. In a cycle *s* with
``swap`` high:

- every active register takes the program value it has in cycle *s*, seen from
  *s* + 1, so a program write in cycle *s* lands only in the program copy;
- ``STATUS.SWAPPED`` is set and the SWAP counter increments, seen from *s* + 1;
- ``commit_pending`` is 0 from *s* + 1, unless ``COMMIT`` is written in *s* and
  passes the check, when it stays 1;
- a MODE write in *s* never withdraws, because its request is the one being
  swapped.

``swap`` is expected only while ``commit_pending`` is high, which a bound
assertion checks, and a swap without a request still makes the copy.
``CTRL.COMMIT`` reads as ``commit_pending``. ``CTRL.ENABLE`` is not shadowed
and drives ``cfg_enable`` from the cycle after the write, and every other
``cfg_*`` output is the active copy.

Status bits and counters
------------------------

``STATUS.REFUSED``, ``STATUS.SWAPPED`` and ``STATUS.OVF`` are sticky. A bit is
set in the cycle of its event (a refusal, a swap, a pulse on ``st_ovf[i]`` for
``OVF`` bit 3 + *i*) and cleared by a write of 1 with ``pstrb[0]``. A set and a
clear in one cycle leave the bit set.

Counter *i* (0 to 36) is a 32-bit register that increments in a cycle in which
its event pulses and it is below 2^32 - 1, and stays at 2^32 - 1 once there.
The events are ``cnt_inc[i]`` for *i* < 33, a refusal for 33, a swap for 34,
``lock_defer_inc`` for 35 and ``lock_late_inc`` for 36, and several counters
may increment in one cycle. A write of ``CTRL.CNT_CLEAR`` in cycle *c* sets
every counter to 0 from *c* + 1 and drops any increment of cycle *c*.

Verification
------------

``make unit-csr`` lints the unit and runs the register testbench, whose
reset values and field positions are typed from the register map. It covers
every reset value, accesses whose access or setup phase is the first
cycle after reset, reset during an access, read-write, read-only and W1C
behaviour with every byte strobe pattern, PSLVERR on unmapped addresses, every
``cfg_*`` output after a swap, the commit check over every width, band and
primary, each meeting case, random counter pulses, clear against increment and
the timestamp wrap. The same testbench runs on a two-chain build. Counter
saturation is run on the counter bank alone at a 4-bit width
(``csr_counter_saturation``), because 2^32 increments are out of reach in
simulation.
