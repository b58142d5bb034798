Design review
=============

The plan was reviewed twice by reviewers who had no part in it and had only the requirements and the plan.
They worked concrete cases through it and reported the faults below, each with its failing case.
Every fix is in the specification, and the last column names the test or run that covers it.
A test named here is in ``make test`` unless the row says otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - DR-01
     - high
     - Discarding up to ``tlast`` took the next packet's ``tlast``, so an ABORT.DET after packet N's last vector discarded all of N+1, and a lost channel ``tlast`` hung the block.
     - Both streams are framed by descriptor counts, ``tlast`` is only checked, and an abort discards by count and nothing once the packet's input is complete.
     - top-level ``framing``, ``abort_det_after_last_vector``, ``abort_pre_mid_packet``
   * - DR-02
     - high
     - Vectors discarded by an abort produced no record (2x2, 4 vectors, ABORT.DET after the first gave one record).
     - A discarded vector yields an erasure record of the packet's length through the erasure path under the same credits.
     - top-level scoreboard counts one record per vector in every test, ``gmd_top_chk``
   * - DR-03
     - high
     - Eight unread completions and a ninth packet completing had nowhere to put its outcome.
     - A packet starts only while unread completions plus started packets are fewer than 8.
     - top-level ``completion_backlog``, job control unit test
   * - DR-04
     - high
     - The mode-change hold was per packet pair, so an MMSE packet could overtake a DRSD tail across a drain.
     - The sequencer counts records in flight per path and feeds one path only while the others are empty.
     - detection sequencer unit test, top-level ``drain_then_other_size``
   * - DR-05
     - high
     - The permuted Cholesky unit had no pivot floor, so duplicated columns at sigma^2 near zero gave full-confidence LLRs of random sign.
     - Cholesky pivots get the same regularization as the inverter's, and the DRSD floor keeps every pivot at or above lambda_D. The ill-conditioning flag has one definition in both modes (Interface), and a clamped pivot of either unit sets it.
     - model ``test_duplicated_columns_hit_the_pivot_floor`` and ``test_ill_flag.py`` (every subcarrier of duplicated and dependent columns flagged in DRSD mode), Cholesky unit test ``corner_channels``, top-level ``drsd_corner_channels`` bit-exact
   * - DR-06
     - high
     - The block exponent e was applied to H and lost, so sigma^2 was added 4^e too weak and G came out scaled by 2^-e.
     - e travels with the subcarrier, lambda = max(4^e sigma^2, floor) is added to P, and e enters G's row exponents.
     - inverter unit test and top-level ``corner_channels`` at 1, 0.2 and 0.01 of full scale
   * - DR-07
     - high
     - The regularized R made the SIC lanes measure ||y - Hx||^2 + sigma^2 ||x||^2 instead of D of (8.20).
     - Each layer subtracts sigma^2 \|x_i\|^2, and the invariant is the requirements' own.
     - model ``test_exhaustive_drsd_equals_brute_force_maxlog`` and ``test_invariant_on_study_channels``, SIC unit test bit-exact against the model
   * - DR-08
     - medium
     - Identity padding only below four streams put sigma^2 pivots into E at 6 streams and cost about 0.7 dB.
     - Every unused stream is padded with 1.0 at P's scale, and padded pivots are excluded from the clamp and the flag.
     - inverter unit test, top-level ``corner_channels`` with 5, 6 and 7 streams at 35 dB
   * - DR-09
     - medium
     - The bank was freed at its last record, leaving a gap per packet.
     - The bank is freed at its last state read, and S_min packets of 5 symbols at 1,024 subcarriers run without a gap.
     - top-level ``throughput``
   * - DR-10
     - medium
     - The 4x4 block of nearest levels is not the 16 nearest points.
     - The candidate generator takes the Euclidean 16 nearest with a stated tie rule.
     - model ``test_64qam_candidates_against_brute_force``, candidate generator unit test ``sweep_64qam``
   * - DR-11
     - high
     - At 64-QAM the lanes never see all 64 points, so sign agreement with full sets cannot be measured there.
     - None in hardware. Sign agreement is measured at QPSK and 16-QAM and the cut set's agreement is reported at 64-QAM.
     - top-level ``drsd_accuracy``, model ``test_cut_set_agreement``
   * - DR-12
     - medium
     - 32 complex multipliers covered G y only, while whitening and bias removal needed 32 more real multipliers.
     - Whitening is folded into the stored G, and bias removal has its own real multipliers.
     - linear detector unit test, top-level ``throughput``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - DR-13
     - high
     - Two 16-QAM streams with identical columns, sigma^2 = 1e-6 and a floor of 1e-4: replacing the low pivot by the floor reported 20 dB SINR for streams that interfere at equal power, so the decoder got confident wrong bits.
     - lambda = max(4^e sigma^2, REG_FLOOR) is added to P's diagonal and used for bias and SINR, and the pivot clamp only guards rounding. The flag marks a subcarrier with a stream whose noise enhancement P_kk [P^-1]_kk reaches 2^ILL_SHIFT. Two equal columns give about \|\|h\|\|^2 / (2 lambda), which reaches 2^10 when lambda is more than 33 dB below the column energy, so the review's case, at about 5,000, is flagged at the reset value, and its stored SINR near 0 dB keeps its LLRs small as well.
     - model ``test_duplicated_columns_report_no_false_confidence`` (the review's case, stored SINR near 0 dB) and ``test_ill_flag.py`` (every subcarrier of equal columns flagged with the noise at its floor and at 60 dB), inverter unit test ``rank_deficient``, top-level ``corner_channels`` bit-exact against the model and ``dv/top/test_ill.py`` (every corner subcarrier flagged)
   * - DR-14
     - high
     - A packet aborted while filling became a drain, but the next packet overwrote the bank's shadow descriptor, so the drain discarded the wrong number of vectors.
     - Every started packet's descriptor is held in its detection-order entry, and drains never read a bank.
     - top-level ``drain_then_other_size``
   * - DR-15
     - high
     - An ABORT.DET written for packet A after A finished acted on packet B, which had started draining meanwhile.
     - The abort carries the packet ID and acts only when that packet is in the named stage, otherwise it sets ``ABORT_MISS``. IDs of outstanding packets must be unique.
     - top-level ``abort_stale_id``, job control unit test

DRSD review
-----------

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - DR-16
     - high
     - The stored R and matched-filter rows resolve about 2^-15 of P's largest diagonal, while the metric is divided by lambda, which can be 2^-20 of it. Two 16-QAM streams with h1 = h0 + delta, delta orthogonal to h0, \|\|delta\|\|^2 = 10 lambda and no noise gave an MSB LLR of +5 where float64 max-log gives -4, on an unflagged subcarrier.
     - The DRSD floor lambda_D = max(lambda, P_max 2^-16) is added to P before the Cholesky unit and used in the metric and the LLR scale, in the bit-true and float64 models alike. A subcarrier whose lambda_D exceeds lambda x 2^ILL_SHIFT is flagged (rule 3 of the ill-conditioning flag).
     - model ``test_dr16_channel_has_no_confident_wrong_sign`` and ``test_floor_shift_on_the_dr16_channel``, Cholesky unit test ``corner_channels``, top-level ``dr16_channel_end_to_end``
   * - DR-17
     - medium
     - DRSD and MMSE state words reached the one write port at different offsets, so a DRSD packet next to an MMSE packet could write two words in one cycle.
     - State words leave the inverter at one offset in both modes, the MMSE words waiting for the DRSD path, and the inverter checker asserts the spacing and the offset.
     - chain test ``dv/unit/pre_chain`` ``modes_back_to_back`` and ``drsd_ring_reuse`` in both builds, every state word against the model, inverter unit test ``modes_back_to_back``, top-level ``mode_changes``
   * - DR-18
     - low
     - Slicing the biased estimate t_i / r_ii pulls outer 16- and 64-QAM levels inward.
     - The hard layers slice the unbiased estimate. The numerics study found fewer bit errors with it than with the biased estimate at all six points it compared.
     - numerics study (DRSD, slicing), model ``dv/model/test_drsd_ber.py``, top-level ``drsd_ber_against_mmse_*``

DRSD numerics review
--------------------

A code review of the DRSD units looked for the places where their LLRs leave float64 at the edges of the dynamic range.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - DR-19
     - high
     - One antenna 8 times stronger and the others 8 or 16 times weaker at 30 and 35 dB, 4 streams of 16-QAM: one exponent per rotation over 16-bit mantissas kept a few bits on the weak layers, and 7 and 40 of 3,072 confident LLRs had the wrong sign on unflagged subcarriers.
     - The stored factor keeps 20-bit mantissas under one exponent per rotation and no stored 1 / r_ii, which the front end forms from r_ii with four Newton-Raphson reciprocals, and the forward substitution works at 22 fraction bits. A per-row exponent was studied and gains nothing, because the errors sit in the large row 0 (numerics study, stored factor).
     - model ``test_one_antenna_grid_has_no_confident_wrong_sign_unflagged`` (36 points, all pass at the reset ``ILL_SHIFT``) and ``test_one_antenna_grid_agreement`` (36 points, 7 listed known failures), ``test_corner_has_no_confident_wrong_sign_unflagged``, unit tests ``dv/unit/perm_chol`` and ``dv/unit/drsd_front``, top-level ``one_antenna_corner`` (no confident wrong sign on an unflagged subcarrier in either build)
   * - DR-20
     - medium
     - Every rotation took the hard layers in the V-BLAST order of the full channel, and DRSD made more bit errors than MMSE at low SNR on rho 0.7 4x4 channels.
     - None in hardware. The per-rotation order of the reduced problem (one step and sequential) changes the failing points by less than 1 %, and exhaustive max-log is itself worse than MMSE at three of the four (numerics study, hard-layer order and BER grid).
     - model ``dv/model/test_drsd_order.py`` and ``dv/model/test_drsd_ber.py`` (18 points, 4 listed known failures), top-level ``drsd_ber_against_mmse_*`` (9 points, 3 listed known failures)
   * - DR-21
     - medium
     - A DRSD subcarrier was flagged whenever one stream's unbiased SINR was low, because every stream is the last layer of one rotation, while MMSE flagged only from the pivots of its own elimination order, so one channel got different flags in the two modes.
     - One flag for both modes: a stream whose noise enhancement P_kk [P^-1]_kk reaches 2^ILL_SHIFT, from the P and the inverse that the inverter forms in both modes, a clamped pivot, or in DRSD mode a floor that binds by more than the threshold (interface section).
     - model ``test_ill_flag.py`` and ``test_mmse_and_drsd_flags_agree_without_the_floor``, inverter and post-processing unit tests, top-level ``flag_equality`` in both builds
   * - DR-22
     - medium
     - On the DR-16 channel the floor flagged every subcarrier, so the check for confident wrong signs on unflagged subcarriers covered no bit.
     - The channel's family is swept across the flag threshold, so the floor is active on unflagged subcarriers, and the test asserts a minimum number of checked bits.
     - top-level ``dr16_family_sweep`` (at least 5,000 bits against each reference)
   * - DR-23
     - low
     - The candidate generator dropped any counter-hypothesis beyond the second without a trace.
     - The checker asserts that at most two label bits are shared by the 16 nearest and that every counter-hypothesis is new and opposes one of them, and the model shows that no reachable staircase needs more than 18 candidates.
     - ``gmd_cand_gen_chk`` with its own test ``dv/unit/cand_gen/test_cand_gen_chk.py``, model ``test_every_staircase_leaves_at_most_two_counter_hypotheses`` and ``test_model_candidates_on_every_reached_staircase``
   * - DR-24
     - low
     - With lambda = 0 and P = 0 the Cholesky unit, the model and the specification stored three different r_exp.
     - An all-zero factor stores r_exp = -32 in all three. Ingest raises every noise variance to its floor, so a zero channel with ``REG_FLOOR`` at 0 gives e = 15 and lambda = 4, so P = lambda I, whose noise enhancement is 1, and the subcarrier is unflagged with all LLRs zero.
     - Cholesky unit test ``zero_channel``, top-level ``zero_subcarriers`` in both modes and builds

Conditioning rule review
------------------------

A review of the ill-conditioning flag's first rule, once it measured noise enhancement, asked how many subcarriers of ordinary channels each threshold marks.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - DR-25
     - medium
     - A stream of an i.i.d. N x N channel at high SNR exceeds a noise enhancement T with probability near 1 - (1 - 1/T)^(N-1), which is 5.3 % per stream at N = 8 and T = 128. With a 3-bit ``ILL_SHIFT`` the largest threshold is 128, so at high SNR up to 43 % of the subcarriers of an 8x8 channel (eight streams of 5.3 % each) would still be flagged.
     - ``ILL_SHIFT`` widens to 4 bits with a reset value of 10 from the numerics study, and the specification states the share of subcarriers flagged at that value (numerics study, ill-conditioning threshold).
     - model ``dv/model/test_ill_flag.py`` and top-level ``dv/top/test_ill.py`` (the share flagged at the reset value on i.i.d. and rho 0.7 channels at 8x8, 4x4 and 4 streams on 8 antennas, at 10 and 35 dB, and every subcarrier of the corner channels flagged)

A priori input review
---------------------

The plan for a priori LLR input (retained chains, repasses, the prior stream, DRSD with priors and the MMSE path with priors) was reviewed before its specification was written.
DR-30 to DR-32 are the review's budget findings on the MMSE path with priors.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - DR-26
     - high
     - A retained packet A (bank 0) has a repass A' without ``KEEP`` queued, and a new packet C waits at the head for a bank. A release of A frees bank 0 and C fills it, so A' reads C's state or counts its vectors with C's shape and misframes every later packet. ABORT.PRE of A with A' queued and ABORT.DET of A' while A'' (``KEEP``) waits do the same. A release of A while a pass reads it, followed by an abort of that pass, leaves a retained bank that no chain owns, and the next new packet waits for a bank forever.
     - A chain is named by its first pass's ID. A repass's queue entry carries the chain's shape from the push. Each chain counts its queued and running passes. A release turns every queued pass of the chain into a drain in the same cycle and frees the bank once no pass runs, and an aborted running pass of a released chain frees the bank instead of retaining it. A first pass is refused while two chains are open and neither has its end queued or is released, counted from the chain slots (registers, "Retained chains and repasses").
     - top-level ``release_with_repass_queued``, ``abort_pre_with_repass_queued``, ``abort_det_of_queued_repass``, ``release_during_pass_then_abort`` and ``two_chains_open`` in both builds, each with every later packet bit-exact under a cycle watchdog; job control unit tests ``release_with_repass_queued``, ``abort_pre_of_first_pass``, ``abort_det_of_repasses``, ``release_while_read_then_abort``, ``two_chains_open`` and the same-cycle tests; ``make formal`` task ``banks_kind`` (chain counts, retained bank ownership, no bank written while read, and the head's way out, with APB free) and ``chains_cover``
   * - DR-27
     - high
     - A retained packet's ID is free once its completion is read. A second packet with ``KEEP`` reuses ID 5, both banks hold chains named 5, and a repass of 5 reads either bank.
     - The chain's name stays outstanding while the chain is open, so a push that reuses it is refused, and a repass must name an open chain that is not released and has no end queued.
     - top-level ``chain_refusals`` (reuse of a retained pass's ID, a repass of a closed chain, a repass after the end is queued, each with ``DESC_ERR`` and ``CHAIN_ERR``), job control unit test ``chain_refusals``, ``make formal`` helper ``helper_ids_unique``
   * - DR-28
     - medium
     - With ``tlast`` on every prior record, a record lost upstream shifts every later vector of the pass and of the next pass onto the wrong priors, and every record still ends with ``tlast``, so nothing is reported.
     - ``tlast`` marks the last beat of a pass's priors and is checked like the vector stream's, with ``PRIOR_FRAME``, ``FRAME_ID.PRIOR_ID`` and ``CMPL0.PRIOR_FRAME``, and the block realigns at the pass boundary (Interface, "Prior stream").
     - top-level ``prior_record_dropped_and_added`` and ``prior_tlast_one_beat_early`` in both builds (status, ID and completion bit checked, and the next pass bit-exact after a lost or added record), sequencer unit test ``prior_tlast_faults``
   * - DR-29
     - medium
     - 64-QAM soft stream without counter-hypotheses, estimate at (+5, 0): the first I bit is 1 on every candidate, so L_D = -127. Clipping before subtracting the prior gives -27 for L_A = -100 and 0 for L_A = -127, so the extrinsic vanishes exactly when channel and decoder agree.
     - A bit with a missing partition reports the full-scale extrinsic of the present side's sign whatever its prior, and L_D is held to [-256, 256] before the subtraction on every other bit (DRSD detector, "Priors").
     - model ``test_agreeing_priors_keep_the_full_scale_extrinsic`` and ``test_extrinsic_keeps_the_prior_beyond_the_output_range``, minimum tracker unit tests with priors and the checker's ``one_sided_full_scale``, top-level ``prior_empty_partition`` in both builds (every bit with a missing partition reads +-127 under agreeing, disagreeing and saturated priors)
   * - DR-30
     - medium
     - The large MMSE state is 2,473 bits, so lambda [P^-1]'s upper triangle (28 complex entries) and each stream's filtered noise do not fit the 2,560 bits of a subcarrier beside 16-bit G.
     - G mantissas are 12 bits, the stored SINR gives way to the filtered noise N_k, and the coupling terms are 10-bit mantissas with one shift per subcarrier, 2,529 bits in all (Microarchitecture, "MMSE state"). The SINR is formed per vector, and every MMSE packet uses this layout and datapath.
     - top-level ``accuracy`` (the first release's SINR and LLR targets on the new layout) and ``mmse_prior_accuracy`` in both builds, model ``test_wordlength.py`` and the numerics study's stored word lengths, inverter unit test (coupling terms and N_k against float64 lambda P^-1)
   * - DR-31
     - medium
     - Stream k of either half needs coupling terms from both state words, and word 1 arrives a cycle after word 0, so half 0 cannot finish from its own word.
     - Each word holds the pairs within its half and half of the cross pairs, and the linear detector holds word 0's coupling block until word 1 arrives (Linear detector, "Latency"). ``LIN_LATENCY`` is 40 and the output buffer and credits grow to 128 beats to keep the longer path at full rate.
     - linear detector unit tests ``full_rate`` and ``coupling_shift_ends`` at 8/8, 4/4 and 2/2, the checker's soft-symbol timing assertion, top-level ``throughput`` and ``mmse_prior_throughput`` in both builds
   * - DR-32
     - medium
     - A tanh table indexed by the 8-bit prior depends on the pass's LLR scale, and the soft symbols need about 90 real products per cycle at 1024-QAM.
     - The priors are brought to natural units by the reciprocal R_ls of the pass's scale, and constant tables of tanh, sech^2 and tanh^2 are indexed by the natural magnitude, exactly at a scale of 1.0. Mean and variance follow from the Gray code's product form with the variance a sum of non-negative terms, so zero priors give x_bar = 0 and v = 1.0 exactly (Soft-symbol unit).
     - soft-symbol unit tests ``every_constellation``, ``zero_priors``, ``saturated_priors`` and ``float_agreement`` at LLR scales 1, 16, 255 and random, model ``test_soft_sym.py``, linear detector unit test ``zero_priors_equal_no_priors``

Pair mode review
----------------

The plan for DRSD pair mode (two soft streams per rotation) was reviewed before its specification was written.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - DR-33
     - high
     - The in-flight rule counted both DRSD forms as one path, so nothing drained when a packet changed form. A pair vector followed by the next packet's one-stream vector then fails in two ways. When the pair latency is 1 to 7 cycles above the one-stream latency, the pair vector's second rotation and the one-stream vector are in the SIC lanes together and their minima mix. At 8 cycles or more the one-stream record leaves ahead of the pair record.
     - The two DRSD forms are separate paths for the in-flight rule, so a change of form waits until the DRSD records in flight have retired (Detection sequencer, "Credits and paths"), and the formal ordering proof takes both forms.
     - top-level ``pair_mode_orders`` in both builds (pair, one-stream DRSD and MMSE packets back to back in every order, with priors and repasses among them, every record bit-exact and in order, ``dv/top/test_pair.py``); sequencer unit tests ``pair_slower_form_changes``, ``pair_faster_form_changes`` and ``pair_abort_mid_packet`` (``dv/unit/det_seq/test_det_seq.py``) at 8, 4 and 2 streams, with the checker's ``form_change_on_idle_path``; ``make formal`` task ``seq_kind`` (``take_on_idle_paths`` with the form of the DRSD records owed, ``output_tag`` with ``pair``) and ``seq_cover`` (``pair_waits_for_one_stream``, ``one_stream_after_pair``)
   * - DR-34
     - medium
     - The plan assumed that the eight nearest points of a stream span two levels on each axis. At 64-QAM an estimate at (19, 0) takes the whole column I = +7, whose farthest point is at d^2 = 193 while the next point, (5, 1), is at 197. All three I bits of the stream then have one value, and with two counter-hypothesis slots per axis one of them is dropped and its bit gets a full-scale LLR.
     - At most three bit slots of a stream, six of a pair, have one value over the base set, so a rotation has at most 6 counter-hypotheses and at most 70 pairs (``MAX_PAIR_CANDS``) (DRSD pair mode, "Candidates").
     - model ``test_dr34_whole_column_of_b``, ``test_dr34_counter_hypotheses_of_b_only`` and ``test_candidate_set_sizes`` (``dv/model/test_drsd_pair.py``); candidate generator unit tests ``pair_dense_grid`` (far points such as (19, 0) with ``counter_hyp`` set) and ``pair_random_mixes`` (``dv/unit/cand_gen/test_cand_pair.py``) with the checker's ``out_pair_count`` and ``out_pair_counter_hyp_covers``; eight-nearest engine test ``dense_grid`` (``dv/unit/cand_gen/test_cand_pair_near.py``)
   * - DR-35
     - medium
     - A counter-hypothesis for a bit of b needs the estimate of a given a point outside b's eight nearest. A 64-QAM estimate at (7.5, 4) keeps I in {5, 7} and Q in {1, 3, 5, 7}, which leaves three bits of b with one value, so a rotation needs 11 conditional estimates in its 4 cycles instead of 8.
     - The candidate generator forms up to 11 conditional estimates per rotation (``PAIR_COND_EST``), three per cycle (DRSD front end and candidate generator, "Conditional estimates").
     - top-level ``pair_throughput`` in both builds (4 streams of 64-QAM with estimates near edges and corners, with and without priors, 8.000 cycles per vector, ``dv/top/test_pair.py``); model ``test_dr35_eleven_conditional_estimates`` (``dv/model/test_drsd_pair.py``); candidate generator unit tests ``pair_back_to_back`` (600 rotations every 4 cycles, most with 11 conditional estimates, slices without a gap) and ``pair_dense_grid`` (``dv/unit/cand_gen/test_cand_pair.py``)
