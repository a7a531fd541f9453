Detection order study
---------------------

The detection order was chosen by a floating-point study of the lane's search.
Each option changes the order or the candidate list, never the arithmetic,
and is scored by the raw bit errors of its hard decisions against the
references of the soft-accuracy acceptance test
(``dv/tests/top/test_accept_soft.py``), whose requirement is a BER ratio of at
most 1.25 at every SNR. Every figure of this section was produced by

``OMP_NUM_THREADS=2 python3 dv/model/ordering_study.py --compact``

which ran for 466 s of wall time with two threads on a loaded machine.
Without ``--compact`` the script prints the error counts at every SNR,
``--quick`` runs the acceptance sample alone and ``--options a,c1,c1q``
selects options.

Method
~~~~~~

- The vectors are drawn as the acceptance test draws them (``SlotTraffic`` of
  ``dv/tests/top/test_accept_bench.py``). The acceptance sample uses the
  test's seeds (4601, 4602 and 4603) and its two slots, 2,016 vectors per
  SNR. The ten-times sample uses seeds 4701, 4702 and 4703 and 20 slots,
  20,160 vectors per SNR. The SNRs are the test's: 9, 12 and 15 dB for
  16-QAM, 16, 19 and 22 dB for 64-QAM, 22, 25 and 28 dB for 256-QAM.
- The references are the test's: exhaustive max-log ML for 16-QAM and a
  floating-point K-best at K=64 with the static norm order for 64- and
  256-QAM. Errors are counted on the bits of the smallest-distance
  candidate, which are the LLR signs.
- The lane's search is modelled in floating point (``float_ref.lane_search``):
  real-valued K-best with K=10, the best discarded path of levels 8 to 2
  completed, and the hard decision taken over the final list and the
  completed paths. With the former norm order it gives 102, 136 and 345
  errors at 15, 22 and 28 dB on the acceptance sample (printed by the script
  without ``--compact``), and the RTL of that design gave 101, 131 and 359 in
  the acceptance test, so the model tracks the lane.
- Orders are chosen per tile from the quantized channel. Option c1q calls
  ``qr_model.detection_order``, the bit-exact integer order of the former
  complex QR engine, on the channel codes as the lane receives them.

Options
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Key
     - Option
   * - a
     - static norm order, strongest layer at the root (the former design)
   * - b1
     - complex SQRD: at each elimination the remaining layer with the
       smallest residual norm, so the strongest is left for the root
   * - b2
     - the greedy choice the other way round, weakest layer at the root
   * - c1
     - complex V-BLAST order (optimal ZF successive cancellation) from the
       principal minors of the Gram matrix, in floating point
   * - c1q
     - c1 computed as the former complex QR engine computed it
   * - c2, c3
     - b1 and c1 on the MMSE Gram matrix H^H H + nvar I
   * - c4
     - the static-order QR re-sorted by its R diagonal and decomposed again
   * - c5
     - real-valued SQRD over the eight real columns, so the I and Q levels of
       different layers interleave
   * - c6
     - c3 with the two best discarded paths of every level completed
   * - c7
     - per vector the better of two full searches, static order and c3
   * - c8, c9
     - complex SQRD for the first two (c8) or the first (c9) layers of the QR,
       real-valued SQRD over the remaining real columns
   * - c10
     - c5 computed as the rounded pivoted Cholesky of the ordering plan below
   * - c11
     - c5 with the second-best discarded path of levels 8, 7 and 6 completed
       as well
   * - c12
     - c5 as the real-valued engine computes it, with the integer order and
       the R and z of the bit-exact model. It was added with that engine, so
       the tables below do not hold it, and ``make order-study`` compares it
       with c5 on the ten-times sample.
   * - lane
     - the lane as built, scored by the signs of its 8-bit LLRs (section
       Built engine). Like c12 it is not in the tables below, and
       ``make order-study`` runs it.

Results
~~~~~~~

The tables give the largest ratio of an option's errors to the reference's
over the nine SNRs and the ratio at the highest SNR of each modulation, where
the misses occur.

