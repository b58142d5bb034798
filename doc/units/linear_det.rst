Linear detector
===============

The linear detector ``gmd_linear_det`` turns each received vector into unbiased MMSE estimates of its streams, with interference cancelled by the soft symbols of the vector's priors, and the SINR of each estimate for this vector.
A vector arrives as two halves on consecutive cycles, and half h carries state word h, which holds the streams h S/2 to (h + 1) S/2 - 1 (S is ``NUM_STREAMS``).
The unit is a plain pipeline with one half per cycle, a fixed latency and no stall.

With the whitened, normalized system, G H = I - lambda P^-1, so for every stream k of a half we form

* the biased estimate with cancellation z_k = [G y]_k + sum over j != k of c_kj x_bar_j, with c_kj = lambda [P^-1]_kj,
* the unbiased estimate x_k = beta_k z_k, in Q4.14 (``EST_W`` = 18, ``EST_FRAC`` = 14), with beta_k = 1 / mu_k,
* the residual variance V_k = N_k + sum over j != k of \|c_kj\|^2 v_j, a sum of non-negative terms,
* the per-vector SINR mu_k^2 / V_k = 1 / (beta_k^2 V_k), by a Newton-Raphson reciprocal.

x_bar_j and v_j come from ``gmd_soft_sym`` (Soft-symbol unit), which the unit contains.
The unit also contains ``gmd_lindet_sinr``, which forms V_k and the SINR from the variance products on.
Stream k's own prior is not used, so its LLRs are extrinsic.
A pass without priors has x_bar = 0 and v = 1. When the regularization floor does not bind, V_k = mu_k (1 - mu_k) up to the stored formats and the SINR is 1 / (lambda [P^-1]_kk) - 1. When it binds, N_k is the true filtered noise (inverter section, "Coupling terms and filtered noise"), so V_k is smaller and the SINR higher than that.
The whitening is folded into G, so y is used exactly as received.
A half uses S/2 x ``NUM_RX`` complex multipliers for G y (32 in the large build), S/2 x (S - 1) complex multipliers for the cancellation (28) and as many real ones for the variance, and S real multipliers for the bias (8).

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
   * - ``det``
     - ``gmd_det_if.dst``
     - one vector half per cycle from the detection sequencer, ``WORD_W`` = ``state_word_w(NUM_RX)``
   * - ``est``
     - ``gmd_est_if.src``
     - estimates of one half per cycle, ``LANES`` = S/2

Parameters are ``NUM_RX`` and ``NUM_STREAMS``, and the unit elaborates at 8/8, 4/4 and 2/2.

Input contract
~~~~~~~~~~~~~~

* A vector is two cycles with ``det.valid`` high, half 0 and then half 1, back to back.
* ``det.y`` and ``det.tag`` carry the same vector in both halves.
* ``det.valid`` may be low for any number of cycles between vectors.

The checker ``gmd_linear_det_chk`` asserts the alternation on both ports.

Arithmetic
----------

Lane l of half h is stream k = h S/2 + l, and its fields come from the block at bit l B of the state word, as laid out in the Microarchitecture note, section "State layout".
The coupling terms of the vector come from the coupling blocks of both words.
All values below are integers, and a complex value is worked on per component with the real part in the low half.
We use two helpers:

* round(v) = floor(v + 1/2), so ties go toward plus infinity, and rnd(v, n) = round(v / 2^n), an exact left shift for n <= 0,
* sat_n(v) clamps v to the two's complement range of n bits, [-2^(n-1), 2^(n-1) - 1].

Estimate
~~~~~~~~

With m_j the 12-bit signed mantissa of G_kj, y_j the received sample of antenna j, ``g_exp`` the row exponent, (b_m, b_e) the mantissa and exponent of ``bias``, c_kj the stored mantissa pair for k < j and its conjugate for k > j, and x_bar_j the Q2.14 soft mean:

.. list-table::
   :header-rows: 1

   * - step
     - value
     - format
   * - complex products and sum
     - A = sum over j < ``NUM_RX`` of m_j y_j, exact
     - 32 bits per component, 26 fraction bits before the row exponent
   * - biased estimate
     - s = sat_24(round(A x 2^(g_exp - 7)))
     - Q5.19
   * - cancellation
     - C = sum over j != k, j < S of c_kj x_bar_j, exact, and z = sat_24(s + rnd(C, 5 + c_sh))
     - Q5.19
   * - bias product
     - P = z x b_m, exact
     - 40 bits
   * - unbiased estimate
     - x = sat_18(round(P x 2^(b_e - 20)))
     - Q4.14

When the shift count is negative the value is an exact left shift, and saturation then applies.
A zero bias mantissa gives x = 0, so streams at or above the packet's stream count come out as zero because their state is zero.
The state's mantissas are used as they are, with no check that ``bias`` is normalized.

SINR
~~~~

With (n_m, n_e) the ``noise`` of stream k, which holds N_k x 4^(b_e + 1) (inverter section, "Coupling terms and filtered noise"), (b_m, b_e) its ``bias``, v_j the U2.14 soft variance, and T = sum over j != k of ((Re c_kj)^2 + (Im c_kj)^2) v_j, exact, the residual variance V_k has the value T x 2^(-34 - 2 c_sh) + N_k.
The unit forms V'' = V_k x 4^(b_e + 1) on the scale of the stored noise, as the sum of two floating-point terms with 18-bit mantissas, each term of value t x 2^(E - 17):

.. list-table::
   :header-rows: 1

   * - step
     - value
   * - interference term, present when T > 0
     - p_T = bitlen(T), t_T = floor(T x 2^(18 - p_T)) (an exact left shift when p_T <= 18), E_T = p_T + 2 b_e - 2 c_sh - 33
   * - noise term, present when n_m > 0
     - t_N = 4 n_m, E_N = n_e
   * - alignment
     - E = the larger exponent of the terms present, and each mantissa is floored to t x 2^(E_own - E), which is 0 when E - E_own >= 18
   * - sum
     - u = the sum of the aligned mantissas, in [2^17, 2^19)
   * - normalization
     - V_m = floor(u / 8) and E_V = E + 1 when u >= 2^18, otherwise V_m = floor(u / 4) and E_V = E, so V'' is about V_m x 2^(E_V - 15) with V_m in [2^15, 2^16)
   * - times beta squared
     - w = b_m^2 V_m, q = bitlen(w)
   * - reciprocal input
     - x = floor(w / 2^(q - 30)), 30 bits with the top bit set
   * - reciprocal
     - y = recip(x) of ``gmd_recip`` with ``IN_W`` = 30 and ``OUT_W`` = 20 (LDL^H core, "Reciprocals and U"), about 2^49 / x
   * - SINR
     - mantissa floor(y / 16), exponent 47 - q - E_V

