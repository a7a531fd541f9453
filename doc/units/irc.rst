Covariance unit
===============

An allocation can be detected with interference rejection combining (IRC).
Its channel packet then carries, ahead of each PRB's three tiles, the 4x4
covariance R of interference plus noise over the receive antennas. The
covariance unit ``slv_irc`` sits on the channel stream behind the channel
store's admission. For each PRB it loads the diagonal of R, factors it as
R = L L^H, and forms the whitening matrix W = 2^e L^-1 and the exponent e. It
multiplies the PRB's channel beats by W before the channel store writes them,
and writes W, e and the packet's allocation index into the write bank of the
whitening store. The RE whitening applies the same W to every data RE of the
PRB with the same product arithmetic. The lanes then detect whitened data,
whose noise has variance 2^(2e), so an IRC tile's noise reciprocal is
2^(-2e).

A packet that does not start with a covariance beat is a plain packet. Its
beats pass through the unit in the same cycle and unchanged.

All arithmetic below is exact integer arithmetic on the stated widths, and
every rounding and saturation is given, so W, e and the whitened samples can
be predicted bit for bit. The bit-exact model is ``dv/model/irc_model.py``.

Covariance format
-----------------

A covariance is sent as sixteen signed 16-bit codes in two beats, in the value
order that the whitening matrix also uses: the four real
diagonal entries (0,0), (1,1), (2,2), (3,3), then the real and imaginary part
of (1,0), (2,0), (2,1), (3,0), (3,1) and (3,2). Value ``k`` is at bits
``[16k+15:16k]`` of the pair, so beat 0 holds values 0 to 7 and beat 1 values
8 to 15. The entries above the diagonal are the conjugates and are not sent.

