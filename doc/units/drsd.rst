DRSD detector
=============

The dimension-reduction soft detector computes max-log LLRs for packets of 1 to 4 streams with QPSK, 16-QAM or 64-QAM on each stream, after the DRSD chapter, Section 8.3.2.2.
It makes one pass per stream, called a rotation, in which that stream is detected softly and the others by ordered successive interference cancellation (SIC).
Preprocessing stores a permuted Cholesky factor for every rotation.
Detection runs a matched filter, one forward substitution per rotation, a candidate generator, a bank of SIC lanes and a minimum tracker.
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
The pivots d_i = r_ii^2 are formed from layer 0 upwards and get the regularization of the DRSD floor (below):

* An unpadded pivot below lambda_D is replaced by lambda_D before the reciprocal square root and flags the subcarrier as ill-conditioned. In exact arithmetic no pivot of P_r is below lambda_D, so this clamp only guards against rounding.
* Padded pivots are exactly 1.0 and are never clamped or flagged.

The stored ``ill`` bit is set when the inverter flags the subcarrier, when a rotation clamps a pivot, or when the DRSD floor binds by more than 2^ILL_SHIFT.
Note that in exact arithmetic the last pivot of rotation r equals 1 / [P^-1]_rr, the quantity behind the MMSE path's SINR.

Front end
~~~~~~~~~

The matched filter forms H_n^H W y from the stored rows and the raw received vector and shifts it left by e, which gives H_n^H y_n.
For rotation r the entries are taken in layer order, b_i = [H_n^H y_n] at pi_r(i), and forward substitution solves R^H z = b:

  z_i = (b_i - sum over j < i of conj(r_ji) z_j) x (1 / r_ii)

The front end forms each 1 / r_ii from the stored r_ii with the inverter's Newton-Raphson reciprocal, so it has no divider and the state holds no reciprocals.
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
2. the unbiased estimate is t_i / (r_ii - lambda_D / r_ii) (Slicing, below)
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
When REG_FLOOR raises lambda, DRSD still divides by lambda, while the MMSE SINR uses the true filtered noise (Linear detector, SINR), so the MMSE LLRs are then the larger.
The division is a multiply by the stored 1/lambda.

A bit with an empty partition gets the full-scale LLR toward the partition that has candidates: +127 when only bit-0 candidates exist and -127 when only bit-1 candidates exist.
This can only happen at 64-QAM with ``COUNTER_HYP`` clear.
The bits follow the order of the interface section (I axis MSB first, then Q), and the assembler places rotation r's LLRs at stream r's position in the record.

Priors
~~~~~~

A pass with ``PRIOR`` brings the prior LLR L_A of every bit of the vector (Interface, "Prior stream").
Max-log detection with priors adds to each hypothesis's distance, in natural units, the prior LLR of every bit that is 1 in the hypothesis, since with L_A = ln(P(0) / P(1)) the term ln P(b) is -L_A for b = 1 up to a constant of the bit.
The detector therefore adds to each lane's metric the prior terms of the full hypothesis: the soft stream's candidate and the hard layers' decisions.
The partition minima are taken over these augmented metrics, and the record carries the extrinsic LLR L_D - L_A, so that the decoder does not get its own information back.

* Candidate selection and the hard layers' slicing stay prior-free, so a pass with priors examines exactly the hypotheses of the same pass without them.
* The priors enter the metric at its scale, lambda_D in natural units, through the reciprocal of the pass's LLR scale.
* A bit with a missing partition (only 64-QAM with ``COUNTER_HYP`` clear) reports the full-scale extrinsic LLR of the present side's sign, +127 or -127, whatever its prior. Clipping L_D before the subtraction would shrink the output exactly when channel and decoder agree.
* With every prior zero, the augmented metrics equal D and the records equal those of the same pass without ``PRIOR``, bit for bit.

