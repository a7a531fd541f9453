Sorted QR engine
================

``slv_qr`` decomposes a tile's real-valued 8x8 channel with the columns in
real SQRD order (the active real column with the smallest residual norm
first, so the strongest is left for the root of the search). It delivers R
with a nonnegative diagonal, the four vectors z = Q^T c y in symbol units and
the permutation of the eight real columns. A tile is accepted every 40 cycles
and the result appears ``SLV_QR_LAT`` = 52 cycles after the start, for every
input. The rotations follow section III.B of "A WiMAX/LTE Compliant FPGA
Implementation of a High-Throughput Low-Complexity 4x4 64-QAM Soft MIMO
Receiver": 4-D and 3-D Householder CORDIC steps and conventional 2-D Givens
steps, each built from shift-and-add micro-rotations, annihilate several
entries of a column in one pass.

A front end computes the column order ahead of two rotation arrays, the main
array for steps 1 to 6 and the tail array for steps 7 and 8. The arrays keep
the columns in their original order, take the leader column of each step by
multiplexer and permute the R columns at the output. Each coordinate of an
array is a follower, which holds its value as a carry-save pair and updates it
without a carry-propagate add. The rotation directions are signs of exact
values. A leader unit per array therefore holds the entries of the leader
columns exactly, and a conversion unit forms them for the next step from the
followers' pairs.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Content
   * - ``slv_qr``
     - one per lane
     - control of the main array and of the tail array and output stage,
       leader-column decode, hand-over, copy of the permutation and sign of
       row 7 for the tail
   * - ``slv_qr_front``
     - ``u_front``
     - Gram matrix and pivoted Schur complement on a shared bank of 24
       ``slv_qr_front_dot`` units (48 multipliers), y times c on 12
       multipliers of its own and 8 of the bank, initial state, pivot-0
       column and permutation
   * - ``slv_qr_front_dot``
     - 24 in the front end
     - sum or difference of two products of 17 x 17 bits
   * - ``slv_qr_front_scale``
     - in the front end
     - shift of a Gram or Schur entry by the block shift, with the limit of
       the off-diagonal entries
   * - ``slv_qr_front_pick``
     - in the front end
     - one-hot pivot, the smallest open value with ties to the lower index
   * - ``slv_qr_cols``
     - ``u_main_cols`` (8 rows), ``u_tail_cols`` (rows 5 to 7)
     - follower array of 12 columns, table fields and directions of every
       row registered at the step start, shift selects and row control
   * - ``slv_qr_col``
     - ``u_followers`` in each array
     - the followers of all 12 columns, one per coordinate (96 in the main
       array and 36 in the tail), one column by default
   * - ``slv_qr_lead``
     - ``u_main_lead``, ``u_tail_lead``
     - exact leader-column entries of every row, directions s, t, the flip of
       the leader row and the correction directions
   * - ``slv_qr_conv``
     - ``u_main_conv``, ``u_tail_conv``
     - exact leader-column entries for the next step, and the sign of row 7
       after step 8
   * - ``slv_qr_conv_row``
     - one per row in the conversion units
     - column select, correction micro-step, compensation and add of one
       row, with the other rows counted from its own
   * - ``slv_qr_out``
     - ``u_out``
     - codes of rows 0 to 4, output stage of rows 5 to 7, column permutation
       and output registers
   * - ``slv_qr_terms``
     - four per row in the conversion units
     - the rounded shifts a, b and e of a pair for the selected micro-step,
       with their rounding carries
   * - ``slv_qr_sign``
     - six per row in the conversion units
     - a term signed by its direction, as two rows and two rounding bits
   * - ``slv_qr_tree``
     - in the leader and conversion units
     - 3:2 compressor tree that reduces its rows to two
   * - ``slv_qr_gain``
     - one per row in the conversion units
     - product of a pair by the compensation G_n of the group size in
       canonical signed digits, reduced to a pair
   * - ``slv_qr_carry``
     - one per row in the conversion units
     - parallel-prefix network that gives the carry into every bit of the
       sum of two words

The schedule is the function ``slv_qr_sched`` of
``rtl/include/slv_qr_sched.vh``, the constants are in
``rtl/include/slv_qr.vh``, and the arithmetic of a term, a tree row, a 3:2
level and the compensation is a set of functions in
``rtl/include/slv_qr_arith.vh``.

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
     - ``SLV_PERM_W`` (24)
     - bits [3j+2:3j] give the original real column at sorted position j

Real row 2i is the in-phase and 2i+1 the quadrature part of antenna i. Real
column 2l is the in-phase and 2l+1 the quadrature column of layer l, so
Hr[2i][2l] = Re H[i][l], Hr[2i][2l+1] = -Im H[i][l], Hr[2i+1][2l] = Im H[i][l]
and Hr[2i+1][2l+1] = Re H[i][l]. Sorted real position j is tree level j+1.
The front end reads the inputs straight from the ports in the cycle of
``qr_in_valid`` and registers what it needs later. The lane drives them from
registers and holds them for at least 8 cycles, so the products of cycle 0
start at a register. The outputs change only in the cycle of
``qr_out_valid`` and hold until the next one, so they can be sampled in any
cycle in between. Reset clears them to zero.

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
   * - working state (followers)
     - pair of S, 32 bits signed (``SLV_QR_SUM_W``), and C, 30 bits
       unsigned (``SLV_QR_CARRY_W``), value S + C with 14 fractional bits
     - ±32768
   * - leader-column entries (leader units)
     - 30 bits signed, 14 fractional (``SLV_QR_WORK_W``,
       ``SLV_QR_WORK_FRAC``), exact
     - ±2048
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
no value reaches 2^15, or 2^29 in the working format, and the state never
wraps. A leader column is always a channel column. Its norm is at most
256 x sqrt(8) = 724, so its entries stay below 1,600 (2^11) within a step.

Outputs are rounded half up, (v + 2^6) >> 7, and saturated to the symmetric
ranges, so -32768 and -131072 never occur.

Carry-save pairs
~~~~~~~~~~~~~~~~

A follower's value is v = S + C, added as integers. A rounded shift rs(v, q)
(see Rotation step) is formed from the pair without adding it. For q >= 1,
with ``>>>`` an arithmetic and ``>>`` a logical shift right::

   rs(S + C, q) = (S >>> q) + (C >> q) + k
   k = ((S mod 2^q) + (C mod 2^q) + 2^(q-1)) >> q

The rounding carry k is 0, 1 or 2. It equals c_q + u_(q-1), where c_q is the
carry into bit q of S + C and u_(q-1) is bit q-1 of that sum. One carry
network on the low 22 bits of a pair therefore gives k for all shifts up to
22, the largest in use (``slv_qr_low_sum``). A term from a
pair enters a sum as two rows and its rounding carry, and rs(v, 0) as the two
rows of the pair.

