Real-valued sorted QR plan
==========================

This chapter records the plan of a real-valued sorted QR engine. The plan is
not built, because the last cycle of its rotation steps does not close
2.713 ns within the latency limit of 52 cycles, and because its rotation
arrays alone are estimated at about 3.9 million cells per lane. That is about
18 times today's engine of 217,000 cells and would take the whole design to
about 13.4 million cells. The engine in use is the one of the chapter Sorted
QR engine. The plan is held until a plan near today's area is found.

In the plan, ``slv_qr`` decomposes the tile's real-valued 8x8 channel with
the columns in real SQRD order (the active real column with the smallest
residual norm first, so the strongest is left for the root of the search). It
delivers R with a nonnegative diagonal, the four vectors z = Q^T c y and a
permutation of the eight real columns. A tile is accepted every 40 cycles and
the result appears exactly ``SLV_QR_LAT`` = 52 cycles after the start. The
rotations follow section III.B of "A WiMAX/LTE Compliant FPGA Implementation
of a High-Throughput Low-Complexity 4x4 64-QAM Soft MIMO Receiver": 4-D and
3-D Householder CORDIC steps and conventional 2-D Givens steps, each built
from shift-and-add micro-rotations, annihilate several entries of a column in
one pass.

The order is computed by a front end that runs ahead of the rotation array.
The array keeps the columns in their original order, takes the leader column
of each step by multiplexer and permutes the R columns at the output.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Block
     - Content
   * - front end
     - input registers, Gram matrix and pivoted Schur complement on one bank
       of 64 shared multipliers, y times c on 32 multipliers of its own,
       pivot registers
   * - main array
     - 8 x 12 working state, steps 1 to 6 of every tile
   * - tail array
     - 3 x 12 working state for rows 5 to 7, steps 7 and 8
   * - output
     - holding registers for rows 0 to 4, the permutation and pivots 5 and
       6, column permutation, sign of the last diagonal entry, rounding,
       saturation and output registers

Interface
---------

The ports are those of the complex engine, with the permutation widened to
the eight real columns.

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
     - ``SLV_PERM_W`` (24)
     - bits [3j+2:3j] give the original real column at sorted position j

Real row 2i is the in-phase and 2i+1 the quadrature part of antenna i. Real
column 2l is the in-phase and 2l+1 the quadrature column of layer l, so
Hr[2i][2l] = Re H[i][l], Hr[2i][2l+1] = -Im H[i][l], Hr[2i+1][2l] = Im H[i][l]
and Hr[2i+1][2l+1] = Re H[i][l]. The inputs are sampled only in the cycle of
``qr_in_valid``. The outputs change only in the cycle of ``qr_out_valid`` and
hold until the next one. Reset clears them to zero.

Two units take the real permutation. The soft-output unit maps bits by real
column, and the quality statistics unit forms each layer's SINR from the R
diagonal at the two real positions that hold the layer's columns.

Formats
-------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Range
   * - H and y samples
     - 16 bits signed, 7 fractional
     - ±256
   * - R
     - 16 bits signed, 7 fractional, unchanged
     - ±255.99, saturated
   * - z
     - 18 bits signed, 7 fractional, unchanged
     - ±1023.99, saturated
   * - working state
     - 30 bits signed, 14 fractional
     - ±32768
   * - modulation constant c
     - unsigned, 12 fractional
     - 5793, 12953, 26545, 53405
   * - compensation G_n
     - unsigned, 16 fractional
     - 48334, 37270, 29659 for n = 2, 3, 4
   * - Gram matrix G
     - diagonal 34 bits unsigned, off-diagonal sums 35 bits signed
     - exact
   * - Gram entries of the order (E)
     - diagonal 16 bits unsigned, others 17 bits signed
     - block-scaled per step
   * - Schur products and differences (F)
     - 34 bits signed
     - exact

H is loaded as code x 2^7. A vector element is loaded as
(y code x c code) >> 5, which is y c with 14 fractional bits, truncated. The
largest vector norm is 256 x sqrt(8) x sqrt(170) = 9,441 and the largest
growth inside a 4-D step is 2.2096 (the product of the micro-step scales), so
no value reaches 2^15 and the state never wraps.

Outputs are rounded half up, (v + 2^6) >> 7, and saturated to the symmetric
ranges, so -32768 and -131072 never occur.

Input range
-----------