With an exhaustive hard detector (every hypothesis of the hard layers examined), DRSD with priors equals brute-force max-log with priors on ``||y_n - H_n x||^2 / lambda_D`` plus the prior terms, less the bit's own prior, on every subcarrier whose pivots were not clamped.
The model checks this in float64 and bit for bit (Arithmetic, "Priors").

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

* ``hw``: row k of H_n^H W, entry j = conj([H_n W]_jk), Q1.15 mantissas with the value mantissa x 2^(hw_exp_k - 15). hw_exp_k is minus the largest left shift (0 to 15) that keeps every component of the row in range, so the normalization is exact, and a zero row has hw_exp_k = 0. The conjugate of an imaginary part of -1.0 saturates to 32,767.
* ``r_diag`` and ``r_off``: unsigned 20-bit mantissas on the diagonal and Q1.19 mantissas off it, all with the value mantissa x 2^(r_exp - 19) and one signed exponent per rotation, the smallest that fits every entry.
* ``lambda_inv``: ``ufloat_t``.
* ``perm``: stream of layer i in bits 2i + 1 to 2i.

With K = NUM_RX, stream k's row block starts at bit k (32 K + 6) and rotation r's block at 128 K + 24 + 334 r.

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
     - 20 i + 33 : 20 i + 14
     - 1,141 : 1,062
     - 629 : 550
   * - ``r_off``, pairs (0,1) (0,2) (0,3) (1,2) (1,3) (2,3), m-th pair
     - 40 m + 133 : 40 m + 94
     - 1,381 : 1,142
     - 869 : 630

The per-subcarrier fields follow the fourth rotation.

.. list-table::
   :header-rows: 1

   * - field
     - format
     - large build
     - small build
   * - ``e``
     - unsigned 4 bits
     - 2,387 : 2,384
     - 1,875 : 1,872
   * - ``lambda``
     - unsigned 38 bits, 30 fraction bits
     - 2,425 : 2,388
     - 1,913 : 1,876
   * - ``lambda_inv``
     - ``ufloat_t``, 1 / lambda
     - 2,447 : 2,426
     - 1,935 : 1,914
   * - ``ill``
     - 1 bit
     - 2,448
     - 1,936

The totals fit both builds:

.. list-table::
   :header-rows: 1

   * - part
     - large build (bits)
     - small build (bits)
   * - four rows of H_n^H W with exponents
     - 1,048
     - 536
   * - four rotations of 334 bits
     - 1,336
     - 1,336
   * - e, lambda, 1 / lambda, ill
     - 65
     - 65
   * - used of two words
     - 2,449 of 2,560
     - 1,937 of 2,048

Stored factor
~~~~~~~~~~~~~

The stored factor keeps 20-bit mantissas under one exponent per rotation and no reciprocals.
The precision that matters is that of the largest entries and not that of the small ones.
When one antenna dominates, P has one large eigenvalue, so row 0 of every rotation's R is large and rows 1 to 3 are small.
An error e in a large r_0k moves the metric of a candidate x by about 2 Re(conj(R x)_0 e x_k), whose size is \|r_0k\|^2 2^-(mantissa bits).
With lambda_D as low as 2^-16 of P's largest diagonal, 16-bit mantissas move LLRs near 2 by about 1, whatever exponent the small rows get, so a per-row exponent does not help.

We therefore widened the mantissas and paid for them with the reciprocals, which the front end can form again from r_ii.
The same dominant row makes the forward substitution cancel large terms, so the front end carries b, z and R through the substitution at 22 fraction bits and hands z on at 18.
The numerics study gives the measured effect of each choice on the one-antenna channels.

Rates and resources
-------------------

The sequencer reads both words of a subcarrier for each vector, at most 2,560 bits per 4 cycles.
The matched filter takes 4 x NUM_RX complex products per vector, and the front end then passes one rotation per cycle through four reciprocals of r_ii, the forward substitution and the candidate generator, so a vector leaves every 4 cycles.
A rotation's candidates, at most 18, go to 18 pipelined SIC lanes in the same cycle, and each lane takes one multiply stage per product and one stage per complex add.
The requirements name 24 lanes. Because the next rotation follows in the next cycle, a lane can only serve one candidate of one rotation, so six more lanes could never be used and are not built.
Packets with fewer than 4 streams leave the unused rotation slots idle and keep the 4-cycle rate.
In preprocessing the permuted Cholesky unit factors 4 rotations per subcarrier in the 8-cycle subcarrier period.

