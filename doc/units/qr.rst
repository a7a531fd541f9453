Sorted QR engine
================

``slv_qr`` takes a tile's channel matrix H and its four received vectors,
puts the layer columns in detection order, and produces the real-valued 8x8 upper
triangular R with a nonnegative diagonal, the four vectors z = Q^T c y in
symbol units and the column permutation. It accepts a tile every 40 cycles and
delivers the result exactly ``SLV_QR_LAT`` = 49 cycles after the start, for
every input. The decomposition follows section III.B of "A WiMAX/LTE Compliant
FPGA Implementation of a High-Throughput Low-Complexity 4x4 64-QAM Soft MIMO
Receiver": CORDIC micro-rotations, two per clock cycle, eight iterations and a
gain compensation, with the multi-dimensional steps built from parallel 2-D
Givens pairs as described below.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``slv_qr``
     - level and phase counters, rotation schedule, 4 x 8 complex working
       state, 32 pair rotators, output rounding, saturation and output registers
   * - ``slv_qr_sort``
     - input registers, scaling of y by the modulation constant, permutation
       of the channel columns and zeroing of inactive ones
   * - ``slv_qr_order``
     - Gram matrix, block shift, 2x2 and 3x3 minors, their comparisons and
       the detection order, in seven register stages
   * - ``slv_cordic_pair``
     - one pair rotator: quadrant pre-rotation, two micro-rotations, correction
       micro-rotation and gain compensation
   * - ``slv_cordic_dir``
     - the directions of one leader pair for the current cycle

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, asynchronous active-low reset of the control state and outputs
   * - ``qr_in_valid``
     - in
     - 1
     - tile start, at most once every ``SLV_LANE_PERIOD`` (40) cycles
   * - ``qr_in_h``
     - in
     - ``SLV_H_W``
     - H[r][l] at bits (r*4+l)*32, in-phase in the low 16 bits
   * - ``qr_in_y``
     - in
     - ``SLV_TILE_Y_W``
     - vector v, antenna a at bits (v*4+a)*32, same packing
   * - ``qr_in_layers``
     - in
     - 3
     - active layers, 1 to 4
   * - ``qr_in_mod``
     - in
     - 2
     - 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
   * - ``qr_out_valid``
     - out
     - 1
     - one cycle, ``SLV_QR_LAT`` cycles after ``qr_in_valid``
   * - ``qr_out_r``
     - out
     - ``SLV_R_FLAT_W``
     - R[i][j] at bits (i*8+j)*16, zero below the diagonal
   * - ``qr_out_z``
     - out
     - ``SLV_Z_TILE_W``
     - vector v, element i at bits (v*8+i)*18
   * - ``qr_out_perm``
     - out
     - 24
     - bits [3j+2:3j] give the original real column at sorted real position j

The inputs are sampled only in the cycle of ``qr_in_valid``. ``qr_out_r``,
``qr_out_z`` and ``qr_out_perm`` come from registers that change only in the
cycle of ``qr_out_valid`` and hold their values until the next one, so they
can be sampled in any cycle in between. Reset clears them to zero.

The permutation is given on real columns. Original real column 2l is the
in-phase and 2l+1 the quadrature column of layer l, and sorted real position
j is tree level j+1. The layer L at sorted position p gives real positions 2p
and 2p+1 the columns 2L and 2L+1, and every position at or above twice the
tile's layers holds its own index.

Formats
-------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Range
   * - H and y samples
     - 16 bits signed, 7 fractional (``SLV_SAMPLE_W``, ``SLV_SAMPLE_FRAC``)
     - ±256
   * - R
     - 16 bits signed, 7 fractional (``SLV_R_W``, ``SLV_R_FRAC``)
     - ±255.99, saturated
   * - z
     - 18 bits signed, 7 fractional (``SLV_Z_W``, ``SLV_Z_FRAC``)
     - ±1023.99, saturated
   * - working state
     - 25 bits signed, 10 fractional (``SLV_QR_WORK_W``, ``SLV_QR_WORK_FRAC``)
     - ±16384
   * - modulation constant c
     - unsigned, 12 fractional (``SLV_QR_SCALE_FRAC``)
     - 5793, 12953, 26545, 53405
   * - gain compensation
     - 9949 / 2^14 (``SLV_QR_GAIN_INV``, ``SLV_QR_GAIN_FRAC``)
     - 0.60724

