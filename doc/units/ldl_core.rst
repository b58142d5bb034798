LDL^H core and inverse post-processing
======================================

The LDL^H core ``gmd_ldl_core`` inverts one 4x4 Hermitian positive-definite matrix in block floating point.
It has a fixed latency and no stall, and it takes one request every 4 cycles, which is the most that the inverter issues.
Its multipliers are shared between the rows or columns of one request, and each request holds a shared multiplier for at most 4 consecutive cycles.
We factor A = U^H D U with U unit upper triangular by fraction-free elimination, so the loop from one pivot to the next holds no reciprocal.
The reciprocals of the pivots, U, V = U^-1 and A^-1 = V D^-1 V^H are formed after the factorization, without a loop.

The post-processing unit ``gmd_inv_post`` turns diag(P^-1) into each stream's bias and SINR, flags a subcarrier with a weak stream and sorts the streams into the V-BLAST order with ``gmd_sort_net``.
Both units share the Newton-Raphson reciprocal ``gmd_recip``.

Conventions
-----------

All quantities below are integers unless stated.
A complex value is worked on per component and c* is its conjugate.
We use these helpers:

* rnd(v, s) = floor((v + 2^(s-1)) / 2^s) for s > 0 and v x 2^(-s) for s <= 0, so ties go toward plus infinity,
* sat_n(v) clamps v to [-2^(n-1), 2^(n-1) - 1],
* bitlen(u) is the number of bits of u >= 0 (bitlen(0) = 0, bitlen(1) = 1),
* mag(c) = c for c >= 0 and -c - 1 for c < 0, and OR is the bitwise OR over a set of mag values.

The block floating point of the inverter applies at the ports: an entry with mantissa m and matrix exponent x has the value m x 2^(x - 22).

Parameters
----------

The widths are constants in ``gmd_ldl_pkg``, and every formula below is written in terms of their names so that they can change.
The values below are the ones that the numerics study checked.

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - ``MW``
     - 24
     - request and response mantissa (``INV_MANT_W``)
   * - ``S_W``
     - 32
     - signed component of the working matrix, normalized to bitlen 30 = ``S_W`` - 2
   * - ``LAM_W``
     - 31
     - unsigned working lambda, at most 2^30 after the first step
   * - ``RW``
     - 26
     - pivot reciprocal, U1.25
   * - ``GW``, ``DW``
     - 25, 25
     - mantissas of the scale Gamma and of the pivot reciprocal delta
   * - ``VW``, ``VF``
     - 40, 22
     - signed components of U and V, 22 fraction bits
   * - ``ZW``, ``ZH``
     - 36, 10
     - signed components of the inverse and the headroom above the largest pivot reciprocal
   * - ``ZT``
     - 24
     - ``ZW`` - 2 - ``ZH``, the bit length given to the largest pivot reciprocal

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - type
     - description
   * - ``clk``
     - input
     - clock
   * - ``rst_n``
     - input
     - synchronous reset, active low, clears the valid pipeline
   * - ``ldl``
     - ``gmd_ldl_if.core``
     - request and response, fields as in ``rtl/if/gmd_ldl_if.sv``

Every request is answered exactly L_ldl = 55 cycles later (``CORE_LATENCY`` in ``gmd_ldl_pkg``): when ``req_valid`` is high in cycle T, ``rsp_valid`` is high in cycle T + 55 with the response and ``req_tag``.
Requests must be at least 4 cycles apart (``SPACING``).
A closer request corrupts the one before it, because both would use the same multiplier in the same cycle, and the checker ``gmd_ldl_core_chk`` asserts the spacing.

Request
-------

The request carries the upper triangle a_ik (i <= k, row-major, entry e of ``req_a`` is the e-th pair in that order), the exponent x, lambda_mant L (unsigned, at the exponent x) and the pad mask.
The imaginary parts of a_ii are taken as zero.
The matrix must be positive definite for the result to be meaningful, but every input gives the defined output below.

Factorization
-------------