A sum leaves its compressor tree as two 32-bit rows X and Y whose sum equals
the result v modulo 2^32. The pair is normalized after every micro-step. C
takes the low 30 bits of Y, and the two top bits of Y are added into the two
top bits of X, modulo 4, to give S. S + C then lies between -2^31 and
2^31 + 2^30. Because v is below 2^29 in magnitude, it is the only value in
that range congruent to v modulo 2^32, so S + C equals v and does not wrap.
A right shift of a pair that is not normalized would take in bits that are
known only modulo 2^32.

A negated pair is added as ~S + ~C + 2. A negated term is added as
~(S >>> q) + ~(C >> q) + 2 - k, where 2 - k is the sum of the bits c_q and
u_(q-1), each inverted. Negation is therefore one XOR per bit in front of the
tree.

The leader row flipped in cycle 1 keeps its registers. Its terms are rs(-v, q),
which is -rs(v, q) + 1 when the low q bits of v are exactly 2^(q-1), so each
such term carries a bit that marks this case and lowers its k by one.

Input range
-----------

The engine is defined for inputs inside this range:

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

The order follows the residual norms to the resolution of the block-scaled
16-bit diagonals. Pivot 0 is always the weakest column, because it is taken
from the exact diagonals of G. After that, weak columns whose scaled
diagonals are equal go in index order, and this can happen at any spread of
the norms. With orthogonal layers (DFT columns) of amplitudes 15000, 120, 110
and 100 in codes the scaled diagonals of the three weak layers are 3, 2 and 2
after pivot 0, so the order is 6 4 5 7 2 3 0 1 and not the reversal
6 7 4 5 2 3 0 1. With amplitudes 15000, 40, 30 and 20 the weak diagonals
shift to 0 and the order is 6 2 3 4 5 7 0 1.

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
shift of one entry, so each entry is an exact integer sum of terms.

The two micro-steps of a cycle are applied in series. The second takes its
terms from the values left by the first and rounds each shifted term again.
The bit-exact model applies the micro-steps in the same order, one after the
other, and no pair of micro-steps is expanded into one sum.

The first direction of row j is s_j = +1 if its leader-column entry x_j >= 0
at the start of the cycle, else -1. The second direction t_j is the sign,
taken the same way, of row j's leader-column entry after the first
micro-step. Both are signs of exact values, so the rotation converges as the
sequential CORDIC does.

A step then runs as follows:

1. If the leader column's x_0 < 0, the leader row is negated exactly. This
   reflection replaces the usual quadrant rotation and leaves every starting
   angle within 90 degrees, inside the range of the iterations.
2. In cycles 1 to 5, the micro-steps with shifts 1 to 10, two per cycle in
   series (shifts 1 and 2 in cycle 1, up to 9 and 10 in cycle 5).
3. In cycle 6 (resolve), the correction micro-step with shift 11, its
   directions the signs left by micro-step 10, and the compensation. Every
   entry becomes floor(w G_n / 2^16), where w is the result of the correction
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

Circuit
-------

Control
~~~~~~~

``slv_qr`` runs two controls. The main control counts the cycles of a tile
from ``qr_in_valid``, loads the main array and its leader unit at the end of
cycle 2 and runs steps 1 to 6 with a step and a phase counter. The tail
control starts at the hand-over, the end of the resolve cycle of step 6
(cycle 38), runs steps 7 and 8 in cycles 39 to 50 and fires the output stage
in cycle 51. The cycle flags of both (load, first cycle, pair cycle and its
index, resolve) are formed from the next counter values and registered, so
every array select starts at a register. A start restarts the main control
and leaves the tail control alone.

For every row the leader column of its group is decoded from the step and
the permutation into a one-hot select and registered. At the hand-over the
permutation is copied for the tail and the output stage, because the front
end takes the next tile's pivots from that tile's cycle 3 (cycle 43 at a
spacing of 40). The sign of row 7 is registered at the end of the resolve
cycle of step 8.

Front end
~~~~~~~~~

``slv_qr_front`` forms the order of Column order and the initial state. Its
shared bank has one ``slv_qr_front_dot`` per antenna and layer pair, 24 in
all, each the sum or difference of two products. The bank forms the squares
of H and 8 of the products y c in cycle 0, the cross products of the layer
pairs in cycles 1 and 2, and the Schur entries of each pivot step in two
halves of 18 entries. ``slv_qr_front_scale`` shifts the Gram and Schur
entries to E, and ``slv_qr_front_pick`` chooses the pivot among the open
columns. The other 24 products y c are formed on 12 multipliers of the front
end's own, half of them from the ports in cycle 0 and half from registered
samples in cycle 1. The state (H as code x 2^7 and the scaled vectors) goes to the
main array at the end of cycle 2 with carry words of zero, and the entries of
the pivot-0 column go to the main leader unit. The permutation fills as the
pivots are registered and holds until the next start's pivot 0 replaces it.

Followers
~~~~~~~~~

A follower holds one coordinate (row, column) of its array as a pair and runs
in step with the leader unit. At the start of every step ``slv_qr_cols``
registers each row's table fields (member, leader, group size and partners),
so no select of a pair cycle waits for the schedule decode. Every follower
forms the terms of its own pair for the current shifts and passes them to its
group partners in the same column. A group's rows share every column, so no
term crosses from one column to another. A term travels as two words, the
shifted S and a carry word that holds the shifted C, the rounding carry k and
the half bit.

The followers of an array are held by one ``slv_qr_col``, written as loops
over arrays indexed by the follower, with the arithmetic in functions,
rather than as a module per follower. Synthesis unrolls the loops into one
circuit per follower, and the simulator keeps one copy of the follower's
code per array, where 132 module instances gave 75 MB of generated C++ for
the main array alone and a simulation too slow for the top-level tests. An
instance per column did the same, with 24 copies. ``slv_qr_col`` holds
``COLS`` columns, one by default, and both arrays set it to 12. It exports its next state only when
``NEXT_OUT`` is set, which both arrays do, because the main array hands rows
5 to 7 to the tail array in that form. The leader flag and group size are
registered once per row in ``slv_qr_cols`` and drive every column.

In a pair cycle a follower applies the two micro-steps as two compressor
trees in series, each followed by the normalization. The first tree takes
the registered pairs of the group's rows and the registered directions s,
with the flip of the leader row in cycle 1. The second takes the pairs left
by the first and the directions t, which reach it from the leader unit in
the middle of the cycle. Its terms are formed before t arrives, so t drives
only the sign selects of the terms it multiplies, and these enter the last
levels of the tree. A micro-step has these operands per entry, the row's
value included:

.. list-table::
   :header-rows: 1

   * - Group
     - Leader row
     - Other rows
   * - 2 rows
     - 3
     - 3
   * - 3 rows
     - 4
     - 3
   * - 4 rows
     - 6
     - 5