The plan is defined for inputs inside this range:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Limit
   * - norm of every real column of Hr (the norm of the layer's column of H)
     - below 256
   * - norm of c y for every vector
     - below 1,024
   * - norm of y, QPSK, 16-QAM, 64-QAM, 256-QAM
     - below 724.0, 323.8, 158.0, 78.5

Inside the range every R entry is bounded by the norm of its column, and
every z entry by the norm of z, which equals the norm of c y to within the
rounding of the steps. Neither output saturates there. Outside the range the
affected R and z entries saturate and the norm of z falls below that of c y,
but the working state still never wraps.

Column order
------------

The order is real SQRD over the 2n active real columns (n = ``qr_in_layers``)
and uses only integer operations. In the steps below ``>>`` is an arithmetic
shift right, a negative shift moves left (exactly), and bit length is that of
a nonnegative integer (0 for 0).

1. Real columns 2n to 7 are forced to zero. G = Hr^T Hr is formed exactly
   from the codes. Its diagonal is G[2l][2l] = G[2l+1][2l+1] = d_l (34 bits
   unsigned), and G[2l][2l+1] = 0. An off-diagonal entry is a sum of eight
   products of up to 2^30 and needs 35 bits signed.
2. Pivot 0 is the active real column with the smallest diagonal of G. Equal
   values go to the lower column index, so pivot 0 is always the in-phase
   column of the weakest active layer (the lower layer on equal norms).
3. The block shift is s = bit length(max of the eight diagonals) - 16, and
   E = G >> s. With Cauchy-Schwarz every off-diagonal entry then fits 17
   bits and no limit is needed.
4. Pivot p is closed. If E[p][p] > 0, every entry between two open columns
   becomes F[i][j] = E[i][j] E[p][p] - E[i][p] E[p][j] (34 bits signed). If
   E[p][p] = 0 the open entries are kept, F = E. Entries of closed columns are
   set to zero.
5. Negative diagonal entries of F are set to 0 (rounding can make them
   slightly negative). The shift is s = bit length(largest open diagonal) - 16,
   and E = F >> s, with the off-diagonal entries limited to ±65535. The
   diagonal then fits 16 bits unsigned.
6. The next pivot is the open column with the smallest diagonal of E, equal
   values going to the lower index. Steps 4 to 6 repeat until one active
   column is open, which takes sorted position 2n - 1.
7. Real columns 2n to 7 keep their own positions.

The bit length of the largest of several nonnegative values is that of their
bitwise OR, which is how it is formed. Only comparisons within one step are
made, so the common positive factor of the fraction-free update never
matters. The order is a deterministic function of the codes and the layer
count, also for zero, repeated and singular columns, and every order gives a
correct R and z.

The order follows the residual norms only while the smallest active diagonal
of G is above the largest times 2^-16. Below that, the weak diagonals become
0 in E. Pivot 0 is still the weakest column, because it is taken from the
exact diagonal, but the other columns whose diagonals became 0 follow in
index order ahead of the strong ones. With orthogonal layers (DFT columns) of
amplitudes 15000, 40, 30 and 20 in codes the order is 6 2 3 4 5 7 0 1, not
the reversal 6 7 4 5 2 3 0 1.

Rotation step
-------------

A step works on disjoint groups of 2, 3 or 4 rows. Each group has a leader
row (listed first in the schedule) and a leader column, the original real
column at the group's sorted position k. The leader column's entries of the
group form the vector (x_0, ..., x_{n-1}), x_0 in the leader row. Every
column of the group's rows, the four vectors included, follows the leader's
directions, so whole rows are rotated.

The micro-step with shift i is a scaled Householder CORDIC step, the product
of a reflection on u = (1, s_1 2^-i, ..., s_{n-1} 2^-i) and the reflection of
the first coordinate. It rotates by 2 atan(sqrt(n-1) 2^-i) and scales every
row by K_i = 1 + (n-1) 2^-2i. For n = 2 it is a double-angle 2-D Givens
micro-rotation. Every shifted value is rounded half up on its own:
rs(v, q) = (v >> q) + ((v >> (q-1)) & 1) for q >= 1 and rs(v, 0) = v, with
``>>`` an arithmetic shift right. With a = rs(v, i-1), b = rs(v, 2i-1) and
e = rs(v, 2i), each entry of a column becomes the sum of these terms:

.. list-table::
   :header-rows: 1

   * - Row
     - n = 2
     - n = 3
     - n = 4
   * - leader
     - v_0 - e_0 + s_1 a_1
     - v_0 - b_0 + s_1 a_1 + s_2 a_2
     - v_0 - e_0 - b_0 + s_1 a_1 + s_2 a_2 + s_3 a_3
   * - other j
     - v_j - e_j - s_j a_0
     - v_j - s_j a_0 - s_j s_k b_k
     - v_j + e_j - s_j a_0 - s_j (s_k b_k + s_m b_m)

Here k and m are the other non-leader rows. A term is a sign times a rounded
shift of one registered entry, so each entry is an exact integer sum of terms.

Cycles 1 to 5 each apply the micro-steps with shifts 2c-1 and 2c as one sum
(a merged pair). Each term sigma_2 rs(v'_m, q_2) of the second micro-step,
where v' is the result of the first, is replaced by the terms
sigma_2 sigma_1 rs(v_p, q_1 + q_2), one for every term sigma_1 rs(v_p, q_1) of
row m in the first micro-step. The pair therefore uses only registered
values, and no intermediate result is formed or rounded. Note that
rs(v, q_1 + q_2) is not the same as rs(rs(v, q_1), q_2), so a model must
expand the terms and cannot apply the two micro-steps in turn.

.. list-table::
   :header-rows: 1

   * - Group
     - Terms per entry, leader row
     - Terms per entry, other rows
   * - 2 rows
     - 9
     - 9
   * - 3 rows
     - 14
     - 10
   * - 4 rows
     - 33
     - 26

The first direction of row j is s_j = +1 if the registered x_j >= 0, else -1.
The second direction t_j is the sign, taken the same way, of the leader
column's first micro-step result in row j (the exact sum of its terms in the
table above). Both are exact, so the rotation converges as the sequential
CORDIC does.

A step then runs as follows:

1. If the leader column's x_0 < 0, the leader row is negated exactly. This
   reflection replaces the usual quadrant rotation and leaves every starting
   angle within 90 degrees, inside the range of the iterations.
2. Merged pairs with shifts (1, 2), (3, 4), (5, 6), (7, 8) and (9, 10) in
   cycles 1 to 5.
3. In cycle 6 (resolve), the correction micro-step with shift 11, its
   directions from the registered signs, and the compensation: every entry
   becomes (w G_n) >> 16, where w is the exact result of the correction
   micro-step and G_n = round(2^16 / product of K_i for i = 1 to 11).
4. The leader column's entries of the non-leader rows are set to zero.

Every row leaves a step with unit scale, so rows from groups of different
sizes can meet in a later step without further correction. Idle rows are not
touched. Entries that are zero in every row of a group stay exactly zero,
which keeps R upper triangular.

After step 8, if row 7's entry in the leader column of sorted position 7 is
negative, row 7 is negated before the output rounding (the output is then
((-v) + 2^6) >> 7). The output R[k][j] is row k's entry in the original
column at sorted position j for j >= k, and zero below the diagonal.
z[v][k] is row k's entry in vector column v.

Cycle timing
------------

The estimates below use these figures for the slow corner:

.. list-table::
   :header-rows: 1

   * - Element
     - Delay (ps)
   * - register clock-to-q and setup
     - 120
   * - 3:2 compressor level
     - 120
   * - 2:1 multiplexer, or a sign select (XOR and carry-in bit)
     - 60
   * - XNOR of two registered signs
     - 40
   * - 30-bit carry-propagate add, or the sign of a 30-bit sum
     - 1,000
   * - 26-bit add or sign (leader column, below 2^11 in value)
     - 970
   * - 46-bit add
     - 1,100

A tree of h rows in its deepest bit column takes the number of 3:2 levels
that reduce h to 2 (3 levels for 5 or 6 rows, 5 for 10, 8 for 36, 10 for
66). Every term brings one extra bit into the tree for its rounding and sign,
so a sum of N terms has a column of height 2N.

Two exact micro-steps in series, each a sign, a tree and an add, need about
2 x (60 + 360 + 1,000) + 120 = 2,960 ps. The merged pair removes the add
between them, but t_j is known only after a sign of a 26-bit sum
(40 + 60 + 600 + 970 = 1,670 ps for a 4-row group), and every follower term
that depends on t must still pass a tree and a 30-bit add after it.
Predicting t from sign(v_j - s_j a_0) alone is fast (about 1,030 ps) but
fails the accuracy rule by far (table in Fixed-point study), because in
cycles 1 and 2 the neglected terms are as large as the value itself.

The planned array therefore splits every row into two parts:

- Leader unit. The leader column's entry of each row is held exactly
  (26 bits). It computes t and, for each of the 2^(n-1) possible t, the
  complete merged pair and its add, and t selects the result at the end
  (the complex engine does the same with two outcomes).
- Followers. Every other entry is held as a carry-save pair. The cycle begins
  with the add of the registered pair, so the terms are formed from exact
  values, and ends with the tree, whose output pair is registered. The t
  terms are grouped per direction into carry-save pairs before t arrives, so
  t only drives sign selects and the last tree levels.

.. list-table::
   :header-rows: 1

   * - Path (4-row group, leader row, cycles 2 to 5)
     - Ends at (ps)
   * - follower: add of the registered pair, sign select by s
     - 1,060
   * - follower: 18 terms without t (height 36, 8 levels)
     - 2,020
   * - follower: three t groups of 5 terms (height 10, 5 levels)
     - 1,660
   * - leader unit: t (products, select, 5 levels, 26-bit sign)
     - 1,670
   * - follower: t products and sign select of the t groups
     - 1,770
   * - follower: 6 t rows to 3 (2 levels), then 5 rows to 2 with the other pair
       (3 levels), setup
     - 2,500
   * - leader unit: one outcome, 33 terms (height 66, 10 levels) from 100 ps,
       26-bit add
     - 2,270
   * - leader unit: 8 to 1 select by t, setup
     - 2,570

Provided the resolve cycle leaves exact values, cycle 1 starts like the
others and the leader unit always starts from an exact register. A 3-row
group has half the outcomes and shorter trees. The paths above end at
2,570 ps but leave out the selects of the shift, the source row and the
leader column (Open points).

The resolve cycle closes only when its input is exact. Its correction
micro-step has 6 terms (height 12, 5 levels) with directions from the
registered signs. The compensation multiplies the resulting pair by G_n in
canonical signed digit form, 7 nonzero digits for G_2 and G_3 and 6 for G_4,
so 14 shifted rows (6 levels). The 46-bit add then gives (w G_n) >> 16 as an
exact floor. From an exact input this is 60 + 600 + 720 + 1,100 + 120 =
2,600 ps, but the followers reach the resolve cycle as carry-save pairs, and
the add at the start raises the path to about 3,600 ps. The add cannot move
past the correction micro-step, whose shifted terms need the exact value, nor
past the floor of the compensation (Open points).

Schedule
--------

Eight steps are the minimum with groups of at most four rows. Seven steps
need a group of all eight rows in the first step, and groups of at most three
rows need nine steps. These counts come from ``--schedules`` of the study
script, which searches every sequence of steps, and in the schedule below
every group's rows are already zero in all earlier sorted columns
(``check_schedule`` asserts it).

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles after ``qr_in_valid``
     - Array
     - Groups (sorted leader column: rows, leader first)
   * - 1
     - 4 to 9
     - main
     - 0: 0 1 2 3, 0: 4 5 6 7
   * - 2
     - 10 to 15
     - main
     - 0: 0 4, 1: 1 2 3, 1: 5 6 7
   * - 3
     - 16 to 21
     - main
     - 1: 1 4 5, 2: 2 3 6 7
   * - 4
     - 22 to 27
     - main
     - 2: 2 4 5, 3: 3 6 7
   * - 5
     - 28 to 33
     - main
     - 3: 3 4 5, 4: 6 7
   * - 6
     - 34 to 39
     - main
     - 4: 4 5 6
   * - 7
     - 40 to 45
     - tail
     - 5: 5 6 7
   * - 8
     - 46 to 51
     - tail
     - 6: 6 7

Row k holds the final R row k after its last step as leader: rows 0 to 4
after steps 2 to 6, row 5 after step 7 and rows 6 and 7 after step 8. At the
end of step 6 rows 0 to 4 move to the holding registers and rows 5 to 7 to the
tail array, and the main array is free for the next tile from cycle 40.

The 24-bit permutation and pivots 5 and 6, the leader columns of steps 7 and
8, are copied into the output stage at cycle 39 together with rows 0 to 4.
The front end's pivot registers must not be used after that cycle, because a
tile that starts 40 cycles later overwrites them. With tile A started at
cycle 0 and tile B at cycle 40, B's pivots 0 and 1 are registered at cycles 43
and 48, before A's permutation is formed at cycle 51.

Front end and latency
---------------------

.. list-table::
   :header-rows: 1

   * - Cycle after ``qr_in_valid``
     - Front end
     - Array
   * - 0
     - inputs registered
     -
   * - 1
     - 32 squares and 32 cross products on the shared bank, y times c on its
       own multipliers
     -
   * - 2
     - diagonals d, the other 64 cross products
     - working state loaded in original column order
   * - 3
     - pivot 0 registered, cross sums of G, bit length of the OR of the d
     -
   * - 4
     - E registered (step 3 of the order)
     - step 1 begins
   * - 4k+1
     - the 56 products of F on the shared bank (17 x 17 bits)
     -
   * - 4k+2
     - differences F, negative diagonals cleared
     -
   * - 4k+3
     - bit length of the OR of the open diagonals
     -
   * - 4k+4
     - shift and limit to E, comparisons, pivot k registered
     -
   * - 39
     -
     - rows 0 to 4, permutation and pivots 5 and 6 into the output stage
   * - 51
     -
     - step 8 resolve, row 7 sign, rounding, saturation and column
       permutation into the output registers
   * - 52
     - ``qr_out_valid``
     -

The rows 4k+1 to 4k+4 repeat for k = 1 to 6, so pivot k is registered at the
end of cycle 4k+4 and the last open column is known with pivot 6 in cycle 28.
Pivot k must be registered before the first step that leads with sorted
column k (cycles 9, 15, 21, 27, 39 and 45 for k = 1 to 6), which holds with
one to seventeen cycles to spare. The front end is busy in cycles 1 to 28 and
is free before the next start.

``SLV_QR_LAT`` is 52 (4 cycles to the first step, 8 steps of 6 cycles), and
the tile latency becomes 197 - 49 + 52 = 200, the limit.

Cadence and area
----------------

Eight steps of six cycles take 48 cycles, more than the 40-cycle period. The
main array runs steps 1 to 6 (36 cycles) and the tail array steps 7 and 8 (12
cycles), so each is busy for less than 40 cycles per tile. Two full arrays
taking alternate tiles would also hold the cadence but need a second main
array in place of the tail array.

The figures below are estimates scaled from the synthesis of the complex
engine (216,579 cells, of which 88,217 in the order pipeline and about 2,000
per real working coordinate, which holds two outcomes of a 4-term 25-bit sum,
about 100 full adders). The scale is about 20 cells per full adder including
its share of multiplexers and registers. A follower coordinate of the main
array holds a 26-term average sum on 30 bits with rounding bits (about 900
full adders), a 30-bit add and a 60-bit carry-save register, and the group
multiplexing of the sources adds a factor of 1.3. The leader unit has, per
row, 8 outcomes of a 33-term sum on 26 bits (about 8 x 850 full adders) and
8 26-bit adds.

.. list-table::
   :header-rows: 1

   * - Block
     - Estimate (cells)
   * - main array followers (96 coordinates)
     - 2,250,000
   * - main array leader units (8 rows)
     - 1,100,000
   * - tail array (36 coordinates and 3 leader units, groups of 2 and 3)
     - 500,000
   * - holding and output registers
     - 20,000
   * - rotation arrays and output, total
     - 3,870,000
   * - front end, 64 shared multipliers of 17 x 17 bits
     - 350,000
   * - front end, Schur update, comparisons and the 32 products y times c
     - not estimated
   * - total per lane
     - over 4,200,000, against 217,000 today

The merged pair is the cause. Its term count grows with the product of the
term counts of the two micro-steps, and the exact second direction needs
2^(n-1) complete outcomes in the leader unit. The 32 products of y and c
need multipliers of their own, because cycle 1 takes the whole shared bank
for the squares and cross products of G.

Fixed-point study
-----------------

The bit-exact arithmetic of this chapter is compared with a floating-point QR
of the same quantized inputs in the same real column order (the integer order
above) on 4,000 tiles (16,000 vectors) of i.i.d. Rayleigh 4x4 channels with
four layers per modulation, at the SNRs of the fixed-point study of the
Sorted QR engine chapter (22, 29, 35 and 41 dB). The R error is relative RMS,
the Z error is RMS in symbol units, and the symbol error rate (SER) is that of
a hard ZF-SIC detector on z, a symbol being wrong when either of its real
levels is. A variant is confirmed when its fixed-point SER, pooled over the
seeds 1 to 6 and 4230, is at most 5% above the float SER at every
modulation. All variants use a 30-bit working word with 14 fractional bits
unless stated, R 16/7 and z 18/7. The table below is from
``cd dv && python3 -m model.qr_real_study --order`` with seed
``SEED_REAL_QR`` = 4230, which took 87 s on one core, the order check
included.

.. list-table::
   :header-rows: 1

   * - Modulation
     - Variant
     - R error
     - Z error
     - SER fixed
     - SER float
     - Ratio
   * - QPSK
     - first pass: 5 pairs, resolved in series
     - 0.0028
     - 0.0042
     - 0.0047
     - 0.0046
     - 1.007
   * - QPSK
     - 5 merged pairs, second direction predicted
     - 0.1348
     - 0.2966
     - 0.0131
     - 0.0046
     - 2.828 (over)
   * - QPSK
     - 5 merged pairs, operands truncated
     - 0.0029
     - 0.0044
     - 0.0047
     - 0.0046
     - 1.013
   * - QPSK
     - planned: 5 merged pairs, operands rounded
     - 0.0027
     - 0.0039
     - 0.0048
     - 0.0046
     - 1.030
   * - QPSK
     - 4 merged pairs, operands rounded
     - 0.0062
     - 0.0130
     - 0.0047
     - 0.0046
     - 1.013
   * - QPSK
     - starting point: 4 merged pairs, work 16/7 saturated
     - 0.0356
     - 0.0699
     - 0.0056
     - 0.0046
     - 1.205 (over)
   * - QPSK
     - 1 + 4 merged pairs, operands rounded
     - 0.0037
     - 0.0068
     - 0.0047
     - 0.0046
     - 1.003
   * - QPSK
     - 1 + 4 merged pairs, operands rounded, work 32/16
     - 0.0037
     - 0.0067
     - 0.0047
     - 0.0046
     - 1.010
   * - 16QAM
     - first pass: 5 pairs, resolved in series
     - 0.0028
     - 0.0080
     - 0.0062
     - 0.0060
     - 1.037
   * - 16QAM
     - 5 merged pairs, second direction predicted
     - 0.1320
     - 0.6525
     - 0.0592
     - 0.0060
     - 9.888 (over)
   * - 16QAM
     - 5 merged pairs, operands truncated
     - 0.0029
     - 0.0084
     - 0.0060
     - 0.0060
     - 0.995
   * - 16QAM
     - planned: 5 merged pairs, operands rounded
     - 0.0027
     - 0.0075
     - 0.0062
     - 0.0060
     - 1.039
   * - 16QAM
     - 4 merged pairs, operands rounded
     - 0.0061
     - 0.0279
     - 0.0061
     - 0.0060
     - 1.018
   * - 16QAM
     - starting point: 4 merged pairs, work 16/7 saturated
     - 0.0352
     - 0.1449
     - 0.0101
     - 0.0060
     - 1.681 (over)
   * - 16QAM
     - 1 + 4 merged pairs, operands rounded
     - 0.0036
     - 0.0140
     - 0.0060
     - 0.0060
     - 0.995
   * - 16QAM
     - 1 + 4 merged pairs, operands rounded, work 32/16
     - 0.0036
     - 0.0140
     - 0.0059
     - 0.0060
     - 0.984
   * - 64QAM
     - first pass: 5 pairs, resolved in series
     - 0.0028
     - 0.0160
     - 0.0079
     - 0.0077
     - 1.024
   * - 64QAM
     - 5 merged pairs, second direction predicted
     - 0.1321
     - 1.3320
     - 0.2307
     - 0.0077
     - 29.766 (over)
   * - 64QAM
     - 5 merged pairs, operands truncated
     - 0.0029
     - 0.0174
     - 0.0078
     - 0.0077
     - 1.002
   * - 64QAM
     - planned: 5 merged pairs, operands rounded
     - 0.0028
     - 0.0150
     - 0.0075
     - 0.0077
     - 0.974
   * - 64QAM
     - 4 merged pairs, operands rounded
     - 0.0062
     - 0.0581
     - 0.0087
     - 0.0077
     - 1.127 (over)
   * - 64QAM
     - starting point: 4 merged pairs, work 16/7 saturated
     - 0.0350
     - 0.2919
     - 0.0306
     - 0.0077
     - 3.950 (over)
   * - 64QAM
     - 1 + 4 merged pairs, operands rounded
     - 0.0040
     - 0.0323
     - 0.0082
     - 0.0077
     - 1.056 (over)
   * - 64QAM
     - 1 + 4 merged pairs, operands rounded, work 32/16
     - 0.0039
     - 0.0310
     - 0.0081
     - 0.0077
     - 1.040
   * - 256QAM
     - first pass: 5 pairs, resolved in series
     - 0.0028
     - 0.0316
     - 0.0117
     - 0.0117
     - 1.003
   * - 256QAM
     - 5 merged pairs, second direction predicted
     - 0.1340
     - 2.7411
     - 0.5274
     - 0.0117
     - 45.187 (over)
   * - 256QAM
     - 5 merged pairs, operands truncated
     - 0.0029
     - 0.0339
     - 0.0124
     - 0.0117
     - 1.060 (over)
   * - 256QAM
     - planned: 5 merged pairs, operands rounded
     - 0.0027
     - 0.0297
     - 0.0118
     - 0.0117
     - 1.009
   * - 256QAM
     - 4 merged pairs, operands rounded
     - 0.0064
     - 0.1193
     - 0.0134
     - 0.0117
     - 1.146 (over)
   * - 256QAM
     - starting point: 4 merged pairs, work 16/7 saturated
     - 0.0352
     - 0.5828
     - 0.1448
     - 0.0117
     - 12.410 (over)
   * - 256QAM
     - 1 + 4 merged pairs, operands rounded
     - 0.0037
     - 0.0582
     - 0.0119
     - 0.0117
     - 1.023
   * - 256QAM
     - 1 + 4 merged pairs, operands rounded, work 32/16
     - 0.0036
     - 0.0573
     - 0.0121
     - 0.0117
     - 1.039

The planned arithmetic (merged pairs with every term rounded, exact
directions) has R and z errors slightly below those of the first pass, which
resolved the two micro-steps of a cycle in series. With truncated terms the
bias of up to 33 floors per entry takes 256-QAM over the limit. Predicting
the second direction from sign(v_j - s_j a_0) fails by far. Four merged pairs
(eight micro-steps and the correction, five cycles per step) raise the Z
error by a factor of 3 to 4 and fail at 64-QAM and 256-QAM. The
requirements' starting point, eight iterations in a 16-bit working word with
7 fractional bits, fails at every modulation, because the channel entries
grow within a step and c y exceeds the word's range of ±256, so the state
saturates. Starting each step with a
single micro-step, which would let cycle 1 begin from a carry-save value,
leaves ten micro-steps and doubles the Z error. 64-QAM is then over the
limit, and a 32-bit word does not recover it.

Fixed and float SER are measured on the same noise, so their ratio varies
much less than the 3 to 4% counting error of each SER, but it still varies
from seed to seed. The planned variant is therefore confirmed on the pooled
sample below, from ``cd dv && python3 -m model.qr_real_study --pooled``
(seeds 1 to 6 and 4230 of ``POOLED_SEEDS``, 4,000 tiles per modulation and
seed, 190 s on one core). The ratio is that of the summed SERs, and the
smallest and largest are the ratios of single seeds.

.. list-table::
   :header-rows: 1

   * - Modulation
     - Variant
     - SER fixed
     - SER float
     - Ratio
     - Smallest
     - Largest
   * - QPSK
     - planned: 5 merged pairs, operands rounded
     - 0.0039
     - 0.0038
     - 1.005
     - 0.981
     - 1.044
   * - QPSK
     - 4 merged pairs, operands rounded
     - 0.0039
     - 0.0038
     - 1.014
     - 0.964
     - 1.087
   * - 16QAM
     - planned: 5 merged pairs, operands rounded
     - 0.0076
     - 0.0075
     - 1.018
     - 1.006
     - 1.039
   * - 16QAM
     - 4 merged pairs, operands rounded
     - 0.0077
     - 0.0075
     - 1.033
     - 1.016
     - 1.054
   * - 64QAM
     - planned: 5 merged pairs, operands rounded
     - 0.0097
     - 0.0097
     - 1.008
     - 0.974
     - 1.043
   * - 64QAM
     - 4 merged pairs, operands rounded
     - 0.0102
     - 0.0097
     - 1.053 (over)
     - 0.969
     - 1.127
   * - 256QAM
     - planned: 5 merged pairs, operands rounded
     - 0.0130
     - 0.0126
     - 1.031
     - 1.009
     - 1.054
   * - 256QAM
     - 4 merged pairs, operands rounded
     - 0.0141
     - 0.0126
     - 1.124 (over)
     - 1.067
     - 1.178

The planned variant meets the rule on the pooled sample at every modulation,
with 256-QAM closest at 1.031. Single seeds run up to 1.054 at 256-QAM, so a
one-seed run can cross the limit. Four merged pairs fail at 64-QAM and
256-QAM on the pooled sample as well.

Order check
-----------

The integer order of this chapter was compared with the floating-point real
SQRD order (c5 of the detection order study) on the acceptance sample of that
study (seeds 4601 to 4603, 2 slots, 2,016 vectors per SNR). Both run the
lane's floating-point search, so only the order differs. The table gives raw
bit errors and the ratio of the integer order's errors to c5's.

.. list-table::
   :header-rows: 1

   * - Modulation
     - SNR (dB)
     - Reference
     - Integer order
     - Float order (c5)
     - Ratio
   * - 16-QAM
     - 9
     - 1843
     - 1854
     - 1868
     - 0.993
   * - 16-QAM
     - 12
     - 499
     - 505
     - 499
     - 1.012
   * - 16-QAM
     - 15
     - 63
     - 73
     - 64
     - 1.141
   * - 64-QAM
     - 16
     - 2689
     - 2780
     - 2823
     - 0.985
   * - 64-QAM
     - 19
     - 715
     - 720
     - 720
     - 1.000
   * - 64-QAM
     - 22
     - 90
     - 90
     - 97
     - 0.928
   * - 256-QAM
     - 22
     - 3502
     - 3528
     - 3517
     - 1.003
   * - 256-QAM
     - 25
     - 1248
     - 1313
     - 1332
     - 0.986
   * - 256-QAM
     - 28
     - 172
     - 201
     - 195
     - 1.031

Summed over the nine points the integer order has 11,064 bit errors against
11,115 for c5 and 10,821 for the reference. The largest ratio, 1.141 at 16-QAM
and 15 dB, is 73 against 64 errors and within the counting error. The
integer order costs nothing measurable.

Defined results
---------------

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - zero column (a layer of zeros)
     - its two real columns have diagonal 0 and are taken first, in-phase
       first. The leader vector is zero, so every direction is +1 and the
       group is rotated by fixed angles. R has zero diagonal entries there,
       z keeps its norm.
   * - two repeated columns
     - after the first of the two is pivoted the second has a residual of 0
       (or a few LSB) and is taken next, ties to the lower index. Its R
       diagonal is 0 or a few LSB.
   * - rank 1 channel
     - the weakest real column is taken first and keeps its norm, one more
       real column keeps a large residual, and the order of the others
       follows the rounding of steps 4 and 5 and the tie rule. With every
       antenna at 4096 x [1, 0.5-0.25j, -0.75, 0.3j] in codes the order is
       6 1 5 3 0 2 4 7 and the diagonal codes are 2458 12 0 1468 4 0 0 0.
       R[k][k] = 0 can occur at any level, the root included, and the K-best
       search must accept it.
   * - one layer
     - order 0, 1, then real columns 2 to 7 in place. The six idle real
       levels have zero R rows and columns. Their z entries hold the residual
       of c y after the fixed rotations of the zero-leader steps, which the
       search ignores.
   * - full reversal (orthogonal layers of decreasing norm, smallest
       diagonal above the largest times 2^-16)
     - order 6 7 4 5 2 3 0 1. With DFT columns of amplitudes 400, 300, 200
       and 100 the diagonal codes are 200 200 400 400 600 600 800 800.
   * - orthogonal layers beyond that spread
     - pivot 0 first, then the columns whose scaled diagonals are 0 in index
       order (amplitudes 15000, 40, 30 and 20 give 6 2 3 4 5 7 0 1)
   * - all-zero channel
     - identity order, R zero
   * - minimum noise variance
     - no effect, the QR never sees the noise variance
   * - mode change between adjacent tiles
     - layers and modulation are sampled with the tile's own
       ``qr_in_valid``. Nothing of the previous tile is used, the front end
       is idle between cycle 28 and the next start, and the two arrays never
       hold the same tile's rows at once.
   * - ``qr_in_layers`` of 0 or above 4
     - not legal. 0 gives every column inactive (identity order, R zero) and
       5 to 7 are taken as 4.
   * - start less than 40 cycles after the previous one
     - protocol error. The later tile is processed and the earlier one is
       dropped without ``qr_out_valid``.

Open points
-----------

No fix within the latency limit and an area near today's is known for these
points.

.. list-table::
   :header-rows: 1

   * - Point
     - Figures
   * - resolve cycle
     - The followers enter it as carry-save pairs, and their add, the
       correction micro-step, the compensation and the 46-bit add take about
       3,600 ps against 2,713 ps. No cycle can be added, because steps of
       seven cycles give ``SLV_QR_LAT`` = 60 and a tile latency of 208,
       above 200. Dropping one merged pair fails the accuracy rule (ratios
       1.127 at 64-QAM and 1.146 at 256-QAM for seed 4230, 1.053 and 1.124
       pooled).
   * - cycle 51
     - It holds the step 8 resolve, the sign of row 7, rounding, saturation
       and the column permutation, about 2,960 ps even from exact inputs,
       and 52 is the largest latency allowed.
   * - merged pair cycles
     - The path table leaves out the shift select of the cycle, the
       source-row select and the leader-column select, which take the paths
       to about 2,750 to 2,870 ps.
   * - area
     - The rotation arrays take about 3.9 million cells per lane and the
       64 front-end multipliers of 17 x 17 bits about 350,000 more. The 32
       products of y and c do not fit the shared bank and need multipliers
       of their own.