The working matrix starts as S^(0) = a, with Lambda_0 = L, Gamma_0 = (g_0, gamma_0) = (2^(GW-1), -(GW-1)).
Step j, for j = 0 to 3 in order, works on S^(j):

1. The raw pivot is pi_j = Re S^(j)_jj.
2. Unpadded streams (``req_pad[j]`` = 0) are flagged when pi_j < max(Lambda_j, 1), which is when step 3 clamps them.
3. The pivot is p_j = max(pi_j, 1) for a padded stream and max(pi_j, Lambda_j, 1) otherwise.
4. Row j is kept: w_jk = S^(j)_jk for k > j.
5. For j < 3 and every j < i <= k <= 3, R_ik = p_j S^(j)_ik - (S^(j)_ji)* S^(j)_jk, exact.
6. With U the OR of p_j Lambda_j and of mag over the real and imaginary parts of every R_ik of step 5, sigma_j = bitlen(U) - (S_W - 2), or 0 when U = 0.
7. S^(j+1)_ik = rnd(R_ik, sigma_j) per component for j < i <= k, and Lambda_(j+1) = rnd(p_j Lambda_j, sigma_j).
8. With P = g_j p_j and b = bitlen(P), Gamma_(j+1) = (floor(P / 2^(b - GW)), gamma_j + b - GW - sigma_j).

Entries of S^(j+1) outside rows and columns j+1 to 3 are not used again.
The diagonal of every S^(j) stays real, since the imaginary parts of a_ii are zero.
``rsp_ill`` is set when any stream was flagged in step 2, and padded pivots are never flagged or clamped (the guard at 1 only keeps a broken padded input finite).
The core has no threshold of its own, because the subcarrier's flag compares the noise enhancement with 2^ILL_SHIFT in the post-processing.

In exact arithmetic S^(j) is the Schur complement after j eliminations times Gamma_j = g_j 2^gamma_j, so the true pivot is d_j = p_j / Gamma_j.
Lambda_j is lambda at the same scale, and the comparison in steps 2 and 3 is the comparison of d_j with lambda.
Lambda takes part in the block exponent of step 6 because a trailing block below lambda would otherwise push it out of range, and the clamp would then use a wrong value.

Reciprocals and U
-----------------

For each j, with beta_j = bitlen(p_j), the reciprocal Y_j = recip(p_j x 2^(31 - beta_j)) of ``gmd_recip`` with ``IN_W`` = 31 and ``OUT_W`` = ``RW`` approximates 2^(beta_j + RW - 1) / p_j.

* The pivot reciprocal delta_j = 1 / d_j is (Delta_j, epsilon_j): with Q = g_j Y_j and b = bitlen(Q), Delta_j = floor(Q / 2^(b - DW)) and epsilon_j = gamma_j - beta_j - (RW - 1) + b - DW, so delta_j = Delta_j 2^epsilon_j.
* For j < k, u_jk = sat_VW(rnd(w_jk Y_j, beta_j + RW - 1 - VF)) per component, so U = u 2^-VF.

Inverse of U
------------

V is unit upper triangular, V_jj = 2^VF, and its strict upper triangle is

* v_01 = sat_VW(-u_01), v_12 = sat_VW(-u_12), v_23 = sat_VW(-u_23),
* v_jk = sat_VW(rnd(-u_jk 2^VF - sum over m = j+1 to k-1 of v_jm u_mk, VF)) for (j, k) = (0, 2), (1, 3) and (0, 3), with exact complex products.

Inverse
-------

With epsilon_max the largest epsilon_j, the inverse is formed at the weight 2^zeta, zeta = epsilon_max + DW - ZT, in two steps:

1. a_jm = sat_ZW(rnd(V_jm Delta_m, VF + DW - ZT + epsilon_max - epsilon_m)) per component for j <= m (this is V D^-1),
2. z_jk = sat_ZW(rnd(sum over m = k to 3 of a_jm (V_km)*, VF)) per component for j <= k, with exact complex products.

The diagonal z_jj is real, and its imaginary part is returned as 0.
The largest pivot reciprocal lands at bit length ``ZT``, which leaves ``ZH`` bits for entries of A^-1 above it (the largest such ratio seen on the study channels is below 2^7).

