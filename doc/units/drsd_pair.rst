DRSD pair mode
==============

A DRSD descriptor with ``PAIR`` set enumerates two soft streams in each rotation, so the ordered SIC resolves only the remaining streams.
This follows the DRSD chapter, Section 8.3.2.2, with a soft dimension of two.
A packet of 4 streams makes two rotations, each with one pair soft over the other pair's two hard layers, a packet of 3 streams makes two rotations, and a packet of 2 streams one rotation with no hard layer.
Pair mode reuses the permuted Cholesky unit, the front end, the 18 SIC lanes and the minimum tracker at half the DRSD rate, one vector every 8 cycles.
Everything this section does not state is as in the DRSD detector section, including the scaled system, the DRSD floor, the arithmetic and its formats, the LLR and the priors.

Pairs and layers
----------------

The inverter gives the V-BLAST order of the used streams, o_0 (strongest) to o_(N-1).
The pairing rule names the streams a, b, c and d from this order, and the rotations place them as follows, with the soft pair in layers 3 and 2.
Layer 3 holds the stream that is enumerated first, called b below whatever its name in the table.

.. list-table::
   :header-rows: 1

   * - streams
     - names
     - rotation 0, layers 3, 2 / hard
     - rotation 1, layers 3, 2 / hard
   * - 4
     - b = o_0, a = o_3, d = o_1, c = o_2
     - b, a / c, d
     - d, c / a, b
   * - 3
     - b = o_0, a = o_2, c = o_1
     - b, a / c
     - a, c / b
   * - 2
     - b = o_0, a = o_1
     - b, a / none
     - none

The hard streams of a rotation fill layer 1 and then layer 0 in V-BLAST order, so the stronger hard stream is resolved first, as in the other DRSD form.
Unused streams take the remaining low layers in index order (at 3 streams stream 3 is layer 0, at 2 streams streams 2 and 3 are layers 0 and 1).
Each stream takes its LLRs from the first rotation in which it is soft, so at 3 streams the LLRs of a come from rotation 0 and rotation 1 gives those of c only.

The rule pairs the strongest stream with the weakest and enumerates the stronger stream of a pair first. Rotation 1 at 3 streams is the exception, because a stays the stream that both rotations enumerate, so the weaker stream o_2 goes first there. The numerics study compared it with pairs of neighbours in the order and with the other order within a pair, and it made the fewest errors over the rho 0.7 BER grid at 2, 3 and 4 streams (Numerics study, "Pairing rule").

Preprocessing and state
-----------------------

The permuted Cholesky unit factors rotation 0 and, at 3 and 4 streams, rotation 1 with the permutation above, one rotation every 2 cycles, under the same floor, DRSD floor, clamp and flag rules and with the same arithmetic.
The stored ``ill`` bit is the OR of the inverter's flag, a clamped pivot of either rotation and the DRSD floor rule.
The state layout is the DRSD layout without change: rotation block r holds pair rotation r, and the blocks of rotations that the packet does not make (2 and 3, and 1 at 2 streams) are zero.
Its ``perm`` field gives the stream of each layer, so the detector needs no other field to tell the pair form, which comes with the descriptor.
A pair packet uses 2,449 of 2,560 bits in the large build and 1,937 of 2,048 in the small one, the same as the other form.
Preprocessing keeps 8 cycles per subcarrier, and state words of both forms leave at the fixed latency of every other mode.

Candidates
----------

For a rotation, b is the stream of layer 3 with c_b bits per axis and M_b points, and a the stream of layer 2 with c_a and M_a.
Points are integer level pairs x = (x_I, x_Q) in grid units as in the DRSD section, with the point index n = 2^c i_I + i_Q.

* The ranking of b orders b's points by the DRSD key (``(z_3I - g_3 x_I)^2 + (z_3Q - g_3 x_Q)^2``, ``|z_3I - g_3 x_I|``, n), smallest first.
* The conditional estimate of a given a point x_b is the SIC lane's t_2 for that point, t(x_b) = z_2 - rho_23 x_b with the complex product written out, t_I = z_2I - (rho_23I x_bI - rho_23Q x_bQ) and t_Q = z_2Q - (rho_23I x_bQ + rho_23Q x_bI), exact. The levels are odd and at most 7 in magnitude, so rho_23 x_b is a shift-and-add product.
* The ranking of a given x_b orders a's points by (``(t_I - g_2 x_I)^2 + (t_Q - g_2 x_Q)^2``, ``|t_I - g_2 x_I|``, n), smallest first.