A code stands for ``code / 2^14 x 2^c`` in squared sample units, the units of
the packet's noise variance, where ``c`` is the PRB's covariance exponent
(``SLV_CEXP_W`` = 6 bits, two's complement, -32 to 31) in TUSER. The source
chooses ``c`` so that the largest diagonal code lies in [2^14, 2^15), rounds
every entry to the nearest code and saturates it to [-32768, 32767]. Off-diagonal
entries never exceed the largest diagonal entry, so they fit. The unit accepts
any ``c`` and any codes, and a source that does not normalize only loses
precision.

With samples of 7 fractional bits and noise variances from 2^-12 to 16, the
exponent range covers every covariance of the sample format. For interference
from 0 to 30 dB above the noise the largest diagonal entry keeps 15
significant bits.

Arithmetic
----------

Notation
~~~~~~~~

Codes are two's complement unless stated. For an integer ``v`` and a shift
``s``:

- ``rnd(v, s)`` is ``floor((v + 2^(s-1)) / 2^s)`` for ``s > 0``, which rounds
  half up (towards plus infinity), and ``v x 2^(-s)`` for ``s <= 0``;
- ``trunc(v, s)`` is ``floor(v / 2^s)`` for ``s > 0`` (an arithmetic shift)
  and ``v x 2^(-s)`` for ``s <= 0``;
- ``sat_n(v)`` clamps ``v`` to [-2^(n-1), 2^(n-1) - 1].

Complex values are pairs of codes with the same format. ``nv`` is the
packet's noise variance code (unsigned, 12 fractional bits), ``m`` and ``en``
the loading shift and enable of ``IRC_CTRL``, sampled when the PRB's second
covariance beat is taken.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Fraction bits
     - Range
   * - covariance code
     - 16
     - 14, times 2^c
     - [-2, 2) x 2^c
   * - accumulator words ``A``, ``λ``, ``φ``, ``d``, ``n``
     - 44
     - 34, in units of 2^g
     - never overflow
   * - factor entries ``L``
     - 20
     - 17, in units of 2^(g/2)
     - [-4, 4), saturated
   * - reciprocal square root mantissa ``y``
     - 19, unsigned
     - 18
     - [0.5, 1]
   * - seed ``s``
     - 14, unsigned
     - 13
     - (0.5, 1)
   * - working inverse ``V``
     - 22
     - 18
     - [-8, 8), saturated
   * - sums ``T`` of the forward substitution
     - 44
     - 35
     - never overflow
   * - whitening matrix ``W`` (``SLV_WM_W``, ``SLV_WM_FRAC``)
     - 16
     - 13
     - [-4, 4), saturated
   * - exponent ``e`` (``SLV_WEXP_W``)
     - 6
     - 0
     - -6 to 1
   * - samples, channel entries, whitened samples
     - 16
     - 7
     - [-256, 256), saturated

Exponent and working unit
~~~~~~~~~~~~~~~~~~~~~~~~~

Let ``p`` be the position of the leading one of ``max(nv, 1)``. The PRB's
exponent is

``e = floor((p - 12) / 2)``

so 2^(2e) lies in (nvar/4, nvar]. With R = nvar I the whitened noise has
variance 2^(2e) and W = 2^e nvar^(-1/2) I, whose diagonal lies in (0.5, 1], so
whitening never raises a sample above its plain value in that case. ``-2e``
lies in -2 to 12, inside the exponent range of the noise reciprocal.

The factorization runs in a working unit 2^g with an even ``g``:

``g = max(c - (c mod 2), 2e)``, ``t = g/2 - e``

where ``c mod 2`` is bit 0 of ``c``. ``t`` lies in 0 to 21. With ``g = 2e``
the noise variance lies in [1, 4) working units, and otherwise the largest
diagonal entry lies in [1, 4) working units.

Loading and floor
~~~~~~~~~~~~~~~~~

The covariance codes, the loading ``λ`` and the floor ``φ`` are placed in the
accumulator format:

- ``A_ij = trunc(code_ij, g - c - 20)`` for each real and imaginary part;
- ``λ = trunc(nv, g + m - 22)`` when ``en`` is set, else 0, which is 2^-m
  times the noise variance;
- ``φ = max(1, trunc(nv, g - 18))`` for ``nv > 0``, which is 1/16 of the
  noise variance, and ``φ = max(1, trunc(1, g - 22))`` for ``nv = 0``, the
  smallest noise variance of the format.

Factorization
~~~~~~~~~~~~~

For each column ``j`` = 0 to 3 in order:

1. pivot ``d_j = Re A_jj + λ - sum over k < j of (Re L_jk^2 + Im L_jk^2)``,
   exact;
2. if ``d_j <= φ``, then ``d_j = φ`` and the pivot counts as floored;
3. ``(y_j, k_j) = rsqrt(d_j)``, so that ``y_j / 2^18 x 2^(-k_j)`` is
   ``d_j^(-1/2)`` in the working unit;
4. for each row ``i > j``, the numerator
   ``n_ij = A_ij - sum over k < j of L_ik conj(L_jk)``, exact, and
   ``L_ij = scale_L(n_ij, y_j, k_j)`` for its real and imaginary part, where

   - ``u = sat_23(rnd(n, 15 + k))`` (19 fraction bits),
   - ``scale_L = sat_20(rnd(u x y, 20))``.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

``rsqrt`` takes a positive 44-bit word ``d`` and has no divide. It normalizes
``d`` into [1, 4) by an even shift, takes a seed from a constant table and
runs one Newton-Raphson step ``y = s (3 - x s^2) / 2``:

1. ``q`` is the position of the leading one of ``d``, ``k = floor((q - 34) / 2)``
   and ``x = trunc(d, 17 + 2k)``, 19 bits in [2^17, 2^19), that is [1, 4)
   with 17 fraction bits;
2. the table index is ``{1, x[17:10]}`` when ``x[18]`` is set and
   ``{0, x[16:9]}`` otherwise, and ``s`` is the table entry;
3. ``S = rnd(s^2, 7)`` (19 fraction bits);
4. ``P = x S`` (36 fraction bits);
5. ``C = trunc(3 x 2^36 - P, 16)`` (20 fraction bits, 22 bits unsigned);
6. ``y = min(rnd(s C, 16), 2^18)``.

The table has 512 entries of 14 bits. Entry ``i`` covers the interval
[a, b) of ``x`` with ``a = 1 + i/256`` and ``b = a + 1/256`` for ``i < 256``,
and ``a = 2 + (i - 256)/128`` and ``b = a + 1/128`` otherwise. It holds
``round(2^13 (a b)^(-1/4))``. The table is ``irc_model.SEED``. A power of four
gives ``y = 2^18`` exactly.

Forward substitution
~~~~~~~~~~~~~~~~~~~~

The working inverse ``V = 2^(-t) L^-1`` is formed column by column, each
column from the diagonal down:

1. ``V_jj = min(2^21 - 1, rnd(y_j, k_j + t))``, real;
2. for ``i > j``, ``T_ij = sum over k = j..i-1 of L_ik V_kj``, exact, and
   ``V_ij = scale_V(-T_ij, y_i, k_i)`` for its real and imaginary part, where

   - ``u = sat_25(rnd(-T, 15 + k))`` (20 fraction bits),
   - ``scale_V = sat_22(rnd(u x y, 20))``.

The sign is applied to the exact sum ahead of the first rounding. The stored
matrix is ``W = sat_16(rnd(V, 5))`` for every real and imaginary part. ``W``
stands for 2^e L^-1 of the loaded covariance in squared sample units, with 13
fraction bits. The unit outputs the pair (``W``, ``e``).

Whitening products
~~~~~~~~~~~~~~~~~~

The channel beats and the received vectors use one product. For a vector
``x`` of four complex samples, element ``r`` from antenna ``r``, row ``r`` of
``W x`` uses elements 0 to ``r`` only:

- ``acc_re = sum over k <= r of (Re W_rk Re x_k - Im W_rk Im x_k)``,
- ``acc_im = sum over k <= r of (Re W_rk Im x_k + Im W_rk Re x_k)``,
- ``x'_r = (sat_16(rnd(acc_re, 13)), sat_16(rnd(acc_im, 13)))``.

The products are exact 16 x 16 bit products with 20 fraction bits, and the
sums are exact. A received vector is one RE on the four antennas. For the
channel, column ``l`` of a tile's H (layer ``l``, element ``r`` from beat
``r``) is such a vector, so whitened beat ``r`` of a tile needs W's row ``r``
and beats 0 to ``r`` of that tile. The same W serves the PRB's three tiles
and every data RE of the PRB.

Noise reciprocal
~~~~~~~~~~~~~~~~

The noise reciprocal of an IRC tile is 2^(-2e) in the reciprocal format of the
channel store: mantissa ``0x8000`` and exponent ``-2e``. With nvar a power of
four (2^(2e) = nvar) and R = nvar I without loading, ``W`` is exactly 1.0
times the identity and the reciprocal equals the plain one, so the IRC path
and the plain path give the same LLRs bit for bit.

Hardware mapping
~~~~~~~~~~~~~~~~

The factorization of one PRB takes 92 real products and four reciprocal
square roots of three products each. No operand exceeds 25 bits and no
product exceeds 25 x 22 bits, so a few shared multipliers with a registered
output each take one product per cycle at 2.713 ns. Sums and roundings take
their own register stage. Along the longest chain of dependent steps a
column costs one cycle for the pivot sum and floor test, seven for the
reciprocal square root (normalization, seed and square, ``x S``, ``3 - P``,
``s C``, rounding), three for ``scale_L`` and one for the square of the next
row's new entry. Numerators and forward-substitution sums are formed in the
shadow of the next reciprocal square root, and the last row's ``scale_V`` and
the rounding to ``W`` add four cycles.