Response
--------

The 20 components of z (the ten upper entries, diagonal imaginary parts zero) are normalized as the inverter normalizes its results, with the weight t = zeta + 22 - x:

* U is the OR of mag over the 20 components and p = bitlen(U),
* with r = p - 22, the mantissa is rnd(z, r) and ``rsp_exp`` is t + p clamped to [-128, 127].

z is never all zero, because z_kk for the k with the largest epsilon_k is at least a_kk >= 2^(ZT - 1): every other term of its sum has a non-negative real part, since a_km takes the signs of V_km.

``rsp_inv`` holds the mantissas in the order of ``req_a``.

Pipeline
--------

The request register is loaded when ``req_valid`` is high and holds the request for the next 4 cycles, which we count as stages 0 to 3.
The response leaves the register of stage 54.
Every value that one unit hands to the next is written once per request and stays in its register for 4 cycles, so a later unit can read it in any of those cycles without a buffer.
Values that are needed later than that go through delay lines, which keep the 4-cycle window intact.

Each shared unit works on one request in up to 4 consecutive slots, chosen by a stage of the request's valid pipeline:

.. list-table::
   :header-rows: 1

   * - unit
     - slots
     - work per slot
     - real multipliers
   * - elimination step 0 (``gmd_ldl_elim``)
     - 3
     - 2 of the 6 trailing entries R_ik
     - 12 and 2 for Lambda and Gamma
   * - elimination step 1
     - 3
     - 1 of the 3 trailing entries
     - 6 and 2
   * - elimination step 2
     - 1
     - the one trailing entry
     - 6 and 2
   * - row j of U and delta_j (``gmd_ldl_row``)
     - 4 - j
     - one complex entry w_jk Y_j, then Gamma_j Y_j
     - 2 (1 for row 3), and 4 in the reciprocal
   * - V D^-1 (``gmd_ldl_vdv``)
     - 4
     - column m = 3, 2, 1, 0 of a_jm, one lane per row
     - 8
   * - (V D^-1) V^H
     - 4
     - column k = 3, 2, 1, 0 of z, at most 4 complex products
     - 16

An elimination step takes a cycle for its pivot, so at most 3 slots remain in its window.
The trailing entries are taken in row-major order.
The OR of magnitudes for sigma_j is accumulated over the slots, and every entry of S^(j+1) is shifted in the cycle after the last slot.
Each component of S^(j+1) reads its own register of the decoded shift (direction and count), written in the cycle of sigma_j, because a single sigma register drove the shifters of every trailing entry.
The shift stops one bit short of the result, in a register one bit wider than the component.
The half-step that rounds it is added behind the register, in the first stage of S^(j+1), where the pivot, the row of U and the next elimination read it.
The shift and the rounding increment did not fit one cycle together, and this split keeps the stage of S^(j+1) and the latency.
A left shift leaves the extra bit at zero, so the half-step does not change it.
Lambda_(j+1) is still shifted and rounded in one cycle, from the single sigma register.
Column k of z needs the columns m >= k of V D^-1, so both run from column 3 down to column 0 and z starts one slot behind.
The products of column k are a_jm (V_km)* for j <= k < m, numbered with j first.

V itself is not shared, because v_02 and v_13 would need a unit at stages 8 cycles apart, outside one request's window.
The same holds across elimination steps and across pivots, so the core keeps one elimination unit per step and one reciprocal per pivot.
It holds 93 multipliers, against 174 in a core that takes a request in every cycle.

.. list-table::
   :header-rows: 1

   * - stage
     - result
   * - 0, 8, 16, 22
     - working matrix S^(j), Lambda_j and Gamma_j for j = 0 to 3
   * - 1, 9, 17, 23
     - pivot p_j and its flag
   * - 14, 22, 30, 36
     - reciprocal Y_j
   * - 19, 20, 21
     - u_01, u_02, u_03
   * - 27, 28 and 35
     - u_12, u_13 and u_23
   * - 21, 28, 35, 40
     - delta_j
   * - 32
     - v_02
   * - 40
     - v_13 and v_03, so all of V
   * - 45 + 3 - m
     - column m of V D^-1
   * - 49 + 3 - k
     - column k of z, so all of z at 52
   * - 54
     - response