DRSD floor
----------

The matched-filter rows resolve about 2^-15 of their largest entry and the stored R about 2^-19 of its own, while the metric is divided by lambda, which can be far smaller.
We therefore raise the noise term of the DRSD metric to what the stored formats resolve:

  lambda_D = max(lambda, floor(P_max x 2^-DRSD_FLOOR_SHIFT))

with P_max the largest diagonal entry of P over the used streams (lambda included), in the P format, and ``DRSD_FLOOR_SHIFT`` = 16.
The difference lambda_D - lambda is added to the diagonal of the used streams before the permuted Cholesky unit, lambda_D replaces lambda in the metric, the clamp, the flag and the LLR scale, and the stored ``lambda`` and ``lambda_inv`` fields hold lambda_D and 1 / lambda_D.
A subcarrier whose lambda_D exceeds lambda x 2^ILL_SHIFT is flagged as ill-conditioned.
The float64 DRSD model applies the same rule, so the floor is part of the algorithm and not a rounding effect.

Preprocessing in DRSD mode
--------------------------

The channel ingest and the Gram array run as in MMSE mode, and the Gram array pads the unused streams of P with 1.0 on the diagonal.
The inverter runs its A block as in MMSE mode (at most 4 streams), which gives diag(P^-1), the A-block flag and the V-BLAST order.
Its other matrix units run but their results are not stored.
The inverter sends each subcarrier's order to the permuted Cholesky unit ``gmd_perm_chol`` on ``gmd_order_if`` together with the subcarrier index.

The permuted Cholesky unit takes the A block of P (entries (i, j), i <= j < 4) and its tag from the Gram interface at the same time as the inverter, and holds them in a ring of 64 entries on a two-port RAM wrapper, addressed by the bank and the low five bits of the subcarrier index.
The order carries the bank and the subcarrier index and reads the ring there, so the delay between P and its order needs no counter of its own.
A slot is written again only by the 32nd next subcarrier of the same bank, or by the next packet of that bank, which starts after the packet's last state word, and both come after the order.
The unit then forms lambda_D and the four rotations' factors, one rotation every 2 cycles, and returns them on ``gmd_chol_if``, one rotation per valid cycle from rotation 0 to 3, ``CHOL_LATENCY`` cycles after the order (``gmd_drsd_pkg``).

The inverter packs the DRSD state words from the rows of H_n^H W in its row delay line and the rotations, and writes them at the same offset from the subcarrier's A request as the MMSE words.
That offset is the later of the two paths' ready times, and the shorter path waits in registers, so a mode change never meets a write (one write per cycle is checked by a bound assertion).

Job control accepts a DRSD descriptor with 1 to 4 streams and QPSK, 16-QAM or 64-QAM on each used stream.
The DRSD units take the 4 x 4 A block of P, so they exist in builds of at least four streams (both shipped builds). The 2 x 2 configuration in which the preprocessing units are also unit-tested runs MMSE only.
With one stream DRSD has no hard layer and gives exact max-log.
Any other DRSD descriptor gets the descriptor error.

Detection pipeline
------------------

The detection sequencer reads both state words of the subcarrier for each DRSD vector and passes them with the raw vector on its DRSD port, word 0 then word 1 on consecutive cycles, at most one vector every 4 cycles.
The front end ``gmd_drsd_front`` forms the matched filter and then one rotation per cycle: the forward substitution and the rotation's coefficients.
The candidate generator ``gmd_cand_gen`` adds the rotation's candidates, the SIC array ``gmd_sic_array`` computes D for each candidate in 18 lanes, and the minimum tracker ``gmd_min_tracker`` forms the soft stream's LLRs and assembles the record, which it sends to the LLR assembler as two halves like the demapper.
A DRSD packet never overtakes and is never overtaken by another packet's records, because the sequencer starts a packet of another path only when the records in flight have retired.

