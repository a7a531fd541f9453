Detection order study
---------------------

The soft-accuracy acceptance test (``dv/tests/top/test_accept_soft.py``)
misses its BER ratio of 1.25 at the highest SNR of every modulation, and a
floating-point K-best at K=10 with the present order misses by the same
amount. The study below therefore works in floating point and changes the
detection order and the candidate list, not the arithmetic. It is produced by

``OMP_NUM_THREADS=2 python3 dv/model/ordering_study.py``

(about 6.5 minutes of CPU time on two cores, 8 min 50 s of wall time on a
loaded machine; ``--quick`` runs only the acceptance-size sample in about
40 s of CPU time, and ``--options a,c5`` selects options).

Method
~~~~~~

- Vectors. ``generate`` draws channels, symbols and noise exactly as
  ``SlotTraffic`` of ``dv/tests/top/test_accept_bench.py`` does for the
  acceptance test (checked against it: the same H, y and bits for all three
  SNRs). The acceptance sample uses the test's seeds (4601, 4602, 4603) and
  its two slots, 2,016 vectors per SNR. The ten-times sample uses the same
  generator with seeds 4701, 4702 and 4703 and 20 slots, 20,160 vectors per
  SNR. SNRs are the test's: 9, 12 and 15 dB (16-QAM), 16, 19 and 22 dB
  (64-QAM), 22, 25 and 28 dB (256-QAM).
- References, as in the test: exhaustive max-log ML for 16-QAM and the
  floating-point K-best at K=64 with the static norm order for 64- and
  256-QAM. Raw errors are counted from the LLR signs, which are the bits of
  the smallest-distance candidate. ``float_ref.ml_hard`` (the argmin of
  ``ml_maxlog``, found by slicing the first layer) and the K=64 best leaf of
  ``float_ref.lane_search`` were checked to give the same error counts as
  ``ml_maxlog`` and ``kbest``.
- The lane's search in floating point (``float_ref.lane_search``): real-valued
  K-best with K=10, survivors the 10 smallest children of all survivors (the
  on-demand enumeration finds exactly these), the best discarded path of
  levels 8 to 2 completed by its first child at every lower level, and the
  hard decision taken as the smallest distance over the final list and the
  completed paths. The last level's counter-hypotheses are children of the
  best parent and can never have a smaller distance than the best leaf, so
  they cannot change a sign and are left out. With the present order this
  model gives 102, 136 and 345 errors at 15, 22 and 28 dB on the acceptance
  sample, against 101, 131 and 359 of the RTL, so it tracks the lane.
- Orders are chosen per tile from the channel, as the QR engine sees it.

Options
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Key
     - Option
   * - a
     - present: static norm order, weakest layer first in the QR, strongest
       at the root, I and Q of a layer on adjacent levels
   * - b1
     - SQRD (Wuebben et al.), complex: at each elimination the remaining
       layer with the smallest norm after the eliminations so far; the
       strongest remaining layer is left for the root
   * - b2
     - the other direction of the greedy choice: largest remaining norm
       first, weakest layer at the root
   * - c1
     - V-BLAST order (optimal ZF successive cancellation), complex, chosen
       from the root down from the principal minors of the Gram matrix
   * - c2, c3
     - b1 and c1 on the MMSE Gram matrix H^H H + nvar I (order only, the QR
       and the search are those of H)
   * - c4
     - second pass: the static-order QR, then the layers re-sorted by their
       R diagonal (smallest first) and a second QR
   * - c5
     - real-valued SQRD: the greedy smallest-norm choice over the eight real
       columns separately, so the I and Q levels of different layers
       interleave
   * - c6
     - c3 with the two best discarded paths of every level completed
   * - c7
     - per vector, the smaller of the two distances of two full searches,
       static order and c3
   * - c8
     - complex SQRD for the first two layers of the QR, real-valued SQRD over
       the four real columns of the last two (the top four levels)
   * - c9
     - complex SQRD for the first layer of the QR, real-valued SQRD over the
       other six real columns
   * - c10
     - c5 computed as the pivoted Cholesky of the ordering plan below, with
       its rounding: Gram words with 18 fractional bits after block
       normalization, matched-filter words with 12, a 20-bit inverse square
       root, R and z rounded to the lane's 7-fraction output grids
   * - c11
     - c5 with the second-best discarded path of levels 8, 7 and 6 completed
       as well (three more completed paths)

Study results
~~~~~~~~~~~~~

Each cell gives the option's raw bit errors and, in brackets, their ratio to
the reference's errors. The requirement is a ratio of at most 1.25 at every
SNR.