Every multiply of the core outside the reciprocal takes three stages in ``gmd_ldl_mul`` (``IN_REG`` and ``SPLIT_A`` set):

1. the operands are registered, with a copy of the two operand halves for each partial product,
2. four partial products of operand halves are formed, the low halves taken as unsigned,
3. the partial products are summed.

A source register then drives only the operand copies, and every partial product starts at a register of its own multiplier.
The elimination's cross products, the products of V D^-1 and each term of ``gmd_ldl_cdot`` take the four real products of a complex pair (rr, ri, ii and ir) from ``gmd_ldl_cmul``, which holds one such multiplier for each.
The core keeps the stage offsets of a two-stage multiply, because the cycle of the operand registers is taken back after the products:

* The complex sums that follow the products are not registered on their own. In ``gmd_ldl_cdot`` and in the products of z they go into the rounded sum, and in the elimination R_ik is held and its magnitude enters the block exponent in the cycle of its products.
* The rounded sum of a row of z is registered in two parts, one with the term a_jk, the half-step and the row's first product, and one with its other products. The parts are added in the cycle that writes the column of z, in front of the saturation, so the sum is the same and z keeps its stage.
* The elimination normalizes Gamma_(j+1) in one cycle from the product, without a registered bit length.
* The normalized pivot goes to ``gmd_recip`` without a register, because the reciprocal registers its input.
* A column of V D^-1 takes 4 cycles from its slot, and the products of a column of z start in the cycle after the last column that they read is written.

``gmd_recip`` keeps the two stages without operand registers but forms four partial products (``SPLIT_A`` set) in both products of each iteration, and the post-processing keeps the default of two stages and two partial products.
The stage offsets are functions of ``SPACING`` and of the slot counts in ``gmd_ldl_pkg`` (``step_at``, ``u_at``, ``delta_at``), so the units and the delay lines follow a change of slot counts.

Reciprocal
----------

``gmd_recip`` takes x with ``IN_W`` bits and its top bit set (value x / 2^IN_W in [0.5, 1)) and returns Y with ``OUT_W`` bits (value Y / 2^(OUT_W - 1), U1.(OUT_W - 1)) after 13 cycles.
It uses no divide.

The seed comes from a 64-entry constant table indexed by the 6 bits below the top bit, i = floor(x / 2^(IN_W - 7)) - 64:

* seed_i = floor(2^17 / (129 + 2 i) + 1/2), 10 bits, U1.9 (seed_0 = 1016, seed_1 = 1001, seed_63 = 514).

Two Newton-Raphson iterations y' = y (2 - x y) follow, each on an input y with A bits (U1.(A - 1)), with B fraction bits for the error term and an output of A' bits:

1. e = rnd(x y, IN_W + A - 1 - B),
2. f = 2^(B+1) - e,
3. y' = min(rnd(y f, B + A - A'), 2^A' - 1).

The first iteration has A = 10, B = 20, A' = 20, and the second A = 20, B = ``OUT_W`` + 4, A' = ``OUT_W``.
The result is within 2 LSB of 2^(IN_W + OUT_W - 1) / x for x above 2^(IN_W - 1), and 2^OUT_W - 1 for x = 2^(IN_W - 1).

Post-processing
---------------

``gmd_inv_post`` takes at most one subcarrier every 4 cycles and answers exactly 24 cycles later (``POST_LATENCY`` in ``gmd_ldl_pkg``) with its tag.
Its outputs are valid in the cycle of ``out_valid``, and the inverter registers them there.
Stream k has the mantissa m_k and exponent x_k of Re [P^-1]_kk, so [P^-1]_kk = m_k 2^(x_k - 22), and P_kk = Q_k 2^-30 and lambda = L 2^-30 with Q_k and L the 38-bit ``in_diag_p`` and ``in_lambda``.

