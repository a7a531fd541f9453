Prior-aware search
==================

A replay tile is detected with a priori LLRs from the decoder. Each prior is
brought to distance units, every real level of every vector gets a penalty
table over its PAM points, the K-best search ranks each parent's children by
distance plus penalty, and the soft-output unit subtracts the priors from the
a posteriori LLRs, so the port carries extrinsic LLRs. The bit-exact model
``dv/model/prior_model.py`` defines the arithmetic, and a fixed-point study
sets its word lengths. The RTL of this feature is not built yet. No unit of
``rtl/`` takes priors, and every figure below comes from the model.

The search, soft-output and lane models take the prior through an optional
argument (``prior`` of ``kbest_model.kbest_vector``, ``soft_model.soft_vector``
and ``lane_model.lane_tile``). Without it they run the code of the live path
unchanged. With all priors zero they give the live path's candidates and LLRs
bit for bit, ties included.

Formats
-------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Fractional bits
     - Note
   * - Prior LLR
     - 8
     - 2
     - signed port code, format and scale of the allocation's output LLRs
   * - Reciprocal of the LLR scale
     - 16 + 6
     - 15
     - mantissa in [1, 2) and signed exponent, from the Newton-Raphson unit
   * - Prior gain ``G``
     - 8 (``PRIOR_GAIN_W``)
     - exponent ``g``
     - unsigned mantissa, rounded half up
   * - Scaled prior
     - 22 (``PRIOR_W``)
     - 8
     - unsigned, distance units, saturating
   * - Penalty
     - 24
     - 8
     - sum of up to four scaled priors, cannot overflow
   * - Reciprocal of a diagonal element
     - 3 (``RECIP_W``) + exponent
     -
     - the Newton-Raphson result rounded half up to 3 significant bits
   * - Point term ``u``
     - 28 + F
     - 7 + F
     - unsigned, ``F`` = ``THRESHOLD_FRAC`` = 0
   * - Threshold
     - 25 + F
     - 7 + F
     - signed, saturated at ``±2^(23+F)``

Prior scaling
-------------

A distance is ``|z - R a|^2`` in symbol units, so a natural LLR ``L`` costs
``L x nvar / c^2`` of distance, where ``c^2`` is the square of the
modulation's normalization. A port code ``x`` stands for ``L x scale`` with 2
fractional bits. The prior gain in distance codes per port code is therefore

``nvar / (c^2 x scale)``, or ``2^(2e) / (c^2 x scale)`` for an IRC tile.

``1/c^2`` is the integer 2, 10, 42 or 170, so it is an exact product. The
reciprocal of the scale code ``s`` comes from the noise reciprocal unit
(``nrec_model.nrec``), which takes ``s`` shifted left by 8 as a variance code of
the same value and returns ``M x 2^(e_s - 15)``. The product
``X = nvar x (1/c^2) x M`` (``(1/c^2) x M`` for IRC) carries the exponent
``e_s - 21`` (``e_s + 2e - 9`` for IRC), where ``nvar`` is the allocation's
16-bit variance code. ``X`` is rounded half up to ``PRIOR_GAIN_W``
significant bits, giving ``G x 2^g``. Each prior's magnitude becomes
``min(round(|x| x G x 2^g), 2^22 - 1)``, rounded half up where ``g < 0``.

A scale of 0 or a variance code of 0 gives a zero gain, so the priors are
ignored. Note that the gain carries ``1/c^2`` besides nvar over the LLR
scale, because the distances are in symbol units. Without it the priors of
64-QAM would weigh 42 times too little.

Penalty tables
--------------

Sorted real position ``j`` holds original real column ``perm[j]``, that is
layer ``perm[j] / 2``, in-phase for an even column and quadrature for an odd
one. PAM bit ``t`` of that level is NR bit ``2t + (perm[j] mod 2)`` of the
layer, as in the soft-output unit. The penalty of PAM point ``a`` at the level
is the sum of the scaled magnitudes of the level's priors whose sign disagrees
with the point's bit, a positive prior favouring bit 0. A prior of 0 costs
nothing. Idle levels have no table.