.. list-table:: Acceptance sample (seeds 4601 to 4603, 2 slots, 2,016 vectors per SNR)
   :header-rows: 1

   * - Option
     - Worst ratio
     - 16-QAM, 15 dB
     - 64-QAM, 22 dB
     - 256-QAM, 28 dB
   * - reference errors
     -
     - 63
     - 90
     - 172
   * - a
     - 2.01
     - 1.62
     - 1.51
     - 2.01
   * - b1
     - 1.63
     - 1.14
     - 1.10
     - 1.63
   * - b2
     - 4.04
     - 2.08
     - 3.44
     - 4.04
   * - c1
     - 1.45
     - 1.17
     - 1.10
     - 1.45
   * - c1q
     - 1.45
     - 1.17
     - 1.10
     - 1.45
   * - c2
     - 1.63
     - 1.14
     - 1.10
     - 1.63
   * - c3
     - 1.45
     - 1.17
     - 1.10
     - 1.45
   * - c4
     - 2.65
     - 1.86
     - 2.37
     - 2.65
   * - c5
     - 1.13
     - 1.02
     - 1.08
     - 1.13
   * - c6
     - 1.40
     - 1.11
     - 1.10
     - 1.40
   * - c7
     - 1.35
     - 1.10
     - 1.10
     - 1.35
   * - c8
     - 1.35
     - 1.06
     - 1.19
     - 1.35
   * - c9
     - 1.22
     - 1.06
     - 1.17
     - 1.22
   * - c10
     - 1.10
     - 1.05
     - 1.00
     - 1.10
   * - c11
     - 1.05
     - 1.00
     - 1.00
     - 1.01

.. list-table:: Ten-times sample (seeds 4701 to 4703, 20 slots, 20,160 vectors per SNR)
   :header-rows: 1

   * - Option
     - Worst ratio
     - 16-QAM, 15 dB
     - 64-QAM, 22 dB
     - 256-QAM, 28 dB
   * - reference errors
     -
     - 808
     - 1007
     - 1877
   * - a
     - 1.99
     - 1.19
     - 1.99
     - 1.66
   * - b1
     - 1.68
     - 1.12
     - 1.68
     - 1.46
   * - b2
     - 3.63
     - 1.75
     - 3.63
     - 3.01
   * - c1
     - 1.61
     - 1.16
     - 1.61
     - 1.32
   * - c1q
     - 1.61
     - 1.16
     - 1.61
     - 1.32
   * - c2
     - 1.68
     - 1.12
     - 1.68
     - 1.46
   * - c3
     - 1.59
     - 1.16
     - 1.59
     - 1.32
   * - c4
     - 2.61
     - 1.40
     - 2.61
     - 2.19
   * - c5
     - 1.32
     - 1.02
     - 1.32
     - 1.16
   * - c6
     - 1.54
     - 1.12
     - 1.54
     - 1.30
   * - c7
     - 1.44
     - 1.07
     - 1.44
     - 1.27
   * - c8
     - 1.44
     - 1.03
     - 1.44
     - 1.32
   * - c9
     - 1.35
     - 1.04
     - 1.35
     - 1.23
   * - c10
     - 1.35
     - 1.04
     - 1.35
     - 1.18
   * - c11
     - 1.28
     - 1.01
     - 1.28
     - 1.12

Findings
~~~~~~~~

The integer order of the former complex engine (c1q) gives the figures of the
floating-point V-BLAST order (c1) on both samples, with one error of
difference in 11,428 at 256-QAM and 25 dB of the ten-times sample. Against the
former order it lowers the worst ratio from 2.01 to 1.45 on the acceptance
sample and from 1.99 to 1.61 on the ten-times sample, but it does not reach
1.25 at 256-QAM and 28 dB on either, nor at 64-QAM and 22 dB on the larger
one.

The complex orders that follow the residual norms (b1 and c1 to c3) stop
between 1.59 and 1.68 at 64-QAM and 22 dB on the ten-times sample, and the
candidate-list changes on top of c3 (c6, c7) gain 3 to 10% there. With a complex-structured R the two top levels are the I and Q of one
layer with the same diagonal and no coupling, so the 10 survivors after level
7 are the 10 nearest points of one layer, and no list change within K=10
restores the paths lost there. Only the real-valued interleaved orders remove
most of the loss: c5 gives at most 1.13 on the acceptance sample and 1.32 on
the ten-times sample, its rounded Cholesky form c10 1.10 and 1.35, and c11
1.05 and 1.28. No option measured reaches 1.25 at every SNR of the ten-times
sample. Turning the weakest layer to the root (b2) or re-sorting by the R
diagonal (c4) is worse than the former order.