The priors take the same path.
The front end keeps each vector's prior record in a ring and hands every rotation the priors of its layers' streams in layer order with f.
The candidate generator passes them on, the SIC array forms A and the prior tables and adds the prior terms to each lane's metric, and the minimum tracker takes L_A of the soft stream off L_D.
Priors add no cycle to any unit, so the latency from the sequencer's DRSD port to the LLR assembler is the same with and without ``PRIOR``.

Arithmetic
----------

All rounding is round half up, rnd(v, n) = floor(v / 2^n + 1/2) for n > 0 and v x 2^-n for n <= 0, on integers.
sat_W(v) clamps v to the W-bit two's complement range.
Complex values are handled per component unless a product of two complex values is written.
The names below are the ones of the bit-true model.

Permuted Cholesky
~~~~~~~~~~~~~~~~~

The input is P in the P format (38 bits, 30 fraction bits), with lambda_D added to the used diagonal as above and the rows and columns permuted by pi_r.
The working factor has ``CHOL_FRAC`` = 24 fraction bits in ``CHOL_W`` = 28-bit signed components.
For layer j = 0 to 3:

1. s_j = sum over i < j of (Re r_ij)^2 + (Im r_ij)^2, exact at 48 fraction bits, and d_j = [P_r]_jj - rnd(s_j, 18), at 30 fraction bits.
2. A padded layer has d_j = 1.0, r_jj = 1.0, 1 / r_jj = 1.0 (``ufloat_t`` mantissa 2^15, exponent 0) and zero off-diagonal entries, and skips the steps below.
3. When d_j < lambda_D, d_j is replaced by lambda_D and the subcarrier is flagged.
4. x = d_j >> 4 (U0.32, d / 64), raised to 1 if it is 0 and limited to 2^32 - 1 (a pivot of 64 or more, which only a lambda near its cap gives), goes through the reciprocal square root of the channel ingest, which gives the root q (U1.20) and the shift z with 1 / sqrt(d_j) = q x 2^(z - 23).
5. r_jj = rnd(d_j x q, 29 - z), unsigned. A pivot stays below 128 in the P format, so r_jj stays below 16 and fits ``CHOL_W`` bits.
6. For k > j, r_jk = sat(rnd(n_jk x q, 47 - z)), with n_jk = [P_r]_jk x 2^18 - sum over i < j of conj(r_ij) r_ik, exact at 48 fraction bits.

The stored exponent ``r_exp`` of a rotation is the smallest value, down to -32, for which every stored mantissa fits: r_diag_i = rnd(r_ii, 5 + r_exp) at most 2^20 - 1, and each component of r_off = rnd(r_ij, 5 + r_exp) within -2^19 to 2^19 - 1.
Note that an exponent that fits before rounding can fail after it, so the unit tries the exponent from the bit length and one above it.

A factor whose entries are all zero stores r_exp = -32 and zero mantissas.
No other factor stores -32, because a nonzero entry of the working factor needs an exponent of at least -25.
This factor needs lambda_D = 0 and P = 0 at four streams, because with fewer streams the padded layers hold 1.0.
With lambda_D = 0 a used layer can have a zero pivot, which is not below lambda_D and so is neither clamped nor flagged. Its r_jj and its row are then zero, and the front end treats r_jj = 0 as below.

1 / lambda_D comes from the inverter's reciprocal: with beta the bit length of lambda_D, x = lambda_D shifted to 30 bits with its top bit set (truncated when beta > 30), and y = recip(x) at 20 output bits, the ``ufloat_t`` has mantissa y >> 4 and exponent 30 - beta.
A lambda_D of zero stores the largest ``ufloat_t``.

Front end
~~~~~~~~~