The exponent follows from beta_k^2 V_k = b_m^2 V'' 2^-32 = x 2^(q + E_V - 77).
The SINR therefore does not depend on the sizes of N_k and mu_k apart, only on the stored noise, which holds its range relative to mu_k^2.
An exponent above 31 gives the largest ``ufloat_t`` and one below -32 gives zero, as in the post-processing.
A stream whose G row in the state is zero (every mantissa of ``g``) has no gain, as from a zero channel column or an all-zero channel matrix.
In exact arithmetic its mu_k, V_k and SINR are all zero, but lambda [P^-1]_kk can round to a little below 1 in the inverter, which leaves a large ``bias`` beside V = 0.
Such a stream, and one with a zero ``bias`` mantissa, gets an SINR of zero, with or without priors, and x is formed as above.
Otherwise, with no term present (V'' = 0), the SINR is the largest ``ufloat_t``.
A stream with gain reaches that only when T is zero and its stored noise is 0, which the inverter writes only where beta_k^2 N_k < 2^-32, so its true SINR is then above the largest ``ufloat_t``.
Elsewhere the SINR is 1 / (beta_k^2 V_k) of the stored ``bias``, ``noise`` and coupling terms wherever it lies within the ``ufloat_t`` range, at any REG_FLOOR, except where the inverter clamped the stored noise to its largest value: there the true SINR is at most 2^-30, and the SINR reads no more than about 2^-30.
The stored fields carry the inverter's own limits for a stream far weaker than the others.
Where its column's power is within a few steps of P's 24-bit blocks beside the strong columns (below about 2^-17 of P's largest entry), P_kk holds little more than lambda and its bias is lost or far off, and where its coupling terms are a few steps of their 10-bit format or below, T and the cancellation miss interference.
Where lambda exceeds about 2^19 sigma^2, the step of the Q5.19 biased estimate adds LLR errors of one or more units on such a stream.

Sideband
~~~~~~~~

* ``est.sinr[l]`` is the per-vector SINR of lane l above.
* ``est.tag`` and ``est.half`` are those of the input half.
* ``est.ill`` is the ``ill`` bit of state word 1, and both output halves of a vector carry it.

Latency
-------

A half presented on ``det`` in cycle t appears on ``est`` in cycle t + ``LIN_LATENCY`` (40, in ``gmd_pkg``), whatever the build.
``est.valid`` follows ``det.valid`` by exactly that many cycles, and the other outputs are undefined while it is low.
Half 0 cannot finish before word 1 and the soft symbols of every stream are in, and half 1 follows it one cycle later.
Every multiply and every complex add has its own stage, and the stage table of the implementation is in its notes below.

Observation point
-----------------

The accuracy tests read the estimates through fixed hierarchical names in the top-level instance ``u_linear_det``.

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - description
   * - ``gmd_top.u_linear_det.est_q``
     - ``logic [S/2-1:0][2*EST_W-1:0]``
     - lane l holds x of stream ``est_half_q`` S/2 + l as {imag, real}, Q4.14
   * - ``gmd_top.u_linear_det.est_valid_q``
     - ``logic``
     - ``est_q`` holds a result in this cycle
   * - ``gmd_top.u_linear_det.est_half_q``
     - ``logic``
     - the half that ``est_q`` holds

These are the output registers themselves, so they carry the same values as ``est`` in the same cycle.
A test samples them after the rising edge of ``clk`` in any cycle with ``est_valid_q`` high.

Implementation notes
--------------------

* The three roundings (s, rnd(C, 5 + c_sh) and x) share one two-stage block, ``gmd_lindet_round``. The first stage shifts with one guard bit and clamps shifts that can no longer change the result, and the second adds the half and saturates. For rnd(C, 5 + c_sh) the output is wide enough that it never saturates.
* c_sh is read from word 0. Both words carry the same value in every state the inverter writes.
* The coupling block of each word is squared as it passes, 14 pairs and 28 squarers of 10 bits in the large build, so \|c_kj\|^2 is formed once per pair rather than once per lane. Word 0's pairs and magnitudes are held for one cycle, and when word 1 reaches the same stage both are copied into a vector register that lasts the two cycles in which the halves select their lanes' terms from it.
* The soft symbols appear in cycle t + ``SOFT_LATENCY`` for a half 0 on ``det`` in cycle t, which is the cycle in which half 0 reaches the products. Half 0 therefore takes them from the port and half 1 from a copy held one cycle.
* A term with j < k uses the stored c_jk and flips the signs of the cross products in the complex add, so conj(c_jk) is never formed and a mantissa of -512 needs no extra bit.
* The sums over antennas and over the other streams are eight terms wide with zero padding in every build, so the latency does not depend on the build.
* The alignment compares E_T with E_N, and a missing term takes no part, so V'' needs no fixed-point range. E_T needs b_e two stages before the bias product, so the block takes the exponent of ``bias`` from the unit's delay line at an earlier stage as well.
* Besides the multipliers listed above, the SINR uses S real multipliers for b_m^2 and S for b_m^2 V_m, and each of the S reciprocals has two Newton-Raphson steps with two multipliers each.
* The flag of a zero G row is formed from the lane's mantissas in the input stage and enters the bias delay line beside ``bias``, one bit per lane. It joins the zero flag of the bias mantissa at stage 27.

Stage n is the register that holds a half n cycles after it was on ``det``.
The columns give what each stage holds on the estimate path, on the SINR path and for the coupling terms.

.. list-table::
   :header-rows: 1

   * - stage
     - estimate
     - SINR
     - coupling terms and soft symbols
   * - 1
     - y, G row, row exponent
     - ``bias``, ``noise``
     - coupling block of the word
   * - 2
     - real products m_j y_j
     -
     -
   * - 3
     - complex products
     -
     -
   * - 4 to 6
     - sum levels, A at 6
     -
     -
   * - 7, 8
     - rounding, s at 8
     -
     -
   * - 12
     -
     -
     - squares of the pair components
   * - 13
     -
     -
     - \|c\|^2 of each pair
   * - 14
     -
     -
     - word 0 held, then both words in the vector register when half 1 is at 13
   * - 16
     -
     -
     - terms of the half's lanes selected
   * - 17
     - products c_kj x_bar_j, four real per term
     - products \|c_kj\|^2 v_j
     - soft symbols read
   * - 18 to 21
     - complex add, then three sum levels, C at 21
     - three sum levels, T at 20, p_T at 21
     -
   * - 22, 23
     - rounding, rnd(C) at 23
     - t_T and E_T at 22, aligned mantissas at 23
     -
   * - 24
     - z
     - V_m, E_V and b_m^2
     -
   * - 25
     - P
     - w
     -
   * - 26, 27
     - rounding, x at 27
     - reciprocal input x at 26, exponent and limit flags at 27
     -
   * - 28 to 39
     - delay
     - reciprocal, y at 39
     -
   * - 40
     - ``est_q``
     - ``est.sinr``
     -

``make synth-unit UNIT=gmd_linear_det`` of the large build, soft-symbol unit included, meets the 2.78 ns clock at the ASAP7 slow corner with 275 ps to spare by the layout estimate and with 50.2 ps of worst slack on the ideal clock (commit c836d3f, ``SYNTH_THREADS=3``).
It has 354,534 cells, 58,889 of them registers, in 52,541 um2. The zero G row flag accounts for 100 of the registers and 58 um2, from runs of commit 777f9c3 and its parent at the same settings.
The soft-symbol unit alone (``make synth-unit UNIT=gmd_soft_sym``) has 138,045 cells, 14,716 of them registers, in 19,038 um2, so the linear detector around it takes about 216,000 cells, 44,000 registers and 33,500 um2.
The latest path runs from the soft-symbol valid, which selects between the port and the held copy for every term, into the variance products.
On the ideal clock the worst paths end in the bias products and in the squares of the soft-symbol unit, and the worst path of the SINR block, into w, has 113 ps of slack.
Most registers are delay lines: the sideband and the state fields run for up to 39 stages, s waits 15 stages for the cancellation, and x waits 12 for the SINR.

SINR block
~~~~~~~~~~

``gmd_lindet_sinr`` holds the SINR column of the stage table above from the first sum level on, with the noise delay line, the reciprocals and the register of ``est.sinr``.
The variance products stay in the unit's product stage beside the cancellation products, so the latest path of the unit (above) does not cross into the block.
The bias runs through the unit's delay line, which the estimate uses as well, and the block takes it at three stages instead of keeping a copy.
The zero G row flag comes with it at the later stage.
Its parameters are ``NUM_STREAMS``, ``PROD_W`` (the product width, 36), ``NOISE_LEAD`` (16) and ``LATENCY`` (23, from the products to ``out_sinr``), and it fails elaboration when its stage count does not match ``LATENCY``.

.. list-table::
   :header-rows: 1

   * - port
     - unit stage
     - description
   * - ``in_var_prod``
     - 17
     - \|c_kj\|^2 v_j of every lane and term, zero for unused terms
   * - ``in_noise``
     - 1
     - ``noise`` of every lane, from the input stage
   * - ``in_sh``
     - 20
     - c_sh of the vector
   * - ``in_bias_exp``
     - 21
     - exponent of ``bias`` of every lane, for E_T
   * - ``in_bias``
     - 23
     - ``bias`` of every lane, for b_m^2
   * - ``in_bias_late``
     - 25
     - the same ``bias``, for the zero flag
   * - ``in_row_zero``
     - 25
     - lanes whose G row is zero, for the zero flag
   * - ``out_sinr``
     - 40
     - ``est.sinr``

Verification
------------

The unit test ``dv/unit/linear_det/test_linear_det.py`` runs at 8/8, 4/4 and 2/2 and takes its expected values from the reference model, soft symbols included.
The priors reach the unit as ``det.prior`` records and pass through ``gmd_soft_sym`` inside it.
It checks every output half in the cycle the latency fixes, including ``est_q``, ``est_valid_q`` and ``est_half_q``.
Random records fill every slot of all eight streams, with -128 among the values, and random LLR scales include 0, 1 and 255.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
     - result
   * - ``full_rate``
     - 400 vectors back to back with random priors, random stream counts with zero state above them, codes outside 1 to 5 on 5 % of streams, 10 % with extreme exponents and samples
     - pass at all three sizes
   * - ``gaps_and_extremes``
     - 300 vectors with idle cycles between them, 60 % extreme, saturation of x and both SINR limits reached
     - pass at all three sizes
   * - ``zero_priors_equal_no_priors``
     - 120 vectors with zero records, estimates equal to those without cancellation and SINRs equal to those of a pass without priors
     - pass at all three sizes
   * - ``every_constellation``
     - all streams on one code, each of 1 to 5 and then 0, 6 and 7, 30 vectors each
     - pass at all three sizes
   * - ``strong_priors``
     - 150 vectors with priors of magnitude 48 to 127 that agree with the decision made without priors or contradict it, and records of +-127, -128 and 0
     - pass at all three sizes
   * - ``coupling_shift_ends``
     - c_sh of 0 and 15 with coupling mantissas of -512, -511, 0 and 511
     - pass at all three sizes
   * - ``sinr_limits``
     - N_k = 0 with zero coupling or full-confidence priors (V = 0, largest SINR), a zero ``bias`` (zero SINR and x), and a zero G row with V = 0 and a large ``bias`` (zero SINR)
     - pass at all three sizes
   * - ``stored_noise_range``
     - 240 vectors of weak streams with a tiny N_k on a large b_e, T alone, the noise alone, both terms with E_T - E_N from 0 to +-40 around the 18-bit mantissas, and SINRs past both ends of ``ufloat_t``, also checked against mu_k^2 / V_k in float64 (relative error below 2^-12 inside the range)
     - pass at all three sizes
   * - ``ill_follows_word_one``
     - alternating ``ill`` with the opposite value planted at the same bit of word 0
     - pass at all three sizes
   * - ``reset_under_traffic``
     - a vector in the first cycle after reset, reset with vectors in flight, then vectors from the first cycle after it
     - pass at all three sizes

Checker
-------

``gmd_linear_det_chk`` is bound to every instance and asserts:

* half 1 directly after half 0, on both ports,
* ``est.valid``, ``est.half`` and ``est.tag`` equal to the input ``LIN_LATENCY`` cycles earlier, with an empty pipeline for that many cycles after reset,
* ``valid`` of the soft-symbol unit exactly ``SOFT_LATENCY`` cycles after each half 0, because half 0 takes the soft symbols from the port and half 1 from the held copy,
* the same ``est.ill`` on both halves of a vector,
* an ``est.sinr`` of zero ``LIN_LATENCY`` cycles after a half, on every lane whose G mantissas in that half's state word are all zero.
