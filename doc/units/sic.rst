SIC lane array and minimum tracker
==================================

The DRSD back end turns each rotation of the candidate generator into the soft stream's LLRs.
The SIC lane array ``gmd_sic_array`` computes the metric D' of every candidate of a rotation, one rotation per cycle, and the minimum tracker ``gmd_min_tracker`` forms the partition minima, the LLRs and the record halves of the vector.
D' is D plus the prior terms of the candidate and of the hard decisions (DRSD section, Arithmetic, "Priors"), and equals D when every prior is zero.
Both are pipelines without a stall, and both follow the DRSD detector section (SIC lanes, LLR, Arithmetic) bit for bit.

In pair mode (DRSD pair mode section) a rotation has two soft streams and comes as four consecutive slices of up to 18 pairs.
The lanes compute D' of every pair of a slice at the same latency as a one-stream rotation, and the minimum tracker forms the LLRs of both soft streams after the last slice.
The one-stream form is unchanged, bit for bit and cycle for cycle.

SIC lane array
--------------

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
     - synchronous reset, active low, clears the valid pipeline and the sideband ring pointers
   * - ``cand``
     - ``gmd_cand_if.dst``
     - one rotation or pair slice and its candidates, valid candidates packed from slot 0
   * - ``metric``
     - ``gmd_metric_if.src``
     - D' of every candidate slot (46 bits), with the rotation's index, flags, soft constellation, 1 / lambda_D, tag, the soft stream's priors, the candidates, the layer order, the slice and, in pair mode, layer 2's constellation, priors and candidates

The unit has no parameters.

Lanes
~~~~~

Each of the ``MAX_CANDS`` = 18 lanes (``gmd_sic_lane``) takes one candidate slot.
The package names ``SIC_LANES`` = 24, but a rotation brings at most 18 candidates in one cycle and the next rotation comes in the next cycle, so six more lanes could never be used and are not built.
A lane holds four layer blocks (``gmd_sic_layer``), layer 3 first, with a slicer between two blocks.
Every block does the same work on its layer i:

1. products: g_i x_i and rho_ki x_i for every layer k below i
2. e_i = sat_24(t_i - g_i x_i) and the partial sums of the layers below, less rho_ki x_i
3. the squares e_iI^2 and e_iQ^2
4. their sum with the rounding constant 2^11, and mu_i (x_iI^2 + x_iQ^2)
5. the term rnd(e_iI^2 + e_iQ^2, 12) - mu_i (x_iI^2 + x_iQ^2), and the running D' plus the prior pair of step 4
6. the running D', plus the term when the layer is used

In step 4 the block also selects the prior terms T_iI and T_iQ of its two levels and adds them (the prior pair), in the same way as the mu entries.
A zero level selects nothing, so an unused layer adds no prior term.

Layer 3 takes the candidate as x_3 and z_3 as t_3, with z_0 to z_2 as its partial sums.
The partial sum of layer i - 1 leaves block i as t_(i-1) two cycles after the block's inputs, and the slicer turns it into x_(i-1) in one more cycle, so the layers start 3 cycles apart.
The slicer counts the enabled thresholds s v that each component reaches (v even, |v| <= 2^c - 2) and gives 2 m - (2^c - 1), or 0 on an unused layer.
A zero level makes every product of the layer zero, so an unused layer cancels nothing from the layers below.

Pair mode
~~~~~~~~~

A pair slice brings x_b on ``cand`` and x_a on ``cand2`` for every slot.
Layer 3 takes x_b as in the other form, and layer 2 takes x_a in place of its slicer output, so its block forms e_2 = sat_24(t_2 - g_2 x_a) from t_2 = z_2 - rho_23 x_b, the term and the prior pair of x_a's level, and cancels x_a from layers 1 and 0.
Layers 1 and 0 are sliced as before.
The lane holds ``cand2`` for 4 cycles, and ``gmd_sic_coef`` delays the tag's ``pair`` bit by the same amount, so the choice is made in the cycle where the slicer's level would be registered.
The coefficient tables of a pair rotation are built again for each of its slices, and the lanes do not depend on the slice number.