Outputs are rounded half up and saturated to the symmetric range, so
-32768 and -131072 never occur and a negated R entry cannot overflow. The
working format holds the largest possible vector (every y code at full scale
times sqrt(170), times the CORDIC gain of 1.647) without overflow, so the
state never wraps.

Real row 2i is the in-phase and 2i+1 the quadrature part of complex row i.
Real column 2p is the in-phase and 2p+1 the quadrature part of the layer at
sorted position p. A complex R entry a + jb above the diagonal appears as
R[2i][2p] = a, R[2i][2p+1] = -b, R[2i+1][2p] = b and R[2i+1][2p+1] = a. The
diagonal entries are real, so R[2i][2i] = R[2i+1][2i+1] and R[2i][2i+1] = 0.

Detection order
---------------

The active layers are put in the V-BLAST order of zero-forcing successive
cancellation, chosen from the root down. The squared norm that layer l keeps
after the layers of a set S have been cancelled is det G[S+l] / det G[S],
where G = H^H H and G[S] is its principal submatrix on S. With n active
layers, sorted position n-1 (the root of the search) takes the layer whose
removal leaves the remaining set with the smallest Gram minor, which is the
layer with the largest post-cancellation norm. Positions n-2 down to 1 repeat
the rule on the layers left, and position 0 takes the last one. For
orthogonal columns of clearly different norms this is the order of
increasing column norm.

The order is computed in integers, and the model follows the same steps. In
the steps below ``>>`` is an arithmetic shift right (rounding towards minus
infinity) and every other operation is exact.

1. Columns of inactive layers (index at or above ``qr_in_layers``) are forced
   to zero. For every layer l the diagonal d_l is the sum over the four rows
   of the squares of the in-phase and quadrature codes of H[r][l] (at most 34
   bits). For every pair l < m the cross term g_lm = sum over r of
   conj(H[r][l]) H[r][m] has the real part
   sum(re_l re_m + im_l im_m) and the imaginary part sum(re_l im_m - im_l re_m),
   each 35 bits signed.
2. The block shift s is the bit length of (d_0 | d_1 | d_2 | d_3) minus 16,
   from -16 to 18. D_l = d_l >> s, A_lm = Re(g_lm) >> s and
   B_lm = Im(g_lm) >> s, where a negative s shifts left by -s, which is exact.
   D_l is 16 bits unsigned and A_lm and B_lm are 17 bits signed, so a weak
   channel keeps the same relative precision as a strong one.
3. For every pair l < m, P_lm = A_lm^2 + B_lm^2 and the 2x2 minor
   M_lm = D_l D_m - P_lm (35 bits signed).
4. For every triple i < j < k, with the narrowed values Mn = M >> 16,
   Pn = P >> 16, Tr = (A_ij A_jk - B_ij B_jk) >> 16 and
   Ti = (A_ij B_jk + B_ij A_jk) >> 16, the 3x3 minor is
   C_ijk = D_i Mn_jk - D_j Pn_ik - D_k Pn_ij + 2 (Tr A_ik + Ti B_ik).
   Tr and Ti are the real and imaginary parts of g_ij g_jk, so the last term
   is 2 Re(g_ij g_jk conj(g_ik)). Mn, Tr and Ti are 19 bits signed, Pn is 18
   bits unsigned and C fits 34 bits signed. The partial sums are formed
   without wrapping.
5. The minor of a set is C for three layers, M for two and D for one. S
   starts as the active layers. For p from n-1 down to 1, position p takes
   the layer l of S for which the minor of S without l is smallest, compared
   as signed values, because rounding can make a minor slightly negative.
   Equal minors are resolved towards the higher layer index, so the lower
   index ends nearer position 0. The layer is removed from S, and position 0
   takes the layer that remains.