The factorization starts in the cycle in which the PRB's first tile beat is
taken. It places the covariance in the next cycle and adds the loading in the
cycle after that, and the step table ``slv_irc_sched.v`` (generated by
``dv/gen/gen_irc_sched.py``) then runs for 51 cycles. ``chol_busy`` is high
for the 53 cycles after the start, and W, e and the floored pivots are final
in the first cycle in which it is low again, 54 cycles after the start. That
is the cycle in which a good PRB in the drain takes them.

The RE product has two register stages. The first holds the 32 exact products
of ten complex entries (four real diagonal entries times two parts, six
complex entries times four). The second forms each part of each row as a sum
of at most seven products and the rounding constant, shifts by 13 and
saturates.

.. list-table:: Products per PRB
   :header-rows: 1

   * - Step
     - Products
     - Operand widths
   * - pivot squares
     - 12
     - 20 x 20
   * - numerators
     - 16
     - 20 x 20
   * - ``scale_L``
     - 12
     - 23 x 19
   * - reciprocal square roots
     - 4 x 3
     - 14 x 14, 19 x 19, 14 x 22
   * - forward-substitution sums
     - 28
     - 20 x 22
   * - ``scale_V``
     - 12
     - 25 x 19

Packets
-------

An IRC packet starts with a covariance beat (TUSER ``cov`` set on the
start-of-packet beat). For each PRB it carries the PRB's two covariance beats,
beat 0 then beat 1, and then the PRB's twelve tile beats (three tiles, beat
``r`` of a tile is antenna ``r``). The tile field of a covariance beat holds
the first tile index of the beat's own PRB, 3p for PRB p, and that of a tile
beat holds the index of its own tile. The packet's first tile index ``F`` is
the tile field of the start-of-packet beat. The other TUSER fields are
constant over the packet, except ``sop`` and, on covariance beats, ``cov``
and ``cexp``.

The unit emits the packet PRB by PRB in order, and every PRB of the packet
gives exactly twelve output beats. Output PRB ``k``, counted from 0, stands
for tiles ``F + 3k`` to ``F + 3k + 2``, which is PRB ``F/3 + k`` when ``F`` is
a multiple of 3. A good PRB leaves as its tile beats whitened with its W and
with ``irc_out_keep`` high. A dropped PRB leaves as twelve beats with
``irc_out_keep`` low, whose data is not defined, and pulses
``irc_ev_misplaced`` once. Covariance beats are consumed and never leave the
unit.

Framing
~~~~~~~

Within an IRC packet the unit keeps a current PRB ``k``, the next to be
emitted, whose first tile is ``E = F + 3k``, together with the covariance
beats and the tile beats taken for it. Emitting PRB ``k`` sends its twelve
output beats and makes PRB ``k + 1`` current with no beat taken. ``E`` is
compared at full width and is not limited to the 10 bits of the tile field.

A covariance beat whose tile field is ``T`` is handled in these steps:

1. If tile beats have been taken for the current PRB, that PRB is emitted as
   dropped.
2. If ``T`` is below ``E``, the beat names a PRB that has been emitted. It is
   discarded, and so is every tile beat that follows it up to the next
   covariance beat or start of packet.
3. Otherwise, while ``T`` is ``E + 3`` or more, the current PRB is emitted as
   dropped. This skips every PRB from the current one up to the named one.
4. The beat is then taken for the current PRB, for which ``E <= T <= E + 2``.
   The first covariance beat taken for a PRB gives values 0 to 7 and the
   exponent ``c``, and the second gives values 8 to 15. ``IRC_CTRL`` is
   sampled when the second is taken.

A tile beat that is not discarded is taken for the current PRB, however many
covariance beats were taken for it. Its tile field must be ``E + floor(t/4)``,
where ``t`` is the number of tile beats taken for the PRB before it, compared
at full width. The twelfth tile beat taken emits the PRB. A PRB emitted by
its twelfth tile beat is good when exactly two covariance beats were taken
for it, both with ``T = E``, every tile beat taken for it had the right tile
field, and ``E`` is a multiple of 3. It is then PRB ``E/3``. Every other
emitted PRB is dropped. Tile beats are checked only and never move the
framing, which is set by covariance beats alone.

TLAST ends the packet. On the twelfth tile beat of the current PRB it goes
out on that PRB's twelfth output beat. On any other beat, the beat is first
handled as above, and then the current PRB is emitted as dropped with
``irc_out_last`` on its twelfth output beat. No PRB after it is emitted. A
start of packet that arrives while an IRC packet has not yet ended with TLAST
emits the current PRB as dropped, without ``irc_out_last``, when a
covariance beat or a tile beat has been taken for it, and emits nothing
otherwise. The new packet then starts.

The factorization starts with the current PRB's first tile beat when two
covariance beats with ``T = E`` have been taken for it and ``E`` is a
multiple of 3, whatever the tile field of that tile beat. A floored pivot
pulses ``irc_ev_floor`` once, so the floored pivots of a PRB that is dropped
afterwards, for a wrong tile field, a covariance beat among its tile beats or
an early TLAST, are counted as well.

Damaged packets
~~~~~~~~~~~~~~~

The steps above give the following results for the damage that a source can
cause. PRB ``p`` is the current PRB.