Shared tables
~~~~~~~~~~~~~

All lanes of a rotation use the same coefficients, so the products by levels are formed once per rotation in ``gmd_sic_coef`` and selected in the lanes.
For g_i and both parts of each rho_ij the unit builds the eight multiples by -7, -5, ..., 7 with one adder each (3v = 2v + v, 5v = 4v + v, 7v = 8v - v and their negatives), and a lane picks an entry with the level's bits 3 to 1.
For mu_i it builds the multiples by 1, 9, 25 and 49, and a lane adds the entries of its two magnitudes.
The thresholds -6 s_i to 6 s_i and the enable mask of the layer's constellation are formed the same way.
Each table is built in the cycle before the step that uses it, from a delayed copy of the coefficient, so the lanes carry no coefficients of their own.
The mu table of a layer comes 3 cycles after its other tables, so a lane holds the 8-bit level until step 4 rather than a 39-bit product.
A lane keeps 4 x 2 general squarers, and every other product is a table selection.

The prior table of a layer arrives with its mu table and holds, per axis, the sum of A over the label bits that are 1 for each of the eight odd levels.
It is built in five stages from the layer's priors and f, which wait in the unit until then:

1. L_A x f for the 2c bits, split into two products by the low and the high 30 bits of f,
2. their sum with the rounding constant 2^23, shifted right by 24,
3. A, saturated to 40 bits,
4. the pair sums A_0 + A_1 and A_0 + A_2 of each axis, and A_1 + A_2 at 64-QAM only,
5. the entries by level.

Bit k counts from the axis's MSB, and the bits past c are taken as zero, so the entries of the levels 1, 3, 5, 7, -7, -5, -3 and -1 are A_0 + A_1, A_0 + (A_1 + A_2), A_0 + A_2, A_0, 0, A_2, A_1 + A_2 and A_1 for every constellation (A_1 + A_2 being zero below 64-QAM).
f waits in a chain that passes from each layer to the one below it, 3 cycles later.
An unused layer gets an empty table, because the soft layer selects with its candidate whether it is used or not.

Timing
~~~~~~

.. list-table::
   :header-rows: 1

   * - cycle after the input
     - work
   * - 1
     - input registers, candidate and coefficients
   * - 2
     - tables of layer 3, z
   * - 3 to 8
     - layer 3 steps 1 to 6, with t_2 from step 2 in cycle 4
   * - 4
     - thresholds of layer 2, pair flag
   * - 5
     - x_2 from the slicer or from ``cand2``, tables of layer 2
   * - 6 to 11
     - layer 2 steps 1 to 6
   * - 8, then 9 to 14
     - x_1, then layer 1
   * - 11, then 12 to 17
     - x_0, then layer 0, whose running D' goes to ``metric``
   * - 1 to 5, 4 to 8, 7 to 11, 10 to 14
     - prior tables of layers 3, 2, 1 and 0, each ready in the cycle of its mu table

A rotation or pair slice presented in cycle t leaves in cycle t + ``SIC_LATENCY`` = t + 17.
Every multiply, table selection, complex add and accumulation has its own register stage.
The sideband waits in a ring of 32 words on ``gmd_ram_1r1w`` because 17 stages of it pass the 4,096-bit flop limit.
It holds the rotation index, ``last_rot``, soft constellation, 1 / lambda_D, ``ill``, tag, the soft stream's six priors, ``cand_valid``, the candidates, ``perm``, ``slice``, ``last_slice``, layer 2's constellation and priors and ``cand2``, 523 bits.
Layer 2's constellation and priors are zeroed outside pair mode, and ``cand2`` is zero there by the interface's rule.
By the wrapper's choice of macro the ring takes 12 ``fakeregfile_32x46`` tiles, where it took 7 before pair mode.
The ring is written in every cycle, and its read address trails the write address by 16.

The metric of an invalid slot is computed from whatever the slot holds and is not defined.
Priors do not change the latency.

