DRSD front end and candidate generator
======================================

The front end ``gmd_drsd_front`` turns each DRSD vector into up to four rotations, one per cycle, or into one or two rotations 4 cycles apart in pair mode, and the candidate generator ``gmd_cand_gen`` adds the soft layer's candidate points to each rotation.
Both are plain pipelines with a fixed latency and no stall.
Their arithmetic is the one of the DRSD section (Arithmetic, Front end and Candidates), and both are bit-exact to the model functions ``drsd.front`` and ``drsd.candidates``.

Front end
---------

The detection sequencer presents a vector in two consecutive cycles, state word 0 with ``half`` = 0 and then word 1 with ``half`` = 1, with the raw vector y on both.
We keep word 0 in a register, so the whole state is visible in the half 1 cycle, and we then capture the four rotation blocks, lambda_D, 1 / lambda_D, ``ill`` and the tag.
The rows of H_n^H W and their exponents sit in word 0 in both builds, so the matched filter starts one cycle earlier than the rest.

Matched filter
~~~~~~~~~~~~~~

The matched filter ``gmd_drsd_front_mf`` is shared over the 4-cycle vector period and forms one stream per cycle.
It uses ``NUM_RX`` complex multipliers (four real 16 x 16 products each), an adder tree that is always eight terms wide, so both builds have the same latency, and the rounding stage of the linear detector (``gmd_lindet_round``).
The block exponent e comes from word 1, which is on the bus in the cycle of stream 0 and is held for streams 1 to 3.
b leaves the rounding stage at the substitution's 22 fraction bits in 30 bits.
Streams at or above the packet's stream count give b = 0 whatever their rows hold.
The four values of b are collected and then held for the four rotations while the next vector's streams arrive.

Rotations
~~~~~~~~~

From the cycle after half 1, rotation r is selected from the captured state in cycle r, and its factor is brought to the detection grid (r_mant x 2^(r_exp - 1), rounded, saturated to 23 bits) and to the substitution's grid (r_mant x 2^(r_exp + 3), 27 bits).
In the same cycle the four mantissas of r_ii are normalized and enter four reciprocal units ``gmd_recip``, one per layer, which take a new rotation every cycle and give 1 / r_ii 14 cycles later.
A mantissa that is a power of two or zero bypasses the reciprocal's result, as the DRSD section defines.
The layer order of b is then taken from ``perm``, and b waits 4 cycles for the reciprocals before ``gmd_drsd_front_rot`` runs the forward substitution and the coefficients.
Slots of rotations at or above the stream count carry no valid, so a vector always takes 4 cycles.
Every rotation carries the stored ``perm`` of its block on ``rot.rot.perm``, the stream of each layer, in both forms.

A pair vector (``tag.pair``) takes the same path with a different selection.
Rotation 0 is selected in the cycle after half 1 as in the other form, and rotation 1, which only vectors of 3 and 4 streams make, ``PAIR_SLICES`` = 4 cycles later, so each rotation has the lanes for 4 cycles.
The arithmetic of a rotation is unchanged, and its layer order comes from the stored ``perm``, so the front end does not know the pairing rule.
The state blocks of rotations that the vector does not make are ignored whatever they hold.
A separate 5-stage sequence register marks the pair selections, because the one-stream sequence would place rotation 1 one cycle after rotation 0.
The captured state, b and the prior ring entry of a pair vector must stay put until rotation 1 has read them, in cycles t + 6 (state), t + 16 (b) and t + 37 (priors).
Pair vectors come at most once every 8 cycles, so the next vector replaces the state from t + 10 and b from t + 20 at the earliest, and the ring entry is written again 16 vectors later.

The substitution is one pipeline that every rotation passes through, with five stages per layer:

1. the products conj(r'_ji) z'_j of the latest z'_j with the entries of every later layer (four real products each),
2. the subtraction of those products from each later layer's running numerator,
3. the product of n_i with the mantissa of 1 / r_ii,
4. the exponent shift with one guard bit,
5. rounding and saturation, to 30 bits for z'_i and to 26 bits for z_i, both from the same product.

Layer 0 has only the last three, and layer 3 forms no z'_3.
The slicing scale s_i takes six stages (lambda_D m_i, shift, rounding, u_i, u_i K_c, rounding) and ends with z_3, and g, rho and mu take the last two stages.
mu needs lambda_D Q_c only for 16-QAM and 64-QAM, so two constant multipliers serve all layers, and QPSK is a shift.
``layer_qam`` is the tag's code of the layer's stream and 0 on unused layers, whose coefficients are therefore 0.

Priors
~~~~~~

Every rotation carries the priors that the SIC lanes and the minimum tracker need (DRSD section, Arithmetic, "Priors"):

* ``prior``: for each layer i, the 8-bit priors of slots 0 to 5 of stream pi_r(i) in record order, and zeros on an unused layer,
* ``prior_scale``: f = lambda_D x R_ls, 60 bits unsigned with 48 fraction bits.

The front end does not interpret the priors.
Slots past 2c pass through unchanged and the SIC coefficient unit ignores them, and a prior of -128 must not reach it, because the sequencer reads it as -127.
A pass without ``PRIOR`` brings zeros, so ``prior`` is zero while ``prior_scale`` still holds f of the vector.

The priors of a vector are written in the half 1 cycle into a ring of 16 entries of 192 bits (streams 0 to 3, slots 0 to 5), addressed by a vector counter.
The rotation carries its 4-bit ring address through the pipeline and reads the ring two stages before the output, and the layer order is applied in the last stage.
A ring indexed by vector rather than by cycle stays in flops at 3,072 bits. An entry is written again 16 vectors later, at least 64 cycles after its write, and its last read (rotation 3) comes 34 cycles after the write.

R_ls = round(2^22 / ls) comes from a 256-entry constant table in ``gmd_drsd_pkg`` (``R_LS_TABLE``), three stages before the output.
The table holds 0 for ls = 0, which only a pass without ``PRIOR`` can have, so f is then 0.
The 38 x 23 product is split at bit 19 of lambda_D into two products in one stage, and their sum is the output register.

Latency
~~~~~~~

Rotation r of a vector whose half 0 is on ``det`` in cycle t appears on ``rot`` in cycle t + 35 + r, ``DET_FRONT_LATENCY`` + r with the constant of ``gmd_drsd_pkg``.
Rotation r of a pair vector appears in cycle t + 35 + 4r, and the table below holds for it with 4r in place of r.

.. list-table::
   :header-rows: 1

   * - cycle (from half 0)
     - work
   * - t
     - word 0 held, rows and y captured for the matched filter
   * - t + 1 + k
     - matched filter operands of stream k (k = 0 to 3), then products, tree, shift and rounding over 7 stages
   * - t + 1
     - word 1 on the bus, rotation blocks and per-subcarrier fields captured
   * - t + 2 + r
     - rotation r selected, factor converted, r_ii normalized
   * - t + 3 + r
     - reciprocal input, 1 / r_ii registered at t + 17 + r
   * - t + 11
     - b of stream 3 ready, the vector's b held from t + 12 to t + 15
   * - t + 12 + r
     - b put in layer order, then 4 cycles of wait
   * - t + 17 + r
     - substitution input, layer i gives z_i 5i + 3 cycles later
   * - t + 29 + r
     - slicing scale starts
   * - t + 32 + r
     - R_ls of the tag's scale
   * - t + 33 + r
     - ring read, lambda_D R_ls in two halves
   * - t + 35 + r
     - z_3, all coefficients, the priors in layer order and f on ``rot``

Ports
~~~~~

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
     - synchronous reset, active low, clears the valid and sequencing pipelines
   * - ``det``
     - ``gmd_det_if.dst``
     - the sequencer's DRSD port, ``WORD_W`` = ``state_word_w(NUM_RX)``, with the vector's prior record on both halves
   * - ``rot``
     - ``gmd_rot_if.src``
     - one rotation per valid cycle with its ``rot_t`` and the vector's tag

The only parameter is ``NUM_RX`` (8 or 4).
The input contract is:

* half 1 directly after half 0,
* at most one half 0 in any 4 cycles, and in any 8 cycles after the half 0 of a pair vector,
* 1 to 4 streams, and 2 to 4 in a pair vector,
* no erasure vectors and no prior of -128 in a bit of the record,
* a change of form only once the last rotation of the other form is on ``rot`` or gone.

The front end itself needs only the rates for a change of form.
The drain is the sequencer's rule for the lanes and the minimum tracker, and it is asserted here because this is the first unit that sees both forms.

``gmd_drsd_front_chk`` asserts this contract and, on the output, that rotation 0 follows half 0 by exactly ``DET_FRONT_LATENCY`` cycles with its tag, that the rotations of a one-stream vector are consecutive from 0, that rotation 1 of a pair vector of 3 or 4 streams follows rotation 0 by exactly 4 cycles with the same tag and that nothing else comes out in between, that ``rot`` stays below the vector's rotation count (N, or 2 and 1 in pair mode) and that ``last_rot`` marks the last rotation.
Its cover points of the pair path are pair vectors of 2, 3 and 4 streams, pair vectors 8 cycles apart, rotation 1 of a pair vector, a pair vector with one rotation, both changes of form and a pair vector with priors.

Candidate generator
-------------------

``gmd_cand_gen`` takes z_3, g_3 and the soft layer's code from each rotation and passes the rotation and tag on unchanged 8 cycles later, priors and f included, with the candidates packed from index 0 and marked by ``cand_valid``.
QPSK and 16-QAM give every point in point index order n = 2^c i_I + i_Q.
The next five parts are about 64-QAM in the one-stream form, which drives ``slice`` = 0, ``last_slice`` = 1 and ``cand2`` = 0.
A rotation with ``tag.pair`` set takes the pair path instead (Pair rotations below).

Per-axis order
~~~~~~~~~~~~~~

On one axis, of two levels i < j the lower one is not farther from z / g exactly when z <= g (i + j - 7), and a tie goes to the lower level.
The 13 comparisons for i + j - 7 = -6 to 6 give every pair, and the rank of each level is the count of levels before it, so ``gmd_cand_gen_axis`` has the distance order of the 8 levels without sorting anything.
With g = 0 every distance is equal and the order is the index order, as the ranking key demands.
The same module forms the weight w_i = g a_i^2 - 2 a_i z of each of the 8 levels, so that (z - g a_i)^2 = z^2 + g w_i.

Nearest sixteen
~~~~~~~~~~~~~~~

A cell (p, q) of the rank grid is the point with the I level of I rank p and the Q level of Q rank q.
The key orders the cells of one row by their Q rank and the cells of one column by their I rank, ties included, so the 16 nearest points form a staircase and a member satisfies (p + 1)(q + 1) <= 16.
Only 34 cells can therefore be members.

``gmd_cand_gen_member`` forms the weight sum W = w_I + w_Q of the 34 cells and compares every pair of them that neither dominates the other (309 pairs).
For such a pair A = (p, q) and B = (p2, q2) with p < p2 and q > q2, A comes first when d^2(A) <= d^2(B), because on equal d^2 the I offset of A is not larger and, if it is equal, A has the lower point index.
A cell's d^2 is z_I^2 + z_Q^2 + g W, so for g > 0 the comparison of W gives that of d^2 exactly, and no squarer is needed.
With g = 0 every weight is set to zero, so every pair ties as its d^2 does.
The weights are negated for g < 0, which the rotation never carries, so the membership follows d^2 for every input.
The weights take 31 bits and their sums 32.
A cell is a member when fewer than 16 cells come before it, counting the (p + 1)(q + 1) - 1 cells it dominates and the cross pairs it loses.
This is exact, because every point before a member is itself a member and all 16 members are among the 34 cells.

Counter-hypotheses
~~~~~~~~~~~~~~~~~~

The member levels of an axis are the first P of its order, with P the number of nonempty rows (I axis) or columns (Q axis).
A label bit is constant over the members when the first level in distance order whose bit differs has a rank of at least P, and that level with the nearest level of the other axis is the first point of the ranking whose bit differs.
Two bits of one axis can name the same point, which is then listed once.
The two axes never name the same point, and at most two counter-hypotheses exist in total, so they take indices 16 and 17.
With ``counter_hyp`` clear in the tag none are listed.

List order
~~~~~~~~~~

The order within the list is fixed as follows, and the detector does not depend on it.

* QPSK and 16-QAM: point index order, 4 or 16 candidates.
* 64-QAM: the 16 members row by row of the rank grid (I rank, then Q rank), so index 0 is the nearest point, then the counter-hypotheses in bit order (I axis MSB first, then Q).

The model lists the 16 in ranking order, so the unit test compares the lists as sets with their counts, and checks the order only for QPSK, 16-QAM, the nearest point and the counter-hypotheses.

Latency
~~~~~~~

A rotation on ``rot`` in cycle t appears on ``cand`` in cycle t + 8.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - 3 g, 5 g and 7 g
   * - 2
     - midpoint comparisons, |a| z on both axes, g a^2
   * - 3
     - ranks and distance order, level weights
   * - 4
     - weight sums of the 34 cells
   * - 5
     - 309 cross comparisons
   * - 6
     - membership
   * - 7
     - list positions of the members, counter-hypotheses
   * - 8
     - candidate list, output registers

Pair rotations
~~~~~~~~~~~~~~

A pair rotation goes to ``gmd_cand_pair``, which lists the pairs (x_b, x_a) of the DRSD pair mode section with b on layer 3 and a on layer 2.
Pair rotations come at most once every 4 cycles, and the one-stream path sees no valid for them.
The sequencer lets no one-stream vector in while pair records are in flight, so the output takes whichever path is valid without arbitration.

Eight nearest
^^^^^^^^^^^^^

``gmd_cand_pair_near`` gives the first min(8, M) points of the ranking of one estimate, one estimate per cycle, for QPSK, 16-QAM and 64-QAM alike.
We index the levels of every constellation on the 64-QAM axis (grid index a for the level 2a - 7), so QPSK and 16-QAM use the middle indices and the midpoint of any two of their levels is m g with m from -6 to 6.
The 13 midpoint comparisons of the one-stream path then give the per-axis order of any constellation, counting only its own levels.

Over the points of one estimate d^2 = z^2 + g w, where w is the sum over both axes of g l^2 - 2 l z.
For g > 0 the sums of w order the points exactly as d^2 does, and w takes only constant multiples of g and z, so the engine has no squarer.
With g = 0 every distance ties, and every comparison gives way to the point index as the key demands.

The eight nearest form a staircase in the rank grid, so only the 20 cells with (p + 1)(q + 1) <= 8 can be members, and cells past the constellation's own levels are masked.
Membership comes from the dominated cells and 107 cross comparisons, as in the one-stream path.
The members always fill exactly 8 of these cells (4 at QPSK), so their shape is one of the 22 partitions of 8 or the 2 x 2 square.
The constant table ``gmd_cand_pair_shape``, written by ``rtl/units/gen/gen_cand_pair_shape.py``, matches the 20 member bits against every shape and gives the rank grid cell of each list slot, which replaces a prefix count of the rows.
The estimates of the engine test take 15 of the shapes at 64-QAM and 7 at 16-QAM, and the table holds all 23 so that no input can miss it.
The engine returns the points (the nearest first, then row by row of the rank grid), both per-axis orders and the levels used on each axis.
Estimates far outside the constellation, at full scale or with g = 0 need no special case.

Conditional estimates
^^^^^^^^^^^^^^^^^^^^^

One engine ranks b.
Its points and up to three counter points of b are then held for the rotation's 4 cycles, and in phase c (c = 0 to 3) the estimates 3c to 3c + 2 go to three engines for a.
Estimates 0 to 7 belong to the base points of b and 8 to 10 to its counter points, so the last phase uses two engines at most.
t = z_2 - rho_23 x_b is exact in 28 bits.
rho_23 times 1, 3, 5 and 7 is formed once per rotation, one stage selects the multiple and sign of each of the four real products, and the next adds them to z_2.

Counter-hypotheses of a pair
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``gmd_cand_pair_counter`` finds the constant bit slots of a stream from the levels used on each axis, and for each slot the first level of the per-axis order that opposes it, paired with the nearest level of the other axis.
For b the levels are those of its eight points.
For a they are the union over the base set, and the order is that of the estimate given x_b0 (estimate 0).
With ``counter_hyp`` clear none are listed.

No two slots of a stream name the same point.
The levels in distance order grow as an interval and each new level differs from its neighbour in one label bit, so it is the first to oppose at most one constant slot.
A point opposing an I slot keeps the nearest Q level, which a point opposing a Q slot never has.
Each stream therefore has at most three counter points and no duplicates to remove.

Slices
^^^^^^

The pairs fill a list of 72 entries: base pair (k, j) at k A + j with A = min(8, M_a), then the counter pairs of b, then those of a.
Slice s carries entries 18 s to 18 s + 17, so every slice is packed from index 0.
A slice can be empty, because a rotation can hold as few as 16 pairs (QPSK with QPSK, all in slice 0).
Every slice carries the rotation and tag.
At most five pair rotations are in flight, so the rotations and tags wait in a ring of 8 words of 1,176 bits on ``gmd_ram_1r1w`` rather than in an 18-stage pipeline.
Even the ring passes the 4,096-bit flop limit, so it is placed on register file macros.
The word is read in the cycle before slice 0 and stays on the RAM output for the four slices.

Pair latency
^^^^^^^^^^^^

A pair rotation on ``rot`` in cycle t puts slice s on ``cand`` in cycle t + 18 + s, ``CAND_PAIR_LATENCY`` + s with the constant of ``gmd_drsd_pkg``, so back-to-back rotations give slices without a gap.
The table gives the cycle in which each register holds its result.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - t + 1
     - multiples of g_3 and z_3
   * - t + 2
     - midpoint comparisons and level weights w of b
   * - t + 3
     - per-axis orders and cell weights of b
   * - t + 4
     - cross comparisons and membership
   * - t + 5
     - list shape, the eight points of b and their levels on each axis
   * - t + 6
     - counter points of b, rho_23 multiples, the points held for phases 0 to 3
   * - t + 7 + c
     - the products rho_23 x_b of phase c
   * - t + 8 + c
     - the estimates of phase c enter the engines of a
   * - t + 13 + c
     - the eight points of a for the estimates of phase c
   * - t + 17
     - counter points of a, from the union of used levels at t + 16
   * - t + 18 + s
     - slice s on ``cand``

Ports
~~~~~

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
   * - ``rot``
     - ``gmd_rot_if.dst``
     - one rotation per valid cycle from the front end
   * - ``cand``
     - ``gmd_cand_if.src``
     - the rotation and tag with up to ``MAX_CANDS`` = 18 candidates, or one slice of a pair rotation with up to 18 pairs (x_b on ``cand``, x_a on ``cand2``)

``gmd_cand_gen_chk`` asserts the 8-cycle latency of ``valid``, ``rot`` and ``tag``, the packing of ``cand_valid``, a soft constellation of QPSK to 64-QAM with g_3 >= 0, and the count: 4 for QPSK, 16 for 16-QAM, 16 to 18 for 64-QAM and exactly 16 with ``counter_hyp`` clear.
It also checks the candidates themselves.
Every level is odd and inside the soft constellation, and QPSK and 16-QAM come in point index order.
At 64-QAM the 16 nearest are distinct and share at most two label bits, and the list holds at most one counter-hypothesis per shared bit.
Every counter-hypothesis is new to the list and opposes a shared bit, and with ``counter_hyp`` set every shared bit is opposed by one of them.

For pair rotations the checker asserts the input contract (at most one pair rotation in 4 cycles, both soft constellations QPSK to 64-QAM with g >= 0, a one-stream rotation no sooner than 14 cycles after a pair rotation) and the slices.
Slice s comes exactly ``CAND_PAIR_LATENCY`` + s cycles after the rotation with its rotation and tag, and ``last_slice`` marks slice 3.
Over the four slices it gathers the pairs and checks that every level lies inside its constellation and that no pair is listed twice.
It also checks the count, min(8, M_b) min(8, M_a) with ``counter_hyp`` clear and at most 6 more and at most 70 with it set, and that exactly min(8, M_b) points of b appear more than once.
With ``counter_hyp`` set every bit slot of both streams must take both values over the rotation.
Cover points record every stream mix, counter-hypotheses of b and of a, and rotations with 11 conditional estimates.

Verification
------------

The unit tests run under the simulator with the checkers bound, against ``gmd_model.drsd``.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``dv/unit/drsd_front`` ``channels_full_rate``
     - state words from ``packet.preprocess`` with DRSD descriptors on random channels, 1 to 4 streams, mixed constellations, one vector every 4 cycles
   * - ``random_fields_full_rate``
     - ``drsd.pack_state`` from random fields, junk in the rows of unused streams and in the tag's codes of unused streams, back to back
   * - ``gaps_and_extremes``
     - random gaps, e of 0 and 15, hw_exp of 0 and -15, r_exp over its whole range with r_ii mantissas of 0, 1, 2, 9 and 20 bits and powers of two, saturated z
   * - ``saturated_matched_filter``
     - full-scale rows and samples at e = 15, b on both rails of its 30 bits
   * - ``reset_in_traffic``
     - reset with rotations in flight, vectors from the first cycle after reset
   * - ``priors_in_layer_order``
     - prior records with every slot of all 8 streams filled (uniform, at +-127 and 0, small), on 40 channel vectors with gaps of 2 to 9 cycles and 150 random-field vectors, LLR scales 1, 16, 255 and random
   * - ``pair_channels_full_rate``
     - state words of pair packets from ``packet.preprocess`` on random channels, 2 to 4 streams, one vector every 8 cycles, prior records on two of the five packets
   * - ``pair_random_fields_full_rate``
     - 300 pair vectors of 2 to 4 streams from random fields, one every 8 cycles, junk in the blocks of rotations not made, half of them with prior records
   * - ``pair_gaps_and_extremes``
     - 200 pair vectors with random gaps past 8 cycles and the extreme fields of ``gaps_and_extremes``, z saturated
   * - ``form_changes``
     - 40 runs of 1 to 10 vectors that alternate between the forms, one-stream vectors every 4 cycles and pair vectors every 8, each run 0 to 3 cycles after the last rotation of the run before
   * - ``pair_reset_in_traffic``
     - reset with pair rotations in flight, between the two rotations of a vector included, then pair vectors from the first cycle after it
   * - ``dv/unit/cand_gen`` ``random_rotations``
     - 4,000 rotations of random z_3 and g_3 (g_3 = 0 included), all three constellations, ``counter_hyp`` set and clear
   * - ``sweep_64qam``
     - two values of g_3, z_3 on every quarter step from -10 g_3 to 10 g_3 on both axes and one step off every level and midpoint, which covers every cell, the edge and corner cells and the region past the outer levels, then one quadrant from 0 to 8.5 g_3 in steps of g_3 / 16
   * - ``full_scale``
     - z_3 on both rails and near the centre on both axes with g_3 of 2^22 - 1, 2^22 - 2, 12,288, 1 and 0, where the level weights are widest, then z_3 on and one step off every level and midpoint at the two largest g_3
   * - ``reset_in_traffic``
     - reset with rotations in flight
   * - ``dv/unit/cand_gen/test_cand_pair.py`` ``pair_random_mixes``
     - 1,200 pair rotations of random z, g and rho_23, every stream mix with ``counter_hyp`` set and clear, 0 to 3 idle cycles between rotations
   * - ``pair_real_rotations``
     - the pair rotations of 36 packets preprocessed by the model on random channels, 2 to 4 streams, random constellations, 5, 15 and 30 dB
   * - ``pair_dense_grid``
     - z_3 on a grid from -10 g_3 to 10 g_3 (steps of g_3 / 2, or 5 g_3 / 4 for small g_3) and at five far points such as (19, 0), with rho_23 near a level step so that the estimates of a cross its cells, g_3 of 4096, 3, 1, 0 and 5 and g_2 of 4096, 5, 1, 7 and 0
   * - ``pair_back_to_back``
     - 600 pair rotations every 4 cycles with z_3 past the edges and corners, most of them with 11 conditional estimates, slices without a gap
   * - ``pair_reset_in_traffic``
     - reset with pair rotations in flight and a rotation in the first cycle after reset
   * - ``dv/unit/cand_gen/test_cand_pair_near.py`` ``dense_grid``
     - ``gmd_cand_pair_near`` alone, one estimate per cycle: 64-QAM on quarter steps of g from -11 g to 11 g on both axes (7,921 estimates), QPSK and 16-QAM on half steps from -8 g to 8 g, far points such as (19, 0), full-scale estimates with g of 0, 1 and the largest
   * - ``small_and_zero_gain``
     - g of 1, 2 and 3 with z on every integer from -(8 g + 3) to 8 g + 3 on both axes, and g = 0 with random z, all three constellations
   * - ``random_estimates``
     - 6,000 random estimates and gains over the whole input range
   * - ``dv/unit/cand_gen/test_cand_gen_chk.py``
     - ``gmd_cand_gen_chk`` alone on four legal lists and seven broken ones (a repeated counter-hypothesis, a member listed as one, an unopposed shared bit, a repeated member, a counter-hypothesis that keeps the shared bit, QPSK out of index order, a 16-QAM level outside the grid), then on two legal pair rotations (every QPSK pair, and 16-QAM b at the edge with QPSK a and the counter-hypothesis of b) and five broken ones (a repeated pair, a QPSK level outside the grid, an unopposed constant slot, an extra pair with ``counter_hyp`` clear, slices a cycle early), each of which must fire its own assertion

The front end tests compare every field of ``rot_t``, ``perm`` included, and the tag on every rotation, in both builds (``NUM_RX`` 8 and 4), together with the cycle of every rotation.
The expected rotations of a pair vector come from ``drsd_pair.front_pair``.
All eleven front end tests pass in both builds (``python3 -m pytest -q -n 2 dv/unit/drsd_front/test_drsd_front.py``) with the checker bound.
A planted fault was run on a copy of the RTL at ``NUM_RX`` = 4. With pair rotation 1 selected 1 cycle after rotation 0 instead of 4, all five pair tests failed and the six others passed.
The candidate generator's pair tests compare the pairs of each rotation with ``drsd_pair.candidate_pairs`` as a set with its count, and check the slice numbers, ``last_slice``, the packing and the rotation and tag on every slice.
The engine test compares the eight points (as a set, and the nearest first), both per-axis orders and the used levels with a ranking of every point written in the test itself.
The expected priors are the record's slots in the layer order of ``drsd.front``, and the expected f is ``drsd.prior_factor``, or 0 at ls = 0.
The front end tests that the table does not list with prior records drive zero priors.
One run of the front end test at ``NUM_RX`` = 4 was built with coverage (``GMD_COVERAGE=1``), and every pair cover point of the checker was hit, the changes of form 19 and 20 times.
On commit 9e7d367, with the level weights, the four candidate generator tests, the pair and engine tests, the checker test, ``dv/unit/drsd_chain`` and the small build's top-level items ``drsd_streams_and_constellations``, ``drsd_short_packets``, ``drsd_corner_channels``, ``mode_changes`` and ``pair_bit_exact`` pass, and mutant row 33 is still killed.
No formal proof, gate-level simulation or other coverage measurement has been run on these units.

Synthesis
---------

Both units were synthesized with ``make synth-unit`` in the large build (``NUM_RX`` = 8) at the ASAP7 slow corner against 2.78 ns.
The front end's second row is the unit with the reciprocals of r_ii and the finer substitution grid, and the third row adds the prior ring, f and the priors in layer order. Both were synthesized by the same script with two threads.
The slack is the worst setup slack with an ideal clock and unbuffered wires, and the period is the synthesis estimate with layout effects.

.. list-table::
   :header-rows: 1

   * - unit
     - area (um2)
     - cells
     - registers
     - worst slack (ps)
     - estimated period (ps)
   * - ``gmd_drsd_front``, 1 / r_ii stored
     - 26,257.1
     - 189,441
     - 31,324
     - 1,284.0
     - 1,154
   * - ``gmd_drsd_front``, 1 / r_ii formed
     - 37,958.0
     - 271,764
     - 44,891
     - 1,230.7
     - 1,256
   * - ``gmd_drsd_front``, with priors
     - 40,010.6
     - 284,753
     - 49,833
     - 1,142.3
     - 1,377
   * - ``gmd_drsd_front``, with pair mode
     - 40,884.3
     - 292,650
     - 49,880
     - 1,240.5
     - 1,338
   * - ``gmd_cand_gen``
     - 11,355.6
     - 83,825
     - 11,696
     - 1,168.5
     - 993
   * - ``gmd_cand_gen``, carrying the priors and f
     - 12,190.0
     - 89,376
     - 13,712
     - 1,205.9
     - 1,107
   * - ``gmd_cand_gen``, with the pair path
     - 25,494.4
     - 164,792
     - 29,450
     - -1.2
     - 2,554
   * - ``gmd_cand_gen``, with the pair path, ``SYNTH_AIM=0.9``
     - 25,547.8
     - 165,029
     - 29,450
     - 76.6
     - 2,502
   * - ``gmd_cand_gen``, with the pair path and the level weights
     - 22,590.4
     - 143,821
     - 28,339
     - 42.3
     - 2,556
   * - ``gmd_cand_pair``
     - 14,948.0
     - 90,539
     - 15,666
     - 30.0
     - 2,554
   * - ``gmd_cand_pair_near``
     - 2,893.6
     - 22,705
     - 1,879
     - 1,281.9
     - 1,051

Registers take 34.5 % of the front end's area (36.3 % with priors) and 30.2 % of the candidate generator's (32.9 % with priors).
The candidate generator's logic is the same with priors, and its 2,016 more registers are the 252 bits of priors and f in each of its 8 stages.
In the front end they include the carry of each rotation's factor and lambda_D to the coefficient stages at the end of the substitution.
The four reciprocal units and the wider substitution add 11,701 um2 (45 %) to the front end.
Its latest path of the estimate runs from the carried factor through a product conj(r'_ji) z'_j of the substitution.
The priors add 4,942 registers to the front end: the ring with its read register (3,264), lambda_D and ``perm`` carried to the last stages, f and the layer-order priors.
The worst slack is still on the rotation select at the entry of the side pipeline.
The row with pair mode comes from ``make synth-unit UNIT=gmd_drsd_front SYNTH_THREADS=2``.
Pair mode adds 47 registers, among them the pair sequence and ``perm`` carried to the output, and the latest path of the estimate still runs from the carried factor into a product of the substitution.
The small build has not been synthesized.

The last five rows were synthesized from the pair path's RTL with ``make synth-unit UNIT=<unit> SYNTH_THREADS=2``, with the default area recovery margin except where the row gives ``SYNTH_AIM``.
Area recovery then stops where the estimate reaches 92 % of the clock, so the estimated period of the larger rows is that aim and not the depth of their logic.
The engine alone keeps a period of 1,051 ps.
The pair path adds 13,304.4 um2 to the candidate generator, of which 2,142.7 um2 are the 26 register file macros (``fakeregfile_32x46``) of the rotation ring, before their placement halos.
One engine synthesized alone takes 2,893.6 um2, so the four engines make up most of the rest.
With the default margin the whole unit of commit 20ed7d9 missed the ideal clock by 1.2 ps on the one-stream path (the squared offsets of ``gmd_cand_gen_axis``), while its estimate met with 226 ps to spare.
With ``SYNTH_AIM=0.9`` it met the ideal clock with 76.6 ps for 53.4 um2 more.
Commit 9e7d367 orders the cells by the level weights, which removes the sixteen 27 x 27 squarers and narrows the cell sums and cross comparisons from 53 to 32 bits.
At the default margin the unit then meets the ideal clock with 42.3 ps to spare and the estimate with 224 ps, and its ten worst endpoints are all weight sums of the pair engines (``u_pair.u_near_b`` and ``u_pair.g_near_a[2]``).
It has 12.7 % fewer cells and 11.4 % less area than on 20ed7d9.
The worst ideal-clock path of ``gmd_cand_pair`` is in an engine's cell weights, the stage that forms the per-axis order and the weighted sums.
The largest run took 34 s and 582 MB.