.. list-table::
   :header-rows: 1

   * - Input
     - Result
   * - Tile beats where a pair is expected
     - They are taken as PRB ``p``'s tile beats, and PRB ``p`` is dropped.
       Tile beats past the twelfth are taken for PRB ``p + 1`` in the same
       way, so stray tile beats are counted as whole PRBs.
   * - One covariance beat, or three or more, naming PRB ``p``, then its
       tile beats
     - PRB ``p`` is dropped with its tile beats.
   * - A pair or a lone beat naming a later PRB ``q``
     - PRBs ``p`` to ``q - 1`` are dropped, and PRB ``q`` is current with the
       beats taken for it.
   * - A pair whose beat 1 names PRB ``p + 1``, then PRB ``p``'s tile beats
       and PRB ``p + 1``'s beats
     - PRB ``p`` is dropped without tile beats. PRB ``p + 1`` takes PRB
       ``p``'s tile beats and is dropped. PRB ``p + 1``'s own pair then names
       an emitted PRB and is discarded with its tile beats.
   * - A pair whose beat 1 names an emitted PRB, then PRB ``p``'s tile beats
     - Beat 1 is discarded with PRB ``p``'s tile beats, and PRB ``p`` is
       dropped when the next PRB's pair arrives.
   * - Beat 1 before beat 0
     - This is not detected. A covariance beat carries no beat number, so
       the PRB is good and its W is formed from the swapped values.
   * - A covariance beat after one to eleven tile beats of PRB ``p``
     - PRB ``p`` is dropped. A beat that names PRB ``p`` again then names an
       emitted PRB and is discarded with the tile beats after it, so that
       PRB ``p``'s beat 1 after its fourth tile beat drops PRB ``p`` only. The
       next PRB's pair starts PRB ``p + 1``.
   * - A start of packet after covariance beats or tile beats of PRB ``p``,
       before TLAST
     - PRB ``p`` is dropped, and the earlier packet's output has no TLAST.
   * - TLAST on a covariance beat or before the twelfth tile beat
     - PRB ``p`` is dropped and carries ``irc_out_last``.
   * - A first tile index ``F`` that is not a multiple of 3
     - Every PRB of the packet is dropped. Covariance beats are framed as
       above, so a source that names ``F + 3k`` has each PRB emitted once,
       and a beat naming ``3p`` below the current ``E`` is discarded.
   * - A covariance beat naming a PRB past 272
     - The PRBs up to it are skipped and dropped as for any later PRB. A
       good PRB past 272 is emitted whitened but is not written to the
       whitening store. A PRB whose tiles pass 1,023 is dropped, because its
       tile beats cannot carry their index, and once ``E`` passes 1,023 every
       covariance beat names an emitted PRB.
   * - A tile beat with another tile's index, or tile beats out of order
     - PRB ``p`` is dropped when its twelfth tile beat is taken.
   * - Beats of one tile out of order
     - This is not detected, because a tile beat carries its tile index but
       not its antenna.
   * - PRB ``p + 1``'s pair moved into PRB ``p``'s tile beats, with the
       rest of them after it
     - PRB ``p`` is dropped. PRB ``p + 1`` takes PRB ``p``'s last tile beats
       and is dropped for their tile fields. Its own last tile beats are then
       taken for PRB ``p + 2``, whose pair after them names an emitted PRB, so
       PRB ``p + 2`` is dropped too. Nothing is written at a wrong index.

Output and store
~~~~~~~~~~~~~~~~

Output TUSER is the TUSER of the packet's start-of-packet beat with ``sop`` on
the first output beat only and ``cov`` and ``cexp`` zero, so the tile field
of every output beat is ``F``. The channel store therefore frames the output
of an IRC packet as a plain packet, twelve beats per PRB. A good PRB's entry
{alloc, e, W} is written to the write bank (``ws_wr_en``) with the handshake
of its twelfth output beat, for PRBs below 273.

``irc_whole`` is high while the unit holds a good PRB below 273 that it took
whole, from the cycle after its twelfth tile beat is taken up to and
including the handshake of its twelfth output beat. ``irc_drain_slot`` is the
slot tag of the PRB in the drain, taken from its record. The channel store
holds the slot commit on both.

A pulse on ``irc_abandon`` (the commit or a retag) marks the current PRB as dropped when
a covariance beat or a tile beat has been taken for it. Its factorization
does not start after that, and it is emitted as a dropped PRB whatever beats
arrive for it later. A PRB with no beat taken is not affected. The pulse falls
in a cycle in which no input beat is offered.

A plain packet passes with ``irc_in_ready`` equal to ``irc_out_ready`` and its
beats unchanged with ``irc_out_keep`` high. Its first beat waits only while
the last PRB of an earlier IRC packet is still leaving. With the handshake of
row 0 of the packet's first tile, and of every tile whose index is a multiple
of 3, the PRB's valid bit in the write bank is cleared (``ws_clr_en``), for
tiles up to 818. Beats outside a packet pass unchanged, and the channel store
drops them as before.

An IRC packet's beats are held back (``irc_in_ready`` low) while a PRB is
whitened, at most ``SLV_IRC_PRB_CYCLES`` = 64 cycles per PRB, and while the
twelve beats of each skipped PRB leave. With the source always valid and the
sink always ready they are held 52 cycles per PRB. A dropped PRB leaves
without waiting for a factorization that it started, which runs on without a
reader. The first tile beat of the next PRB with its pair then waits until that
factorization has ended, because the engine factors one PRB at a time. A reset drops every beat held in the unit,
and beats are then taken as outside a packet until the next start of packet.

Ports
-----

