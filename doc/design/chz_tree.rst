Channelizer half-band trees
===========================

Each chain has two channelizers fed by the conditioned ADC sample, one complex
sample per cycle at 320 Msps. The data tree (``gdf_chz_tree``) is a sharp,
slow tree of polyphase half-band decimators that makes the five stream legs.
Exact quarter-rate rotations between its levels reach every leg without a
multiplier. The measurement bank (``gdf_chz_meas``) is a critically sampled
polyphase filter bank with a short delay that makes the eight 20 MHz legs of
the power, OFDM and DSSS units. Every coefficient is a constant from a
generated table.

================================================================================  ===========================================================================================================
content                                                                           files (``rtl/`` unless a path is given)
================================================================================  ===========================================================================================================
data tree of one chain (A, B, C, two D), phase counter, rotations                 ``gdf_chz_tree.v``, ``gdf_chz_tree_rot.v``
quarter-rate rotation, combinational                                              ``gdf_chz_rot.v``
time-shared half-band (B to D): slot sequence and strobes, one rail               ``gdf_chz_hb.v``, ``gdf_chz_hb_seq.v``, ``gdf_chz_hb_rail.v``
rounding and saturation of one rail, for both stage forms                         ``gdf_chz_hb_round.v``
constant-multiplier half-band (A): lines and pre-add, one subtree, root           ``gdf_chz_hb_const.v``, ``gdf_chz_hb_const_line.v``, ``gdf_chz_hb_const_sum.v``, ``gdf_chz_hb_const_out.v``
bank: phase and slots, rotation index and clear, rotation, line segment           ``gdf_chz_meas.v``, ``gdf_chz_meas_seq.v``, ``gdf_chz_meas_rot.v``, ``gdf_chz_meas_seg.v``
bank: branch sums (24 multipliers), DFT, twiddle multiplier, leg mapping          ``gdf_chz_meas_branch.v``, ``gdf_chz_meas_dft.v``, ``gdf_chz_meas_twiddle.v``, ``gdf_chz_meas_legs.v``
primary leg of one bank, beside the bank in ``gdf_chz``                           ``gdf_chz_meas_p20.v``
data tree coefficients, integer and double designs                                ``include/gdf_chz_coef.vh``, ``dv/tests/cases/chz_coef.json``, by ``scripts/gen_chz_coef.py``
stage A adder tree widths                                                         ``include/gdf_chz_a_width.vh``, by ``scripts/gen_chz_width.py``
bank prototype, rotation and twiddle tables                                       ``include/gdf_chz_meas_coef.vh``, ``dv/tests/cases/meas_coef.json``, by ``scripts/gen_meas_coef.py``
latencies, shapes of B to D, phase reset, ``w160`` fraction bits, rotation codes  ``include/gdf_chz_lat.vh``
================================================================================  ===========================================================================================================

Module structure
----------------

Every module that holds logic is small enough to be laid out alone (timing
notes, Layout). ``gdf_chz``, ``gdf_chz_tree``, ``gdf_chz_meas``,
``gdf_chz_hb`` and ``gdf_chz_hb_const`` hold only instances and wiring. The
cuts add no register, so every output and latency is that of a flat stage.

- A time-shared stage is one sequence, which sends the slot and the strobes,
  and two rails. Each rail keeps its own coefficient register, because a
  coefficient bit that is alike in every slot maps to a constant only when the
  register sits beside the multiplier.
- Stage A is split per rail into the delay lines with the pre-add and two
  subtrees (pairs 0 to 63, and pairs 64 to 111 with the centre tap).
  ``gdf_chz_hb_const_out`` adds the roots and rounds both words. Every register
  has the width that ``gdf_chz_a_width.vh`` gives its node.

Filters
-------

Every data stage is an equiripple half-band of 4\ *K* - 1 taps. The generator
designs with SciPy ``remez`` a type II filter *g* of 2\ *K* taps with one
passband from 0 to twice the pass edge (normalised to the stage input rate),
then sets h[2i] = g[i]/2 and the centre tap h[2K-1] = 1/2. The nonzero side
taps form *K* symmetric pairs, and pair *i* lies at distance 2\ *i* + 1 from
the centre. ``python3 scripts/gen_chz_coef.py`` regenerates the table, prints
the figures below for the quantized coefficients and exits non-zero if a
target is missed. Rejection is the smallest passband gain over the largest
stopband gain.