In the resolve cycle the first tree forms the correction micro-step from the
registered pairs and the registered correction directions, shift 11 being a
sixth choice of its shift select. A third tree multiplies the result by G_n in
canonical signed digit form, 7 nonzero digits for G_2 and G_3 and 6 for G_4,
with two rows per digit and a row of constants. The floor of the product pair
(X, Y) divided by 2^16 is (X >>> 16) + (Y >> 16) plus the carry out of the low
16 bits of X + Y, which a 3:2 level adds. In the non-leader rows the leader
column is then set to zero. Rows outside the groups of a step keep their
pairs.

The rounding carries of a micro-step's terms are summed into one 4-bit value,
which joins the two rows of the tree in a last 3:2 level. A follower has no
carry-propagate add of a whole word. Its only carry networks are those of
the rounding carries, on the low 22 bits of a pair, and that of the floor,
on 16 bits.

Leader unit
~~~~~~~~~~~

The leader unit holds, for each row of its array, the row's entry in the
leader column of its group, exact, in the 30-bit working word. It works on
the groups of a step in engines, one per group ranked by leader row (three
in the main unit, one in the tail). The member routing and group size of
each engine are decoded from the schedule when the step's entries are loaded
and registered. In cycle 1 each engine takes its members' entries from the
row registers by a one-hot select, and after that from the engine's
registers. The unit marks the first pair cycle and counts the pair cycles
itself from the load, because they follow the load or resolve back to back,
and the control's first-cycle flag only gates the flip output. The
directions return to the rows through a one-hot select. In a
pair cycle it applies the first micro-step to the entries as a tree, whose
pair is normalized, and a 30-bit add, whose sign bits are t. From the
normalized pairs it forms the second micro-step for each of the 2^(n-1)
possible values of t in a group of n rows. The terms that do not depend on t
are reduced once for all outcomes, and each outcome has its own tree of the
t terms, a 3:2 join and a 30-bit add, and t selects one result. The selected
entries are registered, and their signs are the next cycle's s. The unit outputs s, t, the flip of the
leader row in cycle 1 and the correction directions in cycle 6. It does not
form the resolve. At the end of cycle 6 it loads the entries of the next step
from the conversion unit. The main leader unit takes its first entries, column
pivot 0 of each row, from the front end at the end of cycle 2, and the tail
leader unit takes rows 5 to 7 from the main conversion unit at the end of
cycle 38.

Conversion unit
~~~~~~~~~~~~~~~

In cycle 6 of step k the conversion unit forms, for each row of its array,
the exact entry in the leader column of the row's step-(k+1) group. That
column is the original column at the group's sorted position. The position
comes from the schedule and is registered, and in cycle 6 the column is read
from the permutation and decoded into a one-hot select. The unit takes the
followers' registered pairs of this column in the row and in the row's
step-k group partners, forms the correction micro-step as a tree of the six
terms with the rounding carries joined in a last 3:2 level, multiplies the
result by G_n in ``slv_qr_gain`` and adds the product pair with one 48-bit
carry network (``slv_qr_carry``). Each row is one ``slv_qr_conv_row``, which
reads the rows counted from its own, so one module serves every row of an
array. For a row that is idle in step k only the
add of its pair is needed, and a row outside the groups of step k+1 gives
0. In the schedule a row's step-(k+1) leader column
always differs from the column that step k clears in that row, and the
zeroing of the followers does not affect the conversion. At step 8 the tail
conversion unit gives row 7's entry at sorted position 7 (step 9 of the
schedule table), whose sign decides the negation of row 7 at the output.

Output
~~~~~~

Rows 0 to 4 stay in the main array's registers after the hand-over. In cycle
39, the first cycle of step 7, ``slv_qr_out`` adds their pairs, rounds and
saturates them and stores the codes in holding registers of 1,000 bits (five
rows of eight 16-bit R codes and four 18-bit z codes). The main array is
free from then on and is loaded by the next tile at the end of that tile's
cycle 2. In cycle 51 the output stage adds the pairs of rows 5 to 7, negates
row 7 when its sign register is set, rounds and saturates them, permutes the
R columns of all eight rows and loads the output registers, so
``qr_out_valid`` is high in cycle 52.

Arithmetic helpers
~~~~~~~~~~~~~~~~~~

The followers and the conversion units share the functions of
``rtl/include/slv_qr_arith.vh``. ``slv_qr_term_sum`` and
``slv_qr_term_carry`` form the rounded shift a, b or e of a pair for the
one-hot selected micro-step, as the shifted S and a carry word of the
shifted C, its rounding carry k and the bit that marks an exact half. k is
read from the sum of the low 22 bits of S and C (``slv_qr_low_sum``).
``slv_qr_row_sum``, ``slv_qr_row_carry`` and ``slv_qr_row_round`` apply a
direction, the negation or the leader-row flip to a term and deliver it as
two tree rows and two rounding bits. ``slv_qr_csa`` is one 3:2 level, and
the trees of 6, 8, 12 and 15 rows take the rows three at a time in order.
``slv_qr_gain_product`` forms the digit rows of G_n for the group size from
a table of canonical signed digits and reduces them to a pair of 48 bits.
The conversion units reach the same functions through the small modules
``slv_qr_terms``, ``slv_qr_sign`` and ``slv_qr_gain``, and reduce their rows
in ``slv_qr_tree``.

Schedule
--------

Eight steps are the minimum with groups of at most four rows. Seven steps
need a group of all eight rows in the first step, and groups of at most three
rows need nine steps. These counts come from
``cd dv && python3 -m model.qr_real_study --schedules``, which searches every
sequence of steps. In the schedule below every group's rows are already zero
in all earlier sorted columns, which ``check_schedule`` of the model
asserts. The function ``slv_qr_sched`` gives each
row's group size, leader flag, partners and leader position for steps 1 to 8,
and for a step 9 that holds only row 7 at position 7.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles after ``qr_in_valid``
     - Array
     - Groups (sorted leader column: rows, leader first)
   * - 1
     - 3 to 8
     - main
     - 0: 0 1 2 3, 0: 4 5 6 7
   * - 2
     - 9 to 14
     - main
     - 0: 0 4, 1: 1 2 3, 1: 5 6 7
   * - 3
     - 15 to 20
     - main
     - 1: 1 4 5, 2: 2 3 6 7
   * - 4
     - 21 to 26
     - main
     - 2: 2 4 5, 3: 3 6 7
   * - 5
     - 27 to 32
     - main
     - 3: 3 4 5, 4: 6 7
   * - 6
     - 33 to 38
     - main
     - 4: 4 5 6
   * - 7
     - 39 to 44
     - tail
     - 5: 5 6 7
   * - 8
     - 45 to 50
     - tail
     - 6: 6 7