.. list-table::
   :header-rows: 1

   * - port
     - width
     - description
   * - ``in_valid``
     - 1
     - one subcarrier
   * - ``in_diag_mant``, ``in_diag_exp``
     - ``NUM_STREAMS`` x 24, ``NUM_STREAMS`` x 8
     - m_k and x_k, signed
   * - ``in_diag_p``
     - ``NUM_STREAMS`` x 38
     - Q_k, unsigned, 30 fraction bits
   * - ``in_lambda``
     - 38
     - L, unsigned, 30 fraction bits
   * - ``in_num_streams``
     - 4
     - streams in use, 1 to ``NUM_STREAMS``
   * - ``in_ill_shift``
     - 4
     - s, the packet's ``ILL_SHIFT``
   * - ``in_tag``
     - ``TAG_W``
     - returned with the result
   * - ``out_bias``, ``out_sinr``
     - ``NUM_STREAMS`` x ``ufloat_t``
     - beta_k and SINR_k
   * - ``out_order``
     - ``NUM_STREAMS`` x 3
     - V-BLAST order, entry 0 first
   * - ``out_ill``
     - 1
     - a used stream's noise enhancement reaches 2^s

Bias and SINR
~~~~~~~~~~~~~

t_k = lambda [P^-1]_kk is taken with 40 fraction bits, T = floor(L m_k 2^(x_k - 12)) for m_k > 0 (a left shift when x_k > 12) and T = 0 for m_k <= 0.
Streams k >= ``in_num_streams`` get a zero ``bias`` and ``sinr`` (mantissa and exponent 0).
For a used stream:

* T >= 2^40 (t_k >= 1): ``sinr`` and ``bias`` are zero.
* T = 0: ``sinr`` is the largest value (mantissa 2^16 - 1, exponent 31) and ``bias`` is 1.0 (mantissa 2^15, exponent 0).
* Otherwise, with W = 2^40 - T, beta_T = bitlen(T), beta_W = bitlen(W), the recip inputs are X_T = floor(T 2^(40 - beta_T) / 2^10) and X_W = floor(W 2^(40 - beta_W) / 2^10) with ``IN_W`` = 30, and Y_T, Y_W are their reciprocals with ``OUT_W`` = 20.

  * SINR: with Q = X_W Y_T and b = bitlen(Q), the mantissa is floor(Q / 2^(b - 16)) and the exponent is b - 50 + beta_W - beta_T.
  * Bias: the mantissa is floor(Y_W / 2^4) and the exponent is 40 - beta_W.

An exponent above 31 gives the largest value and one below -32 gives zero.
The SINR is thus (1 - t_k) / t_k and the bias 1 / (1 - t_k), each truncated.

Weak streams
~~~~~~~~~~~~

The noise enhancement of stream k is P_kk [P^-1]_kk = Q_k m_k 2^(x_k - 52).
``out_ill`` is the OR over the used streams of m_k > 0 and bitlen(Q_k m_k) + x_k >= 53 + s, which is rule 1 of the ill-conditioning flag (Interface, "Ill-conditioning flag").

* A lane multiplies m_k by Q_k in two stages, in the same way as it multiplies m_k by L.
* Meanwhile it registers the limit 53 + s - x_k at lane stage 1 and, at stage 2, a mask of the product bits at position limit - 1 and above, together with a bit for a limit of 0 or less.
* At stage 3 it registers the stream's flag, set when m_k > 0 and either the limit is 0 or less or the product has a bit under the mask. A zero product therefore counts only when the limit is 0 or less, as the bit-length rule says.
* When a stream's ``bias`` and ``sinr`` are written, its flag register is written too, with the delayed flag for a used stream and zero for an unused one.

``out_ill`` is the OR of the flag registers.

Order
~~~~~

Each stream gets a 33-bit key, and ``out_order`` lists the stream indices by ascending key, equal keys by ascending index:

* a used stream with m_k > 0 has {0, x_k + bitlen(m_k) + 128 as 9 bits, m_k 2^(23 - bitlen(m_k)) as 23 bits},
* a used stream with m_k <= 0 has 0,
* an unused stream has 2^33 - 1.

