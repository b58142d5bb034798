Block Hermitian inverter
========================

The inverter ``gmd_inverter`` turns the regularized Gram matrix P of a subcarrier and its folded rows H_n W into the two state words of that subcarrier.
The words hold the MMSE state, or the DRSD state when the subcarrier's packet is in DRSD mode.
It follows the block inversion of the 8x8 transceiver paper (Section 2, Strassen's partition with A^-1 B taken as (C A^-1)^H) and its time-shared matrix units.
Two 4x4 complex multiply units, one 4x4 add unit and the LDL^H core ``gmd_ldl_core`` run a constant 8-cycle schedule.
In every cycle the units work for different subcarriers, so one subcarrier enters and one leaves every 8 cycles with a fixed latency and no stall.

For the large build (``NUM_STREAMS`` > 4) we partition P into the 4x4 blocks A, B, C = B^H and D and form

* A^-1 on the core,
* X = C A^-1 and the Schur complement E = D - X B,
* E^-1 on the core,
* Y = E^-1 X and F = A^-1 + X^H Y,
* P^-1 = [F, -Y^H; -Y, E^-1] and G = 2^e P^-1 H_f^H in 4x4 blocks, with H_f = H_n W the folded rows.

A^-1 B is never formed.
For ``NUM_STREAMS`` <= 4 the whole P, padded to 4x4, is one core call and G needs no add.
The bias and V-BLAST order come from diag(P^-1) through ``gmd_inv_post``, the coupling terms from the off-diagonal entries of P^-1 through ``gmd_inv_cpl``, and the filtered noise from the rows of G before they are rounded, through ``gmd_inv_gnoise``.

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
     - synchronous reset, active low, registered at the port, clears the valid pipeline and the schedule phase one cycle after it is sampled
   * - ``rows``
     - ``gmd_row_if.dst``
     - normalized and folded rows, ``NUM_RX`` consecutive cycles per subcarrier
   * - ``gram``
     - ``gmd_gram_if.dst``
     - upper triangle of P with the subcarrier tag
   * - ``order``
     - ``gmd_order_if.src``
     - V-BLAST order of a DRSD subcarrier's A block, with its index and the inverter's flag, to ``gmd_perm_chol``
   * - ``chol``
     - ``gmd_chol_if.dst``
     - the four rotations of a DRSD subcarrier from ``gmd_perm_chol``
   * - ``state_wr``
     - ``gmd_state_wr_if.src``
     - two state words per subcarrier

Parameters are ``NUM_RX``, ``NUM_STREAMS`` and ``MAX_SUBCARRIERS``, and the unit elaborates at 8/8, 4/4 and 2/2.
The unit contains the core, ``gmd_inv_post``, ``gmd_inv_cpl`` and the row normalization ``gmd_inv_gnorm`` with ``gmd_inv_gnoise``.

Input contract
~~~~~~~~~~~~~~

* No input is valid while ``rst_n`` is low or in the ``RESET_LATENCY`` cycles after it rises, because the unit is still in reset then.
* ``gram.valid`` is high for one cycle per subcarrier, at least 8 cycles apart.
* The rows of a subcarrier arrive on ``rows`` before its ``gram.valid``, with the same ``bank`` and ``sc`` in the tag.
* Streams at or above ``tag.num_streams`` carry 2^30 on P's diagonal and zeros off it, and their h_fold entries are zero.
* A packet starts in a bank only after the previous packet of that bank has written its last state word.

The rows wait in a delay line on ``gmd_ram_1r1w``, addressed by the bank and the low 5 bits of ``sc``, so it keeps 32 subcarriers per bank.
A subcarrier's rows are read back at most 210 cycles after they arrive, within the 256 cycles that 32 subcarriers take, so only the bank rule above keeps a later packet from overwriting them.
There is no ready signal.

Input registers
~~~~~~~~~~~~~~~

Every input bit that the unit uses, other than ``clk``, drives exactly one register pin, through at most that register's enable.
Hold repair pads input nets when the unit is laid out alone, and a padded net in front of a decode or a wide fan-out had left too little of the period for the logic behind it.

* ``rst_n`` is registered without a reset of its own, and every other register of the unit takes that copy. The unit therefore enters and leaves reset one cycle after the rest of the block. This cycle is the ``RESET_LATENCY`` of ``gmd_pkg``, and the shortest reset that the interface allows (interface, "Reset") leaves the unit's outputs idle before the units that read them leave reset.
* ``rows`` is registered before the row index picks a slot of the delay line's word, with ``valid`` reset, so a row is written one cycle later than it arrives.
* ``gram.valid`` is registered with reset. The hold register of P and the tag follows ``gram`` in every cycle in which no subcarrier waits for its start, and in the cycle of a start, so the subcarrier is in place one cycle after ``gram.valid`` as before and its request keeps the same cycle.
* Every field of ``chol`` is registered without enable, with ``valid`` reset. From that copy, one registered write enable per rotation and a registered copy of the factor load the rotation's register, so a rotation is in place 3 cycles after it arrives, and no register drives more than one rotation's 334 enables.

Number formats
--------------

Inside the inverter every 4x4 matrix M is held in block floating point: 16 complex entries, each component a signed mantissa m of ``INV_MANT_W`` = 24 bits, and one signed exponent x of ``INV_EXP_W`` = 8 bits for the whole matrix.
An entry's value is m x 2^(x - 22).
The LDL^H core uses the same convention for its request and response.

Two helpers are used throughout:

* round(v) = floor(v + 1/2), so ties go toward plus infinity,
* bitlen(u) is the number of bits of a non-negative integer u (bitlen(0) = 0, bitlen(1) = 1).

Block normalization
~~~~~~~~~~~~~~~~~~~

Every matrix result is an exact set of integer components c with a common weight 2^t.
Its normalization N(c, t) returns 24-bit mantissas and an exponent:

1. u = c for c >= 0 and u = -c - 1 for c < 0, U = the bitwise OR of u over every component of the matrix, p = bitlen(U).
2. If every c is zero, every mantissa is 0 and x = -128.
3. Otherwise, with r = p - 22, the mantissa is round(c / 2^r) when r > 0 and c x 2^(-r) when r <= 0, and x = t + p, clamped to [-128, 127].

The mantissas then lie in [-2^22, 2^22], one bit short of the field, and the value is unchanged except for the rounding.
The normalization is carried out over all 32 components of the result, including the lower triangle of matrices that are Hermitian in exact arithmetic.

Hermitian operands
~~~~~~~~~~~~~~~~~~

A matrix held as its upper triangle U (the core's request and response, and A and D) is expanded as H(U): entry (i, j) is U_ij for i < j, conj(U_ji) for i > j, and (Re U_ii, 0) on the diagonal.
Conjugation negates the imaginary component exactly, since the arithmetic below is wider than the mantissa.

Input conversion
----------------

P arrives as 38-bit signed components with 30 fraction bits, so t = -30.
The diagonal's imaginary parts are taken as zero.

* ``NUM_STREAMS`` > 4: A is the upper triangle of rows and columns 0 to 3, D that of 4 to 7, and B the full block of rows 0 to 3 and columns 4 to 7. Each is normalized on its own, A and D over their 10 upper entries, B over its 16.
* ``NUM_STREAMS`` <= 4: A is P, padded to 4x4 with 2^30 on the diagonal and zeros elsewhere.

The folded rows enter as Q_sa, the 4x4 block of H_f^H for stream block s and antenna block a.
Entry (i, j) of Q_sa is conj(h_fold[4a + j][4s + i]), the mantissa is the Q1.15 value times 2^7, and the exponent is 0.
Rows at or above ``NUM_RX`` and streams at or above ``NUM_STREAMS`` are zero.
Each row also carries its antenna's floored noise variance X_i' (``noise_var``, U0.32), which the delay line keeps with the row for the filtered noise.
Antennas at or above ``NUM_RX`` have X_i' = 0.

Regularization at a matrix exponent
-----------------------------------

The core compares pivots with lambda (``tag.lambda``, unsigned, 30 fraction bits) at the exponent x of its request.
With L the integer ``tag.lambda`` and k = 8 + x, the request carries lambda_mant = round(L / 2^k) for k > 0 and L x 2^(-k) for k <= 0, saturated to 2^24 - 1.

Matrix units
------------

Multiply unit
~~~~~~~~~~~~~

R = M_a M_b, where either operand can be a Hermitian expansion, a conjugate transpose or a block of H_f^H.
Each component of R is the exact integer sum over k of the products of mantissas, with t = x_a + x_b - 44, and R = N(c, t).

The unit takes 7 cycles: operand registers, the products of each a mantissa with the two 12-bit halves of a b mantissa, the sums of those halves, the complex products, the sum over k and two cycles of normalization.
The signs of conjugated operands are registered with the half sums, one copy for each quarter of the complex product's bits, and enter the complex products as inverted terms plus one.

Add unit
~~~~~~~~

R = s_a M_a + s_b M_b with signs s_a and s_b of +1 or -1.
With x = max(x_a, x_b), each operand's mantissas are shifted right arithmetically (floor) by min(x - x_own, 31).
An operand that is a Hermitian expansion is conjugated before this shift, since floor(-v / 2^d) and -floor(v / 2^d) can differ by one.
The components c = s_a a' + s_b b' are exact, t = x - 22, and R = N(c, t).

Sequence
--------

.. list-table::
   :header-rows: 1

   * - result
     - operation
     - unit
   * - A^-1
     - core(A), pad mask streams 0 to 3
     - core
   * - X
     - B^H H(A^-1)
     - multiply
   * - XB
     - X B
     - multiply
   * - E
     - H(D) - XB
     - add
   * - E^-1
     - core(upper triangle of E, diagonal imaginary parts zero, exponent x_E), pad mask streams 4 to 7
     - core
   * - Y
     - H(E^-1) X
     - multiply
   * - Z
     - X^H Y
     - multiply
   * - F
     - H(A^-1) + Z
     - add
   * - G_0a
     - F Q_0a - Y^H Q_1a, for each antenna block a
     - 2 multiplies, add
   * - G_1a
     - -Y Q_0a + H(E^-1) Q_1a, for each antenna block a
     - 2 multiplies, add

F, Y and the products keep all 16 entries as computed, Hermitian or not.
For ``NUM_STREAMS`` <= 4 the sequence is A^-1 = core(A) and G_0a = H(A^-1) Q_0a.
There is one antenna block when ``NUM_RX`` <= 4 and two otherwise.

Core requests carry ``req_pad`` bit i set when stream 4s + i is at or above ``tag.num_streams`` (s is 0 for A and 1 for E) and lambda_mant at the request's exponent.

Weights and state
-----------------

G rows
~~~~~~

Row k of G is made of row k mod 4 of G_s0 and, with two antenna blocks, of G_s1 (s = k div 4).
With x the larger of the blocks' exponents, each block's mantissas are shifted right arithmetically by min(x - x_own, 31).
Over the row's aligned components m', u and p are formed as in the block normalization.

* If every m' is zero, the mantissas and ``g_exp`` are 0.
* Otherwise, with r = p - 11, the mantissa is round(m' / 2^r), clamped to 2047, when r > 0 and m' x 2^(-r) when r <= 0.
* ``g_exp`` = x + p - 22 + e, clamped to [-32, 31].

The row is then G_kj = mantissa x 2^(g_exp - 11), with the 2^e of the block exponent folded in.

Post-processing inputs
~~~~~~~~~~~~~~~~~~~~~~

``gmd_inv_post`` receives for stream k the real part of [P^-1]_kk with its matrix exponent and Q_k, the real part of P_kk as ``gram`` carried it (38 bits, 30 fraction bits, lambda included), together with ``tag.lambda``, ``tag.num_streams`` and ``tag.ill_shift``.
It works on two streams per cycle, so one subcarrier keeps it busy for 4 of the 8 cycles of a period, and it answers ``POST_LATENCY`` = 24 cycles after its input.
Its inputs must be at least 4 cycles apart, which the schedule meets with one input per period.

.. list-table::
   :header-rows: 1

   * - streams
     - ``NUM_STREAMS`` > 4
     - ``NUM_STREAMS`` <= 4
   * - 0 to 3
     - Re F_kk, x_F
     - Re A^-1_kk, core response exponent
   * - 4 to 7
     - Re E^-1_(k-4)(k-4), core response exponent
     - none
   * - Q_k of every stream
     - Re P_kk, from A's diagonal for streams 0 to 3 and D's for 4 to 7
     - Re P_kk

The front end copies P's diagonal when the subcarrier starts, and it travels to the post-processing input in a per-subcarrier pipe that shifts with the schedule's tags once per period.
The pipe ends at the post-processing input, so it has 21 stages of 8 x 38 bits in the large build and 8 stages of 4 x 38 bits with four streams or fewer.

Coupling terms and filtered noise
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Interference cancellation needs the off-diagonal entries of lambda P^-1 and the filtered noise of each stream beside G.
With L the integer ``tag.lambda`` (30 fraction bits), an entry [P^-1]_kj with k < j is taken from the matrix that holds it, as a component mantissa m and its matrix exponent x, value m x 2^(x - 22):

.. list-table::
   :header-rows: 1

   * - pair
     - ``NUM_STREAMS`` > 4
     - ``NUM_STREAMS`` <= 4
   * - k < j < 4
     - entry (k, j) of F
     - entry (k, j) of the A^-1 response
   * - 4 <= k < j
     - entry (k - 4, j - 4) of the E^-1 response
     - none
   * - k < 4 <= j
     - minus the conjugate of entry (j - 4, k) of Y
     - none

Each component gives the exact product L m, so c_kj = L m x 2^(x - 52).
Pairs that name a stream at or above ``tag.num_streams`` are zero and take no part in the shift below.

* The level of a nonzero component is bitlen(\|L m\|) + x - 53, so its magnitude lies in [2^level, 2^(level + 1)).
* With h the largest level over the subcarrier's components, c_sh = min(15, max(0, -h - 2)), and c_sh = 15 when every component is zero.
* Each stored component is sat_10(round(L m / 2^(42 - x - c_sh))), an exact left shift when the count is negative.

In exact arithmetic \|c_kj\| <= 1/2, so the largest component uses at least half of the mantissa range at c_sh, and saturation is reached only by rounding.

The filtered noise N_k is the noise that row k of the stored filter passes from the received vector.
G y acts on the raw received samples, so every antenna's noise enters with that antenna's own floored variance X_i' from ``noise_var``, whose value is X_i' / 2^32:

N_k = sum over antennas i of \|G_ki\|^2 X_i' / 2^32,

with G = 2^e P^-1 H_f^H taken from the row's components before G is rounded to 12 bits.
Neither lambda nor a whitening factor takes part.
N_k is formed as a sum of non-negative terms, so nothing cancels.

In exact arithmetic the whitening gives w_i^2 X_i' = X_m' for every antenna, and with lambda_0 = 4^e X_m' / 2^32 (lambda before the regularization floor) N_k = lambda_0 ([P^-1]_kk - lambda [P^-2]_kk).
When the floor does not bind (lambda = lambda_0), this is mu_k (1 - mu_k) - sum over j != k of \|lambda [P^-1]_kj\|^2.
When the floor binds (lambda > lambda_0), N_k is still the true filtered noise of G y, and it is smaller than lambda times the squared norm of row k of 2^e P^-1 H_n^H.

For stream k, m' are the row's aligned components and x and p are those of "G rows" above: x is the larger of the row's block exponents, without the block exponent e of the ingest, and p is the bit length of the OR of u over the row's 2 x 4 x ``GROUPS`` components (the real and imaginary parts of every antenna of the row).
An entry of G without the block exponent is then m' x 2^(x - 22).
Antenna i of the row (0 to 4 ``GROUPS`` - 1) is column i mod 4 of block G_s(i div 4), and its variance X_i' is the ``noise_var`` of row i of the subcarrier.

1. If k >= ``tag.num_streams``, or every m' of the row is zero, N_k = 0.
2. With r = p - 16, each component is rounded to q = round(m' / 2^r) = floor((m' + 2^(r - 1)) / 2^r) when r > 0, and q = m' x 2^(-r) when r <= 0, so \|q\| <= 2^16.
3. For every antenna i of the row, a_ki = q_re^2 + q_im^2 from the real and imaginary components of that antenna, an exact integer of at most 2^33.
4. n_k = sum over antennas i of a_ki X_i', an exact integer below 2^68.
5. A stored entry of G is q x 2^(x + p - 38 + e), with e folded in as for ``g_exp``, and a variance X' has the value X' / 2^32, so N_k = n_k x 2^(2x + 2p + 2e - 108).
6. With b = bitlen(n_k), the mantissa is round(n_k / 2^(b - 16)) = floor((n_k + 2^(b - 17)) / 2^(b - 16)) when b > 16 and n_k x 2^(16 - b) otherwise, and the exponent is b + 2x + 2p + 2e - 109. A mantissa that rounds to 2^16 becomes 2^15 with the exponent one higher, and n_k = 0 gives mantissa and exponent 0. The unit passes the exponent on in 12 signed bits (``gnoise_t``), without a clamp.
7. The state's ``noise`` of stream k is N_k x 4^(b_e + 1), with b_e the exponent of the stream's ``bias``: the mantissa of step 6 and its exponent plus 2 b_e + 2. After that, an exponent below -32 gives 0 and one above 31 gives the largest value (exponent 31, mantissa 2^16 - 1), and a zero mantissa gives 0 whatever the exponent.

As beta_k lies in [2^b_e, 2^(b_e + 1)), the stored value lies in (beta_k^2 N_k, 4 beta_k^2 N_k], and beta_k^2 N_k = N_k / mu_k^2 is the inverse SINR of a pass without priors.
The stored value is therefore 0 only where that SINR is above 2^32, beyond the largest ``ufloat_t``, and it is clamped to the largest value only where that SINR is 2^-30 or less, however small N_k and mu_k are.

Detection adds the coupling terms to N_k, so the residual variance is a sum of stored non-negative terms in every case.

Coupling unit
~~~~~~~~~~~~~

``gmd_inv_cpl`` takes the subcarrier's entries in the cycle of the post-processing input and must see them unchanged for the 8 cycles that follow.
F is in place for that period, and the large build keeps two more pipes that shift one cycle before the post-processing input: one holds the E^-1 response (3 stages, its diagonal also feeds the post-processing) and one holds Y (3 stages of 16 entries).
With four streams or fewer, a copy of the A^-1 response's off-diagonal entries is taken one cycle before the post-processing input.

* The S (S - 1) components, two per pair, are spread over ceil(S (S - 1) / 8) lanes, one group per cycle (7 lanes for 8 groups in the large build, 2 lanes with four streams and 1 with two).
* Each lane forms L m on a pipelined multiplier, then the magnitude of the product, and then both the bound on c_sh of the component and floor(L m 2^(x - 26)), clamped to 26 bits. Every clamped value still saturates the 10-bit mantissa at any shift, so no stored result changes.
* The running minimum of the bounds gives c_sh, and all stored components are rounded and saturated in one cycle, 12 cycles after the input, before the next subcarrier's first group overwrites them.

The results are registered ``CPL_LATENCY`` = 21 cycles after the input and stay for one period.
The inverter takes them with the bias when the post-processing answers, 24 cycles after the input, so they hold for both words.

Filtered noise unit
~~~~~~~~~~~~~~~~~~~

``gmd_inv_gnoise`` is placed inside ``gmd_inv_gnorm`` and takes the aligned rows and x from the normalization's first register stage, four rows per call, together with e and the subcarrier's variances X_i'.
A call comes for each stream block, so there are two per period in the large build and one with four streams or fewer.
Each row has a lane of its own, and every step below is a pipeline stage of its own:

* p, r and the rounding of the row's components to q,
* the squares q^2,
* the sums a_ki, registered as the operands of the products,
* the four partial products of each a_ki X_i', on one pipelined multiplier for each row and antenna,
* the sum of the partial products,
* the sum n_k over the row's antennas,
* the bit length b of n_k,
* the top bits of n_k,
* the mantissa's rounding and the exponent, registered as ``gnoise_t`` without a clamp.

The variances leave the row delay line with the rows that G is formed from (in the large build, with the second read of each antenna block).
The schedule copies them into a register that holds for every call of the subcarrier, because the next subcarrier's rows are read before the last call.
``gmd_inv_gnorm`` registers them with the call, and the products read that copy two cycles later, which the 4-cycle spacing of the calls allows.

``gmd_inv_gnorm`` holds its 12-bit rows and ``g_exp`` in two more registers, so the rows and N_k of a call leave together ``GNORM_LATENCY`` = 11 cycles after the normalization's input.
They stay in place for 4 cycles in the large build and 8 with four streams or fewer, which covers both words.
The packer scales each stream's noise by its ``bias`` exponent and clamps it (step 7), and zeroes the noise of streams at or above ``tag.num_streams`` with the rest of their block, so the unit does not see the stream count.

State words
~~~~~~~~~~~

The words follow the Microarchitecture note, section "State layout".
Word h holds streams h S/2 to (h + 1) S/2 - 1, each with its G row, ``g_exp``, ``bias`` from the post-processing and ``noise``, and its coupling block.
Word 1 also carries ``order`` from the post-processing and ``ill`` (below).
Streams at or above ``tag.num_streams`` carry zero ``g``, ``g_exp``, ``bias`` and ``noise``.
The SINR of the post-processing is no longer stored, because detection forms it per vector.
``state_wr.bank``, ``sc`` and ``last_sc`` come from the tag, and ``state_wr.ill`` repeats the ``ill`` bit with word 1.

Ill-conditioning flag
~~~~~~~~~~~~~~~~~~~~~

The inverter's flag covers rules 1 and 2 of the Interface section's "Ill-conditioning flag", with the same values in both modes:

* ``rsp_ill`` of a core response (an unpadded pivot clamped, step 2 of the LDL^H core's factorization), for the A request and, with more than four streams, the E request,
* ``out_ill`` of the post-processing, set when a used stream k has m_k > 0 and bitlen(Q_k m_k) + x_k >= 53 + ``tag.ill_shift``, with Q_k, m_k and x_k the post-processing inputs of the table above.

A core flag is recorded in the subcarrier's stage of the schedule when its response arrives at L_ldl and T_E_req + L_ldl, and travels with the post-processing input as part of its tag.
``out_ill`` is registered with the bias and order when the post-processing answers, and that register stays in place for both state words and for ``order``.
The subcarrier's flag is the OR of the two, and it goes into word 1, ``state_wr.ill`` and ``order.ill``.

DRSD mode
---------

A subcarrier is in DRSD mode when ``tag.drsd`` is set, which ingest copies from the descriptor.
The matrix schedule does not change.
The A block is inverted as in MMSE mode, and the other matrix units run on the padded P, but their results are not stored.
The post-processing result gives the V-BLAST order, and its first four entries go out on ``order`` with the subcarrier index and the inverter's flag of the A block.
Because the stream count is at most 4, the first four entries are the used streams followed by the unused ones, and two bits per entry are enough.

The permuted Cholesky unit answers on ``chol`` with rotations 0 to 3, one per valid cycle, at most 2 cycles apart.
We keep each rotation in a register picked by ``chol.rot`` (input registers above) and copy all four, with ``lambda_d``, ``lambda_inv`` and ``ill`` from rotation 3, into a hold register 9 cycles after rotation 0 arrives.
The hold register stays unchanged until word 1 is packed, because the next subcarrier's rotation 0 arrives 8 cycles after this one's.

The rows of streams 0 to 3 are read from the row delay line a second time, 4 and 3 cycles before the MMSE words, at phases the G products leave free.
They travel in the word 0 slot of the word delay line (``gmd_inv_mdelay``) that holds back the MMSE words, and ``gmd_inv_drsd_pack`` turns them into the stored rows when the words leave:

* entry j of row k is conj(h_fold[j][k]),
* the row is shifted left by 15 - bitlen(U) with U the OR over the row of u = v for v >= 0 and -v - 1 for v < 0, and ``hw_exp`` is minus that shift,
* a zero row keeps shift 0, and so does a row holding the conjugate of a -1.0 imaginary part, whose imaginary part saturates to 32,767.

The packer places the rows, the rotations, e, ``lambda_d``, ``lambda_inv`` and ``ill`` as in the DRSD section of the specification.
Rows and rotations at or above ``tag.num_streams`` are zero.
The stored ``ill`` is the inverter's flag ORed with ``chol.ill``, which adds the Cholesky unit's clamps and the DRSD floor (rules 2 and 3), and ``state_wr.ill`` repeats it with word 1.

Schedule
--------

A free-running phase counter runs from 0 to 7.
A subcarrier's A request goes to the core at phase 0, and every later operation of it happens at a fixed offset from that cycle.
The table gives the operation that each unit starts at each phase in the large build.
Each entry belongs to a different subcarrier.

.. list-table::
   :header-rows: 1

   * - phase
     - multiply 0
     - multiply 1
     - add
     - core
   * - 0
     - XB
     -
     -
     - A request
   * - 1
     - X
     -
     - G_00
     -
   * - 2
     - F Q_00
     - Y^H Q_10
     - G_01
     -
   * - 3
     - F Q_01
     - Y^H Q_11
     - F
     -
   * - 4
     -
     - Z
     -
     - E request
   * - 5
     -
     - Y
     - G_10
     -
   * - 6
     - Y Q_00
     - E^-1 Q_10
     - G_11
     -
   * - 7
     - Y Q_01
     - E^-1 Q_11
     - E
     -

A multiply result is available 7 cycles after its start, an add result 6 cycles after, and a core response L_ldl = ``LDL_LATENCY`` = 55 cycles after its request.
The post-processing answers ``POST_LATENCY`` = 24 cycles after its input.
Every operation starts at the first cycle of its phase at which its operands are available.
The G products start at the post-processing input, because the row normalization and the filtered noise take as long as the post-processing, so the bias and the coupling terms are ready when the words are packed.
This gives these offsets from the A request (T = 0):

.. list-table::
   :header-rows: 1

   * - operation
     - start
     - with L_ldl = 55
   * - X
     - T_X, the first cycle at or after L_ldl + 1 with phase 1
     - 57
   * - XB, E
     - T_X + 7, T_X + 14
     - 64, 71
   * - E request
     - T_X + 27
     - 84
   * - Y
     - T_Y, the first cycle at or after T_X + 28 + L_ldl with phase 5
     - 141
   * - Z, F
     - T_Y + 7, T_Y + 14
     - 148, 155
   * - post-processing input
     - T_Y + 21
     - 162
   * - G products
     - T_Y + 21, 22, 25 and 26
     - 162, 163, 166, 167
   * - G adds
     - T_Y + 28, 29, 32 and 33
     - 169, 170, 173, 174
   * - MMSE words packed
     - T_M = T_Y + 47 and T_M + 4
     - 188, 192

With four streams or fewer, the G products start on multiply unit 0 at T_G, the first cycle at or after L_ldl + 8 with phase 2 (66).
The MMSE words are packed at T_M = T_G + 19 (85) and T_M + 4, and the post-processing input is at T_M - 26 (59), so that its result is ready for word 0 and still held for word 1.

One write offset
~~~~~~~~~~~~~~~~

Words of both modes are written at the same offset T_W from the A request, so a DRSD subcarrier next to an MMSE one never needs the write port in the same cycle.
The DRSD path is the longer one, and the MMSE words wait for it in whole periods.

.. list-table::
   :header-rows: 1

   * - event
     - offset
     - large build, ``CHOL_LATENCY`` = 88
     - four streams or fewer
   * - order sent (``order.valid``)
     - T_O, the first cycle at or after the post-processing result + 2 for which T_O + ``CHOL_LATENCY`` + 11 has the phase of T_M
     - 193
     - 90
   * - rotation 0 arrives
     - T_O + ``CHOL_LATENCY``
     - 281
     - 178
   * - word 0 and word 1 written
     - T_W = T_O + ``CHOL_LATENCY`` + 11 = T_M + 8 w, and T_W + 4
     - 292, 296
     - 189, 193

The wait w is 13 periods in both builds.
``t_word`` in ``gmd_inv_pkg`` gives T_W from ``LDL_LATENCY``, ``POST_LATENCY`` and ``CHOL_LATENCY``, and the RTL fails to elaborate if the DRSD path ever becomes the shorter one.

Latency
-------

A subcarrier whose ``gram.valid`` is at cycle a has its A request at the first cycle at or after a + 6 with phase 0, so it waits 6 to 13 cycles.
The inverter's share of L_pre runs from ``gram.valid`` to the word 1 write and is the wait plus T_W + 4.
That is 302 to 309 cycles in the large build and 199 to 206 cycles with four streams or fewer, in both modes.

Checker
-------

``gmd_inverter_chk`` is bound to every instance and asserts:

* ``gram.valid`` at least 8 cycles apart,
* every core request at least 4 cycles after the previous one, answered exactly L_ldl cycles later with its tag,
* the post-processing result of the same subcarrier in place for both state words,
* word 1 exactly 4 cycles after word 0 of the same bank and subcarrier, and ``state_wr.ill`` only with word 1,
* every state write at least 4 cycles after the previous one, so two words never compete for one cycle,
* word 0 written exactly T_W cycles after every A request and at no other time, whatever the mode,
* rotation 0 exactly ``CHOL_LATENCY`` cycles after its order with the order's subcarrier index, and rotations 1 to 3 in sequence within 6 cycles of rotation 0.

``gmd_inv_cpl_chk`` is bound to every coupling unit and asserts inputs at least 8 cycles apart, the entries and exponents unchanged for the 7 cycles after each input, and every result ``CPL_LATENCY`` cycles after its input.

Verification
------------

The unit test in ``dv/unit/inverter`` drives ``gram`` and ``rows`` as the Gram array and ingest do, from fixed-seed channels run through the reference model's ingest and Gram array.
Every state word is compared bit for bit with the reference model.
Independently of the model, each subcarrier is also checked against float64 arithmetic on the inverter's own inputs:

* G against 2^e P^-1 H_f^H, with a relative error below sqrt(2 ``NUM_RX``) 2^-11 + 2^-20 cond(P),
* P times the P^-1 that G gives back through the folded rows, when they are square, within twice the first term times cond(P) cond(H_f),
* the post-detection SINR of G, and the error-vector SINR of the unbiased estimates beta_k G y, each within 0.3 dB of float64 MMSE on the port channel and noise,
* every stored coupling component within one step 2^-(10 + c_sh) plus 2^-20 cond(P) of float64 lambda [P^-1]_kj, the largest component in [2^(-c_sh - 2), 2^(-c_sh - 1)) with the same slack (only the lower bound at c_sh = 0 and the upper at 15), and every pair of an unused stream zero,
* N_k, read as the stored ``noise`` over 4^(b_e + 1), against float64 sum over antennas i of \|G_ki\|^2 X_i' / 2^32, with G = 2^e P^-1 H_f^H, within v_max (2 \|g_k\| d + d^2) + 2^-16 N_k + 2^-32 / 4^(b_e + 1), where g_k is row k of G, v_max the largest X_i' / 2^32 and d = sqrt(2 ``NUM_RX``) 2^-16 \|g_k\| + 2^-20 cond(P) \|G\| bounds the error of the row, and the last term covers a stored value below 2^-32 that is flushed to zero,
* the ill flag against the float64 noise enhancement P_kk [P^-1]_kk over 2^ILL_SHIFT and the float64 LDL^H pivots of A and E over lambda, where none is within 10 % of 1.

The G bound was re-derived for the 12-bit mantissas.
A row is normalized so that its largest component has 11 bits, and each of its 2 ``NUM_RX`` components is off by at most half a step, so the rounding alone moves the row by at most sqrt(2 ``NUM_RX``) 2^-11 of its norm (2^-9 in the large build, where the 16-bit format gave 2^-13).
The inverter's own arithmetic adds 2^-20 cond(P), the term kept from the earlier format.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - largest loss seen (large build)
   * - ``accuracy_back_to_back``
     - i.i.d. and rho 0.7 channels at 10, 20 and 35 dB, subcarriers peaking at 1, 0.2 and 0.01 of full scale, one subcarrier every 8 cycles
     - 0.018 dB for G, 0.086 dB for the unbiased estimates, N_k within 0.40 % of float64
   * - ``noise_spread``
     - antenna noise variances up to 10 dB apart, i.i.d. at 20 dB and rho 0.7 at 20 and 35 dB, and a packet at 35 dB with a regularization floor of 2^-5 that binds, on which the loss targets do not apply
     - 0.036 dB for G, 0.161 dB for the unbiased estimates, N_k within 0.12 %
   * - ``noise_spread_iid_35db``
     - antenna noise variances up to 10 dB apart, i.i.d. at 35 dB
     - 0.336 dB for the unbiased estimates of one stream, a known failure at 8/8
   * - ``weak_stream_floor``
     - i.i.d. at 50 dB with the last stream's column scaled by 2^-8, and a regularization floor of 1.0 and of 0.25 that binds, on which the loss targets do not apply
     - N_k within 0.041 %, with N_k below 2^-32 on the weak stream
   * - ``stream_counts``
     - every stream count of the build, half the antennas, random gaps, ``ILL_SHIFT`` of 7 x streams + 3 mod 16
     - 0.005 dB, N_k within 0.019 %
   * - ``rank_deficient``
     - two equal columns with the noise at the floor, every subcarrier flagged
     - bit-exact, no accuracy target
   * - ``reset_in_traffic``
     - reset with ten subcarriers in flight, then a new packet
     - no write after the reset, next packet bit-exact
   * - ``drsd_subcarriers``
     - DRSD packets of every stream count up to 4, i.i.d. and rho 0.7, three scales, ``ILL_SHIFT`` of streams + 1 on the i.i.d. ones, rotations 2 cycles apart
     - bit-exact
   * - ``drsd_singular``
     - DRSD with two equal columns at the noise floor, rotations on consecutive cycles
     - bit-exact
   * - ``modes_back_to_back``
     - MMSE and DRSD packets alternating, then single subcarriers changing mode, one every 8 cycles
     - bit-exact, writes exactly 4 cycles apart

In DRSD mode the test stands in for the permuted Cholesky unit.
It checks every order against the model's V-BLAST order and the inverter's flag, and answers ``CHOL_LATENCY`` cycles later with the model's ``perm_chol`` rotations.
The DRSD words are compared field by field with the model's ``pack_state``.
All ten tests pass at 4/4, and the losses in the table are the largest that the test logged at 8/8.
At 8/8 ``noise_spread_iid_35db`` is a strict known failure: stream 3 of subcarrier 4 has a float64 SINR of 6.4 dB and cond(P) of 5,927, and its unbiased estimate loses 0.336 dB against the 0.3 dB target.
G and the bias of that subcarrier match the model bit for bit, and neither depends on the filtered noise.
The largest relative G error was 2.6 x 10^-3 against the bound of 2^-9 + 2^-20 cond(P).
The 2/2 build runs the seven MMSE tests only, because the model forms DRSD state from a P of at least four streams, and they pass.

``dv/unit/inv_gnorm`` checks ``gmd_inv_gnorm`` against the model's G rows and unclamped N_k, with calls 4 and 8 cycles apart, N_k exponents from -328 to 290 and mantissas that round up to 2^16.
``dv/unit/inv_pack/test_inv_pack.py`` checks ``gmd_inv_pack`` alone against the model's ``pack_words`` at 8/8, 4/4 and 2/2, 200 cases each, with live values offered for unused streams and a random coupling block.
Its noise and bias pairs take b_e from 0 to 31, a few negative b_e and zero N_k, and reach both clamps of step 7.
``dv/unit/inv_pack/test_inv_drsd_pack.py`` checks ``gmd_inv_drsd_pack`` alone against the model's ``hw_rows`` and ``pack_state`` at 8 and 4 antennas, 240 cases each.
The cases include every normalization case of a row and live rows and rotations above the stream count.
``dv/unit/pre_chain`` runs channel ingest, the Gram array, the inverter, the permuted Cholesky unit and the state memory from the channel port, with MMSE and DRSD packets alternating.
Every state word written is compared with the model's ``packet.preprocess``, and the last packet of each bank is read back from the memory.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - result, large and small build
   * - ``modes_back_to_back``
     - MMSE packets of 40 subcarriers and DRSD packets of 32, alternating with no gap on the channel port
     - bit-exact, writes at least 4 cycles apart
   * - ``drsd_ring_reuse``
     - a DRSD packet of 6 subcarriers and one of 40, each followed at once by another packet
     - bit-exact

The second case covers the ring of P in the permuted Cholesky unit.
The order of a DRSD subcarrier leaves the inverter 199 to 206 cycles after its P in the large build and 96 to 103 in the small one, and the next packet's first subcarriers arrive sooner than that, so the ring is keyed by bank and subcarrier.
``make synth-unit UNIT=gmd_inverter`` (large build, slow corner, with the DRSD path, the input registers, the noise-enhancement flag and the split elimination) is given with its figures in the synthesis section of the Microarchitecture note.
The pipe of P's diagonal to the post-processing holds 6,384 bits in the large build.

The coupling unit, the pipes of E^-1 and Y and the square of t_k in the post-processing add these figures to ``make synth-unit UNIT=gmd_inverter`` (``SYNTH_THREADS=2``), measured on the RTL before and after the change:

.. list-table::
   :header-rows: 1

   * - RTL
     - worst slack, ideal clock (ps)
     - estimated period (ps)
     - cells
     - registers
     - area (um2)
   * - before the coupling terms
     - 8.3
     - 2,554
     - 1,374,017
     - 207,424
     - 218,078.2
   * - with the coupling terms
     - -43.2
     - 2,567
     - 1,455,628
     - 219,791
     - 229,497.4
   * - filtered noise from the antenna variances (43849c9, ``SYNTH_THREADS=3``)
     - 21.3
     - 2,534
     - 1,573,257
     - 231,301
     - 246,779.4

With the coupling terms the unit misses the ideal clock on three endpoints, all sums of products in ``u_vdv`` of the LDL^H core (total negative slack -70.0 ps), whose RTL did not change.
The layout estimate still meets 2.78 ns, and the slowest endpoint of ``gmd_inv_cpl`` has 21.5 ps to spare at the ideal clock.
Its ideal-clock misses and the changes that reduced them are in the synthesis section of the Microarchitecture note.
With the filtered noise formed from the antenna variances, and the LDL^H core's z sums registered in two parts, the unit meets the ideal clock again, and its worst endpoint is in the core's ``u_solve``.
The row delay line then holds 128 words of 1,152 bits on 18 register files.
The DRSD path adds the word delay line (1,280 x 32 bits on a two-port RAM wrapper in the large build) and registers for a copy of the rows and two copies of the rotations.
Coverage, formal proofs and layout of the unit were not run.