Step k takes cycles 6k-3 to 6k+2, five pair cycles and the resolve. Row k
holds the final R row k after its last step as leader: rows 0 to 4 after
steps 2 to 6, row 5 after step 7 and rows 6 and 7 after step 8.

At the end of cycle 38 the resolve results of rows 5 to 7 go to the tail
array, the main conversion unit's entries of rows 5 to 7 go to the tail
leader unit, and the permutation is copied for the tail and the output. Rows
0 to 4 are taken into the output unit's holding registers in cycle 39. A tile that starts at
cycle 40 overwrites the front end's permutation and loads the main array at
the end of its cycle 2 (cycle 42), and its step 1 begins in cycle 43.

The conversion of step k runs in cycle 6k+2 and needs the leader columns of
step k+1. The front end registers sorted position p at the end of cycle
4p+3 for p = 1 to 6, and the last active position and the inactive ones are
known from cycle 28. Each position is in place before it is needed:

.. list-table::
   :header-rows: 1

   * - Sorted position
     - Registered at the end of cycle
     - First needed by the conversion of step
     - In cycle
     - Spare cycles
   * - 1
     - 7
     - 1
     - 8
     - 0
   * - 2
     - 11
     - 2
     - 14
     - 2
   * - 3
     - 15
     - 3
     - 20
     - 4
   * - 4
     - 19
     - 4
     - 26
     - 6
   * - 5
     - 23
     - 6
     - 38
     - 14
   * - 6
     - 27
     - 7
     - 44
     - 16
   * - 7
     - 27
     - 8
     - 50
     - 22

Position 0 is formed in cycle 2 and taken by the main leader unit at the end
of that cycle.

Front end and latency
---------------------

.. list-table::
   :header-rows: 1

   * - Cycle after ``qr_in_valid``
     - Front end
     - Arrays
   * - 0
     - 32 squares of H and 8 products y c on the shared bank, 12 products
       y c on the front end's own multipliers, all from the ports
     -
   * - 1
     - diagonals d, 48 cross products (imaginary parts of the layer pairs),
       the other 12 products y c, initial state registered
     -
   * - 2
     - pivot 0 from the exact diagonals, 48 cross products (real parts),
       imaginary cross sums of G, bit length of the OR of the d
     - main array and main leader unit loaded at the end of the cycle
   * - 3
     - real cross sums of G, E registered (step 3 of the order), pivot-0
       row registered
     - step 1 begins
   * - 4k
     - F of the first 18 entries, the diagonals included (36 products of
       17 x 17 bits)
     -
   * - 4k+1
     - F of the other 18 entries, bit length of the OR of the open
       nonnegative diagonals, first half shifted and limited to E
     -
   * - 4k+2
     - second half shifted and limited to E
     -
   * - 4k+3
     - comparisons, pivot k and the pivot row of the next update registered
     -
   * - 38
     -
     - hand-over of rows 5 to 7 to the tail, permutation copied
   * - 39
     -
     - rows 0 to 4 rounded into the holding registers, step 7 begins
   * - 51
     -
     - output stage into the output registers
   * - 52
     - ``qr_out_valid``
     -

The rows 4k to 4k+3 repeat for k = 1 to 6. The front end is busy in cycles 0
to 27 and idle until the next start. The main array works on a tile in cycles
3 to 38 and the tail array in cycles 39 to 50, and with a start every 40
cycles each holds one tile at a time.

``SLV_QR_LAT`` is 52 (cycles 0 to 2 in the front end, eight steps of six
cycles and the output cycle). With it the tile latency is 200 cycles, the
limit of the requirements (Salavan-MIMO specification, section Latency), so
no cycle can be added to the engine.

Cycle timing
------------

Synthesis of ``slv_qr`` alone at the slow corner, with the balanced goal and
the constraints of the whole design, gives these figures on the present RTL:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - setup slack at 2.713 ns, layout estimate
     - +49 ps
     - ``make synth SYNTH_TOP=slv_qr``
   * - latest path by the layout estimate
     - from the control register ``qr_main_pair_q`` through the main array
       into a follower of the tail array, 41 cells
     - ``make synth SYNTH_TOP=slv_qr``
   * - setup slack before repair
     - -928 ps
     - ``make synth SYNTH_TOP=slv_qr``

The cell count is given in Area. ``make pnr`` lays out the engine whole
(Synthesis chapter, section Placement and routing).

Laid out whole, the engine misses setup at WC by 205 ps, on the path from
``qr_in_valid`` through the dot products of cycle 0 into ``front_dot_q``, and
recovery at WC by 17 ps on ``rst_n``. Both misses come from the hold buffers
that the inputs need (Synthesis chapter, section Open timing misses).

No build for speed has been run on this RTL. The Synthesis chapter explains
the two slack figures.

The paths were designed against the estimates below, which use these figures
for the slow corner:

.. list-table::
   :header-rows: 1

   * - Element
     - Delay (ps)
   * - register clock-to-q and setup
     - 120
   * - 3:2 compressor level, or the 2-bit add of the normalization
     - 120
   * - 2:1 multiplexer, or a sign select (XOR and carry-in bit)
     - 60
   * - XNOR of two signs
     - 40
   * - one-hot 8:1 select (rows, columns or shifts, control registered)
     - 180
   * - rounding carry k of a pair, up to 22 low bits
     - 300
   * - 30-bit carry-propagate add, or the sign of a 30-bit sum
     - 1,000
   * - 26-bit add or sign (leader column, below 2^11 in value)
     - 970
   * - 46-bit add
     - 1,100

A path is timed from the clock edge, and its last step adds the clock-to-q
and setup of the registers. A tree of h rows in its tallest column takes the
number of 3:2 levels that reduce h to 2 (3 levels for 5 or 6 rows, 4 for 7
to 9, 5 for 10 to 13, 6 for 14 to 19, 10 for 64 to 94). Rows that arrive
early are reduced first, and a tree is timed from its latest rows, with the
earlier ones counted as the two rows they have become. A term from a pair
brings two rows and an exact term one. The rounding carries of pair terms
reach bit 0 about 300 ps after their rows, and because bit 0 takes no carry
they are absorbed within the levels counted. Wires, and the buffering of the
direction bits that fan out to the followers of a group, are not included.

The worst follower pair cycle is that of a non-leader row in a group of 4
rows, because two of its t terms carry the product t_j t_k:

.. list-table::
   :header-rows: 1

   * - Follower pair cycle (4-row group, other row)
     - Ends at (ps)
   * - partners' pairs, shift select 180 and row select 180, sign select
       by s
     - 420
   * - rounding carries of the registered pairs, selected and signed
     - 720
   * - first micro-step tree, 10 rows from 420 (12 in the leader row),
       5 levels
     - 1,020
   * - normalization of bits 31 and 30
     - 1,140
   * - shift and row select of the new pairs
     - 1,500
   * - rounding carries of the new pairs (from 1,020), selected
     - 1,680
   * - t from the leader unit, cycles 2 to 5 (next table)
     - 1,870
   * - product t_j t_k, XNOR
     - 1,910
   * - sign select of the t terms, rows and rounding carries
     - 1,970
   * - second micro-step tree, the t-free part reduced to 2 rows and the
       6 rows of the t terms, 4 levels
     - 2,450
   * - normalization
     - 2,570
   * - register input select (pair, resolve or load)
     - 2,630
   * - clock-to-q and setup
     - 2,750

In cycle 1 t arrives 180 ps later, because the leader unit routes its loaded
rows to the engines, and the path ends at 2,930 ps. The leader row of the
same group needs no product, and its paths end 40 ps earlier. In groups of 2
and 3 rows t arrives at 1,630 ps (1,810 ps in cycle 1), and the paths end by
2,570 ps.

.. list-table::
   :header-rows: 1

   * - Leader unit pair cycle (4-row group, cycles 2 to 5)
     - Ends at (ps)
   * - first micro-step rows from the engine registers, shift select and
       sign select by s
     - 240
   * - first micro-step trees, 5 rows and 3 bits in bit 0 from 240, 4 levels
     - 720
   * - normalization of the tree pairs
     - 840
   * - second micro-step rows, shift select
     - 1,020
   * - rounding carries of the tree pairs (from 720) and their select
     - 1,200
   * - outcome trees, 12 rows for the leader row, 5 levels from 1,020
     - 1,620
   * - 26-bit add of each outcome
     - 2,590
   * - one-hot select by t
     - 2,770
   * - register input select (pair result or load)
     - 2,830
   * - clock-to-q and setup
     - 2,950

t is the sign of the 26-bit sums of the first micro-step in the non-leader
rows. It is ready at 720 + 970 = 1,690 ps, before the outcomes, and reaches
the followers through the one-hot select at 1,870 ps. In cycle 1 the routing
of the loaded rows adds 180 ps and the path ends at 3,130 ps. For a 3-row
group the pair cycle ends at about 2,770 ps (2,950 ps in cycle 1) and for a
2-row group at about 2,590 ps (2,770 ps).

.. list-table::
   :header-rows: 1

   * - Follower resolve (cycle 6, 4-row group, leader row)
     - Ends at (ps)
   * - correction micro-step on the first tree, as in the pair cycle
     - 1,020
   * - digit select of G_n by group size, two 2:1 levels
     - 1,140
   * - compensation tree, 15 rows, 6 levels
     - 1,860
   * - carry out of the low 16 bits (the floor)
     - 2,160
   * - 3:2 level adding the carry
     - 2,280
   * - leader-column zeroing and register input select
     - 2,340
   * - clock-to-q and setup
     - 2,460

The normalization of the correction result reaches only the product columns
above bit 29, and that of the resolve result works on the top columns, which
do not wait for the floor carry and are ready at 2,100 ps.

.. list-table::
   :header-rows: 1

   * - Conversion unit (cycle 6, leader row of a 4-row group)
     - Ends at (ps)
   * - the row's pair of the next leader column, column select
     - 180
   * - partners' pairs, row and column select, sign select by the correction
       directions
     - 420
   * - digit select of G_n by group size, two 2:1 levels
     - 540
   * - rounding carries from the followers' networks, selected, signed and
       digit-selected
     - 840
   * - one tree from 540, 6 pairs of 14 rows and a row of constants (85
       rows), 10 levels
     - 1,740
   * - 46-bit add
     - 2,840
   * - leader unit register input select
     - 2,900
   * - clock-to-q and setup
     - 3,020

.. list-table::
   :header-rows: 1

   * - Output cycle 51
     - Ends at (ps)
   * - sign select of row 7
     - 60
   * - 3:2 level with the rounding constant (2^6, plus 2 for a negated
       row)
     - 180
   * - 30-bit add
     - 1,180
   * - range check of the top bits (two gate levels, counted as 120) and
       saturation select
     - 1,360
   * - column permutation, one-hot 8:1
     - 1,540
   * - clock-to-q and setup
     - 1,660

The front end forms its first products in cycle 0 from the lane's registers.
A 17 x 17 product (Booth select 60, 9 rows in 4 levels, a 34-bit add at most
1,100 ps) ends at about 1,760 ps with setup, plus the wire from the lane.
Pivot 0 in cycle 2 (the comparisons of the 34-bit diagonals, at most
1,100 ps, the pivot decode 120, the column select 180 and the leader unit's
input select 60) ends at about 1,580 ps. The rounding and saturation of
rows 0 to 4 in cycle 39 is the output cycle without the sign select and the
column permutation and ends at about 1,420 ps.

.. list-table::
   :header-rows: 1

   * - Path
     - Ends at (ps)
     - Against 2,713 ps
   * - leader unit pair cycle, 4-row group, cycle 1
     - 3,130
     - misses by 417
   * - conversion unit, cycle 6
     - 3,020
     - misses by 307
   * - leader unit pair cycle, 4-row group, cycles 2 to 5
     - 2,950
     - misses by 237
   * - follower pair cycle, 4-row group, cycle 1
     - 2,930
     - misses by 217
   * - follower pair cycle, 4-row group, cycles 2 to 5
     - 2,750
     - misses by 37
   * - follower resolve, cycle 6
     - 2,460
     - clears by 253
   * - front end products, cycle 0
     - 1,760
     - clears by 953
   * - output, cycle 51
     - 1,660
     - clears by 1,053

The tightest path is the leader unit's pair cycle in cycle 1, which misses
2.713 ns by about 420 ps on these figures, and by about 240 ps in cycles 2
to 5. Its second micro-step can start only from the pairs of the first, and
each outcome still needs its rounding carries, a tree, a 26-bit add and the
select by t. The conversion unit misses by about 300 ps and the follower pair
cycle by about 220 ps in cycle 1 and 37 ps in cycles 2 to 5. Synthesis meets
2.713 ns by the layout estimate (table above), but only a layout can show
whether these paths close. They are the first to check after a change to the
rotation arithmetic.

The RTL differs from these estimates in four places, and each adds delay to
the path it is in:

- The leader unit adds and takes signs at the full 30 bits of the working
  word, not at 26 bits (1,000 ps instead of 970 ps per add).
- The followers and the conversion units join the rounding carries of a
  micro-step as one 4-bit sum in a 3:2 level after the tree, one level more
  than counted above.
- The conversion unit forms the correction tree, the compensation tree of
  ``slv_qr_gain`` and then a 48-bit carry network, in place of the single
  tree of 85 rows and the 46-bit add of the table.