.. list-table:: Acceptance sample (seeds 4601 to 4603, 2 slots, 2,016 vectors per SNR)
   :header-rows: 1

   * - Option
     - 16-QAM, 9 dB
     - 16-QAM, 12 dB
     - 16-QAM, 15 dB
     - 64-QAM, 16 dB
     - 64-QAM, 19 dB
     - 64-QAM, 22 dB
     - 256-QAM, 22 dB
     - 256-QAM, 25 dB
     - 256-QAM, 28 dB
     - Worst ratio
   * - reference
     - 1843
     - 499
     - 63
     - 2689
     - 715
     - 90
     - 3502
     - 1248
     - 172
     -
   * - a
     - 1889 (1.02)
     - 516 (1.03)
     - 102 (1.62)
     - 2903 (1.08)
     - 787 (1.10)
     - 136 (1.51)
     - 3581 (1.02)
     - 1448 (1.16)
     - 345 (2.01)
     - 2.01
   * - b1
     - 1879 (1.02)
     - 499 (1.00)
     - 72 (1.14)
     - 2876 (1.07)
     - 760 (1.06)
     - 99 (1.10)
     - 3545 (1.01)
     - 1390 (1.11)
     - 281 (1.63)
     - 1.63
   * - b2
     - 1933 (1.05)
     - 554 (1.11)
     - 131 (2.08)
     - 2945 (1.10)
     - 947 (1.32)
     - 310 (3.44)
     - 3880 (1.11)
     - 1714 (1.37)
     - 695 (4.04)
     - 4.04
   * - c1
     - 1861 (1.01)
     - 499 (1.00)
     - 74 (1.17)
     - 2874 (1.07)
     - 762 (1.07)
     - 99 (1.10)
     - 3546 (1.01)
     - 1392 (1.12)
     - 249 (1.45)
     - 1.45
   * - c2
     - 1876 (1.02)
     - 503 (1.01)
     - 72 (1.14)
     - 2876 (1.07)
     - 760 (1.06)
     - 99 (1.10)
     - 3545 (1.01)
     - 1390 (1.11)
     - 281 (1.63)
     - 1.63
   * - c3
     - 1861 (1.01)
     - 499 (1.00)
     - 74 (1.17)
     - 2874 (1.07)
     - 762 (1.07)
     - 99 (1.10)
     - 3546 (1.01)
     - 1392 (1.12)
     - 249 (1.45)
     - 1.45
   * - c4
     - 1946 (1.06)
     - 505 (1.01)
     - 117 (1.86)
     - 2951 (1.10)
     - 843 (1.18)
     - 213 (2.37)
     - 3647 (1.04)
     - 1509 (1.21)
     - 456 (2.65)
     - 2.65
   * - c5
     - 1868 (1.01)
     - 499 (1.00)
     - 64 (1.02)
     - 2823 (1.05)
     - 720 (1.01)
     - 97 (1.08)
     - 3517 (1.00)
     - 1332 (1.07)
     - 195 (1.13)
     - 1.13
   * - c6
     - 1856 (1.01)
     - 498 (1.00)
     - 70 (1.11)
     - 2821 (1.05)
     - 751 (1.05)
     - 99 (1.10)
     - 3541 (1.01)
     - 1368 (1.10)
     - 241 (1.40)
     - 1.40
   * - c7
     - 1859 (1.01)
     - 501 (1.00)
     - 69 (1.10)
     - 2830 (1.05)
     - 747 (1.04)
     - 99 (1.10)
     - 3515 (1.00)
     - 1359 (1.09)
     - 233 (1.35)
     - 1.35
   * - c8
     - 1864 (1.01)
     - 506 (1.01)
     - 67 (1.06)
     - 2816 (1.05)
     - 743 (1.04)
     - 107 (1.19)
     - 3542 (1.01)
     - 1344 (1.08)
     - 233 (1.35)
     - 1.35
   * - c9
     - 1871 (1.02)
     - 499 (1.00)
     - 67 (1.06)
     - 2801 (1.04)
     - 730 (1.02)
     - 105 (1.17)
     - 3517 (1.00)
     - 1308 (1.05)
     - 209 (1.22)
     - 1.22
   * - c10
     - 1851 (1.00)
     - 506 (1.01)
     - 66 (1.05)
     - 2788 (1.04)
     - 727 (1.02)
     - 90 (1.00)
     - 3514 (1.00)
     - 1320 (1.06)
     - 190 (1.10)
     - 1.10
   * - c11
     - 1863 (1.01)
     - 499 (1.00)
     - 63 (1.00)
     - 2791 (1.04)
     - 717 (1.00)
     - 90 (1.00)
     - 3506 (1.00)
     - 1315 (1.05)
     - 174 (1.01)
     - 1.05