``ws_wr_entry`` holds W's sixteen codes from bit 0 (``SLV_WS_WM_LSB``) in the
value order of section Covariance format, then ``e`` (``SLV_WS_EXP_LSB``) and
the packet's allocation index (``SLV_WS_ALLOC_LSB``), 266 bits in all.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, asynchronous reset (low)
   * - ``irc_in_valid``, ``irc_in_ready``, ``irc_in_last``
     - in, out, in
     - 1
     - admitted channel beats, handshake and packet end
   * - ``irc_in_data``
     - in
     - ``SLV_AXIS_W``
     - channel row or covariance beat
   * - ``irc_in_user``
     - in
     - ``SLV_CH_USER_W``
     - channel TUSER with ``cov`` and ``cexp``
   * - ``irc_load_en``, ``irc_load_shift``
     - in
     - 1, ``SLV_IRC_LOAD_SHIFT_W``
     - ``IRC_CTRL`` loading fields
   * - ``irc_abandon``
     - in
     - 1
     - the commit or a retag, which drops a partly taken PRB
   * - ``irc_out_valid``, ``irc_out_ready``, ``irc_out_last``
     - out, in, out
     - 1
     - tile beats to the channel store write
   * - ``irc_out_data``, ``irc_out_user``
     - out
     - ``SLV_AXIS_W``, ``SLV_CH_USER_W``
     - whitened or plain row and its TUSER
   * - ``irc_out_keep``
     - out
     - 1
     - low for a beat of a dropped PRB, which is not written but counts in
       the tile's beat sequence
   * - ``irc_whole``
     - out
     - 1
     - a good PRB below 273 taken whole is inside the unit
   * - ``irc_drain_slot``
     - out
     - ``SLV_SLOT_W``
     - slot tag of the PRB in the drain
   * - ``ws_wr_en``, ``ws_wr_prb``, ``ws_wr_entry``
     - out
     - 1, ``SLV_WS_AW``, ``SLV_WS_ENTRY_W``
     - whitening store write and valid bit set, write bank
   * - ``ws_clr_en``, ``ws_clr_prb``
     - out
     - 1, ``SLV_WS_AW``
     - valid bit clear, write bank
   * - ``irc_ev_floor``, ``irc_ev_misplaced``
     - out
     - 1
     - one pulse per floored pivot, one per dropped PRB

Precision
---------

The figures below are printed by ``make irc-study``, the fixed-point study
``dv/model/irc_study.py`` (seed ``STUDY_SEED``), which runs the bit-exact model
against numpy. Covariances are noise plus one to three Rayleigh interferers
whose summed power per antenna lies the stated amount above the noise, on the
interface format of the source rule above, with noise variance codes spread
over the whole format. The whitening error is
``max |W R W^H / 2^(2e) - I|`` over the entries, with R the loaded covariance
that the codes and the loading stand for.

.. list-table::
   :header-rows: 1

   * - Figure
     - Bound
     - Study
   * - reciprocal square root, over every mantissa code
     - 1.05 units of 2^-18, powers of four exact
     - 1.031, powers of four exact
   * - whitening error, interference 0 to 10 dB
     - 2^-9 (0.00195)
     - 0.00128
   * - whitening error, interference 10 to 20 dB
     - 2^-7 (0.0078)
     - 0.00398
   * - whitening error, interference 20 to 30 dB
     - 2^-5 (0.031)
     - 0.0161
   * - floored pivots for such covariances, loading off or 2^-4
     - none
     - none in 36,000
   * - raw BER of whitened max-log ML on the model's codes over that on
       floating-point whitening, 16-QAM, two layers, two interferers at 10,
       20 and 30 dB, 8,000 vectors per point
     - 1.10
     - 0.96 to 1.01

The whitening error at 30 dB is that of the exact W rounded to 13 fraction
bits (0.0144 in the same study), so the factorization's own words add little
to the storage format. The same vectors detected without IRC have a raw BER
of 0.016 to 0.43.

Identity covariance
~~~~~~~~~~~~~~~~~~~

With R = nvar I and loading off, the IRC path differs from the plain path
only by the scaling of H and y by W (between 0.5 and 1) and their rounding to
7 fraction bits, and by the exact noise reciprocal 2^(-2e). The bound below
holds for four layers over at least 200 random tiles per modulation, with
Rayleigh channels of rms amplitude 4.0 and SNRs (per-layer Es/N0 at each
receive antenna) of 15, 21 and 27 dB (16-QAM, 64-QAM, 256-QAM) varied by up to
3 dB, on the 8-bit port LLRs at LLR scales 1.0 (the study) and 2.0 (the
acceptance test). Outside those conditions it is not claimed. The study
figures below come from the same ``make irc-study`` run. Differences
reach the clip value where the K-best search keeps a different list, so the
bound is statistical. When nvar is a power of four the two paths are equal
bit for bit.

.. list-table::
   :header-rows: 1

   * - Figure
     - 16-QAM
     - 64-QAM
     - 256-QAM
   * - bound on the mean absolute difference
     - 1.0
     - 2.0
     - 3.0
   * - bound on the share of differences above 2
     - 3%
     - 8%
     - 20%
   * - bound on the share of LLRs of opposite nonzero sign
     - 0.5%
     - 0.5%
     - 0.5%
   * - study: mean absolute difference
     - 0.40
     - 1.07
     - 1.51
   * - study: share of differences above 2
     - 0.91%
     - 3.78%
     - 10.82%
   * - study: share of opposite signs
     - 0
     - 0.14%
     - 0.12%

With loading on, the whitened noise has variance 2^(2e) / (1 + 2^-m) against
the reciprocal 2^(-2e), so the IRC LLRs are smaller than the plain ones by
that factor and the bound above does not apply.

Verification
------------

The testbench drives ``slv_irc`` one cycle at a time. It keeps an offered beat
on the port until it is taken, and pauses the source and the sink at random.
Its sources give every covariance beat the first tile of the PRB it belongs
to, and every tile beat of an IRC packet its own tile. A transaction model fed with the accepted beats applies the steps of
section Packets and the arithmetic of ``dv/model/irc_model.py`` and predicts
every output beat (data compared on kept beats), every whitening store write
with its entry, every valid-bit clear and the number of pulses of each
event. Every beat of a plain packet is checked in each cycle it is offered:
``irc_out_valid`` high, ``irc_in_ready`` equal to ``irc_out_ready`` and the
output beat equal to the input beat. The first beat of a plain packet is
checked in its handshake cycle only, because it may wait for an IRC packet's
last PRB. For every written W the testbench forms ``W R W^H`` in numpy and
compares it with 2^(2e) I against the bound of section Precision for the
PRB's interference band.