- The conversion unit decodes the leader column from the permutation in the
  resolve cycle, so its column select does not start at a register.

Area
----

Synthesis of ``slv_qr`` (``make synth SYNTH_TOP=slv_qr``, slow corner,
balanced goal) gives 1,075,063 cells and 16,044 registers. The budget is
650,000 cells per lane, front end included, so the engine misses it by 65%.
The estimate below was made before the RTL was written and shows where the
cells go.

The estimate counts the full adders of all sums and takes a carry-propagate
add as 1.5 full adders per bit. The scale, 4 cells per full adder with the
registers and adds included, comes from the synthesis of the former complex engine
(216,579 cells, of which 88,217 in the order pipeline and about 2,000 for each
of its 64 real coordinates). Such a coordinate has about 500 full adders (two
outcomes of a 4-term 25-bit sum, 100, a correction and compensation sum of 12
rows, about 300, and three 25-bit adds). Selects come on top, at 4 cells per
bit of a one-hot 8:1 select, 3 per bit of a 5:1 and 2 per bit of a 3:1,
because that engine has few. The front end's products are scaled from its
order pipeline, 88,217 cells for 128 products of 16 x 16 bits and the minors,
which bounds a product at about 700 cells.

.. list-table::
   :header-rows: 1

   * - Block
     - Basis
     - Cells
   * - main array followers
     - 96 coordinates of about 9,700 cells. Each has 1,260 full adders (two
       micro-step trees of 12 rows, 330 each, the compensation tree, 510,
       and the rounding and floor carries, 90), and 4,700 cells of row,
       shift and digit selects.
     - 930,000
   * - tail array followers
     - 36 coordinates of about 7,200 cells, with trees of 8 rows for groups
       of 2 and 3
     - 260,000
   * - leader units
     - 11 members in the main unit's engines (widths 4, 4 and 3) with 76
       outcome trees of up to 270 full adders and their 26-bit adds, 3
       members with 12 outcomes in the tail, selects and registers
     - 126,000
   * - conversion units
     - 8 main rows of about 23,500 cells (a tree of about 3,350 full adders,
       a 46-bit add and 9,800 cells of selects, mostly the digit select of
       84 rows) and 3 tail rows of about 14,000
     - 230,000
   * - front end
     - 96 products of 17 x 17 bits at about 700 cells, Gram sums, Schur
       differences, shifts, comparisons and about 6,000 register bits
     - 105,000
   * - holding and output
     - 3,720 holding register bits, 96 adds of 30 bits, rounding,
       saturation, column selects and 1,624 output register bits
     - 30,000
   * - control
     - counters and schedule decode
     - 5,000
   * - total per lane
     -
     - 1,690,000

The estimate is about 1.6 times the synthesized count. By the estimate the
main array's followers alone exceed the budget, because each coordinate holds
two micro-step trees on pairs and a compensation tree of 15 rows on 48 bits.
The conversion units are built with a correction tree followed by a
compensation tree, which by the estimate takes a quarter of the area of the
single tree but about 360 ps more. The estimate also holds rows 0 to 4 as
pairs, whereas the RTL holds their codes (1,000 bits), and counts 96 front
end products, whereas the RTL has 60 multipliers.

Fixed-point study
-----------------

The built arithmetic is the variant "5 pairs in series, operands rounded",
which ``dv/model/qr_real_model.py`` models bit for bit. It is compared with
other variants and with a floating-point QR of the same quantized inputs in
the same real column order (the integer order above) on 4,000 tiles (16,000
vectors) of i.i.d. Rayleigh 4x4 channels with four layers per modulation, at
22, 29, 35 and 41 dB per receive antenna for QPSK, 16-QAM, 64-QAM and
256-QAM. The R error is relative RMS, the Z error is RMS in symbol units, and
the symbol error rate (SER) is that of a hard ZF-SIC detector on z, a symbol
being wrong when either of its real levels is. A variant is confirmed when
its fixed-point SER, pooled over the seeds 1 to 6 and 4230, is at most 5%
above the float SER at every modulation. All variants use a 30-bit working
word with 14 fractional bits unless stated, R 16/7 and z 18/7. The table
below is from ``cd dv && python3 -m model.qr_real_study`` with seed
``SEED_REAL_QR`` = 4230, which took 220 s on one core for the nine variants.
A merged pair expands the second micro-step of a cycle into the terms of the
first, and the rows marked planned are those of an earlier plan.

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
     - 5 pairs in series, operands rounded
     - 0.0027
     - 0.0039
     - 0.0048
     - 0.0046
     - 1.027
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
     - 5 pairs in series, operands rounded
     - 0.0027
     - 0.0075
     - 0.0061
     - 0.0060
     - 1.018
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
     - 5 pairs in series, operands rounded
     - 0.0028
     - 0.0149
     - 0.0077
     - 0.0077
     - 0.994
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
     - 5 pairs in series, operands rounded
     - 0.0027
     - 0.0294
     - 0.0117
     - 0.0117
     - 1.004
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

Merged pairs with every term rounded have R and z errors slightly below those
of the two micro-steps in series with truncated terms (first pass). With
truncated terms the bias of up to 33 floors per entry takes 256-QAM over the
limit. Predicting the second direction from sign(v_j - s_j a_0) fails by far.
Four merged pairs (eight micro-steps and the correction, five cycles per step)
raise the Z error by a factor of 3 to 4 and fail at 64-QAM and 256-QAM. The
requirements' starting point, eight iterations in a 16-bit working word with
7 fractional bits, fails at every modulation, because the channel entries
grow within a step and c y exceeds the word's range of ±256, so the state
saturates. Starting each step with a single micro-step, which would let cycle
1 begin from a carry-save value, leaves ten micro-steps and doubles the Z
error. 64-QAM is then over the limit, and a 32-bit word does not recover it.
The built variant, two micro-steps in series with every term rounded, has R
and Z errors equal to or slightly below those of the planned merged pairs.

Fixed and float SER are measured on the same noise, so their ratio varies
much less than the 3 to 4% counting error of each SER, but it still varies
from seed to seed. Variants are therefore confirmed on the pooled sample
below, from ``cd dv && python3 -m model.qr_real_study --pooled`` (seeds 1 to
6 and 4230 of ``POOLED_SEEDS``, 4,000 tiles per modulation and seed, 519 s on
one core for the three pooled variants). The ratio is that of the summed SERs, and the smallest and largest
are the ratios of single seeds.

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

Merged pairs with rounded terms meet the rule on the pooled sample at every
modulation, with 256-QAM closest at 1.031. Single seeds run up to 1.054 at
256-QAM, so a one-seed run can cross the limit. Four merged pairs fail at
64-QAM and 256-QAM on the pooled sample as well.