The candidate set of the rotation is a set of pairs (x_b, x_a):

1. When both streams are QPSK, all 16 pairs, and nothing more.
2. Otherwise the base set: B is the first min(8, M_b) points of b's ranking, and for each x_b in B, A(x_b) is the first min(8, M_a) points of a's ranking given x_b. The base set holds the pairs (x_b, x_a) with x_a in A(x_b), at most 64.
3. With ``COUNTER_HYP`` set, for every bit slot k of b whose value is v in every pair of the base set, the pair of the first point x_b' of b's ranking whose slot k is not v and the first point of a's ranking given x_b'.
4. With ``COUNTER_HYP`` set, for every bit slot k of a whose value is v in every pair of the base set, the pair of the first point x_b0 of b's ranking and the first point of a's ranking given x_b0 whose slot k is not v.

A pair that two slots name is listed once.
A counter-hypothesis of b has x_b' outside B and one of a has an x_a that no base pair has, so neither repeats a base pair and the two kinds never meet.
Eight nearest points leave at most three bit slots of a stream with one value (at 64-QAM an estimate at (19, 0) in grid units takes the whole column of I = 7), so a rotation has at most 6 counter-hypotheses and at most 70 pairs.
A rotation needs the conditional estimates of the points in B and of up to three points x_b', at most 11, and two QPSK streams need none.
Bit slots follow the record order of the interface section, I axis MSB first, then Q.

The order of the pairs and their spread over the rotation's 4 cycles are the candidate generator's, and nothing after it depends on them.
The ranking must come out exactly as defined, also for estimates far outside the constellation and for g = 0, where every distance ties and the point index decides.

SIC lanes and LLRs
------------------

A lane takes one pair, places x_b on layer 3 and x_a on layer 2, and back-substitutes the used hard layers from layer 1 downwards with slicing, exactly as in the other form.
Layer 2's term is that of a hard layer with its decision replaced by x_a, e_2 = sat_24(t_2 - g_2 x_a) with t_2 = z_2 - rho_23 x_b, so the metric D and with ``PRIOR`` the augmented metric D' are the sums of the DRSD section over every used layer.
The prior terms come from the level of each layer, x_b and x_a included, as in the DRSD section's "Priors".

For every bit slot of the two soft streams the minimum tracker keeps D'0 and D'1 over all pairs of the rotation, up to 24 minima over 12 slots, and forms each LLR, extrinsic with ``PRIOR``, with the rules and arithmetic of the DRSD section.
With ``COUNTER_HYP`` set and at QPSK pairs every slot has both partitions.
With ``COUNTER_HYP`` clear a slot can have one empty partition at 16-QAM or 64-QAM, and it gets the full-scale LLR of the DRSD section.
Candidate selection and slicing stay prior-free.
The record's ``ill`` is the OR over its rotations, as in the other form.

Exhaustive reference
--------------------

With the full pair set, all M_b M_a pairs (a model option, not a hardware mode), and 2 streams, a rotation has no hard layer and the minima are taken over every transmit vector.
Float64 DRSD with pairs then equals brute-force max-log on ``||y_n - H_n x||^2 / lambda_D``, with and without priors, on every subcarrier whose pivots were not clamped, and the model checks this on itself.

Rates and latency
-----------------

The sequencer takes a pair vector at most once every 8 cycles and passes it to the DRSD datapath as two state words on consecutive cycles like the other form.
The front end puts rotation r of a pair vector whose half 0 is on ``det`` in cycle t on ``rot`` in cycle t + ``DET_FRONT_LATENCY`` + 4r, so a rotation has the lanes for 4 cycles, 72 slots.
The candidate generator sends each pair rotation as 4 consecutive slices of up to 18 pairs, slice 0 ``CAND_PAIR_LATENCY`` cycles after the rotation, and the SIC array and the minimum tracker keep their latencies per slice.
The minimum tracker forms a rotation's LLRs after its last slice and completes the record after the last slice of the vector's last rotation.

The two DRSD forms are separate paths for the sequencer's in-flight rule, so a change of form waits until the DRSD records in flight have retired, as a change of mode does.
Without this wait a pair vector and the next one-stream vector would meet in the lanes and the minimum tracker, or the later record would overtake the earlier one.

Tests
-----

The unit tests of the changed units check them against the bit-true model of pair mode (``gmd_model.drsd_pair``).
The candidate generator's pair path is also checked against a brute-force ranking of every point over a dense grid of estimates, far outside the constellation included.
Verification lists the top-level tests and the figures.