Inactive layers keep their own index as their position and their columns are
forced to zero, so their R rows and columns are zero and their tree levels
are idle downstream. A ``qr_in_layers`` of 0 or above 4 is not legal. It is
handled deterministically: 0 gives n = 0 (every column zero, identity order)
and 5 to 7 give n = 4. A zero channel gives equal minors everywhere and so
the identity order. A zero or repeated column makes every minor that holds it
zero or nearly zero, so the order among such columns follows the rounding of
step 4 and the tie rule. Every order gives a correct R and z, and the
permutation is checked against the model. The rounding of step 4 can also
swap two layers whose minors lie within a few parts in 2^16 of each other,
which costs nothing measurable in detection.

The computation takes five more cycles in front of the rotations than the
norm ranking it replaced, which is included in ``SLV_QR_LAT``.

Decomposition
-------------

The working state holds four complex rows of eight entries: the sorted
channel in columns 0 to 3 and the four received vectors, multiplied by c
(sqrt(2), sqrt(10), sqrt(42) or sqrt(170)), in columns 4 to 7. Every
rotation is applied to the whole row, so z = Q^T c y is formed with R. Two
kinds of step are used:

- A phase step P(r, k) rotates row r by the angle of entry (r, k), which
  makes that entry real and nonnegative. Its eight (re, im) pairs rotate
  together.
- An elimination step E(a, b, k) is a real Givens rotation of rows a and b
  that moves the real entry (b, k) into (a, k). The real parts of the two
  rows form eight pairs and the imaginary parts another eight, and all
  sixteen follow the directions of the pair in column k.

Both kinds preserve the complex structure of the real-valued matrix, so the
real 8x8 R is exactly the real form of a complex R with a real diagonal. The
4-D and 3-D eliminations of the first two columns are split into 2-D steps on
disjoint row pairs, and the phase steps of the next column start on rows that
are already finished. Eight levels of five cycles result:

.. list-table::
   :header-rows: 1

   * - Level
     - Cycles after load
     - Steps
   * - 0
     - 1 to 5
     - P(0,0), P(1,0), P(2,0), P(3,0)
   * - 1
     - 6 to 10
     - E(0,1,0), E(2,3,0)
   * - 2
     - 11 to 15
     - E(0,2,0), P(1,1), P(3,1)
   * - 3
     - 16 to 20
     - E(1,3,1), P(2,1)
   * - 4
     - 21 to 25
     - E(1,2,1), P(3,2)
   * - 5
     - 26 to 30
     - P(2,2)
   * - 6
     - 31 to 35
     - E(2,3,2)
   * - 7
     - 36 to 40
     - P(3,3)

Each row takes at most one step per level. Its role (idle, phase, top or
bottom of an elimination), its partner row and its leader column are decoded
from the level one cycle ahead and registered. The pair rotator of row r,
column j works on (re, im) of entry (r, j) in a phase step. In an elimination
the top row's rotators work on the real parts and the bottom row's rotators on
the imaginary parts of both rows.

Rotation step
-------------

A step takes five cycles. The leader is the pair in the leader column, and
every other pair of the step follows the leader's directions:

- Cycle 1: if the leader's first coordinate is negative, every pair is first
  rotated by -90 degrees (second coordinate of the leader nonnegative) or +90
  degrees, which is exact. Micro-rotations 0 and 1 follow.
- Cycles 1 to 4: micro-rotations 2k and 2k+1. The first direction is the sign
  of the leader's registered second coordinate. The leader's intermediate
  second coordinate after the first micro-rotation is formed from registers
  by one adder, and its sign selects between the two results that every pair
  has already computed for both second directions.
- Cycle 5 (resolve): the correction micro-rotation with shift 8, its direction
  taken from the leader's registered sign, and the gain compensation by
  9949/2^14 (1/K of nine micro-rotations) in one sum of products. The
  leader's second coordinate is set to zero and its first coordinate to at
  least zero.

A double micro-rotation computes, for each pair (u, v) with directions s1 and
s2 (+1 for a nonnegative leader coordinate, else -1),
u'' = u + s1(v >> i) + s2(v >> i+1) - s1 s2 (u >> 2i+1) and
v'' = v - s1(u >> i) - s2(u >> i+1) - s1 s2 (v >> 2i+1),
with arithmetic right shifts. The resolve cycle computes
u' = ((u + s(v >> 8)) x 9949) >> 14 and v' = ((v - s(u >> 8)) x 9949) >> 14.
The model follows the same shifts and truncations.