Minimum tracker
---------------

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
     - synchronous reset, active low, clears the valid pipeline, the vector in collection and the record queue
   * - ``metric``
     - ``gmd_metric_if.dst``
     - one rotation's metrics from the SIC array
   * - ``llr``
     - ``gmd_llr_if.src``
     - record halves to the LLR assembler, ``LANES`` = ``NUM_STREAMS`` / 2 streams per half

The only parameter is ``NUM_STREAMS`` (8 in the large build, 4 in the small one).

Partitions
~~~~~~~~~~

The soft stream has c bits per axis (``metric.qam`` of 1 to 3, any other code gives c = 0).
Bit slot j of a candidate is bit c - 1 - j of the Gray label of its I level for j < c, and bit 2c - 1 - j of the label of its Q level for c <= j < 2c, with the level index (a + 2^c - 1) / 2.
For each of the 6 slots and each bit value, a tree (``gmd_min_tracker_tree``) takes the minimum of D' over the valid candidates on that side, and reports whether the side has any.
Twelve more trees do the same for the 6 slots of layer 2's stream, from ``cand2`` and ``metric.qam2``.
Outside pair mode ``qam2`` is zero, so these slots are empty and their LLRs are never used.
The 24 trees take 18 to 3 in their first stage and 3 to 1 in the second.
Slots at or above 2c have both sides empty.

In pair mode the minima of a slice are merged with those of the earlier slices of its rotation in front of the difference stage (cycle 4).
Slice 0 starts a rotation, a later slice keeps the smaller of its own minimum and the held one on each side, with the held one on a tie, and an empty side takes the other.
So the difference stage of the last slice sees the minima over the whole rotation, and the LLRs of both soft streams leave after it at the latency of a one-stream rotation.
The LLR stages are built for all 12 slots.

LLR
~~~

.. list-table::
   :header-rows: 1

   * - cycle after the input
     - work
   * - 1
     - input registers
   * - 2 and 3
     - partition trees, and w = m_lambda x ls in cycle 2
   * - 2
     - b = 1 - 2 L_A for every slot, from ``metric.prior`` and ``metric.prior2``
   * - 4
     - merge with the earlier slices in pair mode, D'1 - D'0, 47 bits
   * - 5
     - (D'1 - D'0) times the low and the high 12 bits of w
   * - 6
     - sum of the two partial products, 71 bits
   * - 7
     - arithmetic shift right by 42 - x_lambda, saturated to 10 bits (q)
   * - 8
     - (q + b) >> 1, clamped to [-127, 127], or the empty-partition value

The shift in cycle 7 stops one bit short of 43 - x_lambda, and cycle 8 adds the rounding half, which gives rnd(v, 43 - x_lambda) exactly.
Because q is held to 10 bits, (q + 1) >> 1 is L_D clamped to [-256, 256].
floor((q + 1) / 2) - L_A equals floor((q + 1 - 2 L_A) / 2), so the subtraction of the prior is folded into the rounding add, and without priors b = 1 and the stage is the same as before.
With only bit-0 candidates the LLR is +127, with only bit-1 candidates -127, and with no candidate on either side (a slot past 2c) 0, whatever the prior.

Record
~~~~~~

Rotations that are not the vector's last are kept in a table of four streams with a written flag each, and their ``ill`` bits are ORed.
The last rotation (``last_rot``) completes the record: stream s gets the LLRs of rotation s when s is below ``tag.num_streams`` and the rotation has arrived, and zeros otherwise.
The tracker relies on the front end's order: rotations 0 to N - 1 of a vector in turn, with N = ``tag.num_streams`` at most 4 and ``last_rot`` on rotation N - 1.

A pair vector (``tag.pair``) has one or two rotations, and each completes on its last slice.
A pair rotation writes the stream of layer 3 (``perm[3]``) and the stream of layer 2 (``perm[2]``) unless an earlier rotation of the vector gave that stream already, so every stream keeps the LLRs of the first rotation in which it is soft.
At 3 streams rotation 1 therefore gives only the stream of its layer 2.
The table is indexed by stream in both forms, and the record completes after the last slice of the rotation with ``last_rot``, with zeros for the streams at or above ``num_streams``.
Lanes 6 to 9 of every stream and all streams from 4 up are zero.
The record's ``ill`` is the OR over its rotations, and its tag is the last rotation's.