=====  ===========  ======================  ====  ===  ===========  =============  ==============
stage  rate (Msps)  pass / stop edge (MHz)  taps  *K*  ripple (dB)  stopband (dB)  rejection (dB)
=====  ===========  ======================  ====  ===  ===========  =============  ==============
A      320          79.06 / 80.94           447   112  0.053 p-p    50.35          50.33
B      160          39.06 / 40.94           223   56   0.054 p-p    50.18          50.15
C      80           19.06 / 20.94           115   29   0.047 p-p    51.38          51.36
D      40           9.53 / 10.47            115   29   0.047 p-p    51.38          51.36
=====  ===========  ======================  ====  ===  ===========  =============  ==============

C and D have the same normalised specification and so the same coefficients.
The generator also evaluates the whole cascade, rotations included, for every
width and primary. The worst peak-gain rejection of the 20 MHz neighbours of
``p20`` over the occupied band (+/-9.53 MHz), quantized, is 51.31, 50.14, 48.78
and 47.43 dB at 20, 40, 80 and 160 MHz.

Coefficient format
~~~~~~~~~~~~~~~~~~

A side coefficient is c_i = round(h_i x 2^17) (NumPy ``round``), an 18-bit two's
complement integer. The centre tap is exactly 2^16. For each stage *S* (A, B, C
or D) ``gdf_chz_coef.vh`` has ``GDF_CHZ_<S>_K`` and ``GDF_CHZ_<S>_COEF``, a
vector of 2\ *K* 18-bit fields where field *i* (bits 18i+17 to 18i) holds c_i
for *i* < *K* and zero above. The JSON file holds the same integers
(``side_int``), the double taps (``taps_double``), the taps of the quantized
design (``taps_quantized``) and the figures.

Stage arithmetic
----------------

A stage takes x[n] at timestamps n x *s* (*s* = 1, 2, 4, 8 cycles for A, B, C,
D) and gives y[m] at timestamp 2\ *m*\ *s*. The centre tap of output *m* is
input 2\ *m*, so centre-tap samples are those whose timestamp is a multiple of
2\ *s*. The arithmetic is on integers and exact up to the final shift:

.. code-block:: text

   acc[m]  = sum_{i=0}^{K-1} c_i * (x[2m-2i-1] + x[2m+2i+1])  +  2^16 * x[2m]  +  2^(SH-1)
   y[m]    = sat( floor(acc[m] / 2^SH) )
   w160[m] = sat( floor((acc[m] - 2^16 + 2^14) / 2^15) )          (stage A only)
   sat(v)  = min(max(v, -32767), 32767)

*SH* is 17 for stage A (unit passband gain) and 16 for the others (gain 2), so
the rounding is half up. Saturation is symmetric so that every later rotation
is an exact negation. Stage A registers two words in the same cycle: y at unit
gain feeds stage B, and ``w160`` keeps two bits below the ADC LSB
(``GDF_CHZ_A_FINE`` = 2) for a passband gain of 4, with the latency of stage A.
The leg gains are those of the design overview, section "Conventions shared by
every unit" (Leg scale), times the passband ripple.