.. list-table:: Ten-times sample (seeds 4701 to 4703, 20 slots, 20,160 vectors per SNR)
   :header-rows: 1

   * - Option
     - 16-QAM, 9 dB
     - 16-QAM, 12 dB
     - 16-QAM, 15 dB
     - 64-QAM, 16 dB
     - 64-QAM, 19 dB
     - 64-QAM, 22 dB
     - 256-QAM, 22 dB
     - 256-QAM, 25 dB
     - 256-QAM, 28 dB
     - Worst ratio
   * - reference
     - 18933
     - 4836
     - 808
     - 25469
     - 6964
     - 1007
     - 35701
     - 10666
     - 1877
     -
   * - a
     - 19285 (1.02)
     - 5149 (1.06)
     - 962 (1.19)
     - 26677 (1.05)
     - 8047 (1.16)
     - 1999 (1.99)
     - 36627 (1.03)
     - 12082 (1.13)
     - 3115 (1.66)
     - 1.99
   * - b1
     - 19244 (1.02)
     - 5018 (1.04)
     - 903 (1.12)
     - 26330 (1.03)
     - 7704 (1.11)
     - 1690 (1.68)
     - 36325 (1.02)
     - 11676 (1.09)
     - 2733 (1.46)
     - 1.68
   * - b2
     - 19810 (1.05)
     - 5649 (1.17)
     - 1416 (1.75)
     - 28213 (1.11)
     - 10191 (1.46)
     - 3660 (3.63)
     - 38387 (1.08)
     - 15401 (1.44)
     - 5649 (3.01)
     - 3.63
   * - c1
     - 19253 (1.02)
     - 5067 (1.05)
     - 936 (1.16)
     - 26258 (1.03)
     - 7690 (1.10)
     - 1623 (1.61)
     - 36286 (1.02)
     - 11428 (1.07)
     - 2477 (1.32)
     - 1.61
   * - c2
     - 19266 (1.02)
     - 5029 (1.04)
     - 903 (1.12)
     - 26332 (1.03)
     - 7688 (1.10)
     - 1690 (1.68)
     - 36308 (1.02)
     - 11676 (1.09)
     - 2733 (1.46)
     - 1.68
   * - c3
     - 19258 (1.02)
     - 5054 (1.05)
     - 941 (1.16)
     - 26266 (1.03)
     - 7678 (1.10)
     - 1600 (1.59)
     - 36272 (1.02)
     - 11427 (1.07)
     - 2477 (1.32)
     - 1.59
   * - c4
     - 19637 (1.04)
     - 5353 (1.11)
     - 1132 (1.40)
     - 27308 (1.07)
     - 8943 (1.28)
     - 2631 (2.61)
     - 37534 (1.05)
     - 13401 (1.26)
     - 4105 (2.19)
     - 2.61
   * - c5
     - 19104 (1.01)
     - 4897 (1.01)
     - 824 (1.02)
     - 25977 (1.02)
     - 7403 (1.06)
     - 1334 (1.32)
     - 36056 (1.01)
     - 11085 (1.04)
     - 2179 (1.16)
     - 1.32
   * - c6
     - 19178 (1.01)
     - 5005 (1.03)
     - 904 (1.12)
     - 26143 (1.03)
     - 7495 (1.08)
     - 1553 (1.54)
     - 36177 (1.01)
     - 11312 (1.06)
     - 2449 (1.30)
     - 1.54
   * - c7
     - 19132 (1.01)
     - 4974 (1.03)
     - 862 (1.07)
     - 26041 (1.02)
     - 7455 (1.07)
     - 1446 (1.44)
     - 36108 (1.01)
     - 11207 (1.05)
     - 2385 (1.27)
     - 1.44
   * - c8
     - 19188 (1.01)
     - 4930 (1.02)
     - 830 (1.03)
     - 26203 (1.03)
     - 7472 (1.07)
     - 1449 (1.44)
     - 36156 (1.01)
     - 11269 (1.06)
     - 2476 (1.32)
     - 1.44
   * - c9
     - 19131 (1.01)
     - 4909 (1.02)
     - 840 (1.04)
     - 26060 (1.02)
     - 7350 (1.06)
     - 1363 (1.35)
     - 36000 (1.01)
     - 11167 (1.05)
     - 2308 (1.23)
     - 1.35
   * - c10
     - 19103 (1.01)
     - 4896 (1.01)
     - 839 (1.04)
     - 26112 (1.03)
     - 7287 (1.05)
     - 1360 (1.35)
     - 36090 (1.01)
     - 11137 (1.04)
     - 2218 (1.18)
     - 1.35
   * - c11
     - 19066 (1.01)
     - 4861 (1.01)
     - 820 (1.01)
     - 25913 (1.02)
     - 7316 (1.05)
     - 1284 (1.28)
     - 36006 (1.01)
     - 11062 (1.04)
     - 2108 (1.12)
     - 1.28