No carry-save vectoring path is used. Every direction either comes from a
register or is the sign of one 25-bit sum of registered values, and that sign
only drives the final select of each pair. The deepest operation in a cycle is
a four-operand sum or the constant multiplication of the resolve cycle, and
synthesis of ``slv_qr`` alone at the slow corner closes the 2.713 ns clock
(see Results).

Row 3 is in its last step in cycles 36 to 40. In cycle 40 its resolve sum
includes the output rounding constant and goes straight to the output
registers, while rows 0 to 2 are rounded from the state. The result equals
rounding after the compensation, because both are the same floor of one
integer sum.

Schedule and latency
--------------------

.. list-table::
   :header-rows: 1

   * - Cycle after ``qr_in_valid``
     - Event
   * - 0
     - inputs registered
   * - 1
     - products of H for the Gram matrix, y times c
   * - 2
     - Gram sums d and g, diagonals of inactive layers cleared
   * - 3
     - block shift, D, A and B
   * - 4
     - D_l D_m and P, pair comparisons
   * - 5
     - 2x2 minors narrowed, products g_ij g_jk narrowed, comparisons within
       each triple
   * - 6
     - 3x3 products
   * - 7
     - comparisons of the 3x3 minors, order for each possible root
   * - 8
     - root selection, permutation and zeroing of inactive columns, working
       state loaded
   * - 9 to 48
     - levels 0 to 7
   * - 49
     - ``qr_out_valid``, R, z and permutation on the outputs

``SLV_QR_LAT`` is 49: 9 cycles for the detection order and permutation and 40
for the decomposition. The front stages are pipelined and the rotation
array is busy for exactly 40 cycles, so a tile that starts 40 cycles after the
previous one loads its state on the edge at which the previous tile's results
enter the output registers. A start less than 40 cycles after the previous one
is a protocol error. The later tile is then processed and the earlier one is
dropped without ``qr_out_valid``.

H, the layer count and the scaled y are not carried along the order pipeline.
They stay in the input and scaling registers, which change only at the next
start, and are read again in cycle 8. A start that breaks the spacing reloads
the working state in its own cycle 8, so the earlier tile, which may have
loaded mixed data, is dropped as described above.

Order pipeline
--------------

``slv_qr_order`` computes every minor that any layer count can need and every
comparison between them in parallel, so the last cycle only selects. A
candidate pair is decided by one comparison bit, strict in favour of the lower
layer, which gives the tie rule of the specification directly.

.. list-table::
   :header-rows: 1

   * - Position
     - Comparisons
     - Cycle
   * - root (four layers)
     - 6, each the sign of C of one triple minus C of another, formed as one
       sum of the ten products in 39 bits
     - 7
   * - next (three layers left)
     - 3 per triple, each the sign of M_jk - M_ik formed from D_l D_m and P
       in 36 bits
     - 5
   * - next (two layers left)
     - 1 per pair, D_m < D_l
     - 4

In cycle 7 the triple and pair bits give, for each of the four possible roots,
the complete order of the three layers left, and for fewer than four layers
the order of the active layers with inactive layers in place. In cycle 8 the
six root bits select one of the four, or the partial order is taken. The
3x3 minors are never formed as values. Only the diagonals of inactive layers
are cleared, which is all the block shift sees, because a cross term with an
inactive layer reaches no comparison that is used.

The widths follow from the legal code range and keep every step exact: d 34
bits, g 35, D 16, A and B 17, P 34, M 35, Mn and the narrowed triple products
19, Pn 18, and the products of step 4 at most 36 bits. The interval bound of
C is 37 bits, so the difference of two minors fits the 39-bit sum.

Zero and repeated columns need no special case. A zero leader gives the
directions of a zero sign (all positive), which rotates the other pairs by a
fixed angle and leaves a zero diagonal entry. Nothing depends on the reset
value of the working state.