The acceptance sample has only 63, 90 and 172 reference errors at the highest
SNRs, and the detector's errors come in bursts (a lost path costs up to 24
bits), so a ratio on it varies by about 0.15 either way. The ten-times sample
gives the better estimate. The fixed-point loss of the CORDIC QR and the
search is small against the effect of the order: with the former order the
RTL made 359 errors at 256-QAM and 28 dB against 345 of the floating-point
model, 4% more.

Cost of each option
~~~~~~~~~~~~~~~~~~~

The costs were judged against the complex engine of the time. The K-best
search has no spare cycle in its 94, and that engine's rotation array was
busy in all 40 cycles of a tile. The tile latency limit is 200 cycles, and
the design with the norm order used 192.

.. list-table::
   :header-rows: 1

   * - Option
     - What it needs
     - Fits?
   * - b1, b2, c1
     - the Gram matrix and its 2x2 and 3x3 principal minors in front of the
       unchanged array, five cycles (``SLV_QR_LAT`` 49, tile latency 197)
     - yes
   * - c2, c3
     - as c1, and nvar must reach the QR engine with the tile
     - yes
   * - c4
     - two decompositions per tile, a second array or 40 more cycles
     - no
   * - c5 with Givens rotations
     - a general real QR of 8 rows by 12 columns, at least 11 stages of
       disjoint row pairs (55 cycles), over the cadence with one array and
       over the latency with two
     - no
   * - c5 as a pivoted Cholesky (c10)
     - the engine of the ordering plan, which replaces the CORDIC QR
       (``SLV_QR_LAT`` 48, tile latency 196, an estimated 2.5 times the area
       of the CORDIC QR)
     - yes
   * - c6, c7
     - 14 completed paths per vector (c6) or two searches and two
       decompositions per tile (c7)
     - no
   * - c8, c9
     - a real-valued tail after the complex columns, 5 (c8) or about 8 (c9)
       more stages of rotations
     - no
   * - c11
     - c10 and three more completed paths, 23 window slots in the search and
       the soft-output unit
     - only with the extra slots

Option built
~~~~~~~~~~~~

The QR engine computes option c5, real SQRD over the eight real columns, in
the integer form of section Column order, and rotates with 4-D, 3-D and 2-D
Householder CORDIC steps instead of Givens pairs. Eight such steps of six
cycles fit the 40-cycle cadence with a main and a tail array and leave
``SLV_QR_LAT`` at 52, the most that the latency limit allows. The integer
order costs nothing measurable against c5 (section Order check). The complex
engine it replaced computed option c1, the V-BLAST order from the Gram
minors, which kept that engine's Givens array but leaves the ratio at 1.45 in
floating point at 256-QAM and 28 dB on the acceptance sample. c10 would
replace the CORDIC QR by a Cholesky datapath, and c11 needs more window
slots, so neither is built.

Built engine
~~~~~~~~~~~~

``make order-study`` runs c5, c12 and the lane option on the ten-times
sample. The lane option passes every tile through the bit-exact lane model
(``dv/model/lane_model.py``): the real QR engine's model, the K-best search
with every candidate window slot (the final list, the completed best
discarded paths of levels 8 to 2, the column-0 and column-1 alternatives and
the third candidate lane) and the soft-output unit. The LLR scale is the
acceptance test's 2.0, and the noise reciprocal is the one that the lane
receives for the sample's variance code. A bit is decided by the sign of its
8-bit LLR, and a zero LLR counts as an error, as in the acceptance test. The
tiles are spread over three worker processes, and the figures do not depend
on their number, because every tile is scored on its own and the sample
comes from the named seeds alone.

The run took 644 s of wall time, 514 s of it in the lane option, with c5
and c12 on two threads. The table gives the raw bit errors and, in brackets,
their ratio to the reference's.