Each directed framing test also checks the transaction model against the
written PRBs, the number of dropped PRBs and the number of emitted PRBs worked
out by hand from section Packets, and each of them except
``framing_swapped_pair`` gives other outputs than a rule that frames PRBs by
counting runs of covariance beats. Every test runs in its own simulation, as
the pytest case ``test_irc[<test>]``.

.. list-table:: Unit test results (``cd dv && python3 -m pytest -q tests/unit/irc``)
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``whitening_random``
     - 192 PRBs in eight packets, interference 0 to 30 dB over noise from one
       to three interferers, noise variances over the whole format, loading
       off, 20% pauses on each side, W bit-exact and within the bound
     - pass, worst whitening error 0.44 of its bound
   * - ``degenerate_covariances``
     - zero covariance, rank 1, 2 and 3 without noise, a negative diagonal
       entry, an indefinite matrix, and a zero covariance with nvar 0
     - pass
   * - ``rank_one_full_power``
     - three rank-1 covariances near full sample power with the noise
       variance code 1, whose floored pivots shift the window of ``scale_V``
       left by up to two bits
     - pass
   * - ``nvar_of_start_beat``
     - every beat after the start of packet with a noise variance 16 times
       smaller than the start beat's, W and e of the start beat's
     - pass
   * - ``loading_on_and_off``
     - four random covariances and a zero one with loading off and with
       ``m`` = 0, 4 and 15
     - pass
   * - ``plain_packets_pass``
     - plain packets between IRC packets, pass-through in the same cycle,
       valid-bit clears, a plain packet running past tile 818
     - pass
   * - ``misplaced_covariance``
     - a missing pair, runs of one and three, the next PRB's pair after five
       tile beats, thirteen tile beats, TLAST on tile beat 7 and on a
       covariance beat, a first tile index that is not a multiple of 3, then
       a good packet: nine dropped PRBs and ten writes
     - pass
   * - ``framing_sop_in_covariance_run``
     - a start of packet after beat 0 of a PRB, after a pair without tile
       beats, after a discarded beat and after five tile beats
     - pass
   * - ``framing_covariance_runs``
     - runs of one (beat 0 missing), three and four, a lone beat naming the
       PRB after a missing one, and a run whose third beat names the next PRB
     - pass
   * - ``framing_pair_names_two_prbs``
     - a pair whose beat 1 names the next PRB, and one whose beat 1 names an
       emitted PRB
     - pass
   * - ``framing_swapped_pair``
     - beat 1 before beat 0, and pairs whose beats carry different exponents
     - pass
   * - ``framing_covariance_among_tiles``
     - a PRB's beat 1 again after each of 1 to 11 tile beats with the rest of
       the tile beats after it, and the next PRB's pair after 3 and after 8
       tile beats
     - pass
   * - ``framing_first_tile_not_multiple_of_3``
     - first tile indices 211 and 241, named by tile steps and by 3p
     - pass
   * - ``framing_prb_past_272``
     - a pair naming PRB 300 after PRB 270, a packet at tile 1,020 whose
       second and third PRBs do not fit the tile field, and PRBs 270 to 273
     - pass
   * - ``framing_tile_index``
     - a pair moved into the previous PRB's tile beats, a tile beat with a
       wrong index, two tile beats exchanged, and a wrong index on the first
       tile beat of a zero covariance, whose four floored pivots count
     - pass
   * - ``framing_misplaced_second_beat``
     - PRB 11's beat 1 after its fourth tile beat in a packet of PRBs 10 to
       13, then a packet of another allocation on PRB 14, each written W
       compared with that of the PRB's own covariance
     - pass
   * - ``framing_tlast_on_first_tile_beat``
     - TLAST on the first tile beat of a PRB with its pair, in the middle and
       at the start of a packet, the next packet's first beat in the next
       cycle
     - pass
   * - ``framing_random_damage``
     - thirty packets, a quarter of them plain, the IRC ones with PRBs whole
       or with a run of one, a short run of tile beats, a pair naming another
       PRB, beat 1 among the tile beats, no pair, a run of three, a wrong tile
       index, an open end or an early TLAST, 20% pauses on each side
     - pass
   * - ``random_backpressure``
     - ten packets, plain and IRC, with full-scale channel codes in 30% of
       the PRBs, 50% source pauses and 60% sink pauses
     - pass
   * - ``reset_mid_packet``
     - reset after beat 20 of a three-PRB IRC packet, the rest of it passing
       as beats outside a packet, the next packet whole
     - pass
   * - ``prb_cycle_budget``
     - sixteen PRBs back to back with the sink always ready, at most
       ``SLV_IRC_PRB_CYCLES`` cycles of ``irc_in_ready`` low per PRB
     - pass, 1,066 cycles for 16 PRBs
   * - ``drop_after_start_budget``
     - a packet of one covariance beat with TLAST straight behind a PRB cut
       by TLAST on its first tile beat, then a good packet, each held at most
       ``SLV_IRC_PRB_CYCLES`` cycles
     - pass, the one-beat packet held 12 cycles and the good packet 39
   * - ``loading_changes_mid_packet``
     - twelve PRBs while IRC_CTRL is rewritten at random in 5% of the cycles,
       each PRB whitened with the value at its second covariance beat
     - pass
   * - ``store_port_timing``
     - IRC and plain packets, ``ws_wr_en`` in the handshake cycle of the PRB's
       twelfth output beat and ``ws_clr_en`` in that of row 0
     - pass
   * - ``abandon_partly_taken_prb``
     - ``irc_abandon`` after the first covariance beat, the pair, one and
       eleven tile beats, at a PRB boundary and after TLAST, with the rest of
       each packet sent afterwards, 20% pauses on each side: five dropped PRBs
       and sixteen writes against the transaction model with the abandon
       applied
     - pass
   * - ``plain_after_irc_budget``
     - a plain packet directly behind an IRC packet of two PRBs, source always
       valid and sink always ready, its first beat held at most
       ``SLV_IRC_PRB_CYCLES`` cycles
     - pass, held 62 cycles
   * - ``engine_any_input`` (``test_irc_chol.py``)
     - 4,000 factorizations of ``slv_irc_chol`` alone, with codes, exponents,
       noise variances and loading drawn from the whole of their formats, W,
       e and the floored pivots compared with the model
     - pass
   * - ``test_irc_planted[<fault>]`` (``test_irc_planted.py``)
     - the six planted faults of section Checkers, each on a copy of
       ``rtl/``, stopped by its named assertion
     - pass
   * - ``test_frame_model_plain_clears``, ``test_frame_model_misplaced_counts``,
       ``test_frame_model_framing_cases``
     - the transaction model's clears and drop counts on fixed packets, and
       on each directed framing stimulus
     - pass