Fixed-point formats
-------------------

The study compares the bit-exact model with a floating-point sorted QR of the
same quantized inputs on 4,000 tiles (16,000 vectors) of i.i.d. Rayleigh 4x4
channels with four layers per modulation. The R error is the RMS error
relative to the RMS of R, the Z error is the RMS error in symbol units, and
the symbol error rate (SER) is that of a hard ZF-SIC detector on z. The
signal-to-noise ratios (22, 29, 35 and 41 dB per receive antenna) put the
float SER near one percent. The table was produced by
``cd dv && python3 -m model.fixed_point_study`` (seed 4190, about 10 s).

.. list-table::
   :header-rows: 1

   * - Modulation
     - Variant
     - R error
     - Z error
     - SER fixed
     - SER float
   * - QPSK
     - hardware: 8 iterations and correction, R 16/7, Z 18/7
     - 0.0057
     - 0.0117
     - 0.0081
     - 0.0084
   * - QPSK
     - 8 iterations, no correction
     - 0.0084
     - 0.0191
     - 0.0080
     - 0.0084
   * - 16QAM
     - hardware
     - 0.0058
     - 0.0252
     - 0.0138
     - 0.0136
   * - 16QAM
     - 8 iterations, no correction
     - 0.0086
     - 0.0430
     - 0.0147
     - 0.0136
   * - 64QAM
     - hardware
     - 0.0056
     - 0.0493
     - 0.0199
     - 0.0176
   * - 64QAM
     - 8 iterations, no correction
     - 0.0084
     - 0.0848
     - 0.0215
     - 0.0176
   * - 64QAM
     - 10 iterations and correction
     - 0.0049
     - 0.0356
     - 0.0192
     - 0.0176
   * - 256QAM
     - hardware
     - 0.0057
     - 0.0996
     - 0.0276
     - 0.0229
   * - 256QAM
     - 8 iterations, no correction
     - 0.0084
     - 0.1696
     - 0.0343
     - 0.0229
   * - 256QAM
     - 6 iterations and correction
     - 0.0147
     - 0.3212
     - 0.0598
     - 0.0229
   * - 256QAM
     - 10 iterations and correction
     - 0.0049
     - 0.0714
     - 0.0268
     - 0.0229
   * - 256QAM
     - working fraction 8
     - 0.0158
     - 0.2560
     - 0.0699
     - 0.0229
   * - 256QAM
     - R 14/5, Z 16/5
     - 0.0104
     - 0.1000
     - 0.0332
     - 0.0229
   * - 256QAM
     - 12 iterations, R 18/9, Z 20/9
     - 0.0013
     - 0.0203
     - 0.0230
     - 0.0229

The script prints every variant for every modulation, and the rows left out
here follow the same pattern. The Z error grows with c, so 256-QAM is the limiting
case. It is set by the angle resolution of the iterations, not by the output
word: R 14/5 and Z 16/5 give the same Z error as 16/7 and 18/7 but a higher
SER, and only more iterations reduce it. The 16/7 R format, the 18/7 Z format
and eight iterations are kept, because 16/7 loses nothing against finer
outputs at eight iterations, and a fifth double step would need six cycles
per level (48 in all). The correction micro-rotation halves the Z error at no
cost in cycles. With it the fixed-point ZF-SIC SER is within 2% of float for
QPSK and 16-QAM, 13% above it for 64-QAM and 21% above it for 256-QAM. The
working fraction of 10 bits is needed: 8 bits doubles the 256-QAM SER.

Verification
------------