.. list-table:: Ten-times sample, 20,160 vectors per SNR (``make order-study``)
   :header-rows: 1

   * - Modulation
     - SNR (dB)
     - Reference
     - c5
     - c12
     - lane
   * - 16-QAM
     - 9, 12, 15
     - 18,933, 4,836, 808
     - 19,104 (1.01), 4,897 (1.01), 824 (1.02)
     - 19,116 (1.01), 4,859 (1.00), 823 (1.02)
     - 19,851 (1.05), 5,017 (1.04), 850 (1.05)
   * - 64-QAM
     - 16, 19, 22
     - 25,469, 6,964, 1,007
     - 25,977 (1.02), 7,403 (1.06), 1,334 (1.32)
     - 26,035 (1.02), 7,261 (1.04), 1,320 (1.31)
     - 26,918 (1.06), 7,443 (1.07), 1,300 (1.29)
   * - 256-QAM
     - 22, 25, 28
     - 35,701, 10,666, 1,877
     - 36,056 (1.01), 11,085 (1.04), 2,179 (1.16)
     - 36,083 (1.01), 10,998 (1.03), 2,227 (1.19)
     - 37,375 (1.05), 11,388 (1.07), 2,198 (1.17)

Summed over the nine points c12 has 108,722 bit errors against 108,859 for
c5 and 106,261 for the reference, and at each point its errors lie between
0.981 and 1.022 times those of c5. The engine's arithmetic thus costs nothing
measurable against a floating-point QR in the same order. c12 misses the
ratio of 1.25 at 64-QAM and 22 dB with 1.31, where c5 gives 1.32, so the miss
comes from the order and the K=10 search. On the acceptance sample
(``--quick --options c5,c12``) c12 reaches at most 1.18, at 256-QAM and
28 dB, against 1.13 for c5.

The lane as built misses the ratio at the same point with 1.29 (1,300
against 1,007 errors, 81 of them zero LLRs) and meets it at the other eight.
Over the nine points it makes 112,340 errors, 3.3% more than c12. At the
lowest SNR of each modulation it makes 3 to 4% more than c12, an excess of
735, 883 and 1,292 errors against 1,649, 2,113 and 2,937 zero LLRs, which
count as errors whatever the sent bit. At the highest SNR of 64- and 256-QAM
it makes 1.5% and 1.3% fewer errors than c12. On the acceptance sample
(``--quick --options lane``) the lane option gives, to the third decimal,
the nine ratios that the soft-accuracy acceptance test measured on the RTL
(Acceptance tests, section Results), from 1.000 at 64-QAM and 22 dB to 1.140
at 256-QAM and 28 dB.

Ordering plan
-------------

The unbuilt alternative is option c10: a real-valued sorted QR, with the
smallest residual norm taken first over the eight real columns, computed as a
pivoted, fraction-free Cholesky factorization of the work matrix [G | B], with
G = Hr^T Hr the real Gram matrix and B = Hr^T (c yr) for the four vectors. The
work matrix is normalized by a power of four so that the largest diagonal of
G lies in (1/4, 1]. Each of the eight steps takes the active real column
with the smallest diagonal m as its pivot, updates every active entry to
(M[l][q] m - M[l][p] M[p][q]) / 2^f, and emits the output row scaled by
1/sqrt(S m), where S in [1, 2) relates the stored and the true Schur
complement. A step takes five cycles and the inverse square root runs off the
chain, so ``SLV_QR_LAT`` would be 48 and the tile latency 196. The
permutation grows to 24 bits of real columns, and the soft-output unit would
map bits per real column. ``pivoted_cholesky`` in
``dv/model/ordering_study.py`` models its rounding (not bit-exact), and its
figures are those of c10 above.

Review outcome
~~~~~~~~~~~~~~

The plan was reviewed against the requirements alone (design review document,
section Ordering plan). Before it could be built it needs Gram words of about
28 bits with 26 fractional bits, a dead-pivot threshold relative to the
column's own norm with a stated column dynamic range of 60 dB, the residual of
the norm of y carried to the output, a signed block exponent and one pivot
rule on the rounded Gram values. It replaces the CORDIC Givens and
Householder QR that the requirements name and still gives 1.35 at 64-QAM and
22 dB on the ten-times sample, so it is held.