The built arithmetic meets the rule on the pooled sample as well, with
256-QAM closest at 1.025. Its single seeds reach 1.056 at 16-QAM and 1.060 at
256-QAM.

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
     - 5 pairs in series, operands rounded
     - 0.0039
     - 0.0038
     - 1.013
     - 0.972
     - 1.039
   * - 16QAM
     - 5 pairs in series, operands rounded
     - 0.0076
     - 0.0075
     - 1.016
     - 0.994
     - 1.056
   * - 64QAM
     - 5 pairs in series, operands rounded
     - 0.0097
     - 0.0097
     - 1.002
     - 0.981
     - 1.026
   * - 256QAM
     - 5 pairs in series, operands rounded
     - 0.0129
     - 0.0126
     - 1.025
     - 0.998
     - 1.060

Order check
-----------

The integer order of this chapter was compared with the floating-point real
SQRD order (c5 of the detection order study) on the acceptance sample of that
study (seeds 4601 to 4603, 2 slots, 2,016 vectors per SNR). Both run the
lane's floating-point search, so only the order differs. The table gives raw
bit errors and the ratio of the integer order's errors to c5's, as printed
by ``cd dv && python3 -m model.qr_real_study --order`` after the single-seed
table.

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

Every case below is a deterministic function of the inputs, and the engine
matches the model bit for bit in each.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - zero column (a layer of zeros)
     - Its two real columns have diagonal 0 and are taken first, in-phase
       first. The leader vector is zero, so s, t and the correction
       directions are all +1 and the group is rotated by fixed angles. R has
       zero diagonal entries there, and z keeps its norm.
   * - two repeated columns
     - After the first of the two is pivoted the second keeps a small
       residual and is taken next, ties going to the lower index. Its R
       diagonal is the part of the leader column that the rotations leave
       unconverged, up to about 2^-9 of the column norm. Two layers that
       both hold 32000 in the in-phase part of antenna 0 and zero elsewhere
       give the order 0 2 1 3 and the diagonal codes 32000 11 31371 14 in
       the model.
   * - rank 1 channel
     - The weakest real column is taken first and keeps its norm, one more
       real column keeps a large residual, and the order of the others
       follows the rounding of steps 4 and 5 of Column order and the tie
       rule. With every antenna at 4096 x [1, 0.5-0.25j, -0.75, 0.3j] in
       codes the order is 6 1 5 3 0 2 4 7 and the diagonal codes are
       2458 12 0 1026 4 0 0 0. R[k][k] = 0 can occur at any level, the root
       included, and the K-best search must accept it.
   * - one layer
     - Order 0 1, then real columns 2 to 7 in place. The six idle real
       levels have zero R rows and columns. Their z entries hold the residual
       of c y after the fixed rotations of the zero-leader steps, which the
       search ignores.
   * - orthogonal layers of decreasing norm
     - Pivot 0 is the weakest in-phase column. The other columns follow
       their scaled diagonals, and equal scaled diagonals go in index order.
       DFT columns of amplitudes 400, 300, 200 and 100 give the reversal
       6 7 4 5 2 3 0 1 with diagonal codes 200 200 400 400 600 600 800 800.
       Amplitudes 15000, 120, 110 and 100 give 6 4 5 7 2 3 0 1, and 15000,
       40, 30 and 20 give 6 2 3 4 5 7 0 1.
   * - all-zero channel
     - identity order, R zero
   * - minimum noise variance
     - no effect, the QR never sees the noise variance
   * - mode change between adjacent tiles
     - Layers and modulation are taken in the cycle of the tile's
       ``qr_in_valid``, and nothing of the previous tile is used. The front
       end is idle from cycle 28 to the next start, and the tail and output
       stage work from a copy of the permutation.
   * - ``qr_in_layers`` of 0 or above 4
     - Not legal. 0 gives every column inactive (identity order, R zero),
       and 5 to 7 are taken as 4.
   * - start 38 or 39 cycles after the previous one
     - Protocol error. The earlier tile has handed its rows to the tail
       array and completes with ``qr_out_valid`` 52 cycles after its start.
       The later tile is processed as usual.
   * - start 37 or fewer cycles after the previous one
     - Protocol error. The later tile is processed, and the earlier one is
       dropped without ``qr_out_valid``.
   * - reset while tiles are in flight
     - Every tile in the front end, either array or the output stage is lost
       without ``qr_out_valid``, and the outputs read zero. A start in the
       first cycle after the reset is released is accepted and completes.

A start restarts the main control, so an earlier tile still in the main
array is lost, while one that has reached the tail array is not. No data of
one tile reaches another in either case, because every data register is
loaded by its own tile before use (the front end in cycles 0 to 2, the
arrays at the ends of cycles 2 and 38, the sign of row 7 at the end of cycle
50).

Verification
------------

``dv/model/qr_real_model.py`` is the bit-exact model (``qr_tile``,
``qr_batch``, ``real_order``, ``check_schedule`` and the bus helpers
``pack_h``, ``pack_y``, ``unpack_r``, ``unpack_z`` and ``unpack_perm``). The
unit tests run with

``cd dv && python3 -m pytest -q tests/unit/qr tests/unit/qr_front tests/unit/qr_cols tests/unit/qr_lead``

and ``SLV_BUILD_DIR`` selects the build folder. They compile with assertions
on and random initial state. Because the followers are written as loops,
the simulator holds one copy of the follower code per array, and
``test_qr.py`` takes about 2 minutes with its build on a shared machine of
8 cores. The tests of ``test_qr.py`` pass bit-exact against the
model.

.. list-table:: ``dv/tests/unit/qr/test_qr.py``, with ``rtl/checkers/slv_qr_chk.sv``, ``slv_qr_cols_chk.sv`` and ``slv_qr_front_chk.sv``
   :header-rows: 1

   * - Test
     - Checks
   * - ``random_tiles``
     - 32 tiles (2 per layer count and modulation, seed 4111) started
       exactly 40 cycles apart, R, z and permutation bit-exact against the
       model at a latency of 52, outputs held between results, and the float
       checks below
   * - ``input_sampling``
     - 5 tiles whose inputs change in the cycle after the start, bit-exact
   * - ``spacing_and_hold``
     - 12 tiles at spacings of 40 to 79 cycles with random layers and
       modulation and random data on the inputs between starts, bit-exact,
       float checks
   * - ``mode_changes``
     - 11 tiles whose layer count and modulation change every tile, layer
       counts 0, 5, 6 and 7 included, bit-exact. A layer count of 0 gives
       the identity order and R zero.
   * - ``defined_results``
     - zero column, repeated column, three equal columns, rank 1, zero
       channel, the three orthogonal-layer cases and the reversal with 1 to
       3 layers, idle levels with 1 to 3 layers, every code at -32768,
       full-scale corners and a large channel with full-scale y, bit-exact,
       with the orders of Defined results, the reversal's diagonal and the
       first diagonal of rank 1. The diagonal of a repeated column must stay
       within 2^-7 of the column norm plus 1 LSB.
   * - ``short_spacing``
     - a tile followed by another 1, 20, 36, 37, 38 or 39 cycles later and
       a third 40 cycles after that. The first gives no result at 37 or
       fewer and completes at 38 and 39, and every tile that completes is
       bit-exact at a latency of 52.
   * - ``reset_mid_tile``
     - reset at cycles 20, 45 and 51 of tile A, with tile B started 40
       cycles after A where that is before the reset. No result for any
       tile in flight, and a start in the first cycle after the reset is
       bit-exact.
   * - ``reset_clears_outputs``
     - outputs read zero in reset, after it before any tile, and again
       after a second reset that follows a tile
   * - ``test_qr_constants``
     - ``SLV_QR_LAT`` of 52, the G_n and c constants, the working format
       and the correction shift of ``slv_qr.vh`` equal the model's, and the
       schedule passes ``check_schedule``. Needs no RTL.
   * - ``test_qr_checks_on_model``
     - the float and defined-result checks pass on the model's own results.
       Needs no RTL.

