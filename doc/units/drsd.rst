DRSD detector
=============

The dimension-reduction soft detector computes max-log LLRs for packets of 2 to 4 streams with QPSK, 16-QAM or 64-QAM on each stream, after the DRSD chapter, Section 8.3.2.2.
It makes one pass per stream, called a rotation, in which that stream is detected softly and the others by ordered successive interference cancellation (SIC).
Preprocessing stores a permuted Cholesky factor for every rotation.
Detection runs a matched filter, one forward substitution per rotation, a candidate generator, a bank of SIC lanes and a minimum tracker.
The datapath is not built yet, and job control refuses a DRSD descriptor with the descriptor error until it is.
This section fixes what the block computes and what it stores, so that the RTL and the bit-true model can be written from it.

Algorithm
---------

We work in the scaled, whitened system of the MMSE path.
With H_n = 2^e W H, y_n = 2^e W y and lambda = max(4^e sigma_min^2, REG_FLOOR), the Gram array gives P = H_n^H H_n + lambda I.
Constellation points are taken in normalized units (k_mod a_i on each axis), so the metric below has the units of ``||y_n||^2``.
N is the packet's stream count.

Layer order
~~~~~~~~~~~

Rotation r, for r = 0 to N - 1, makes stream r the soft stream.
The factor R has four layers, and layer 3 holds the soft stream.
The other used streams fill layers 2, 1 and 0 in V-BLAST order (the inverter's ``order``, strongest first), so back-substitution resolves the strongest hard stream right after the soft one.
Unused streams take the remaining low layers in index order.
The permutation pi_r maps layer i to its stream.
With N = 4 and V-BLAST order (2, 0, 3, 1), for example:

.. list-table::
   :header-rows: 1

   * - rotation
     - layer 0
     - layer 1
     - layer 2
     - layer 3
   * - 0
     - 1
     - 3
     - 2
     - 0
   * - 1
     - 3
     - 0
     - 2
     - 1
   * - 2
     - 1
     - 3
     - 0
     - 2
   * - 3
     - 1
     - 0
     - 2
     - 3

Preprocessing
~~~~~~~~~~~~~

For each rotation the permuted Cholesky unit factors P_r = R^H R, where [P_r]_ij = P at (pi_r(i), pi_r(j)) and R is upper triangular with a real positive diagonal.
This R equals the R of the QR decomposition of the MMSE-extended matrix [H_n ; sqrt(lambda) I] with the columns permuted.
The pivots d_i = r_ii^2 are formed from layer 0 upwards and get the inverter's regularization:

* An unpadded pivot below lambda x 2^ILL_SHIFT flags the subcarrier as ill-conditioned.
* An unpadded pivot below lambda is replaced by lambda before the reciprocal square root. In exact arithmetic no pivot of P_r is below lambda, so this clamp only guards against rounding.
* Padded pivots are exactly 1.0 and are never clamped or flagged.

The stored ``ill`` bit is set when the A block of the inverter or any rotation flagged a pivot.
Note that in exact arithmetic the last pivot of rotation r equals 1 / [P^-1]_rr, the quantity behind the MMSE path's SINR.

Front end
~~~~~~~~~

The matched filter forms H_n^H W y from the stored rows and the raw received vector and shifts it left by e, which gives H_n^H y_n.
For rotation r the entries are taken in layer order, b_i = [H_n^H y_n] at pi_r(i), and forward substitution solves R^H z = b:

  z_i = (b_i - sum over j < i of conj(r_ji) z_j) x (1 / r_ii)

The reciprocals come from the stored state, so the front end has no divider.
The unconstrained estimate of the soft stream is u = z_3 x (1 / r_33).

Candidates
~~~~~~~~~~

The candidate generator works on the grid value u_g = u / k_mod of the estimate.
For QPSK and 16-QAM it emits every point of the soft stream's constellation.

For 64-QAM it ranks the 64 points by the key ``(d^2, |u_gI - a_I|, n)``, smallest first, where d^2 = (u_gI - a_I)^2 + (u_gQ - a_Q)^2 and n = 8 i_I + i_Q is the point index from the level indices of the two axes.
Equal d^2 and equal I offsets imply equal Q offsets, so the key orders the points completely.
The generator emits the first 16 points of this ranking.
Then, for every bit of the soft stream that has the same value v on all 16, it emits the first point of the ranking whose bit is not v.
A point named by two such bits is emitted once.
The set holds at most 18 candidates.

With ``COUNTER_HYP`` clear in the descriptor the counter-hypotheses are dropped and only the 16 points remain.
The hardware derives the 16 from the offset of u_g within its grid cell and the cell's edge class through comparisons and a constant table, and it must give exactly the ranking above.

SIC lanes
~~~~~~~~~

Each lane takes one candidate c as x_3 and back-substitutes the used hard layers from layer 2 downwards.
For layer i:

1. t_i = z_i - sum over j > i of r_ij x_j
2. the soft estimate is t_i x (1 / r_ii)
3. x_i is that estimate sliced per axis to the nearest level of the layer's own constellation, with a value on a decision boundary going to the higher level
4. the metric term is ``|t_i - r_ii x_i|^2 - lambda |x_i|^2``

Layer 3 contributes ``|z_3 - r_33 c|^2 - lambda |c|^2``, and D(c) is the sum of the terms of all used layers.
Since R^H R = P_r and R^H z = b, for any vector x in layer order

  ``||z - R x||^2 - lambda ||x||^2 = ||y_n - H_n x||^2 - (||y_n||^2 - ||z||^2)``

and the bracket does not depend on x.
D(c) is therefore the distance of (8.20) on the scaled system, less a constant common to all candidates of the rotation.
The ``lambda |x_i|^2`` terms must not be left out, because the extended metric alone can flip LLR signs (16-QAM with H = I is enough).

LLR
~~~

The minimum tracker keeps, for each of the 2c bits of the soft stream, the minimum of D over the candidates whose bit is 0 (D0) and whose bit is 1 (D1).
The LLR of the bit is

  L = sat(round(ls x (D1 - D0) / lambda))

with ls the packet's LLR scale (U4.4), round(v) = floor(v + 1/2) and sat clamping to [-127, 127].
D is measured on the scaled system, whose noise variance is 4^e sigma_min^2.
Dividing by lambda therefore gives the natural-log max-log LLR (D1 - D0) 4^-e / sigma_min^2 of the whitened system, and the factor 4^-e is contained in lambda rather than applied separately.
When REG_FLOOR raises lambda, the MMSE path's SINR uses the same lambda as its noise variance, so both paths keep one LLR scale.
The division is a multiply by the stored 1/lambda.

A bit with an empty partition gets the full-scale LLR toward the partition that has candidates: +127 when only bit-0 candidates exist and -127 when only bit-1 candidates exist.
This can only happen at 64-QAM with ``COUNTER_HYP`` clear.
The bits follow the order of the interface section (I axis MSB first, then Q), and the assembler places rotation r's LLRs at stream r's position in the record.

Fewer streams
~~~~~~~~~~~~~

Packets with 3 or 2 streams use 3 or 2 rotations.
Unused streams are padded in P with 1.0 on the diagonal and zeros elsewhere, so their layers of R are identity (r_ii = 1, 1 / r_ii = 1, zero off the diagonal in their rows and columns).
The lanes hold x_i = 0 on those layers and add no metric term.

Exhaustive reference
~~~~~~~~~~~~~~~~~~~~

If the candidate set is all M points and the SIC is replaced by a search over all M^(N-1) hard hypotheses, the minimum of D(c) per partition is the max-log minimum over all transmit vectors, shifted by the constant above.
DRSD with an exhaustive hard detector then equals brute-force max-log (8.8) on ``||y_n - H_n x||^2 / lambda``, with the sign of the interface section, on every subcarrier whose pivots were not clamped.
The equality is exact in exact arithmetic and holds to float64 rounding in the model.
The model checks this on itself.
With SIC and the cut 64-QAM set, DRSD is the chapter's approximation of (8.17) to (8.21).

State layout
------------

The DRSD state of a subcarrier occupies its two state words as one vector, word 0 holding bits W - 1 to 0 and word 1 bits 2W - 1 to W, with W = 1,280 in the large build (8 RX) and 1,024 in the small one (4 RX).
Fields may cross the boundary between the words.
Bits above the last field, the rows of unused streams and the rotations r >= N are zero.

Complex values pack the real part in the low half.
The stored formats are:

* ``hw``: row k of H_n^H W, entry j = conj([H_n W]_jk), Q1.15 mantissas with the value mantissa x 2^(hw_exp_k - 15). hw_exp_k is minus the largest left shift (0 to 15) that keeps every component of the row in range, so the normalization is exact, and a zero row has hw_exp_k = 0.
* ``r_diag`` and ``r_off``: unsigned 16-bit mantissas on the diagonal and Q1.15 mantissas off it, all with the value mantissa x 2^(r_exp - 15) and one signed exponent per rotation, the smallest that fits every entry.
* ``r_inv`` and ``lambda_inv``: ``ufloat_t``.
* ``perm``: stream of layer i in bits 2i + 1 to 2i.

With K = NUM_RX, stream k's row block starts at bit k (32 K + 6) and rotation r's block at 128 K + 24 + 358 r.

.. list-table::
   :header-rows: 1

   * - field
     - bits within its block
     - large build, first block
     - small build, first block
   * - ``hw`` (K complex entries, antenna 0 lowest)
     - 32 K - 1 : 0
     - 255 : 0
     - 127 : 0
   * - ``hw_exp`` (signed 6 bits)
     - 32 K + 5 : 32 K
     - 261 : 256
     - 133 : 128
   * - ``perm``
     - 7 : 0
     - 1,055 : 1,048
     - 543 : 536
   * - ``r_exp`` (signed 6 bits)
     - 13 : 8
     - 1,061 : 1,056
     - 549 : 544
   * - ``r_diag``, layer i
     - 16 i + 29 : 16 i + 14
     - 1,125 : 1,062
     - 613 : 550
   * - ``r_off``, pairs (0,1) (0,2) (0,3) (1,2) (1,3) (2,3), m-th pair
     - 32 m + 109 : 32 m + 78
     - 1,317 : 1,126
     - 805 : 614
   * - ``r_inv``, layer i
     - 22 i + 291 : 22 i + 270
     - 1,405 : 1,318
     - 893 : 806

The per-subcarrier fields follow the fourth rotation.

.. list-table::
   :header-rows: 1

   * - field
     - format
     - large build
     - small build
   * - ``e``
     - unsigned 4 bits
     - 2,483 : 2,480
     - 1,971 : 1,968
   * - ``lambda``
     - unsigned 38 bits, 30 fraction bits
     - 2,521 : 2,484
     - 2,009 : 1,972
   * - ``lambda_inv``
     - ``ufloat_t``, 1 / lambda
     - 2,543 : 2,522
     - 2,031 : 2,010
   * - ``ill``
     - 1 bit
     - 2,544
     - 2,032

The totals fit both builds:

.. list-table::
   :header-rows: 1

   * - part
     - large build (bits)
     - small build (bits)
   * - four rows of H_n^H W with exponents
     - 1,048
     - 536
   * - four rotations of 358 bits
     - 1,432
     - 1,432
   * - e, lambda, 1 / lambda, ill
     - 65
     - 65
   * - used of two words
     - 2,545 of 2,560
     - 2,033 of 2,048

Rates and resources
-------------------

The sequencer reads both words of a subcarrier for each vector, at most 2,560 bits per 4 cycles.
The matched filter takes 4 x NUM_RX complex products per vector, and the front end then passes one rotation per cycle through the forward substitution and the candidate generator, so a vector leaves every 4 cycles.
A rotation's candidates, at most 18, go to 24 pipelined SIC lanes in the same cycle, and each lane takes one multiply stage per product and one stage per complex add.
Packets with fewer than 4 streams leave the unused rotation slots idle and keep the 4-cycle rate.
In preprocessing the permuted Cholesky unit factors 4 rotations per subcarrier in the 8-cycle subcarrier period.

Open points
-----------

The state formats above are fixed.
The word lengths of the matched filter output, z, the estimate u_g, the substitution and the lane metric, and the rounding inside the Cholesky unit, await the word-length study with the model.
They must be fixed in this section before the bit-true model and the RTL are written.
The rules above (layer order, candidate ranking, slicing, empty partitions and the LLR scale) do not depend on them.