A child's distance is ``min(parent + floor(e^2 / 64) + P(a), 2^24 - 1)`` with
``e = c_j - R_jj a``.

Child order
-----------

For a parent with interference-cancelled value ``b`` at a level with diagonal
``r``, child ``a`` ranks ahead of ``a' > a`` exactly when

``b < r (a + a') / 2 + (P(a') - P(a)) / (2 r (a' - a))``.

With points indexed ``p = 0..15`` (``a = 2p - 15``) and ``k = p' - p``, the
model forms the thresholds per vector and level as follows.

1. ``1/r`` is the noise reciprocal unit's result for the code ``r``, rounded
   half up to ``RECIP_W`` significant bits.
2. Each point gets ``u(p) = round(16 x P(p) x 2^F / r)`` with that reciprocal,
   the one rounded term. ``u`` is in units of ``b`` with ``F`` more fractional
   bits.
3. ``T(p, p') = (r (p + p' - 15)) x 2^F + ceil((u(p') - u(p)) / k)``,
   saturated at ``±2^(23+F)``. The division by the constant ``k`` (1 to 15)
   must be exact.
4. A parent compares ``b x 2^F`` with every threshold. Point ``p`` ranks ahead
   of ``p'`` when ``b x 2^F < T(p, p')``, otherwise ``p'`` ranks ahead. A
   child's place in the order is the number of points ranked ahead of it, and
   the first 11 places are the parent's child list.

Because the ceiling is exact, ``b x 2^F < T(p, p')`` holds exactly when
``4u(p) + (r a^2 - 2ab) x 2^F`` is below the same key of ``p'``, so the ranks
always form a permutation, and a tie goes to the larger point. A rounded
quotient in step 3 would break this and let two children share a place. The
saturation never changes a comparison, because ``b`` is a 24-bit signed
value.

A zero diagonal orders the children by penalty alone. Equal penalties take
the larger point first when ``b >= 0`` and the smaller first otherwise, which
is the Schnorr-Euchner order of a zero diagonal. The thresholds are then
``+2^(23+F)``, ``-2^(23+F)`` or 0.

With all penalties zero every ``u`` is 0, the thresholds are the midpoints
``r (a + a') / 2`` exactly, and the order is the Schnorr-Euchner order with
its ties. The root, every level, the completion of discarded paths, the
last-level alternatives and the third candidate lane all take their children
from the same order.

Against the exact total metric, two children can only be swapped when their
metrics differ by less than the sum of their rounding errors
``|4 u r / 2^F - 64 P|`` in squared residual codes. Along a parent's list
the distances can therefore decrease by up to that amount, so the
survivors that PE-I pops may leave slightly out of order. Without priors the
distances never decrease along a list.

Per vector and level there are ``q`` point terms and ``q (q - 1) / 2``
thresholds, that is 1, 6, 28 and 120 from QPSK to 256-QAM.

Extrinsic LLRs
--------------

The candidates' distances include the penalties, so the soft-output unit's
LLRs are a posteriori. For each active bit of a replay vector the prior,
shifted left by 5 into the 13-bit internal format, is subtracted and the
result is clipped to ±4095 before the 8-bit quantization. Bits of inactive
layers, bits beyond the modulation and erased vectors stay 0.

A bit without a counter-hypothesis takes the clip value, so its extrinsic LLR
is ``±4095`` minus the prior. A strong prior of the same sign leaves a small
extrinsic LLR of the right sign there.

Fixed-point study
-----------------

``make prior-study`` runs ``dv/model/prior_study.py`` on three processes. It
took 476 s of wall time on a shared, loaded machine.

Method
~~~~~~

- Four layers on i.i.d. Rayleigh 4x4 channels, 16-QAM, 64-QAM and 256-QAM,
  at Es/N0 per receive antenna of 10 and 13 dB, 16 and 19 dB, and 22 and 25
  dB. The channel and received samples are quantized to the stream format and
  decomposed by the QR engine's bit-exact model.
- Priors are consistent Gaussian LLRs (mean ``σ^2/2`` with the bit's sign,
  deviation ``σ``) with mutual information 0.3, 0.6 and 0.9 with the bits,
  quantized to port codes at an LLR scale of 1.0.
- Each cell of modulation, strength and SNR holds 250 tiles (1,000 vectors)
  from the seed ``[SEED_PRIOR_STUDY, mod, snr, strength]`` with
  ``SEED_PRIOR_STUDY`` = 6100.
- The reference is the same search on the same R and z codes with the prior
  arithmetic in floating point: unrounded penalties, each parent's children
  sorted by the exact ``(b - r a)^2 + 64 P``, and LLRs formed from the
  distances without rounding or the gain's word lengths.
- Each variant is scored per cell of modulation and strength, pooled over the
  two SNRs: the share of extrinsic LLRs whose sign agrees with the reference
  (a zero LLR counts as a miss), and the a posteriori bit errors, from the sign
  of the a posteriori LLR, over the reference's.

The rule was set before the first run. In every cell at least 99.9% of the
extrinsic signs agree and the bit errors exceed the reference's by at most
1%. Each word length is the smallest that meets the rule with the other two
wide (16-bit gain, 16-bit reciprocal, 6 more fractional bits), and the chosen
three together must meet it as well.

Results
~~~~~~~

The tables below were printed by one run of ``make prior-study``. The BER
ratio of the wide variant, 1.0039, is that of every variant that keeps the
gain at 8 bits or more, so it comes from the LLR formats of the soft-output
unit and not from the word lengths under study. The last column is the share
of vectors whose last-level survivors leave with a distance below the one
before.

.. list-table:: Variants, worst cell of modulation and prior information
   :header-rows: 1

   * - Variant
     - Gain bits
     - Reciprocal bits
     - Threshold fraction
     - Sign agreement, worst cell
     - BER ratio, worst cell
     - Meets the rule
     - Survivors out of order
   * - wide
     - 16
     - 16
     - 6
     - 99.944%
     - 1.0039
     - yes
     - 0.00%
   * - gain 3
     - 3
     - 16
     - 6
     - 98.602%
     - 1.0311
     - no
     - 0.00%
   * - gain 4
     - 4
     - 16
     - 6
     - 98.615%
     - 1.0141
     - no
     - 0.00%
   * - gain 5
     - 5
     - 16
     - 6
     - 99.827%
     - 1.0026
     - no
     - 0.00%
   * - gain 6
     - 6
     - 16
     - 6
     - 99.822%
     - 1.0021
     - no
     - 0.00%
   * - gain 7
     - 7
     - 16
     - 6
     - 99.862%
     - 1.0011
     - no
     - 0.00%
   * - gain 8
     - 8
     - 16
     - 6
     - 99.941%
     - 1.0039
     - yes
     - 0.00%
   * - reciprocal 1
     - 16
     - 1
     - 6
     - 99.820%
     - 1.0039
     - no
     - 8.21%
   * - reciprocal 2
     - 16
     - 2
     - 6
     - 99.900%
     - 1.0039
     - yes
     - 3.91%
   * - reciprocal 3
     - 16
     - 3
     - 6
     - 99.923%
     - 1.0039
     - yes
     - 2.09%
   * - reciprocal 4
     - 16
     - 4
     - 6
     - 99.925%
     - 1.0039
     - yes
     - 0.91%
   * - reciprocal 6
     - 16
     - 6
     - 6
     - 99.944%
     - 1.0039
     - yes
     - 0.26%
   * - reciprocal 8
     - 16
     - 8
     - 6
     - 99.944%
     - 1.0039
     - yes
     - 0.03%
   * - fraction 0
     - 16
     - 16
     - 0
     - 99.944%
     - 1.0039
     - yes
     - 0.14%
   * - fraction 1
     - 16
     - 16
     - 1
     - 99.944%
     - 1.0039
     - yes
     - 0.07%
   * - fraction 2
     - 16
     - 16
     - 2
     - 99.944%
     - 1.0039
     - yes
     - 0.03%
   * - fraction 3
     - 16
     - 16
     - 3
     - 99.944%
     - 1.0039
     - yes
     - 0.01%
   * - gain 7, reciprocal 1, fraction 0
     - 7
     - 1
     - 0
     - 99.790%
     - 1.0017
     - no
     - 8.15%
   * - gain 8, reciprocal 1, fraction 0
     - 8
     - 1
     - 0
     - 99.830%
     - 1.0039
     - no
     - 8.12%
   * - gain 8, reciprocal 2, fraction 0
     - 8
     - 2
     - 0
     - 99.904%
     - 1.0039
     - yes
     - 3.87%
   * - gain 8, reciprocal 3, fraction 0
     - 8
     - 3
     - 0
     - 99.923%
     - 1.0039
     - yes
     - 2.07%
   * - gain 8, reciprocal 4, fraction 0
     - 8
     - 4
     - 0
     - 99.934%
     - 1.0039
     - yes
     - 0.89%

The prior gain needs 8 bits. At 7 bits the extrinsic signs agree at 99.862%
in the worst cell. A prior reaches the a posteriori LLR through the prior
gain and comes back through the soft-output gain, so a relative gain error
leaves that fraction of the prior in the extrinsic LLR and flips weak
extrinsic LLRs.

The thresholds need no fractional bits beyond those of ``b``. No fraction
from 0 to 6 changes the signs or the bit errors, and F = 0 is chosen.

The reciprocal of the diagonal meets the rule with 2 bits on the study's
sample only at its limit, 47,952 of 48,000 signs (64-QAM, information 0.3).
With the same 2 bits the unit test's float comparison, an independent sample
of 48 vectors of 16-QAM, agrees at 99.870% (4 misses in 3,072), below the
limit. The 2-bit reciprocal therefore does not meet the rule reliably, and 3
bits are chosen. The nearer the reciprocal is to a power of two, the more
often a parent's children leave slightly out of order, 2.1% of vectors at
3 bits against 0.9% at 4 bits and none with the wide variant.

A second sample from the seed 6110 checks the choice, with the command below
(95 s on the same machine). The 3-bit reciprocal meets the rule again, with
31,969 of 32,000 signs in its worst cell (16-QAM, information 0.3), and the
2-bit reciprocal misses it at 99.860%.

``python3 dv/model/prior_study.py --seed 6110 --variants "wide;reciprocal 2;reciprocal 3;gain 8, reciprocal 2, fraction 0;gain 8, reciprocal 3, fraction 0;gain 8, reciprocal 4, fraction 0"``

.. list-table:: Second sample, seed 6110
   :header-rows: 1

   * - Variant
     - Gain bits
     - Reciprocal bits
     - Threshold fraction
     - Sign agreement, worst cell
     - BER ratio, worst cell
     - Meets the rule
     - Survivors out of order
   * - wide
     - 16
     - 16
     - 6
     - 99.922%
     - 1.0016
     - yes
     - 0.00%
   * - reciprocal 2
     - 16
     - 2
     - 6
     - 99.860%
     - 1.0040
     - no
     - 3.91%
   * - reciprocal 3
     - 16
     - 3
     - 6
     - 99.910%
     - 1.0031
     - yes
     - 1.93%
   * - gain 8, reciprocal 2, fraction 0
     - 8
     - 2
     - 0
     - 99.875%
     - 1.0034
     - no
     - 3.88%
   * - gain 8, reciprocal 3, fraction 0
     - 8
     - 3
     - 0
     - 99.903%
     - 1.0031
     - yes
     - 2.00%
   * - gain 8, reciprocal 4, fraction 0
     - 8
     - 4
     - 0
     - 99.894%
     - 1.0016
     - no
     - 1.02%

On this sample the combination with a 4-bit reciprocal misses the rule
(99.894%) while the 3-bit one meets it, and the wide variant reaches only
99.922%. The rule's limit therefore lies within a few hundredths of a percent
of what the LLR formats of the soft-output unit allow on their own, and
between reciprocal widths of 3 bits and more the outcome is set by sampling
noise, not by the width. The gain's effect is larger than that noise.

The chosen word lengths together give the figures below on the first sample.

.. list-table:: Chosen word lengths (8, 3 and 0) by cell, two SNRs pooled
   :header-rows: 1

   * - Modulation
     - Prior information
     - Bits
     - BER float
     - BER fixed
     - Sign agreement
   * - 16QAM
     - 0.3
     - 32000
     - 6.81e-02
     - 6.82e-02
     - 99.947%
   * - 16QAM
     - 0.6
     - 32000
     - 2.80e-02
     - 2.80e-02
     - 99.938%
   * - 16QAM
     - 0.9
     - 32000
     - 5.50e-03
     - 5.47e-03
     - 99.956%
   * - 64QAM
     - 0.3
     - 48000
     - 6.79e-02
     - 6.81e-02
     - 99.923%
   * - 64QAM
     - 0.6
     - 48000
     - 2.42e-02
     - 2.41e-02
     - 99.956%
   * - 64QAM
     - 0.9
     - 48000
     - 4.65e-03
     - 4.65e-03
     - 99.950%
   * - 256QAM
     - 0.3
     - 64000
     - 6.06e-02
     - 6.05e-02
     - 99.934%
   * - 256QAM
     - 0.6
     - 64000
     - 2.22e-02
     - 2.20e-02
     - 99.931%
   * - 256QAM
     - 0.9
     - 64000
     - 4.02e-03
     - 4.03e-03
     - 99.970%

Verification
------------

The unit test is ``dv/tests/unit/prior_model/test_prior_model.py``, run with
``cd dv && python3 -m pytest -q tests/unit/prior_model``. It needs no
simulator and takes about 10 s. Expected values come from brute-force sorts,
exact fractions, the NR bit table of ``float_ref.pam_table`` and the
floating-point reference of the study, and the live-path comparisons from the
models without a prior.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``test_zero_priors_give_the_live_paths_and_llrs``
     - 384 vectors over every layer count and modulation, with random gains,
       IRC ones included, and all priors zero. The search's candidate window
       equals the live one, and 96 tiles through the lane model give the live
       LLRs.
     - pass
   * - ``test_zero_penalties_give_the_schnorr_euchner_order``
     - diagonals from 0 to 32767, every ``b`` at and beside every midpoint and
       beyond the constellation, threshold fractions 0, 1 and 3. The child
       list equals the Schnorr-Euchner list.
     - pass
   * - ``test_child_order_against_brute_force_sort``
     - 600 levels with random priors, gains and diagonals (some of them 0),
       fractions 0 to 4 and reciprocal widths 1 to 16, eight values of ``b``
       each. The order equals the sort of the per-point key with ties to the
       larger point, every swap against the exact metric lies within the
       rounding errors of the two points, and ``u`` lies within its bound.
     - pass
   * - ``test_penalty_tables_follow_the_nr_mapping``
     - 200 vectors with random permutations, every layer count and
       modulation, against the NR bit table
     - pass
   * - ``test_prior_gain_against_the_exact_quotient``
     - 2,000 gains, plain and IRC, widths 4 to 12, relative error at most
       ``2^-W`` plus the reciprocal unit's 2e-5. An IRC tile at scale 0.75,
       a zero scale and variance, and saturation.
     - pass
   * - ``test_replay_llrs_are_extrinsic``
     - 32 tiles, erased ones included. The lane model's LLRs are the a
       posteriori LLRs less the priors, clipped, and 0 outside the active bits.
     - pass
   * - ``test_search_with_priors_against_the_float_reference``
     - 48 vectors per modulation at the study's lower SNR and prior
       information 0.6. The study's rule holds against the floating-point
       reference, and the reference makes fewer bit errors than the search
       without priors.
     - pass

What is left for the RTL
------------------------

The prior store, the scale reciprocal at the commit, the prior scaling and
the penalty tables, the thresholds during the QR and the wait for the
K-best, the rank logic in PE-II, the root and the completion stages, and the
subtraction in the soft-output unit all remain to be built. The constant
divide of the thresholds must give the exact ceiling. A 3-bit reciprocal of
the diagonal needs far less than the Newton-Raphson unit's precision, but the
model rounds that unit's result, so a cheaper circuit must round exactly the
same way or the model must change with it. The checker of the
K-best search must allow the small decreases of distance along a replay
parent's list described above. The study has not been run with an LLR scale
other than 1.0, with IRC tiles, or against exhaustive max-log ML with priors,
which the acceptance test of the feature asks for.