The float checks hold for every tile inside the input range. R is upper
triangular with a nonnegative diagonal and zero at the idle levels, and idle
columns keep their positions. Each pivot's float residual norm squared lies
within 2^-10 of the largest squared column norm of the smallest open one.
R^T R matches the Gram matrix of the permuted channel within 1% of the
largest squared column norm plus 2 LSB, and the norm of each z is within 0.5%
of c times the norm of y plus 2 LSB. On full-rank tiles every R row equals
that of ``numpy.linalg.qr`` up to its sign within 0.004 of the largest column
norm plus 1.5 LSB, with a mean relative error of at most 0.003, and z equals
Q^T c y within 1% of the norm of c y plus 2 LSB.

.. list-table:: Tests of the sub-modules
   :header-rows: 1

   * - File
     - Tests
     - Checks
   * - ``dv/tests/unit/qr_front/test_qr_front.py``, with
       ``rtl/checkers/slv_qr_front_chk.sv``
     - ``random_tiles``, ``defined_cases``, ``full_scale_codes``,
       ``reset_mid_tile``, ``early_start``
     - state, pivot-0 column and permutation of ``slv_qr_front`` against the
       model in the cycles they are used, for every layer count 0 to 7 and
       modulation with channels from a few LSB to full scale, the defined
       cases, codes of -32768 and 32767, a reset that cuts a tile and starts
       less than 40 cycles apart
   * - ``dv/tests/unit/qr_cols/test_qr_cols.py``, main (8 rows) and tail
       (3 rows from row 5)
     - ``cols_random_directions``, ``cols_follow_whole_tile``,
       ``cols_range_limits``, ``cols_zero_and_equal_rows``,
       ``cols_hold_after_reset``, ``test_reference_matches_project_model``,
       ``test_formats_match_include``
     - every step's table with random directions and carry-save splits,
       whole tiles with converging directions against the model, values and
       splits at the guard-bit limits, zero columns and equal rows, state
       held after reset, the testbench's reference against the model, and
       the testbench's pair format and gains against ``slv_qr.vh``
   * - ``dv/tests/unit/qr_cols/test_qr_conv.py``, main and tail
     - ``conv_random_states``, ``conv_range_limits``,
       ``conv_zero_and_equal_rows``, ``conv_converged_columns``
     - exact leader-column entries of ``slv_qr_conv`` for every step from
       random, limit, zero and equal-row states and from converged columns
   * - ``dv/tests/unit/qr_lead/test_qr_lead.py``
     - ``lead_directions``, run by ``test_qr_lead_main`` and
       ``test_qr_lead_tail``
     - flip, s, t and correction directions of ``slv_qr_lead`` for every
       step's groups over the five pair cycles and the resolve, on 300 tiles
       of leader columns from full range to single nonzero entries and
       zeros

.. list-table:: Assertions of ``slv_qr_chk``
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_latency``
     - ``qr_out_valid`` exactly ``SLV_QR_LAT`` cycles after every start that
       is not followed by another within 37 cycles, and only then
   * - ``a_out_spacing``
     - at least 37 cycles without ``qr_out_valid`` after each one
   * - ``a_diag_nonnegative``, ``a_lower_zero``
     - at ``qr_out_valid``, diagonal of R nonnegative, entries below it zero
   * - ``a_perm_complete``
     - every original real column appears exactly once in ``qr_out_perm``
   * - ``a_perm_inactive``
     - at ``qr_out_valid``, every real position at or above twice the tile's
       ``qr_in_layers`` holds its own index
   * - ``a_hold``, ``a_known``
     - outputs change only with ``qr_out_valid`` and are never unknown

The checker also holds two cover points, ``c_dropped_start`` for a tile
dropped by an early start and ``c_kept_close_start`` for a tile that
completes although the next start came less than 40 cycles after it. It
reads only the engine's ports, because the simulator builds the engine as a
block of its own (see Verification) and binds a checker of ``slv_qr`` to a
copy that has only the ports. The control of each array is checked by
``rtl/checkers/slv_qr_cols_chk.sv``, bound to ``slv_qr_cols``.

.. list-table:: Assertions of ``slv_qr_cols_chk``
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_cycle_kind``
     - load, pair cycle and resolve of an array are exclusive
   * - ``a_lead_col_onehot``
     - at most one leader column per row
   * - ``a_load_idle``
     - the tail array is loaded only when idle, that is never between a
       load and the resolve of its last step (the main array may be
       reloaded by an early start, which drops its tile)
   * - ``a_step_range``
     - pair cycles and resolves fall only between a load and the resolve of
       the array's last step, with a step number of that array

Known limitations
-----------------

- The engine takes 1,075,063 cells per lane (``make synth SYNTH_TOP=slv_qr``)
  against a budget of 650,000, a miss by 65%.
- Synthesis gives +49 ps by the layout estimate and -928 ps before repair.
- Laid out whole, the engine misses setup at WC by 205 ps and recovery at WC
  by 17 ps, and the equivalence check of its routed netlist gives no answer
  within its budget, so ``make pnr`` fails on it (Synthesis chapter, section
  Open timing misses).

- The bit-exact lane model gives a BER ratio of 1.29 at 64-QAM and 22 dB
  on the ten-times sample of the detection order study, against the 1.25 of
  the soft-accuracy requirement (``make order-study``). The bit-exact model
  of this engine with the lane's floating-point search gives 1.31 there, and
  the floating-point order (c5) 1.32.
- A single seed of the fixed-point study can exceed the 5% rule (up to 1.060
  at 256-QAM), although the pooled sample meets it.

.. include:: qr_order_study.rst