The detection datapath works in fixed point with ``DET_FRAC`` = 18 fraction bits.

The forward substitution works at ``SUB_FRAC`` = 22 fraction bits, 4 more than the rest, and hands z on at 18.

* Matched filter: for used stream k, a_k = sum over j of hw_kj y_j, exact (Q1.15 by Q1.15), and b'_k = sat_30(rnd(a_k, 8 - e - hw_exp_k)) at 22 fraction bits.
* Factor: r_ij = r_mant x 2^(r_exp - 1) in 23-bit signed components and r'_ij = r_mant x 2^(r_exp + 3) in 27-bit signed components, each rounded by rnd when its exponent is negative and saturated.
* Reciprocal: with beta the bit length of r_diag_i and x = r_diag_i x 2^(20 - beta), m_i = recip(x) at 20 input and 20 output bits (the inverter's reciprocal, U1.19) and x_i = 19 - beta - r_exp, so 1 / r_ii is m_i x 2^(x_i - 19). When x = 2^19, which the reciprocal would saturate, m_i = 2^19 and x_i = 20 - beta - r_exp. A zero r_diag_i gives m_i = 2^20 - 1 and x_i = 19 - r_exp.
* Forward substitution, layers i = 0 to 3 in turn: n_i = b' at pi_r(i) x 2^22 - sum over j < i of conj(r'_ji) z'_j, exact at 44 fraction bits, z'_i = sat_30(rnd(n_i x m_i, 41 - x_i)) for the later layers and z_i = sat_26(rnd(n_i x m_i, 45 - x_i)), each rounded once from the product.
* Constants per constellation c (1 to 3 bits per axis): K_c = round(2^18 k_mod) = 185,364, 82,897 and 40,450, and Q_c = round(2^36 k_mod^2) = 2^35, 6,871,947,674 and 1,636,178,018.
* Coefficients of the rotation, with c_i the constellation of layer i's stream: g_i = rnd(r_ii K_ci, 18), rho_ij = rnd(r_ij K_cj, 18) for j > i, mu_i = rnd(lambda_D Q_ci, 42) at 24 fraction bits, and the slicing scale s_i = rnd(u_i K_ci, 18) with u_i = max(r_ii - rnd(lambda_D m_i, 31 - x_i), 0).

s_i scales the unbiased estimate t_i / (r_ii - lambda_D / r_ii), see Slicing below.

Candidates
~~~~~~~~~~

The ranking key of point a = (a_I, a_Q) is computed on z_3 and g_3, which orders the points exactly as the grid value u_g = z_3 / (r_33 k_mod) does:
(``(z_3I - g_3 a_I)^2 + (z_3Q - g_3 a_Q)^2``, ``|z_3I - g_3 a_I|``, n), exact integers.

SIC lanes
~~~~~~~~~

For candidate a of the soft layer and each used hard layer i from 2 downwards, with x_j the integer levels (odd, in grid units) already chosen:

* t_i = z_i - sum over j > i of rho_ij x_j, exact, with x_3 = a.
* Slicing: on each axis the level is 2 m - (2^c - 1), where m counts the thresholds s_i v, for even v from -(2^c - 2) to 2^c - 2, that the component of t_i reaches or exceeds.
* e_i = sat_24(t_i - g_i x_i), and the layer's term is rnd(e_iI^2 + e_iQ^2, 12) - mu_i (x_iI^2 + x_iQ^2), at 24 fraction bits.

The soft layer's term is formed the same way with t_3 = z_3 and x_3 = a.
D is the exact sum of the terms of the used layers.

LLR
~~~

L = sat(rnd((D1 - D0) x m_lambda x ls, 43 - x_lambda)) clamped to [-127, 127], with (m_lambda, x_lambda) the stored 1 / lambda_D and ls the U4.4 scale.
An empty partition gives the full-scale value of the LLR section.

Priors
~~~~~~