=======================  =================  =================
word (two's complement)  stage A            B, C, D
=======================  =================  =================
input x                  12                 16
pre-added pair           13                 17
coefficient              18                 18
product                  31                 35
accumulator              31 + clog2(K) + 2  35 + clog2(K) + 2
output y                 16 (two words)     16
=======================  =================  =================

No sum wraps, so a model can use 64-bit integers in any order of addition.
Each stage takes the previous 16-bit output after rotation, and the data tree
has no other rounding.

Rotations
---------

A rotation ahead of a stage multiplies the input with timestamp *t* by
j^(r n), with n = *t* / *s* the sample index at that rate and r = +1 for a shift
up by a quarter of the rate, -1 for a shift down and 0 for none. Only n mod 4
matters, that is bits [2:1] of *t* before B, [3:2] before C and [4:3] before
D, so the rule holds across the wrap of the 24-bit timestamp. j^1 maps (I, Q)
to (-Q, I), j^2 to (-I, -Q) and j^3 to (Q, -I).

Subchannel *k* (centred at -W/2 + 10 + 20k MHz) is brought to DC in three
steps. With primary *p*, r per width is:

=================  ============  ==============================  ======  ======  ======
ahead of           quarter rate  160 MHz                         80 MHz  40 MHz  20 MHz
=================  ============  ==============================  ======  ======  ======
B (``p80`` input)  40 MHz        +1 if p < 4, else -1            0       0       0
C (``p40`` input)  20 MHz        +1 if bit 1 of p is 0, else -1  as 160  0       0
D, primary 20      10 MHz        +1 if bit 0 of p is 0, else -1  as 160  as 160  0
D, secondary 20    10 MHz        opposite of the primary         as 160  as 160  0
=================  ============  ==============================  ======  ======  ======

The tree reads ``cfg_bw`` and ``cfg_primary`` live. They change only at a
configuration swap, when nothing in flight is used. Rotations are
combinational in front of the next delay lines and add no latency.

Decimation phase
----------------

The data tree and the bank each keep a 5-bit phase counter equal to the ADC
timestamp, modulo 32, of the sample on ``in_i``/``in_q``. It resets to
``GDF_CHZ_PHASE_RESET`` = 30, which is -``GDF_ADC_LAT`` modulo 32, because in
the first cycle after reset the timestamp counter is 0 and the sample on the
input has timestamp -2. The phase selects the centre-tap samples and, with the
stage latencies, gives the timestamp bits of the samples entering each level.
Every beat so has a centre-tap timestamp that is a multiple of its spacing: 2
for ``w160``, 4 for ``p80``, 8 for ``p40`` and 16 for ``p20``, ``s20`` and the
measurement legs. The bank also clears its datapath in the first cycle after
reset, as a ``clear`` in that cycle would, so its first beats are those of a
zero input.

Stage structure and latency
---------------------------

A stage of output period *T* (2, 4, 8 or 16 cycles) keeps its 2\ *K* newest
side samples (timestamps that are odd multiples of *s*) in one shift line and
its *K* newest centre-tap samples in another. The side line shifts once per
output and then holds for *T* cycles.

In a time-shared stage (B, C, D) *M* multipliers per rail work through
*S* = ceil(K/M) slots, and multiplier *u* in slot *t* takes pair u x S + t
(pairs past *K* have a zero coefficient). A slot is pipelined as a registered
pre-add, a registered product by the constant coefficient, an adder tree of
four terms per level (two adds deep, L = ceil(log4 M) registered levels) and
the accumulator. The first slot loads the accumulator with the tree sum plus
2^16 x centre sample plus the rounding constant, and later slots add their
sums. The rounded and saturated result is registered with its valid strobe.
The latency from the cycle the centre-tap sample is on the stage input to the
valid output is (2K - 1) s + S + 4 + L.

Stage A (*T* = 2) has one constant multiplier per pair, used once per output,
and the same delay lines. The 112 products and the centre tap are the 113
leaves of a tree of four inputs per node, two adds deep, in four registered
levels, and every register is as wide as the largest value it can hold. Its
pipeline is:

1. the side line shifts (cycle 0);
2. the centre sample is taken and the rounding constant added (cycles 1 and 2);
3. the pairs are pre-added in cycle 2, while the line still holds, so no
   snapshot register is needed;
4. the products are registered in cycle 3 and the tree levels in cycles 4 to 7,
   the root holding acc[m];
5. both words are rounded, saturated and registered with the strobe in cycle 8.

Its latency is (2K - 1) s + 5 + L = 232 with L = 4, and both words are
bit-identical to the time-shared form. ``scripts/gen_chz_width.py`` reads
``GDF_CHZ_A_COEF`` and writes the width of every tree node to
``gdf_chz_a_width.vh``. It must be rerun whenever the coefficients change, and
``python3 scripts/gen_chz_width.py --check`` fails when the table is stale.

===============  ===  ============  ===  ===  ================
stage            *T*  *M* per rail  *S*  *L*  latency (cycles)
===============  ===  ============  ===  ===  ================
A                2    112 constant  1    4    232
B                4    14            4    2    232
C                8    4             8    1    241
D (each of two)  16   2             15   1    476
===============  ===  ============  ===  ===  ================

Latencies in ``gdf_chz_lat.vh``, tree input to leg output, and from the ADC
port:

================  =====================  ======  =========================
leg               localparam             cycles  from the ADC port
================  =====================  ======  =========================
``w160``          ``GDF_TREE_LAT_W160``  232     234
``p80``           ``GDF_TREE_LAT_P80``   464     466
``p40``           ``GDF_TREE_LAT_P40``   705     707
``p20``, ``s20``  ``GDF_TREE_LAT_P20``   1181    1183 (3.70 us)
measurement legs  ``GDF_MEAS_TREE_LAT``  32      34, to the beat timestamp
================  =====================  ======  =========================

Measurement filter bank
-----------------------

The measurement legs feed power, detection and CCA, never a demodulator, and
their targets are those of the interface specification (Measurement legs).
One bank per chain makes all eight 20 MHz legs at 20 Msps in four integer
steps:

1. a rotation by -10 MHz at the widths whose subchannel centres are odd
   multiples of 10 MHz (40, 80 and 160 MHz);
2. one linear-phase prototype low-pass of 192 taps in 16 polyphase branches of
   12 taps, giving 16 branch sums per beat;
3. a 16-point DFT of the branch sums, split 4 x 4 with one twiddle step, of
   which only bins -4 to 3 are formed;
4. a rotation of the eight bins onto the eight legs by the width.

Prototype
~~~~~~~~~

``python3 scripts/gen_meas_coef.py`` designs the prototype with SciPy
``remez`` (pass edge 7.5 MHz, stop edge 10.47 MHz, stopband weight 4,
320 Msps), scales it to unit power gain over the 52 legacy OFDM tones and
rounds it to 11-bit coefficients c_n = round(h_n x 2^14). It writes the header
and JSON table, prints the figures below and exits non-zero if a target is
missed. Both rejections are of the own L-STF band against a filled 20 MHz slot.

========================================================================  ============================
figure (quantized)                                                        value
========================================================================  ============================
taps, coefficient width, sum of coefficients                              192, 11 bits, 17108
passband ripple (0 to 7.5 MHz)                                            0.55 dB p-p
stopband (10.47 MHz and beyond)                                           41.3 dB
rejection of the adjacent subchannel                                      45.2 dB
rejection of the worst 20 MHz slot anywhere beyond the leg                44.9 dB
power reading: L-STF tones, legacy OFDM, HE-STF tones, filled subchannel  +0.04, 0.00, -0.44, -0.46 dB
========================================================================  ============================

The stopband starts 10.47 MHz from every leg centre, so everything outside the
leg's own subchannel is rejected by at least the stopband figure at every
width.

Arithmetic
~~~~~~~~~~

Let x[t] be the conditioned sample (12-bit I and Q) with ADC timestamp *t*, as
it is on ``in_i``/``in_q``. Division is floor division, so every rounding is
half up. Every word is wide enough that no step before the last saturates.

**Rotation.** With n = *t* mod 32 at 40, 80 and 160 MHz and n = 0 at 20 MHz,
Rc = ``GDF_MEAS_ROT_COS`` [n] and Rs = ``GDF_MEAS_ROT_SIN`` [n] are 13-bit
signed, round(2^11 cos(pi n/16)) and round(2^11 sin(pi n/16)). Entry 0 is
(2048, 0), so the 20 MHz case passes x unchanged. The rotation of sample *t*
uses ``cfg_bw`` of the cycle sample *t* is on the input.

.. code-block:: text

   r_i[t] = floor((x_i Rc + x_q Rs + 2^10) / 2^11)                 (13-bit)
   r_q[t] = floor((x_q Rc - x_i Rs + 2^10) / 2^11)

**Branch sums.** A beat has a timestamp tau, a multiple of 16, and is made
from r[tau - 191] to r[tau]. For branch b = 0 to 15 and each rail:

.. code-block:: text

   a_b = sum_{j=0}^{11} c_{16 j + b} r[tau - 16 j - b]
   v_b = floor((a_b + 2^7) / 2^8)                                  (17-bit)

**DFT.** The bins are y_k = sum_b v_b e^{+j 2 pi k b / 16}, so bin *k* takes
the content at +20 *k* MHz (after the rotation) to DC. Two exact 4-point steps
surround one rounded twiddle multiply. For n3 and k' in 0 to 3, with
e = n3 k':

.. code-block:: text

   u[n3][k'] = sum_{n=0}^{3} j^(n k') v_{4 n + n3}                 (exact, 19-bit)
   z_i       = floor((u_i Tc - u_q Ts + 2^9) / 2^10)
   z_q       = floor((u_i Ts + u_q Tc + 2^9) / 2^10)                (20-bit)

Tc = ``GDF_MEAS_TWIDDLE_COS`` [e] and Ts = ``GDF_MEAS_TWIDDLE_SIN`` [e] are
12-bit signed, round(2^10 cos(2 pi e/16)) and the sine. Entries 0 and 4 are
exact, (1024, 0) and (0, 1024), so only the eight pairs with n3 and k' in 1 to
3 and e other than 4 need a multiplier. Multiplying by j maps (I, Q) to
(-Q, I). For the bins k in {0, 1, 2, 3, 12, 13, 14, 15}, with k' = k mod 4 and
k3 = k div 4 (0 or 3):

.. code-block:: text

   y_k = sum_{n3=0}^{3} j^(n3 k3) z[n3][k']                        (exact, 22-bit)
   o_k = sat(floor((y_k + 2^2) / 2^3)),   sat(v) = min(max(v, -32767), 32767)

**Legs.** With off = 0, 1, 2 and 4 at 20, 40, 80 and 160 MHz, leg *l* takes
bin k = d for d < 4 and k = d + 8 otherwise, where d = (*l* - off) mod 8. Leg
*l* < W/20 carries subchannel *l* of the operating channel. The other legs
carry 20 MHz slots outside the channel and have no meaning (at 80 MHz legs 4
to 7 carry the slots at +50, +70, -70 and -50 MHz). The mapping uses
``cfg_bw`` of the cycle the beat is valid in. A tone of *A* LSB at the ADC
gives about 8\ *A* on its leg (8\ *A* x 1.044 at DC, the legacy OFDM reading
being exact).

Timing
~~~~~~

Beat tau is on ``leg_i``/``leg_q`` with ``valid`` high exactly
``GDF_MEAS_TREE_LAT`` = 32 cycles after sample tau was on ``in_i``/``in_q``,
that is 34 cycles from the ADC port. ``valid`` is high one cycle in sixteen,
and all eight legs carry the same beat. The prototype is symmetric, so the leg
has a constant group delay of 95.5 samples. The power and detector units place
a leg sample at its output centre tau - 96, and ``GDF_MEAS_LAT`` = 34 + 96 =
130 cycles is the latency from the ADC port to the leg output for that centre.
The delay of the specification is 2 + 32 + 95.5 = 129.5 cycles (0.405 us) on
every leg at every frequency.

``clear`` zeroes every datapath register of the bank (rotation, sample lines,
products, branch sums, DFT words and outputs) in the cycle after it is high,
and leaves the phase counter and strobes running. With ``clear`` high in cycle
*c*, every output valid after *c* equals that of the same bank with a zero
input in every cycle up to and including *c*, and outputs up to *c* are
unchanged. ``cfg_bw`` changes only at a configuration swap, which raises
``clear``.

Structure
~~~~~~~~~

The rotation is one complex multiply a cycle (four 12 x 13-bit products). The
rotated sample enters a line of 192 complex words in twelve 16-word flop
segments (416 bits each). In slot t = 0 to 15 of a beat the twelve multipliers
of a rail read the last word of their segment, r[tau - 16 u - (15 - t)] for
multiplier *u*, and multiply it by c_{16 u + 15 - t} from a 16-entry constant
selection. Slot *t* so forms the branch sum of b = 15 - t with no multiplexer
on the sample side, and the 24 multipliers are busy every cycle (192 taps x 2
rails / 16 cycles). An adder tree per rail gives one branch sum a cycle. The
four branch sums of one n3 are complete when its smallest branch arrives, so
the first DFT step runs as each group completes. One complex multiplier takes
the eight nontrivial twiddles of a beat in eight cycles, followed by the second
DFT step and the leg rotation.

Verification
------------

``make -f dv/unit/chz_tree/unit.mk ROOT=$PWD unit-chz_tree`` (test
``chz_tree``) runs one data tree and one bank with the bound checkers
``dv/sva/gdf_chz_tree_sva.sv`` and ``dv/sva/gdf_chz_meas_sva.sv``. For every
width and primary it drives tones, compares the data legs with a
double-precision model of the quantized coefficients, and compares every
``w160`` word of the tone and random runs with an integer model of stage A. Its
last run on the data tree gave:

- error of every data leg at most -71.5 dB of a full-scale tone of the leg
  (target -60 dB), and at most -85.0 dB on ``w160`` (full scale 4 x 2047);
- every ``w160`` word equal to the integer model;
- tone gain within 0.077 dB of the nominal leg gain on every data leg;
- ``p20`` rejection of a tone 20 MHz away at least 51.65 dB (target 45 dB);
- every beat timestamp a multiple of its spacing, with the latencies of
  ``gdf_chz_lat.vh``.

``make -f dv/unit/chz_stage_a/unit.mk ROOT=$PWD unit-chz_stage_a``
(``chz_stage_a``, ``chz_stage_a_seed2``) runs ``gdf_chz_hb_const`` and
``gdf_chz_hb`` with the stage A parameters on uniform noise, full-scale signs,
a small signal on one rail with the other at full scale, and a full-scale
square wave. It compares the strobe in every cycle and both words once the
lines hold only post-reset samples, and in 40,000 cycles per seed all 19,716
outputs were equal. An eqy check of the two forms gave no result, because
internal words of the same name differ in width, so the equivalence rests on
these tests.

The tree checker asserts the strobe spacing and phase of each level, and that
every rotation code is none, up or down, nonzero only at the widths that allow
it. The bank checker asserts that ``valid`` is high exactly when the beat
timestamp is a multiple of 16, that the rotation index is zero at 20 MHz and
the phase otherwise, that the rotated sample, the branch sum and the twiddle
product never need bits above 13, 17 and 20, and that the line, the branch
sums and the bins read zero in the cycle after a ``clear``.