Side measurements with the same functions on the ten-times sample at the
highest SNR (scratch runs, not printed by the script), for scale: with the
c5 order, K=16 would give 1.17 (64-QAM, 22 dB) and 1.05 (256-QAM, 28 dB),
and four completed discarded paths per level 1.21 and 1.09. With the complex
V-BLAST order c1, even K=20 gives 1.24 at 256-QAM and 28 dB on the acceptance
sample, worse than c5 at K=10. A real-valued V-BLAST order (optimal real
successive cancellation, far more costly to compute) gives 1.29 at 64-QAM and
22 dB, close to c5's 1.32. The MMSE variants of the real order are no better.

Findings
~~~~~~~~

- At 16-QAM and 15 dB the present order gives 1.62 on the acceptance
  sample but 1.19 on the larger one, so the acceptance vectors are an
  unlucky draw for it. Every order that looks at the residual norms (b1, c1
  to c3, c5) gives 1.17 or less on both.
- The choice towards the weakest layer at the root (b2) and the second pass
  on the R diagonal (c4) are worse than the present order.
- Complex orders, whichever rule, stop at 1.32 to 1.46 (256-QAM, 28 dB) and
  1.59 to 1.68 (64-QAM, 22 dB) on the ten-times sample. Candidate-list
  changes on top of them (c6, c7) gain 3 to 10%. With a complex-structured R the
  two top levels are the I and Q of one layer with the same diagonal and no
  coupling, so the 10 survivors after level 7 are the 10 nearest points of
  one layer, and no list change within K=10 restores the paths lost there.
- Letting the I and Q levels interleave (c5) is the only change that removes
  most of the loss: at most 1.13 on the acceptance sample and at most 1.16
  everywhere on the ten-times sample except 64-QAM at 22 dB, where it gives
  1.32. Partial interleaving (c8, c9) is in between.
- The rounded Cholesky computation of c5 (c10) gives the figures of c5
  within a few percent: 1.35 against 1.32 and 1.18 against 1.16 at the two
  worst points, and at most 1.10 on the acceptance sample.
- The extra completed paths of c11 bring 64-QAM at 22 dB to 1.28.
  No option measured reaches 1.25 at every SNR of the ten-times sample. On
  the acceptance sample c5, c10 and c11 do, with the largest ratio at 1.13.
- The acceptance sample has only 63, 90 and 172 reference errors at the
  highest SNRs, and the detector's errors come in bursts (a lost path costs
  up to 24 bits), so a ratio on it varies by about ±0.15. The ten-times
  sample gives the better estimate. The present order, for example, is
  1.51 on the acceptance sample and 1.99 on the larger one at 64-QAM and 22 dB.

Cost of each option
~~~~~~~~~~~~~~~~~~~

The K-best has no spare cycle in its 94, and the QR array is busy in all 40
cycles of a tile. The tile latency is 192 of at most 200 cycles, so 8 cycles
are free.

.. list-table::
   :header-rows: 1

   * - Option
     - What it needs
     - Fits?
   * - b1, b2, c1
     - The order follows from comparisons of principal minors of the Gram
       matrix G = H^H H, because the squared norm of column l after the
       columns of a set S are projected out is det G[S+l] / det G[S]. With 6
       complex off-diagonal Gram entries (96 products), 6 2x2 and 4 3x3
       minors, about five cycles in front of the unchanged array (SLV_QR_LAT
       49, tile latency 197). b1 alone could also be chosen during the
       decomposition with no added latency, at the cost of a leader-column
       select in the array.
     - yes
   * - c2, c3
     - as c1, with nvar added to the diagonal of G; nvar must reach the QR
       with the tile
     - yes
   * - c4
     - two decompositions per tile: 80 cycles of rotation, a second array
       and 40 more cycles of latency
     - no
   * - c5 with Givens rotations
     - a general real QR: 8 real rows by 12 real columns (8 of H, 4 of z),
       48 pair rotators instead of 32, and at least 11 stages of disjoint
       row-pair rotations for an 8x8 real matrix (greedy schedule), 55
       cycles at 5 cycles per stage: over the cadence with one array, and
       over the latency budget (at least 15 more cycles) with two
     - no
   * - c5 as a pivoted Cholesky (c10)
     - the engine of the ordering plan: 7 updates of 5 cycles, SLV_QR_LAT
       48, tile latency 196, about 2.5 times the area of the present QR
     - yes
   * - c6
     - 14 completed paths per vector: more than the 10 cycles a completion
       stage has per vector, and 27 window slots
     - no
   * - c7
     - two searches and two decompositions per tile (the search is 395,589
       cells)
     - no
   * - c8, c9
     - a real-valued tail after the complex columns: 5 more stages for the
       last 4 real columns (c8, 45 cycles in all) or about 8 stages for the
       last 6 (c9)
     - no
   * - c11
     - c10 plus 3 more completed paths: the completion stage of level 1 then
       carries exactly 10 paths per vector (it has 10 cycles), and the window
       needs 23 slots, either a third slot lane in the window and the
       soft-output unit or the three counter-hypothesis slots given up (they
       never set a sign, but they give the LLR magnitudes of the last level)
     - yes, with the extra slots