The key orders the streams by [P^-1]_kk, so unused streams follow the used ones in index order.
``gmd_sort_net`` runs the ``NUM_STREAMS`` ranks of an odd-even transposition sort on one register set, an even and an odd rank per cycle, and the index breaks ties inside it.
A sorted set passes further ranks unchanged, so the ranks run in every cycle and only the load of new keys needs control.
The keys are registered in the cycle after the input and sorted ``NUM_STREAMS`` / 2 cycles later, and a delay line holds the order until the result.

Time sharing
~~~~~~~~~~~~

The bias and SINR are formed in ``POST_LANES`` = 2 lanes.
In the input cycle the lanes take streams 0 and 1 from the ports, and the unit keeps the other streams, lambda and the stream count in a register.
In each of the next cycles the lanes take the next two streams from that register, so 8 streams take 4 cycles.
A lane takes 20 cycles from its input to its result register, through the product for t, the fixed-point t with its normalized reciprocal inputs, the two reciprocals and the SINR product.
X_W is normalized one cycle after X_T from a registered W and shift count, because the subtraction, leading-one count and shift do not fit one cycle, and Y_W waits one cycle less for the SINR product.
Each stream's ``bias`` and ``sinr`` register is written when its lane result is ready, 20 to 23 cycles after the input, and all of them are read at cycle 24.
The first results of an input 4 cycles later replace them one cycle after that, so 4 cycles is the shortest spacing.
The inverter gives one input per 8 cycles.

Synthesis
---------

Both units are synthesized alone with ``make synth-unit``, the post-processing at 8 streams.
Their cells, area and slack before and after the time sharing are in the synthesis section of the Microarchitecture note.

The time-shared core missed the ideal-clock timing on the partial products of its 40-bit multipliers.
Synthesis aims every path at the clock by its layout estimate and gives the spare time to area, so the multipliers end just inside 2.78 ns by the estimate.
The ideal-clock timing is slower than the estimate on their high-fanout Booth select nets and long carry chains.
We ran ``make synth-unit UNIT=gmd_ldl_core`` on the time-shared core, with operand registers added to its multipliers, and with the four partial products as well:

.. list-table::
   :header-rows: 1

   * - core
     - cells
     - registers
     - area (um2)
     - worst slack, ideal clock (ps)
     - total negative slack (ps)
     - estimated period (ps)
   * - two partial products, no operand registers
     - 293,153
     - 43,183
     - 43,153.7
     - -229.8
     - -31,135.1
     - 2,763
   * - operand registers
     - 309,931
     - 48,875
     - 45,718.4
     - -241.8
     - -28,131.5
     - 2,715
   * - operand registers and four partial products
     - 333,634
     - 54,517
     - 48,850.7
     - -142.0
     - -11,717.1
     - 2,703
   * - the same, four partial products in ``gmd_recip`` and decoded shift copies in the elimination
     - 335,999
     - 55,110
     - 49,195.2
     - -101.2
     - -6,311.1
     - 2,706

Operand registers alone did not help, because the late part of these paths lies inside the multiplier.
With four partial products the core still misses the ideal-clock timing by 142.0 ps.
The worst path ends on a partial product of the first Newton-Raphson product of the second iteration in ``gmd_recip`` (``u_iter2.u_mul_xy``), which uses the default two-part multiplier.
It starts at the first iteration's result register, which drives 35 loads.
Next come a quarter product of ``v_03`` (-137.4 ps) and the sum stage of a product of z (-108.7 ps).
The core meets 2.78 ns by the estimate with 77 ps to spare.