``dv/model/qr_model.py`` is the bit-exact model (``qr_tile``, ``qr_batch`` and
the bus helpers ``pack_h``, ``pack_y``, ``unpack_r``, ``unpack_z``,
``unpack_perm``). The unit test is run with
``cd dv && SLV_BUILD_DIR=/work/build/qr python3 -m pytest -q tests/unit/qr``
(about 40 s with the build). It compiles with assertions on and random initial
state, and the bound checker ``rtl/checkers/slv_qr_chk.sv`` is live.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``random_tiles``
     - 64 tiles (4 per layer count and modulation, seed 4101) back to back
       every 40 cycles. R, z and permutation equal the model bit for bit, the
       latency is 49 in every tile, outputs hold between results. The
       permutation equals the float V-BLAST order wherever the two best
       candidates of every decision differ by at least 1% of their
       post-cancellation power, which must hold for at least 80% of the
       tiles. R is upper
       triangular with a nonnegative diagonal, zero outside the active
       layers, and within 0.08 of the largest column norm plus 2 LSB of
       numpy.linalg.qr (signs made positive), with a mean relative error
       below 0.012. The norm of each z is within 1% plus 4 LSB of c times the norm of y.
   * - ``directed_tiles``
     - zero column, three equal columns, orthogonal columns of decreasing
       norm for 1 to 4 layers (active layers fully reversed), orthogonal
       columns of equal norm (identity order), zero channel, zero channel with
       3 layers, all codes at -32768, random full-scale codes (z saturates),
       rotated copies of one column. Bit-exact against the model, and the
       permutation equals the float V-BLAST order where that order is
       separated as above.
   * - ``spacing_and_hold``
     - 12 tiles at spacings of 40 to 69 cycles with random layers and
       modulation, bit-exact, with random data on the inputs between starts
   * - ``reset_mid_tile``
     - reset 24 cycles into a tile: no result for it, the next tile exact
   * - ``reset_clears_outputs``
     - R, Z, permutation and valid read zero in reset and after it before
       any tile, and again after a second reset that follows a tile

.. list-table:: Assertions of ``slv_qr_chk``
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_in_spacing``
     - ``qr_in_valid`` is followed by 39 cycles without it
   * - ``a_latency``, ``a_no_spurious_out``
     - ``qr_out_valid`` exactly ``SLV_QR_LAT`` cycles after ``qr_in_valid``,
       and only then
   * - ``a_diag_nonnegative``, ``a_lower_zero``
     - at ``qr_out_valid``, diagonal of R nonnegative, entries below it zero
   * - ``a_perm_complete``
     - every original real column appears exactly once in ``qr_out_perm``
   * - ``a_perm_inactive``
     - at ``qr_out_valid``, every real position at or above twice the tile's
       ``qr_in_layers`` holds its own index
   * - ``a_hold``, ``a_known``
     - outputs change only with ``qr_out_valid`` and are never unknown

Results
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - Latency
     - 49 cycles for every tile
     - unit test, all five tests
   * - Throughput
     - one tile every 40 cycles
     - ``random_tiles``
   * - Slow corner, balanced build
     - 2.713 ns met, 4 ps to spare on a rotation path, 216,579 cells (9,183
       registers), 24,406 um²
     - synthesis of ``slv_qr`` alone with ``syn/constraints.sdc`` and the
       slow-corner RVT libraries of the synthesis make include, layout
       estimated
   * - Order pipeline, balanced build
     - 88,217 cells (4,854 registers), 11,504 um², 21 ps to spare between
       its own registers (products g_ij g_jk)
     - the same synthesis of ``slv_qr_order`` alone
   * - Slow corner, speed build
     - shortest period 1.96 ns, set by the comparisons within a triple
     - the same synthesis of ``slv_qr`` with the speed goal

Place and route, the fast corner and equivalence checking were not run on
this unit.

Known limitations
-----------------

- At eight iterations the 256-QAM ZF-SIC symbol error rate is 21% above the
  float QR and the 64-QAM rate 13% above it (table above). The soft K-best
  search at the top level may see a similar loss at 256-QAM.
- The multi-dimensional Householder CORDIC of the reference is replaced by
  2-D Givens pairs on disjoint rows. The schedule uses all 40 cycles, so no
  cycle is left for a further pipeline register inside the unit.
- The design is large (about 217,000 cells per lane at the balanced goal).
  The 32 pair rotators, each of which computes both outcomes of the second
  direction, take most of it, and the order pipeline about 88,000 cells,
  mostly the 128 multipliers of the Gram products in cycle 1. The pipeline
  accepts a tile every cycle although tiles come every 40, but sharing the
  multipliers over cycles would lengthen the latency.

.. include:: qr_order_study.rst