Checkers
~~~~~~~~

Each sub-unit has a checker of its own in ``rtl/checkers/``, bound to it by
the file's bind line. The tests in ``dv/tests/unit/irc`` and
``dv/tests/unit/irc_whiten`` bind the checkers of the modules they build, and
``rtl/slv_sim.f`` binds all of them in the top-level runs. The channel store's
unit test binds only ``slv_irc_chk.sv``, and the ingest's unit test, which
builds ``slv_irc_whiten``, binds none of them.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Main assertions
   * - ``slv_irc_chk.sv``
     - ``slv_irc``
     - plain beats pass unchanged, a PRB's beats are all kept or all
       dropped, ``a_prb_budget``, store writes and clears, a start only with
       the engine idle and its result free, ``a_cov_stable``, a good PRB's
       result reserved until it is taken, a dropped PRB's beats offered in
       every cycle of its drain (``a_drop_offered``), an abandoned PRB
       dropped
   * - ``slv_irc_chol_chk.sv``
     - ``slv_irc_chol``
     - idle in reset, a start only when idle, the covariance placed in the
       cycle after the start, ``chol_busy`` high for exactly 53 cycles, W and
       e held while idle, a floored pivot only while busy, W's diagonal
       nonnegative
   * - ``slv_irc_rsqrt_chk.sv``
     - ``slv_irc_rsqrt``
     - idle in reset, y and its row exactly five cycles after each pivot and
       at no other time, y at most 1.0
   * - ``slv_irc_wcol_chk.sv``
     - ``slv_irc_wcol``
     - idle in reset, each column and its tag out exactly three cycles after
       it came in and at no other time
   * - ``slv_irc_whiten_chk.sv``
     - ``slv_irc_whiten``
     - idle in reset, each RE and its tag out exactly two cycles after it
       came in and at no other time, an RE unchanged with the whitening off

The covariance register changes at the end of the cycle in which a beat is
taken, and the factorization reads it in the cycle after its start, so a
covariance beat may be taken in that cycle. ``a_cov_stable`` therefore
requires the register to hold its value from the start cycle into the next
one, and ``a_place_after_start`` of the factorization's checker fixes the
cycle of the read.

``test_irc_planted.py`` plants one fault in a copy of ``rtl/`` for each row
below, runs the named test on the copy and requires it to stop in the named
assertion first.

.. list-table::
   :header-rows: 1

   * - Fault
     - Change
     - Test
     - Stopped by
   * - ``covariance_written_at_start``
     - the first tile beat is also written into the covariance register
     - ``prb_cycle_budget``
     - ``a_cov_stable``
   * - ``dropped_prb_waits_for_engine``
     - a dropped PRB's drain waits while the engine is busy
     - ``drop_after_start_budget``
     - ``a_drop_offered``
   * - ``engine_third_load_cycle``
     - a third load cycle, which delays W by a cycle but leaves it unchanged
     - ``engine_any_input``
     - ``a_busy_cycles``
   * - ``rsqrt_valid_skips_a_stage``
     - the fourth valid flag of the reciprocal square root taken from the
       second
     - ``engine_any_input``
     - ``a_y_from_pivot``
   * - ``column_valid_skips_a_stage``
     - the second valid flag of the column product taken from the input
     - ``prb_cycle_budget``
     - ``a_out_from_in``
   * - ``whitening_valid_set_in_reset``
     - the RE whitening's output valid flag set by reset
     - ``test_irc_whiten``
     - ``a_reset_idle``

The earlier form of ``a_cov_stable`` forbade a covariance beat in the cycle
after a start. The legal stream of ``framing_tlast_on_first_tile_beat`` failed
it, while the first fault above passed it in a run of ``prb_cycle_budget``
and was found only by the comparison with the transaction model at the end of
the test.

Among the assertions of ``slv_irc_chk.sv``, a PRB abandoned by ``irc_abandon``
is always emitted as dropped.

Accuracy study
--------------

The accuracy part of the interference rejection acceptance test misses its
BER ratio limit of 1.25 at two points, both with interference 30 dB above the
noise at the highest SNR: 64-QAM at 27 dB (58 against 44 errors, 1.318) and
256-QAM at 33 dB (51 against 40 errors, 1.275). ``make irc-accuracy-study``
(``dv/model/irc_accuracy_study.py``, 6 to 11 minutes on three processes)
runs these points on ten times the test's sample in the models and splits the
loss between the whitening, the lane and the search.

Method
~~~~~~

The vectors are drawn as the acceptance test draws them, from its seeds (4702
for 64-QAM, 4703 for 256-QAM) with its channels, interference, noise and
covariances, and the draw of the test's nine allocations is repeated ten
times from the same generator. The first draw is the acceptance sample, and
each point has 20,160 vectors in 280 PRBs. Each point is detected four ways:

1. the bit-exact lane model on the bit-exact whitening of
   ``dv/model/irc_model.py``, which is the design;
2. the bit-exact lane model on floating-point whitening, with W = 2^e L^-1
   from the Cholesky factor of the same coded covariance, applied in floating
   point and rounded half up and saturated to the sample format, as the
   whitening products round;
3. the floating-point search of the lane (real SQRD order, K=10, the best
   discarded path of each level completed) after floating-point whitening with
   the true covariance;
4. the test's reference, the floating-point K=64 search after the same
   whitening.

Ways 1 and 2 are scored by the signs of the 8-bit LLRs, a zero counting as an
error, and ways 3 and 4 as the acceptance test scores them. As a control, the
20 dB allocation of each test is run with its highest SNR moved to that of the
30 dB point (27 and 33 dB). Its draws do not depend on the SNR, so it sees the
channels, symbols, noise and interference of the 20 dB acceptance point
scaled, and that acceptance point (26 and 32 dB) is run as well. The test's
other points, its 16-QAM run and its 10 dB allocations are not run.

The interval after each ratio to way 4 is the exact 95% interval of a ratio
of two independent Poisson counts. It leaves out that the ways see the same
vectors and that errors come in bursts. The comparison of way 1 with way 2
is given as a 95% percentile interval of a paired bootstrap over the PRBs
(4,000 draws, seed ``SEED_BOOTSTRAP``), which holds both.

On the first draw, ways 1 and 4 give 58 and 44 errors at 64-QAM and 51 and
40 at 256-QAM, the figures that the acceptance test measured on the RTL.

Results
~~~~~~~

.. list-table:: Ten-times sample, errors and in brackets the ratio to way 4 and its interval (``make irc-accuracy-study``)
   :header-rows: 1

   * - Point
     - 4 float K=64
     - 1 lane, fixed-point W
     - 2 lane, float W
     - 3 float K=10
     - 1 against 2
   * - 64-QAM, 30 dB, 27 dB
     - 652
     - 726 (1.11, 1.00 to 1.24)
     - 713 (1.09, 0.98 to 1.22)
     - 655 (1.00, 0.90 to 1.12)
     - 1.018 (0.99 to 1.06)
   * - 64-QAM, 20 dB, 27 dB
     - 406
     - 433 (1.07, 0.93 to 1.22)
     - 432 (1.06, 0.93 to 1.22)
     - 406 (1.00, 0.87 to 1.15)
     - 1.002 (0.98 to 1.02)
   * - 64-QAM, 20 dB, 26 dB
     - 648
     - 694 (1.07, 0.96 to 1.19)
     - 702 (1.08, 0.97 to 1.21)
     - 648 (1.00, 0.90 to 1.12)
     - 0.989 (0.96 to 1.01)
   * - 256-QAM, 30 dB, 33 dB
     - 967
     - 1,088 (1.13, 1.03 to 1.23)
     - 1,090 (1.13, 1.03 to 1.23)
     - 1,003 (1.04, 0.95 to 1.13)
     - 0.998 (0.95 to 1.05)
   * - 256-QAM, 20 dB, 33 dB
     - 512
     - 541 (1.06, 0.93 to 1.19)
     - 538 (1.05, 0.93 to 1.19)
     - 512 (1.00, 0.88 to 1.13)
     - 1.006 (0.98 to 1.03)
   * - 256-QAM, 20 dB, 32 dB
     - 812
     - 824 (1.01, 0.92 to 1.12)
     - 837 (1.03, 0.93 to 1.14)
     - 812 (1.00, 0.91 to 1.10)
     - 0.984 (0.96 to 1.01)

The points are named by modulation, interference above the noise and SNR. The
study also prints three figures that split the rest of the lane's loss. Way 3
on the coded covariance gives 684 errors at 64-QAM (1.044 times way 3,
bootstrap 1.01 to 1.09) and 998 at 256-QAM (0.995, 0.97 to 1.02), and 0.998 to
1.001 times way 3 at the 20 dB points. Scored by the signs of its internal
LLRs ahead of the rounding to 8 bits, way 1 makes 696 and 1,037 errors at the
two 30 dB points against 726 and 1,088, with 49 and 98 zero LLRs. At 30 dB the
covariance codes hold the noise variance in 4 to 33 LSBs (16 in the median),
against about 130 at 20 dB, because the largest diagonal entry sets the
exponent.

Findings
~~~~~~~~

The fixed-point whitening costs nothing that the sample can show. Way 1
against way 2 is 1.018 and 0.998 at the two points, with bootstrap intervals
that hold 1.0, and 0.98 to 1.01 at the controls. With 3 fraction bits fewer in
W (``irc_accuracy_study.py --points miss --formats WM_FRAC=10``), which the
study changes in its own processes only, it is 1.011 and 0.988, so no word
length or exponent of the whitening needs changing for accuracy. The
floating-point K=10 search gives 1.00 and 1.04, so the search alone does not
miss either.

On the ten-times sample the design gives 1.11 and 1.13, within the limit. The
acceptance sample has only 44 and 40 reference errors, and its intervals (0.88
to 2.00 and 0.83 to 1.98) hold both these figures and the measured 1.318 and
1.275. Taken one draw at a time, the ten draws of the acceptance size give
1.00 to 1.32 at 64-QAM and 0.96 to 1.42 at 256-QAM, two of them over 1.25 at
each point, and one of the ten at the 64-QAM control. The two misses are thus
the spread of a sample of about 40 reference errors. The lane's excess of 11
to 13% at 30 dB, against 1 to 7% at 20 dB, is made of 4 to 5% for the rounding
of the LLRs to 8 bits, 2 to 4% for the lane's QR and search arithmetic, and at
64-QAM 4% for the 16-bit covariance codes.