The 256-QAM loss of the CORDIC QR
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fixed-point study above finds a 1.21 times higher ZF-SIC symbol error
rate than floating point at 256-QAM with eight iterations. In the soft lane
it is not a material part of the miss. The floating-point model of the
present lane gives 345 errors at 28 dB on the acceptance vectors and the RTL
359, so the whole fixed-point loss of QR and search is 4% of the errors,
against a ratio of 2.0 from the order alone. Kept under a real-valued order
it would still take about 0.05 of the 0.07 to 0.15 of margin that such an
order leaves at 256-QAM and 28 dB, and the plan below removes it.

No schedule gives a finer angle within 40 cycles at two micro-rotations per
cycle. Ten iterations need five double micro-rotations and the resolve cycle,
six cycles per step. Row 3 needs at least seven dependent steps, a phase and
an elimination for each of columns 0 to 2 and the final phase, so any
schedule takes at least 42 cycles, and the present eight-level one 48.
Twelve iterations, which match floating point, need seven cycles per step
(at least 49). The ordering plan below replaces the rotations by a Cholesky
datapath, which has no angle resolution to lose. Its rounding loss is what
c10 measures against c5.

Ordering plan
-------------

Chosen change
~~~~~~~~~~~~~

Option c10 of the study: real-valued sorted QR (SQRD over the eight real
columns, the smallest residual norm first, so the strongest real column is
detected at the root), computed by a pivoted, fraction-free Cholesky
factorization of the Gram matrix instead of CORDIC rotations. The search
keeps K=10, its 94-cycle schedule and its arithmetic. The soft-output unit
and the lane's queue carry a permutation of real columns instead of layers.

Its floating-point figures (c5) and those of its rounded model (c10) are in
the tables above. The rounded model gives at most 1.10 on the acceptance
vectors, and on the ten-times sample at most 1.05 except 1.18 at 256-QAM and
28 dB and 1.35 at 64-QAM and 22 dB (c5: 1.13; 1.16 and 1.32). No option that
keeps the cadence and the latency reached 1.25 at 64-QAM and 22 dB on the
larger sample, so this is the best one found, not a sure pass of the
requirement as stated. The three extra completed paths of c11 would bring
that point to 1.28. They are left as a separate later change to the search
and the soft-output unit, because they cost the window slots described
above.

What the engine computes
~~~~~~~~~~~~~~~~~~~~~~~~

With Hr the real 8x8 channel (columns 2l and 2l+1 the in-phase and
quadrature columns of layer l) and c the modulation constant:

- G = Hr^T Hr (real 8x8, from the complex Gram H^H H: G[2k][2l] =
  G[2k+1][2l+1] = Re(H^H H)[k][l], G[2k+1][2l] = -G[2k][2l+1] =
  Im(H^H H)[k][l]) and B = Hr^T (c yr) for each of the four vectors.
- The work matrix M = [G | B] (8 rows, 8 + 4 columns), normalized by a
  power of four (B by the power of two) so that the largest diagonal entry of
  G lies in (1/4, 1], and a scale S = 1. The true Schur complement is
  always T = M / S with S in [1, 2).
- Eight steps j = 0..7. Step j takes as pivot p the active real column with
  the smallest diagonal M[p][p] (ties to the lower real index, so the
  in-phase column before the quadrature one), with m = M[p][p]. It retires p
  and, for every active row l and every active column or vector column q,
  forms M'[l][q] = (M[l][q] m - M[l][p] M[p][q]) / 2^f and S' = S m / 2^f,
  where 2^f is the power of two at or below S m. The output row is
  R[j][p] = m / sqrt(S m), R[j][q] = M[p][q] / sqrt(S m) for the active
  columns q, zero for the retired ones, and z_j = M[p][b] / sqrt(S m) for
  each vector column b.