For a pass with ``PRIOR``, L_A(s, j) is the prior of bit slot j of stream s in the record's order (j < c_s for the I-axis bits from the most significant down, then the Q-axis bits), an 8-bit integer with -128 read as -127.
A pass without ``PRIOR``, and the vectors of a pass after an early prior ``tlast``, have L_A = 0 everywhere.

* Per pass: R_ls = round(2^22 / ls) for the U4.4 scale ls of 1 to 255, a constant table (``PRIOR`` with ls = 0 is refused at the push). R_ls is 2^18 x 16 / ls, at most 2^22.
* Per vector: f = lambda_D x R_ls, exact, with lambda_D the stored 38-bit value at 30 fraction bits, so f has 48 fraction bits and at most 60 bits.
* Per bit: A(s, j) = sat_40(rnd(L_A(s, j) x f, 24)), signed at 24 fraction bits, the format of D. This is L_A / (ls / 16) x lambda_D, the prior in natural units at the metric's scale.
* Per layer i of the rotation, with s = pi_r(i) and c = c_s, and per axis level index m = 0 to 2^c - 1 with Gray label g = m xor (m >> 1): T_iI(m) is the sum of A(s, k) over the label bits k = 0 to c - 1 (k counted from the most significant) that are 1 in g, and T_iQ(m) the same with A(s, c + k). An unused layer has no table and adds nothing.
* Each lane adds T_iI(m_iI) + T_iQ(m_iQ) of every used layer to its D, with (m_iI, m_iQ) the level indices (x + 2^c - 1) / 2 of the candidate on the soft layer and of the sliced decisions on the hard layers: D' = D + the sum, exact, 46-bit signed.
* D'0 and D'1 are the partition minima of D' over the valid candidates, as for D.
* With both partitions present, L_D = clamp(rnd((D'1 - D'0) x m_lambda x ls, 43 - x_lambda), -256, 256), and the LLR is clamp(L_D - L_A(s, j), -127, 127) with s the soft stream.
* With one partition empty, the LLR is +127 (only bit-0 candidates) or -127 (only bit-1 candidates), and 0 for a slot past 2c, whatever the prior.

With L_A = 0 every T is zero, D' = D, and clamp(clamp(v, -256, 256), -127, 127) = clamp(v, -127, 127), so the LLR equals the one of the LLR section above.
The clamp of L_D to 256 keeps the subtraction exact whenever the result lies inside [-127, 127], because |L_A| <= 127.

Slicing
~~~~~~~

The hard layers slice the unbiased estimate: u_i = r_ii - lambda_D / r_ii is the factor by which the biased estimate t_i / r_ii shrinks the transmitted level in the MMSE-extended system, so comparing t_i with u_i k_mod v is slicing t_i / u_i against the decision boundaries.
The numerics study compares this with slicing the biased estimate against the BER-versus-MMSE target.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1

   * - value
     - format
   * - b', z' in the substitution
     - 30-bit signed, 22 fraction bits, saturated
   * - r'_ij in the substitution
     - 27-bit signed, 22 fraction bits, saturated
   * - 1 / r_ii
     - 20-bit mantissa U1.19, 7-bit signed exponent
   * - z
     - 26-bit signed, 18 fraction bits, saturated
   * - r_ij, g_i, rho_ij, s_i in the detector
     - 23-bit signed, 18 fraction bits
   * - t_i
     - exact, at most 32 bits signed
   * - e_i
     - 24-bit signed, 18 fraction bits, saturated
   * - mu_i
     - unsigned, 24 fraction bits
   * - D, D0, D1
     - 40-bit signed, 24 fraction bits, exact
   * - R_ls
     - unsigned, at most 23 bits, 18 fraction bits of 16 / ls
   * - f
     - unsigned, 48 fraction bits, exact
   * - A
     - 40-bit signed, 24 fraction bits, saturated
   * - D', D'0, D'1
     - 46-bit signed, 24 fraction bits, exact
   * - L_D
     - integer in [-256, 256]

The numerics study gives the measured effect of each format against float64 DRSD.