Half 0 carries streams 0 to ``LANES`` - 1 and half 1 the rest, on consecutive cycles.
A 4-stream vector followed by a 1-stream vector completes two records in consecutive cycles, although vectors arrive 4 cycles apart, so the records pass through a queue of two.
A record that finds the queue empty bypasses it.

Latency and rate
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - event
     - cycle
   * - last rotation on ``metric``, or its last slice in pair mode
     - t
   * - half 0 on ``llr``, queue empty
     - t + 9
   * - half 1
     - one cycle after half 0

A record that arrives while another is leaving starts right after that record's half 1.
The queue overflows only when a third record completes while two are still in it.
The DRSD rate of one vector every 4 cycles, with each vector's rotations on consecutive cycles, never does this, and the tests also run a record every 2 cycles.
Pair vectors complete at most one record every 8 cycles.
A change between the two forms comes only with the DRSD path drained, so a pair vector never shares the pipeline with a one-stream vector.

Checkers
--------

``gmd_sic_array_chk`` is bound to every ``gmd_sic_array`` and asserts:

* rotations starting at 0 and counting up to ``last_rot``, with rotation 3 always the last,
* valid candidates packed from slot 0, and at least one in a one-stream rotation and in a pair rotation as a whole,
* ``slice`` 0, ``last_slice`` set and ``cand2`` zero in the one-stream form,
* in pair mode, four slices of one rotation on consecutive cycles with ``last_slice`` on slice 3, at most two rotations with ``last_rot`` on rotation 1, and no one-stream rotation inside a pair vector or the reverse,
* a change of form only after 17 cycles without input,
* ``metric.valid`` exactly 17 cycles after ``cand.valid`` and in no other cycle, with an empty pipeline for 17 cycles after reset,
* the rotation index, flags, soft constellation, 1 / lambda_D, ``ill``, tag, soft stream's priors, ``cand_valid``, candidates, ``perm``, slice fields and ``cand2`` equal to the input 17 cycles earlier, and layer 2's constellation and priors equal to the input's in pair mode and zero otherwise.

It covers pair vectors of 2, 3 and 4 streams, pair rotations with counter-hypotheses, with an empty slice and with priors on layer 2, back-to-back pair vectors and changes of form in both directions.

``gmd_min_tracker_chk`` is bound to every ``gmd_min_tracker`` and asserts:

* the same rotation order, candidate packing and pair slice rules on ``metric``, and zero pair fields in the one-stream form,
* in pair mode, two different soft streams below ``num_streams`` in each rotation, and every stream of the record soft in one of its rotations,
* for every bit of both soft streams of a rotation with both partitions non-empty, the minimum on the hard decision's side (the side of the first candidate with the smallest D', over all slices in pair mode) equal to the global minimum of D' over the rotation's candidates, computed by the checker from the input,
* for every bit with candidates on one side only, the LLR +127 or -127 of that side whatever the prior, and 0 for a slot with none,
* no push into a full record queue,
* half 0 exactly 9 cycles after a last rotation that finds the queue empty, with that rotation's tag and the OR of the vector's ``ill`` bits,
* no half without a queued or arriving record, half 1 right after half 0 with the same tag and ``ill``,
* zero in every lane past 2c, in every stream at or above ``num_streams`` or 4, and no LLR of -128.

It covers pair records of 2, 3 and 4 streams, pair priors on layer 2, a later slice that lowers the rotation's minimum, a one-sided bit of layer 2's stream, back-to-back pair vectors and changes of form.

Verification
------------

The unit tests compare every output bit with the reference model: ``gmd_model.drsd.lane`` for each candidate's D, ``drsd.prior_term``, ``drsd.level_tables`` and ``drsd.prior_metric`` for D', and ``gmd_model.drsd.rotation_llrs`` for each rotation's LLRs, with the soft stream's priors when there are any.
Pair slices are checked against ``gmd_model.drsd_pair``: ``pair_lane`` for each pair's D, ``candidate_pairs`` and ``front_pair`` for the stimulus, ``pair_layer_perm`` and ``soft_rotation`` for the record, and ``detect_pair`` for whole records.
Each output is also checked at its cycle.
A pair rotation's pairs are spread over its slices evenly, slice by slice, or at random with empty slices allowed, because the spread is the candidate generator's choice.