- R is then permuted to sorted column order (column j of the output is the
  real column pivoted at step j), shifted back by the block exponent,
  rounded and saturated to 16/7, z to 18/7, as now. R^T R equals the
  permuted G and z = Q^T c y, so z = R a + noise as before, and the order is
  exactly the greedy real SQRD order (the diagonal of T is the squared norm
  of each remaining column after the pivoted ones are projected out).

This is the function that ``pivoted_cholesky`` in
``dv/model/ordering_study.py`` models (rounded, not yet bit-exact). The
bit-exact model replaces ``qr_model.qr_batch`` before the RTL is written.

Formats of the plan
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Note
   * - H and y samples, c
     - as now (16/7, 12-fraction c)
     - unchanged
   * - Gram products and sums
     - 16x16 products, exact 34-bit sums
     - the 4 diagonal sums are today's column norms
   * - block exponent k
     - 5 bits
     - G shifted right by 2k, B by k, so that the largest diagonal of G lies
       in (1/4, 1]
   * - M, Gram part
     - 20 bits signed, 18 fractional, range ±2
     - ``abs(T[l][q]) <= 1`` (positive semidefinite, normalized) and S < 2
   * - M, vector part
     - 28 bits signed, 12 fractional, range ±32768
     - ``abs(z) <= norm(c y)``, at most 9,400 at full scale, times S < 2;
       in the RTL's units, finer than the model for every modulation
   * - S
     - 20 bits unsigned, 19 fractional, [1, 2)
     - side register
   * - update products
     - 20x20 (Gram part) and 20x28 (vector part), both products of one entry
       in one carry-save tree, rounded half up after the shift by f
     - the model rounds after every update, as here
   * - 1/sqrt(S m)
     - 20 significant bits: a 1,024-entry seed table (11 bits) indexed by the
       exponent parity and the 9 bits after the leading one, then one
       Newton-Raphson step
     - ``CHOL_RSQRT_BITS``
   * - dead-pivot threshold
     - m <= 4 LSB (2^-16)
     - ``CHOL_ZERO``
   * - R, z outputs
     - 16/7 and 18/7, rounded half up and saturated, as now
     - unchanged
   * - permutation
     - 24 bits, bits [3j+2:3j] = original real column (2 x layer +
       component) of sorted position j
     - was 8 bits of layers
   * - working state of the CORDIC array, gain constant
     - removed
     -

Step schedule
~~~~~~~~~~~~~

One step takes five cycles, and its chain (pivot, update, next pivot) never
waits for the inverse square root, which is off the chain. Cycle A of step j
is cycle 5 + 5j after ``qr_in_valid``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Update array (the chain)
     - Output side pipeline of step j
   * - A
     - partial products of M[l][q] m and -M[l][p] M[p][q] for the Gram part,
       reduced in one carry-save tree per entry; side multiplier S m
     -
   * - B
     - carry-propagate sums of the Gram part (42 bits); partial products of
       the vector part in the same multipliers; S m complete
     -
   * - C
     - Gram part shifted right by e (the exponent of m, known since cycle E
       of the last step) and by one more bit when S m >= 2^(e+1) (S is in
       [1, 2), so f is e or e+1), rounded to 20/18; vector-part sums;
       S' = S m / 2^f
     - normalize S m, seed table
   * - D
     - compare tree over the new diagonals of the active columns (at most 7
       values, 3 levels), one-hot pivot of step j+1; vector part shifted and
       rounded to 28/12
     - seed squared
   * - E
     - pivot row of step j+1 selected (one-hot AND-OR of 12 entries), m and
       its exponent e registered
     - S m times the square
   * - F (= A of step j+1)
     -
     - Newton-Raphson step: 1/sqrt(S m)
   * - G
     -
     - the 13 output products (R[j][j] = m times the root, 7 R entries, 4 z
       values) from the pivot row and m of step j, copied at cycle E into a
       hold register because the pivot row register takes step j+1's row
   * - H
     -
     - shift by the block exponent and the half exponent of S m, rounding,
       saturation, write to row j of the output buffer (in original column
       order)

Each cycle holds one multiplier stage, one carry-propagate add, one shift
with rounding, one compare tree or one select, the depth of what the search
already closes. The update array has one multiplier pair per entry of the
upper triangle of the 8x8 Gram part (36 entries, 72 multipliers, the
diagonal included), used for the vector part's 32 entries in cycle B; the
active mask decides which entries are written. Step 7 has one active column
left, so it needs only the S m product and its output row.