Four partial products in both Newton-Raphson products took the reciprocal off the list of misses, and the decoded shift copies did the same for the rounding of S^(j+1), where the gates behind the one sigma register drove up to 58 loads each.
The core then misses by 101.2 ps, still a known miss.
The 208 failing endpoints lie on the 21 x 21 quarter products of ``v_02``, ``v_13`` and ``v_03`` (down to -97.9 ps), on the sum stages of the 59- to 80-bit products of z, of V D^-1 and of the rows of U (down to -101.2 ps) and on the rounded sums of z (-93.7 ps).
Each is a product or an adder of more than 40 bits that synthesis builds just fast enough for the estimate.
Closing them in the RTL takes narrower partial products and one more stage per multiply, which moves every stage offset of the core and the inverter's schedule, and we have not done that.
With the margin of 8 % that synthesis now keeps by default (``SYNTH_AIM=0.92``) the same RTL meets the ideal clock with 2.7 ps to spare, and the current core with 92.9 ps.
Without the margin the current core misses by 75.8 ps, on the same products and sums (Microarchitecture note, synthesis section).
The rows above were measured without that margin, which is ``make synth-unit UNIT=gmd_ldl_core SYNTH_AIM=`` today.

Verification
------------

The core's checker ``gmd_ldl_core_chk`` asserts

* at least ``SPACING`` = 4 cycles between requests,
* a response exactly ``CORE_LATENCY`` = 55 cycles after each request and at no other time, with the request's tag,
* known response fields,
* response mantissas within [-2^22, 2^22] whose OR of mag values reaches 2^21 - 1.

The post-processing checker ``gmd_inv_post_chk`` asserts at least 4 cycles between inputs, a result exactly ``POST_LATENCY`` = 24 cycles after each input and at no other time with the input's tag, and known result fields.

For a positive-definite request whose pivots were not clamped, max \|A A^-1 - I\| must stay below 2^-20 times the 2-norm condition number of A.
A is the request's matrix and A^-1 the response, both taken exactly from their mantissas and exponents.

The unit tests (``dv/unit/ldl_core`` and ``dv/unit/inv_post``) compare every output bit with the reference model, check the latency of every answer and add float64 checks.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks beyond the model comparison
   * - ``channel_matrices``
     - A and Schur-complement blocks of 8x8 i.i.d. and rho 0.7 channels at 10, 20, 27 and 35 dB, 192 requests
     - residual bound
   * - ``back_to_back``
     - 40 requests every 4 cycles
     - responses every 4 cycles, residual bound
   * - ``uneven_spacing``
     - 60 channel blocks at random spacings of 4 to 9 cycles
     - responses spaced as the requests, residual bound
   * - ``near_singular``
     - duplicated columns, lambda up to 4 times the matrix's own
     - flag against float64 pivots more than 10 % from lambda, clamped inverse against a float64 LDL^H with the same clamp
   * - ``padded_streams``
     - 1 to 3 used streams, identity padding, lambda above the padding
     - none
   * - ``reset_mid_traffic``
     - reset with requests in flight
     - no stale response, next request answered
   * - ``random_words``
     - arbitrary mantissas, exponents, lambda and pad
     - none
   * - ``every_cycle`` (reciprocal)
     - 3,200 inputs at 31 and 26 bits, one per cycle, with both range ends and every seed-interval edge
     - within 2 LSB of the exact reciprocal
   * - ``channel_diagonals`` (post-processing)
     - diag(P) and diag(P^-1) at 10 to 35 dB, 1 to S used streams, random ``ILL_SHIFT`` from 0 to 15, one every 4 cycles, at S = 8, 4 and 2
     - SINR and bias within 2^-12 of float64, order against a float sort, ``out_ill`` against the float64 noise enhancement over 2^s where none is within 0.1 % of 1, at least 20 inputs flagged and 20 not
   * - ``special_values`` (post-processing)
     - ties, non-positive diagonals, t at or above 1, lambda of 0, P diagonals of 0, 1 and 2^38 - 1, extreme exponents, random ``ILL_SHIFT`` from 0 to 15, random spacings of 4 to 9 cycles
     - none
   * - ``threshold_edges`` (post-processing)
     - one used stream whose Q_k is the smallest with Q_k m_k 2^(x_k - 52) >= 2^s, or one less, every s from 0 to 15, the other used streams below the threshold, a large product on an unused stream
     - ``out_ill`` set exactly on the inputs at the threshold