``dv/unit/sic/test_sic.py`` drives ``gmd_sic_array``:

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``front_end_full_rate``
     - rotations of ``gmd_model.drsd.front`` on DRSD states from ``packet.preprocess`` of 12 random packets (1 to 4 streams, mixed QPSK, 16-QAM and 64-QAM, counter-hypotheses on and off, 8 to 35 dB, rho 0 and 0.7), candidates from ``gmd_model.drsd.candidates``, back to back
   * - ``front_end_random_gaps``
     - the same kind of traffic with idle cycles between rotations
   * - ``format_limits``
     - 150 vectors of random coefficients at the rails, large, uniform and small in their formats, mu up to rnd((2^38 - 1) Q_c, 42), random used-layer masks and candidate sets, and t_2 placed exactly on a threshold in 30 % of rotations
   * - ``reset_in_traffic``
     - a reset with rotations in flight, none of which may come out, then rotations from the first cycle after it
   * - ``priors_random_and_decisive``
     - the traffic of ``front_end_full_rate`` with a prior record per vector, random, at +-127, or large (64 to 127) and agreeing with or opposing the bits of each stream's best candidate, junk in the slots past 2c, f from lambda_D and scales 1, 16, 255 and random
   * - ``zero_priors_equal_none``
     - the same with zero priors and idle gaps, where the model's D' must equal D
   * - ``priors_at_rails``
     - 150 vectors of ``format_limits`` coefficients with f up to 2^60 - 1 and priors at +-127 or random, so that A saturates (more than 100 times) and D' leaves the 40 bits of D (more than 100 times)
   * - ``pair_front_end_full_rate``
     - pair slices of ``drsd_pair.front_pair`` and ``candidate_pairs`` on 12 random pair packets (2, 3 and 4 streams, all 64-QAM, all QPSK or mixed, counter-hypotheses on and off, 8 to 35 dB, rho 0 and 0.7), back to back
   * - ``pair_random_gaps``
     - the same kind of traffic with idle cycles between rotations
   * - ``pair_priors_random_and_decisive``
     - the same with a prior record per vector, random, at +-127, or agreeing with or opposing the best hypothesis of rotation 0, on every used layer
   * - ``pair_zero_priors_equal_none``
     - the same with zero priors and idle gaps
   * - ``pair_format_limits``
     - 120 pair vectors of ``format_limits`` coefficients with random layer orders and up to 72 random pairs, half of them with f up to 2^60 - 1 and priors at +-127 or random, so that e and A saturate (more than 100 times each)
   * - ``form_changes_after_drain``
     - one-stream and pair vectors in turn, the lanes drained at each change