Plan schedule and latency
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cycle after ``qr_in_valid``
     - Event
   * - 0
     - inputs registered
   * - 1
     - element powers and the 96 cross products of H^H H in the shared bank
       of 128 multipliers, y times c
   * - 2
     - Gram sums (column norms and off-diagonal entries); products of B for
       vectors 0 and 1 in the same bank
   * - 3
     - block exponent from the largest norm; pivot 0 = in-phase column of
       the active layer with the smallest norm (today's ranking); products of
       B for vectors 2 and 3; sums of B for vectors 0 and 1
   * - 4
     - Gram part normalized and loaded, pivot row 0 selected from it in the
       same cycle (one-hot select, then the shift by 2k), m and e of step 0;
       B of vectors 0 and 1 normalized; sums of B for vectors 2 and 3
   * - 5
     - step 0, cycle A; B of vectors 2 and 3 normalized, in time for the
       vector-part products of cycle B (6)
   * - 5 to 39
     - steps 0 to 6, cycles A to E each (A at 5 + 5j)
   * - 40, 41
     - step 7: S m (no update, one column left)
   * - 12 + 5j
     - output row j written to the buffer (cycle H of step j, the last at 47)
   * - 47
     - R leaves the buffer through the output column select: output column
       i takes buffer column perm[i], because a row's later pivots are not
       known when it is formed; row 7 goes straight from cycle H, as row 3
       does today
   * - 48
     - ``qr_out_valid``, R, z and permutation on the output registers, which
       change only here
   * - 45
     - cycle A of step 0 of a tile started 40 cycles later

``SLV_QR_LAT`` becomes 48: 5 cycles of front (one more than today, for the
Gram normalization), 35 for the seven updates, 2 for the last S m, 6 for
the side pipeline of the last row and 0 more for the output registers. The
update array is busy from cycle 5 to 44, 40 cycles, so a tile every 40
cycles keeps it fully used, as the rotation array is today, and the next
tile's step 0 starts at cycle 45. The front's multiplier bank is used in
cycles 1 to 3 of each tile, each side-pipeline stage once every 5 cycles,
and the next tile writes its first output row at cycle 52, after the
transfer at 47.

.. list-table:: New tile latency budget
   :header-rows: 1

   * - Step
     - Localparam
     - Cycles
   * - Issue to lane start (channel read)
     - ``SLV_LANE_IN_LAT``
     - 3
   * - Gram, pivoted Cholesky, four Z vectors
     - ``SLV_QR_LAT``
     - 48 (was 44)
   * - Wait of the tile's fourth vector for the search
     - ``3 x SLV_VEC_PERIOD``
     - 30
   * - K-best search to the candidate window
     - ``SLV_KB_LAT``
     - 94
   * - Soft output, scaling, clipping, unsorting
     - ``SLV_SOFT_LAT``
     - 15
   * - Packing, output FIFO and port
     - ``SLV_OUT_LAT``
     - 6
   * - Total
     - ``SLV_TILE_LAT``
     - 196 (limit 200)

The 128-beat output credit covers 208 cycles of tiles in flight, so 196
keeps the full issue rate. The full-band figure (11,091 of 11,200 cycles)
grows by the same 4 cycles. ``doc/specification.rst``, the README and
``TILE_LATENCY`` in ``dv/model/spec_constants.py`` state 192 and change with
the include files.

Inactive layers, singular columns and fewer layers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Inactive layers (index at or above ``qr_in_layers``) have their columns
  forced to zero, as now, so their rows and columns of G and B are zero. For
  steps 0 to 2 x layers - 1 only active real columns are pivot candidates.
  Steps 2 x layers to 7 take the inactive real columns in increasing index,
  so each keeps its own index as its sorted position, as now, with zero R
  rows and columns and zero z. The search's idle levels are unchanged.
- A pivot with m at or below the threshold (a zero column, a repeated or
  linearly dependent column, or a Schur complement that rounding made zero
  or negative) is dead: the column is retired, its output row is zero
  (R[j][j] = 0, z_j = 0), and M and S are left unchanged. The smallest-first
  rule takes a repeated column right after its twin. A zero diagonal is what
  the search's ``zero_diagonal`` test already covers. For a live but tiny
  pivot the output row stays bounded, because
  ``abs(M[p][q]) <= sqrt(M[p][p] M[q][q])`` for a semidefinite matrix, and
  saturation catches what rounding adds.
- A zero channel gives k = 0, every pivot dead, R = 0, z = 0 and the identity
  order. Today's engine leaves c y rotated in z, and both give all-zero LLR
  differences. The directed unit tests change their expected z.
- Fewer than four layers: fewer live pivots, same schedule and latency. z
  is Q^T c y over the active columns only. The part of y outside them is not
  formed, and the search's distances never contained it.
- Equal norms (the I and Q columns of a layer always start equal) go to the
  lower real index, so the order is deterministic and the permutation check
  compares with a stable sort in the model.
- ``qr_in_layers`` of 0 or above 4: as now (no active layer, or all four).

Changes outside the engine
~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``qr_out_perm``, the lane's queue entry and ``soft_in_perm`` grow from 8
  to 24 bits.
- The soft-output unit maps NR bit b of original layer l to the sorted
  column j with perm[j] = 2l + (b mod 2) and takes bit b/2 of that column's
  PAM value (the rule of its Bit mapping section, per real column). The
  "lowest position" rule for a malformed permutation applies per real
  column.
- The search's arithmetic is unchanged. R is a general upper-triangular
  real matrix, so R[2p][2p+1] is no longer zero and the two columns of a
  layer are no longer adjacent. The search reads all 64 entries of
  ``kb_in_r`` today. Its unit tests must add R and z from the new model,
  because numpy's QR of the real channel always has the complex structure.
  The last-level counter-hypotheses flip the bits of the component in
  sorted column 0, which may now be an in-phase or a quadrature component,
  and the soft-output unit maps them through the new permutation.
- ``dv/model/qr_model.py`` (bit-exact Cholesky), ``top_model.py`` and the
  soft model follow. ``float_ref.kbest``, the acceptance references, stays
  as it is.
- ``slv_qr_chk``: ``a_perm_complete`` checks that the eight real columns
  appear once each. ``a_diag_nonnegative`` and ``a_lower_zero`` stay.

Area
~~~~

A rough estimate from the present syntheses, to be replaced by synthesis:
72 update multipliers of 20x20 to 20x28 bits with carry-save trees (about
180,000 cells), the 128 front multipliers of 16x16 (about 150,000, fewer if
B is spread over more cycles at the cost of latency), the side pipeline (13
multipliers and the seed table, about 35,000) and the work registers (M: 36 x
20 + 32 x 28 bits). That is about 370,000 cells against 142,205 today, about
40% more for the whole lane (QR, search and soft-output unit, about 596,000
cells today).

Verification of the change
~~~~~~~~~~~~~~~~~~~~~~~~~~

- The bit-exact model first, then the fixed-point study rerun with it, with
  the R error, Z error and ZF-SIC SER against a floating-point real SQRD of
  the same inputs, and ``ordering_study.py`` rerun with the bit-exact model
  in place of c10.
- The QR unit tests keep their structure. The permutation check becomes a
  stable sort of the pivoted real-column order, and R is compared with a
  floating-point QR of the real channel in that order. The directed tiles
  (zero column, equal columns, zero channel, fewer layers, full-scale codes)
  check the dead-pivot rule and saturation.
- At the top level, the soft-accuracy test should then read about 1.00,
  1.01 and 1.05 at 16-QAM, 1.04, 1.02 and 1.00 at 64-QAM, and 1.00, 1.06 and
  1.10 at 256-QAM (c10 on the acceptance vectors), plus the fixed-point loss
  of the search (a few percent today).
- The known issues of ``test_accept_soft.py`` stay until the RTL passes. The
  larger sample says that 64-QAM at 22 dB keeps a real margin problem (about
  1.3), which the test's 90 reference errors cannot show.

Review outcome
~~~~~~~~~~~~~~

The plan was reviewed against the requirements alone (design review document,
section Ordering plan). It takes the following changes before it is built:
Gram words of about 28 bits with 26 fractional bits, a dead-pivot threshold
relative to the column's own norm and a stated column dynamic range of 60 dB,
the residual of the norm of y carried to the output so that the invariant on
the norm of z holds for every layer count, 35-bit signed Gram sums, the
matched filter formed before the scale, a signed 5-bit block exponent, one
pivot rule on the rounded Gram values, and a pivot formed from all 21 pairwise
compares in one cycle. The numpy comparison is limited to live columns.

The plan replaces the CORDIC Givens and Householder QR that the requirements
name, and even the chosen option gives 1.35 at 64-QAM 22 dB on the ten-times
sample. It is therefore held until that change is agreed. The CORDIC QR with
the static norm order stays in the design, and the ratio miss stays in the
known issues.