``dv/unit/min_tracker/test_min_tracker.py`` drives ``gmd_min_tracker`` at ``NUM_STREAMS`` = 8 and 4 (``LANES`` 4 and 2):

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``mixed_vectors_full_rate``
     - 400 vectors, one every 4 cycles, 1 to 4 streams of mixed constellations, model and corner candidate sets, metrics near each other, tied, uniform over 40 bits and at the rails, random 1 / lambda_D and LLR scales 0, 1, 16 and 255
   * - ``random_gaps_and_dense_records``
     - idle cycles between rotations, then 1- and 2-stream vectors with a record every 2 cycles
   * - ``empty_partitions_64qam``
     - 64-QAM with ``counter_hyp`` clear on corner estimates, which empties partitions
   * - ``saturation_and_extremes``
     - metrics at the rails and uniform, which saturates the LLRs
   * - ``reset_in_traffic``
     - resets with rotations in flight, with half 1 pending and between vectors, then a vector from the first cycle after each reset
   * - ``priors_random_and_decisive``
     - 400 vectors with the soft stream's priors random, at +-127, small, or large and agreeing with or opposing the best candidate's bits, junk priors in the slots past 2c, scales 1, 16, 255 and random
   * - ``zero_priors_equal_none``
     - zero priors with gaps and a record every 2 cycles, where the model's LLRs must equal those without priors
   * - ``empty_partitions_with_agreeing_priors``
     - 64-QAM with ``counter_hyp`` clear on corner estimates with large agreeing priors or priors at +-127
   * - ``priors_with_wide_metrics``
     - D' uniform over 46 bits and at its rails, near and tied, with priors at the rails, random, agreeing and opposing
   * - ``pair_vectors_full_rate``
     - 300 pair vectors, one every 8 cycles, 2 to 4 streams of mixed constellations and random V-BLAST orders, model, corner and random pair sets, the metric styles above, scales 0 to 255 and ``ill`` on single rotations
   * - ``pair_priors_random_and_decisive``
     - 300 pair vectors with both soft streams' priors random, at +-127, small, or agreeing with or opposing the best pair, junk past 2c
   * - ``pair_zero_priors_equal_none``
     - 150 pair vectors with zero priors, where the model's LLRs must equal those without priors
   * - ``pair_empty_partitions``
     - 160 pair vectors of 16-QAM and 64-QAM with ``counter_hyp`` clear on corner estimates of both streams, half with agreeing or rail priors
   * - ``pair_model_packets``
     - 64 vectors of 8 preprocessed pair packets (2 to 4 streams), metrics from ``drsd_pair.pair_lane`` with and without priors, each record against ``drsd_pair.detect_pair``
   * - ``pair_wide_metrics_and_extremes``
     - 200 pair vectors with D' uniform over 46 bits, at its rails, tied and uniform over 40 bits, half with priors
   * - ``form_changes_after_drain``
     - runs of one-stream and pair vectors in turn, drained before each change
   * - ``pair_reset_in_traffic``
     - resets inside a pair rotation with records pending, with half 1 pending and between vectors, then pair vectors from the first cycle after each reset

All tests pass in both builds, and the checkers' assertions hold throughout.
The pair tests of the tracker require more than 20 one-sided bits of each soft stream, saturated, zero, inner and tied LLRs, empty slices, and more than 50 vectors of each stream count.
The one-stream tests of the tracker keep records at least 2 cycles apart, which the record queue needs.
The tests require every LLR case to occur (empty partition, saturated, zero, inside the range and tied minima) and e to saturate on some but not all candidates.
With priors they also require LLRs that the prior moves, bits whose LLR saturates without the prior but not with it (the clamp of L_D at 256), one-sided bits with a nonzero prior, A at its rails and D' beyond 40 bits.
``dv/unit/drsd_chain/test_drsd_chain.py`` runs the front end, the candidate generator, the SIC array and the minimum tracker together with all four checkers bound.
Its three tests compare every record half, tag and ``ill`` bit with the bit-true model of the same vector and priors, and check the cycle in which it leaves.

* ``packets_with_priors`` takes 9 preprocessed one-stream packets of 1 to 4 streams with 12 subcarriers and 2 symbols each, one without ``PRIOR`` and the others with priors from ``gmd_model.priors`` (random, agreeing with or opposing the transmitted bits, at +-127, or zero), against ``drsd.detect``.
* ``pair_packets`` takes 14 pair packets of the same size, 2 to 4 streams of QPSK, 16-QAM, 64-QAM and mixes, with ``COUNTER_HYP`` set and clear and every kind of prior, against ``drsd_pair.detect_pair``. Vectors come every 8 cycles, with a longer gap now and then.
* ``form_changes`` alternates 8 pair packets and 8 one-stream packets of 4 subcarriers and 2 symbols, each at its own full rate. The first vector of a new form is sent in the cycle after the last record half of the other form has left the tracker, or 1, 3 or 12 cycles later. The sequencer takes it no sooner than this, because it waits for that record to retire.

Half 0 of a one-stream record must leave 68 + N cycles after half 0 of its vector (35 + N - 1 in the front end, 8, 17 and 9).
Half 0 of a pair record must leave ``DET_FRONT_LATENCY`` + 4 (R - 1) + ``CAND_PAIR_LATENCY`` + 3 + 17 + 9 cycles after it, where R is the number of rotations, so 82 cycles at 2 streams and 86 at 3 and 4 with ``CAND_PAIR_LATENCY`` = 18.
The test reads ``CAND_PAIR_LATENCY`` from ``gmd_drsd_pkg``, and the other terms are fixed in the test.
Priors add no cycle.

.. list-table::
   :header-rows: 1

   * - test
     - record halves
     - stimulus figures the test requires
   * - ``packets_with_priors``
     - 432
     - 2,110 of 3,264 LLRs moved by the priors (more than 500), some saturated
   * - ``pair_packets``
     - 672 (96 vectors of 2 streams, 96 of 3, 144 of 4)
     - 1,163 of 4,800 LLRs moved by the priors (more than 500), some saturated, 450 counter-hypothesis pairs, a rotation with 11 conditional estimates
   * - ``form_changes``
     - 256
     - 15 changes of form

All three pass on commit 5b45d2b, whose units are those of main with pair mode (``python3 -m pytest -q -s dv/unit/drsd_chain/test_drsd_chain.py``, 137 s with the build).
With the metric of one x_a point raised by 2^26 in the model's pair lanes, on a copy of the test, both pair tests failed on LLR mismatches, so the comparison is not vacuous. A change of 1 LSB in D was not seen by any record, since it moves no 8-bit LLR.
Coverage, formal proofs and a gate-level simulation have not been run.

Synthesis
---------

``make synth-unit UNIT=gmd_sic_array`` and ``make synth-unit UNIT=gmd_min_tracker`` (large build) at the slow corner against 2.78 ns give, with pair mode:

.. list-table::
   :header-rows: 1

   * - figure
     - ``gmd_sic_array``
     - ``gmd_min_tracker``
   * - area
     - 87,114 um2, 30 % of it in registers
     - 16,553 um2, 22 % of it in registers
   * - cells
     - 631,629
     - 122,573
   * - registers
     - 88,407
     - 12,735
   * - RAM macros
     - 12 ``fakeregfile_32x46`` for the sideband ring
     - none
   * - worst setup slack, ideal clock
     - +815.8 ps
     - +1,068.6 ps
   * - period reached by the layout estimate
     - 1,096 ps
     - 1,454 ps

Before pair mode the same targets gave 88,198 um2, 643,003 cells, 87,383 registers, 7 macros, +931.2 ps and 1,063 ps for the array, and 8,372 um2, 61,771 cells, 7,161 registers, +1,300.4 ps and 1,396 ps for the tracker.
Before the priors the array measured 73,445 um2, 535,947 cells, 73,373 registers, 6 macros, +1,643.0 ps and 910 ps, and the tracker 7,302 um2, 53,993 cells, 6,213 registers, +1,255.8 ps and 1,253 ps.
The priors add 14,010 registers to the array. By the widths in the RTL, about 8,600 of them are the stages of the four prior tables, about 4,400 the prior pairs and the wider running D' of the 72 layer blocks, and about 1,500 the waits of L_A and f.

Pair mode roughly doubles the tracker, which now has 24 partition trees and LLR stages for 12 slots.
In the array it adds the second candidates held in each lane and five more sideband macros. The array's cells and area came out slightly below the earlier run although it gained 1,024 registers, and we have not looked into why.
The array's worst slack is on the products L_A x f of layer 3, whose priors come straight from the ``cand`` port and its 700 ps input delay, and the latest path of its estimate runs from the sideband RAM's read register to the ``metric`` port.
In the tracker the latest path of the estimate runs from the input register of the soft constellation into the first stage of a partition tree, and the slice merge in front of the difference stage is not on it.
Both units have far more slack than they need, but the rule of one stage per multiply and per add sets their depth.
An earlier version of the tracker, with three tree stages, measured 64,049 cells, 10,754 registers and 9,151 um2 by the same target.
Hold timing, layout and an equivalence check have not been run.
