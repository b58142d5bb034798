Verification
============

We verify the block against one transaction-level reference model written from this specification by engineers who did not read the RTL.
The model has a bit-true mode, which gives the exact stored state and LLR records, and a float64 mode, which is the theory the accuracy targets are measured against.
Where the model and the RTL disagree, the specification decides which one is fixed.

Levels
------

.. list-table::
   :header-rows: 1

   * - level
     - where
     - what it checks
   * - model self-tests
     - ``dv/model/test_*.py``
     - constellations and bit order, per-axis max-log against brute force, block floating point, P times its bit-true inverse within the stated residual, float64 MMSE against a direct solve, packet-level rules
   * - word-length study
     - ``dv/model/test_wordlength.py``
     - the bit-true model against float64 on the SINR and LLR targets, see the numerics study
   * - LDPC code and IDD loop
     - ``dv/model/test_ldpc.py``
     - the testbench code's checks on a few hundred codewords, decoding of clean and noisy words, and the two-pass loop at each IDD point with its first-pass coded BER in range, see the numerics study
   * - ill-conditioning threshold
     - ``dv/model/test_ill_flag.py``
     - the reset value of ``ILL_SHIFT`` against the corner channels and the i.i.d. grid at 10 and 35 dB, the flag against float64 P_kk [P^-1]_kk on the corners and the accuracy grid at every value, MMSE and DRSD flags alike where the DRSD floor does not bind, see the numerics study
   * - weak streams
     - ``dv/model/test_weak_stream.py``
     - a stream with gain far below the regularization floor, against float64 MMSE at lambda = ``REG_FLOOR`` with each antenna's own noise: a two-stream packet given as port words (``REG_FLOOR`` 1.0, noise 2^-19, weak SINR 4) in both builds, and a weak stream at SINR 1/4 to 100 beside strong streams on other antennas, QPSK and 16-QAM, ``REG_FLOOR`` 2^-12 to 4 - 2^-30 and noise 2^-28, 2^-19 and 2^-14, orthogonal and coupled, without priors, with random priors and with saturated priors on the strong streams. Every weak-stream LLR must lie within 1.5 + \|LLR\| / 16 of float64, and no vector may give the weak stream an SINR of zero or the largest value or set ``ill``. 20 of the 28 sweep settings are known failures: every setting at noise 2^-28, where the weak column is below the step of P's 24-bit blocks, ``REG_FLOOR`` 1 and 4 - 2^-30 at noise 2^-19, where mu_k is a few steps of lambda [P^-1]_kk, and 8 coupled settings, where the weak stream's coupling terms fall below the 10-bit step that the strong pairs set
   * - unit tests
     - ``dv/unit/<unit>/``
     - each unit against the bit-true model at 8/8, 4/4 and 2/2, with random gaps, full rate, corner values, reset in traffic and the first cycle after reset
   * - top-level tests
     - ``dv/top/test_top.py`` (MMSE), ``dv/top/test_drsd.py`` (DRSD and mode changes), ``dv/top/test_drsd_corners.py`` (flags and DRSD corners), ``dv/top/test_ill.py`` (ill-conditioning flag), ``dv/top/test_chain.py`` (retained chains, repasses, releases, prior framing), ``dv/top/test_prior.py`` (DRSD and MMSE with priors), ``dv/top/test_idd.py`` (detection and decoding loop), ``dv/top/test_cover.py`` (shapes, abort phases, full detection order, chain rule corners, a drained end), ``dv/top/test_prior_frame.py`` (prior framing on two-beat MMSE records), ``dv/top/test_ill_count.py`` (``ILL_COUNT`` of drained and aborted first passes), ``dv/top/test_zero_gain.py`` (MMSE streams without gain), ``dv/top/test_zero_gain_drsd.py`` (zero-gain streams in both DRSD forms), ``dv/top/test_weak_stream.py`` (weak streams under a binding regularization floor)
     - ``gmd_top`` in the large and small builds against the model, every record bit for bit, throughput and accuracy targets, descriptor errors, framing, aborts and reset
   * - bound checkers
     - ``dv/checkers/``
     - concurrent assertions on every handshake, FIFO and invariant, bound into every simulation, and the top-level cover points of ``gmd_top_cov.sv``
   * - formal proofs
     - ``dv/formal/``
     - record order and count, a progress bound with and without priors, bank ownership and the chain rules at 2 RX and 2 streams, each proved for input sequences of any length by k-induction (``make formal``)
   * - mutants
     - ``dv/mutants/``
     - 47 deliberate one-line RTL faults, each applied to a copy of ``rtl/`` and run against the unit test named in its row or proved equivalent

Every simulation starts its flops from random values (``--x-initial unique``) and checks assertions.
Channels, symbols and noise come from generators seeded by readable names, so every run is repeatable.

Start values and seeds
~~~~~~~~~~~~~~~~~~~~~~

``GMD_SEED`` sets the seed of the random flop start values and of cocotb (1 by default).
The stimulus keeps its named seeds, so another seed changes only the state the block starts from.

Every bound checker ignores its first clock edge and starts judging once a later edge has sampled its own ``rst_n`` low.
The simulator keeps a separate copy of ``clk`` in some modules, each with a random start value.
At 0 ns such a copy can rise in one module while the others do not, so that module takes an edge on start values that the rest of the block never clocked.
The inverter's checkers also see the inverter's registered reset, which holds a random value until the first edge of the running clock.
Arming on the first edge that samples ``rst_n`` low was not enough, because with seeds 2 and 10 a checker armed on its lone edge at 0 ns and then judged the first edge of the running clock.

Once armed, a checker judges every edge with ``rst_n`` high, as before.
The properties that check reset itself (``quiet_in_reset``, ``pready_low_after_reset``, ``ready_low_in_reset``) skip only the first edge.
The arming block is written out in each of the 22 checkers, so that it counts the edges of the clock that the checker's own blocks see. A shared submodule was not tried, because its copy of the clock could start apart from the checker's in the same way.
A testbench must therefore start with ``rst_n`` low for at least two edges, the interface minimum, or its checkers never arm.
Every unit testbench and the top-level environment hold it for three edges or more.

``dv/top/test_seed.py`` runs ``reset_when_idle`` at seeds 2, 5 and 10 in both builds as part of ``make test``, so other seeds are exercised in every CI run.
The other items run at ``GMD_SEED``.

We ran the following without coverage, each row as its pytest items with ``GMD_SEED`` set (for example ``GMD_SEED=5 python3 -m pytest -q "dv/top/test_top.py::test_top_small[reset_when_idle]"``).
The rows before the change ran the same cocotb tests on models built from the checkers as they were.

.. list-table::
   :header-rows: 1

   * - run
     - seeds
     - result
   * - ``reset_when_idle`` in the small build, checkers before the change
     - 1 to 10
     - 3 passed (1, 6, 9), 7 failed on a checker at 0 ns or at the first edge after it, in ``gmd_ldl_core_chk``, ``gmd_inv_post_chk``, ``gmd_llr_assembler_chk``, ``gmd_job_ctrl_chk`` and ``gmd_fifo_chk``
   * - ``dv/unit/ldl_core``, checkers before the change
     - 1 to 10
     - 9 passed, seed 10 failed on ``response_tag`` at 0 ns
   * - ``reset_when_idle`` in each build
     - 1 to 10
     - 20 of 20 passed
   * - ``dv/unit/ldl_core``
     - 1 to 10
     - 10 of 10 passed
   * - ``descriptor_errors``, ``framing``, ``reset_mid_traffic``, ``abort_det_mid_packet``, ``drsd_short_packets``, ``drsd_reset_mid_traffic``, ``reset_mid_repass``, ``pair_descriptor_rules`` and ``mmse_prior_bit_exact`` in each build
     - 5 and 9
     - 36 of 36 passed, 18 items at each seed
   * - ``dv/unit`` items of ``cand_gen`` (checker harness), ``fifo``, ``inv_gnorm``, ``inv_post``, ``job_ctrl`` (small), ``state_mem``, ``llr_assembler`` (4), ``ingest``, ``gram`` and ``demapper`` (4)
     - 1
     - 35 of 35 passed
   * - ``make test-event`` (``dv/top/test_top.py``, small build, event-driven simulator)
     - cocotb seed 1
     - 17 of 17 passed

To show that the armed checkers still fire after reset, we ran two faults on copies of ``rtl/``.
With ``rsp_valid`` of ``gmd_ldl_core`` taken one stage early, ``dv/unit/ldl_core`` at seed 5 stopped on ``response_matches_request`` after its first request.
With the reset of ``pready`` in ``gmd_apb_regs`` removed, ``dv/unit/job_ctrl`` in the small build at seed 5 stopped on ``pready_low_after_reset`` during its first reset.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``back_to_back``
     - packets back to back with random gaps on both inputs and random backpressure
     - records bit-exact, one per vector, banks overlap
   * - ``throughput``
     - 5-symbol 1,024-subcarrier packets back to back, output never stalled
     - one vector per 2 cycles at 8 streams, no output gap across packets, one subcarrier per 8 cycles in preprocessing
   * - ``accuracy``
     - i.i.d. and rho 0.7 channels, 10 to 35 dB, 2,000 vectors per point
     - SINR of the RTL's unbiased estimates within 0.3 dB of float64 MMSE, LLR sign agreement of at least 99.9 % on bits with float LLR magnitude above 2
   * - ``streams_and_constellations``
     - 1 to 8 streams, QPSK and 1024-QAM in one packet
     - records bit-exact
   * - ``corner_channels``
     - rank-deficient H with sigma^2 near zero, one antenna at full scale, subcarriers at 1, 0.2 and 0.01 of full scale, 5 to 7 streams at 35 dB
     - records bit-exact, flags in records and completions
   * - ``descriptor_errors``, ``queue_overflow``, ``completion_backlog``
     - every illegal field, duplicate IDs, a full queue, 12 packets with completions unread
     - status bits, nothing claimed, outcomes read back in order
   * - ``framing``
     - missing, early and late ``tlast`` on both streams
     - framing status with the packet ID, the next packet bit-exact
   * - ``abort_*``, ``drain_then_other_size``
     - ABORT.DET after the last vector under held backpressure and mid-packet, ABORT.PRE mid-packet while the other bank drains, a stale ID, a drain followed by a packet of another size
     - erasure records by the aborted packet's own counts, the next packet untouched, missed aborts change nothing
   * - ``reset_mid_traffic``, ``reset_when_idle``
     - reset asserted for ``RESET_LATENCY`` + 1 = 2 cycles, the shortest the interface allows, in traffic and with the block idle, then a transfer offered on every port and an APB read set up in the first cycle after ``rst_n`` rises
     - the handshake outputs low in every cycle of reset and in the first cycle after it, the read answered in the second cycle without a wait state, every register at its reset value, the next packet bit-exact
   * - ``drsd_throughput``
     - three back-to-back 3-symbol DRSD packets of ``MAX_SUBCARRIERS`` subcarriers, 4 streams of 64-QAM with counter-hypotheses, output never stalled
     - one vector per 4 cycles, no output gap across packets, one subcarrier per 8 cycles in preprocessing
   * - ``drsd_accuracy``
     - QPSK and 16-QAM at 4 streams on i.i.d. and rho 0.7 channels at 10, 20, 30 and 35 dB and at 2 and 3 streams on rho 0.7 at 20 dB, 64-QAM at 2 streams on rho 0.7 at 30 dB, 2,000 vectors per point
     - LLR sign agreement with float64 DRSD of at least 99.5 % at QPSK and 16-QAM
   * - ``drsd_ber_against_mmse_*``
     - one test per point on rho 0.7 4x4 channels, QPSK, 16-QAM and 64-QAM at 10, 20 and 30 dB, the first packet (1,024 vectors) of the model's BER grid point sent once in each mode at LLR scale 255
     - DRSD makes no more uncoded bit errors than MMSE, with 16-QAM at 10 dB and 64-QAM at 10 and 20 dB as known failures
   * - ``pair_ber_against_drsd_*``
     - one test per point on rho 0.7 4x4 channels, 16-QAM at 20 dB and 64-QAM at 20 and 25 dB, the packet of ``drsd_ber_against_mmse_*`` at the same point sent as an MMSE, a one-stream DRSD and a pair packet
     - records bit-exact, and pair mode makes no more uncoded bit errors than one-stream DRSD or MMSE
   * - ``dr16_channel_end_to_end``
     - the channel of review item DR-16 on 32 subcarriers, no noise, ``REG_FLOOR`` at reset
     - no LLR of the wrong sign on an unflagged subcarrier where the float64 LLR magnitude is above 2, against exhaustive max-log and against float64 DRSD
   * - ``drsd_streams_and_constellations``
     - 1 to 4 streams, QPSK to 64-QAM mixed per stream, random antenna counts and LLR scales, ``COUNTER_HYP`` set and clear, noise in ignored lanes
     - records bit-exact
   * - ``drsd_short_packets``
     - 8-subcarrier DRSD packets of 4, 2, 3 and 4 streams back to back, so the next packet's P reaches the permuted Cholesky unit before the last orders of the one before
     - records bit-exact
   * - ``drsd_corner_channels``
     - 32-subcarrier packets back to back: 64-QAM with ``COUNTER_HYP`` clear, a dependent and a duplicated column with sigma^2 near zero, one antenna at full scale
     - empty partitions at full scale, flags in records, completions and ``STATUS``
   * - ``mode_changes``
     - MMSE, DRSD, MMSE and then DRSD, MMSE, DRSD packets back to back under random output holds
     - records bit-exact, a bank filling while the other drains in each order
   * - ``drsd_abort_det_mid_packet``, ``drsd_abort_pre_mid_packet``
     - ABORT.DET of a DRSD packet mid-packet while the next packet fills the other bank, ABORT.PRE of a DRSD packet mid-packet while another DRSD packet drains
     - erasure records by the aborted packet's own counts, the other packets untouched
   * - ``drsd_descriptor_errors``
     - DRSD descriptors with 5 streams (also 8 in the large build), 256-QAM or 1024-QAM on a used stream, then codes above 64-QAM on unused streams and ``COUNTER_HYP`` in MMSE mode
     - ``DESC_ERR`` with nothing claimed for the illegal ones, the legal ones bit-exact
   * - ``drsd_reset_mid_traffic``
     - reset asserted with DRSD vectors in flight, then a read and a DRSD packet offered in the first cycle after it
     - the checks of ``reset_mid_traffic``, with empty queues after reset
   * - ``flag_equality``
     - 2 to 4 streams on i.i.d. and rho 0.7 channels at 10, 20 and 30 dB, 64 subcarriers each, and a dependent column, a duplicated column and one antenna at full scale at 40 dB, each sent as an MMSE packet and as a DRSD packet
     - records bit-exact, equal flags in both modes on every subcarrier where the model's lambda_D equals lambda (at least 1,000 of them), ``ILL_COUNT`` equal to the flagged subcarriers of the records
   * - ``dr16_family_sweep``
     - the DR-16 channel with \|\|delta\|\|^2 at 4 to 400 lambda and ``REG_FLOOR`` at 0x1200 to 0x3C00, so that lambda_D lies between lambda and about 4 lambda, 16 subcarriers and 8 symbols per point
     - records bit-exact, no LLR of the wrong sign against float64 DRSD or exhaustive max-log where the float magnitude is above 2, the floor is active and the subcarrier is not flagged, at least 5,000 such bits per reference
   * - ``one_antenna_corner``
     - antenna 0 raised 8 times and the others lowered by 8 or 16 at 30 and 35 dB, and one antenna at full scale against 10^-3, 2 to 4 streams of QPSK and 16-QAM, 32 subcarriers and 8 symbols per packet
     - records bit-exact, no LLR of the wrong sign against float64 DRSD on an unflagged subcarrier where the float magnitude is above 2, at least 10,000 such bits
   * - ``zero_subcarriers``
     - ``REG_FLOOR`` at 0, every noise variance at 0 and every third subcarrier with an all-zero H, MMSE at every stream count of the build and at 2 streams, DRSD at 4 and 2 streams
     - records bit-exact, no zero subcarrier flagged and all their LLRs zero, completions and ``ILL_COUNT``, no assertion
   * - ``reported_case``
     - an MMSE packet of 2 streams of 16-QAM on 4 antennas (8 in the large build) whose stream 1 has a zero channel column, with the noise beat at 0.01 so that lambda is not a power of two, and the same packet with every row beat zero
     - records bit-exact, every LLR of a stream without gain within 1 of zero, stream 0's signs against float64 MMSE and max-log on bits above 2 in magnitude
   * - ``zero_gain_sweep``, ``zero_gain_prior_sweep``
     - MMSE passes for each ``REG_FLOOR`` of 0x1, 0x400, 0x12345 and 0x3000000, each with one zero column, a zero column beside two equal columns and an all-zero matrix, QPSK to 1,024-QAM on the zero-gain stream, 8x8, 4x4, 3 streams on 8 antennas and 2 on 6 (4x4, 2x2, 3 on 4 and 2 on 3 in the small build), SNR from 5 to 40 dB across the subcarriers, under output backpressure, without priors, and as a first pass with ``PRIOR`` and ``KEEP`` followed by a repass with ``PRIOR`` (random priors)
     - records bit-exact, the ``ill`` bits, completions and chain state, every LLR of a stream without gain within 1 of zero, no lambda of a zero-column subcarrier a power of two
   * - ``reported_case`` of ``dv/top/test_weak_stream.py``
     - the MMSE packet of two QPSK streams on 4 antennas whose stream 1 is at SINR 4 under ``REG_FLOOR`` 1.0 and noise 2^-19, sent as its port words, and the same packet on 8 antennas in the large build, under random gaps on every input and output backpressure
     - records bit-exact, every LLR of stream 1 in its float64 band (below) and within 1.5 + \|LLR\| / 16 of float64, stream 0 at +-127, no record flagged
   * - ``weak_stream_sweep``, ``weak_stream_prior_sweep``
     - one packet of 4 or 5 subcarriers and 2 symbols for each of seven settings of ``REG_FLOOR`` from 2^-20 to 2.0 and noise from its floor up, 1 to 4 strong streams alone on their antennas and 1 to 4 coupled weak streams of QPSK and 16-QAM on the others at SINR 1/4 to 100 by subcarrier, under random gaps on every input and output backpressure. The first test sends plain passes, the second a first pass with random priors and ``KEEP`` and a repass whose priors hold every weak stream at +-127, so that T is zero
     - records bit-exact, every weak-stream LLR in its float64 band and within 1.5 + \|LLR\| / 16 of float64, no record flagged where float64 keeps the noise enhancement below 2^ILL_SHIFT, completions and chain state, the largest deviations and the misses per setting logged
   * - ``weak_stream_below_blocks``, ``weak_stream_estimate_step``
     - the same packets, both kinds of pass in one test, at ``REG_FLOOR`` 2^-10 with the noise at its floor (the first test) and at ``REG_FLOOR`` 1.0 and 0xFFFFFFFF with lambda about 2^19 sigma^2 (the second)
     - the checks of ``weak_stream_sweep``, and LLRs beyond the fixed tolerance (known failures, below)
   * - ``ill_flag_mmse``, ``ill_flag_drsd``, ``ill_threshold_sweep``, ``ill_flag_equality_low_shift``, ``ill_shift_register``
     - at the reset ``ILL_SHIFT`` in each mode, 24 subcarriers of duplicated columns (MMSE) or of a column combining three others (DRSD) with the noise beat at zero, then 24 subcarriers of an i.i.d. channel at 10 dB with ``STATUS.ILL`` cleared between them, a channel whose column 1 approaches column 0 over 10 octaves across 48 subcarriers at ``ILL_SHIFT`` 15 and 9, the packets of ``flag_equality`` at ``ILL_SHIFT`` 2, and writes of 15, 0 and all ones to ``CONFIG``
     - records bit-exact with the model's ill bits, every corner subcarrier and no grid subcarrier flagged, ``STATUS.ILL`` set by the corner and not by the grid packet, ``ILL_COUNT`` equal to the model's count, the model's flags equal to float64 P_kk [P^-1]_kk >= 2^ILL_SHIFT on its Gram matrices wherever that is not within 0.1 % of the threshold (in the sweep, not within 2^-20 cond(P), the LDL^H core's residual bound), equal flags in both modes where lambda_D = lambda and no Cholesky pivot is clamped with 10 to 90 % of those subcarriers flagged, ``CONFIG`` reading its reset value after reset and 4 bits back

   * - ``release_with_repass_queued``, ``abort_pre_with_repass_queued``, ``abort_det_of_queued_repass``, ``release_during_pass_then_abort``
     - the four failing cases of DR-26: a retained chain with a repass without ``KEEP`` queued and a new packet waiting for a bank, then a release, an ABORT.PRE of the first pass, an ABORT.DET of a queued repass ahead of one with ``KEEP``, or a release while a pass reads followed by an ABORT.DET of that pass and a new packet
     - every later packet bit-exact under a cycle watchdog, drains as erasure records, completions (``OUTCOME``, ``RETAINED``, ``REPASS``), ``CHAINS``, ``LEVELS`` and ``STATUS`` against the testbench's chain model written from the register section
   * - ``chain_refusals``, ``two_chains_open``, ``release_while_first_pass_fills``
     - reuse of a retained pass's ID, a repass of a closed chain, after its end is queued and of another shape, release and abort misses, two chains open with a first pass and a ``KEEP`` pass refused, then a release, and a release while the first pass still fills
     - ``DESC_ERR`` and ``CHAIN_ERR`` exactly as the rules give, the refused packets claim no beats, recovery after the release
   * - ``prior_record_dropped_and_added``, ``prior_tlast_one_beat_early``
     - a DRSD chain whose prior stream loses one record, gains one, or has ``tlast`` one beat early
     - ``PRIOR_FRAME``, ``FRAME_ID.PRIOR_ID`` and ``CMPL0.PRIOR_FRAME`` of the faulty pass, its records with the priors the interface section gives them, the next pass bit-exact
   * - ``mmse_prior_record_lost``, ``mmse_prior_record_added``, ``mmse_prior_tlast_one_beat_early``, ``mmse_prior_tlast_on_first_beat``
     - MMSE first passes with ``PRIOR`` at 8 streams of 1,024-QAM (80 LLRs) and of mixed constellations (68 LLRs), so that every prior record takes two beats, each faulty pass followed by a clean one (two after ``tlast`` one beat early), first one pass at a time and then back to back under random gaps on the vector and prior streams. The faults are the middle record lost, an extra record before it, ``tlast`` one beat early with the beat count right, and ``tlast`` on the first beat of the middle record, because that record lost its second beat, because the stream ends there, or with the beat count right. In the last case the rest of the pass opens the next one, the stream stays a pass behind, and a fourth pass pushed without prior beats of its own takes the third pass's records
     - every record bit-exact against the model with the priors that the rules of the interface section give each vector from the beats as sent (zeros after an early ``tlast`` and for the record it leaves incomplete, the next pass one beat out of step after ``tlast`` one beat early and the pass after it aligned, the third pass a whole pass behind after an extra ``tlast``), ``CMPL0.PRIOR_FRAME`` of every pass, ``STATUS.PRIOR_FRAME`` and ``FRAME_ID.PRIOR_ID`` after each pass sent alone and after the last pass sent back to back
   * - ``ill_count_drained_first_pass``, ``ill_count_aborted_first_pass``
     - 48-subcarrier packets at 50 dB whose column 1 copies column 0 on every third subcarrier, so that the model flags 16 subcarriers spread over the packet. A first pass with ``KEEP`` is released, and others get ABORT.PRE or ABORT.DET, with the channel stream held in the middle of subcarrier 24 and the vectors flowing. Then a release and an ABORT.DET of a first pass whose bank is ready behind a packet with held vectors, and an ABORT.DET halfway through detection
     - ``ILL_COUNT`` equal to the model's flags among the subcarriers retired before the completion (8) when the channel stream was held, and to all 16 otherwise, ``OUTCOME``, ``RECORDS`` and ``ERASURES`` of every entry, ``STATUS.ILL`` set by the rest of a held channel stream after a release or ABORT.DET and left clear after ABORT.PRE, the packets before and after bit-exact with exact counts
   * - ``drsd_repass_three_streams``, ``mmse_repass``, ``abort_det_repass_while_other_bank_fills``, ``long_chain``
     - a 3-stream DRSD repass, an MMSE repass without priors and an MMSE repass with ``PRIOR`` and zero priors, ABORT.DET of a repass while the other bank fills, and a chain of four passes interleaved with other packets
     - records bit-exact (both MMSE repasses equal to their first pass), erasures after the abort
   * - ``reset_mid_repass``, ``reset_with_chain_retained``
     - reset for 7 cycles in the middle of a repass, and for 2 cycles with the block idle and a chain retained, then a transfer offered on every port (the prior stream included) and an APB read set up in the first cycle after ``rst_n`` rises
     - the checks of ``reset_mid_traffic``, nothing after the reset but the new traffic, a repass of the closed chain refused, the chain's name taken by a new first pass with priors
   * - ``push_against_repass_leaving_full_queue``
     - a retained chain, then a first pass held by its noise beat, the chain's end and six first passes filling the descriptor queue, and one more push. Each round moves the push one cycle later against the noise beat, until two rounds in a row take it
     - the push dropped with ``OVERFLOW`` while it acts before the first pass starts, taken from the round in which it acts in the start, and taken in the next round, where it acts in the cycle the repass leaves. ``DESC_LEVEL`` after the push, completions, ``CHAINS``, ``LEVELS`` and ``STATUS`` against the chain model, records bit-exact
   * - ``push_after_pop_frees_repass``
     - a retained chain and seven packets whose completions stay unread, then the chain's end and seven first passes filling the descriptor queue, a push, and a pop and a push back to back
     - the first push dropped with ``OVERFLOW``, the second taken two cycles after the pop with the repass gone from the queue, completions, chain state and records as for the test above
   * - ``prior_zero``
     - DRSD chains whose repasses have every prior at 0, and a DRSD pass with ``PRIOR`` at LLR scale 0
     - the repasses' records equal to their first pass's bit for bit, the refused push sets ``DESC_ERR`` alone
   * - ``prior_bit_exact``
     - 10 DRSD chains with 50 passes: 1 to 4 streams of QPSK, 16-QAM, 64-QAM and mixed, ``COUNTER_HYP`` on and off, LLR scales 1, 16 and 255, priors random, large and agreeing, large and disagreeing, saturated at +-127 with -128 on the wire, and decoder-like, random gaps on the output and the prior stream
     - every record bit-exact against the bit-true model with priors, and the priors changing the records of most chains of each large kind
   * - ``prior_empty_partition``
     - 64-QAM with ``COUNTER_HYP`` clear under agreeing, disagreeing and saturated priors
     - every bit with a missing partition at +-127 toward its present side, by the rule of the DRSD section and not by the model
   * - ``prior_accuracy``
     - the 20 QPSK and 16-QAM points of ``drsd_accuracy``, 2,000 vectors each, with priors that are quantized noisy LLRs of the sent bits at mean magnitudes 0.5, 1, 2 and 8
     - LLR sign agreement with float64 DRSD with the same priors, at least 99.5 % at each point
   * - ``prior_throughput``
     - 4 streams of 64-QAM with priors, the prior stream keeping up and a repass between first passes, then output backpressure and holds on the prior stream
     - 4.000 cycles per vector and no output stall while the prior stream keeps up, every record bit-exact under backpressure, and no vector taken before its prior record
   * - ``mmse_prior_zero``
     - an MMSE chain whose first pass has no ``PRIOR``, two repasses with every prior at 0 and a repass without ``PRIOR``, a first pass with ``PRIOR`` and zero priors on the same link, QPSK beside 1,024-QAM at LLR scale 255 with a zero-prior repass, junk in the prior lanes past the record, an MMSE pass with ``PRIOR`` at LLR scale 0
     - the records of every zero-prior pass and of the plain repass equal to those of the first pass, LLRs and ``ill`` bits, in the RTL and in the model, the refused push sets ``DESC_ERR`` alone
   * - ``mmse_prior_bit_exact``
     - 12 MMSE chains of 1 to 8 streams (the 6 chains of 1 to 4 streams in the small build), QPSK to 1,024-QAM alone and mixed, QPSK beside 1,024-QAM, i.i.d. and rho 0.7, LLR scales 1, 16 and 255, a first pass with random priors and ``KEEP`` and repasses with large agreeing, large disagreeing, saturated (-128 on the wire) and decoder-like priors, new noise on every second repass, and two first passes with ``PRIOR`` that retain nothing, under random gaps on the output and the prior stream
     - every record bit-exact against the bit-true model with priors, the records of one-stream passes equal to the same pass without priors, and the priors changing the records of passes of two or more streams for each kind
   * - ``mmse_prior_accuracy``
     - the 12 points of ``accuracy``, 2,000 vectors each at the build's stream count and mixed constellations, as first passes with ``PRIOR`` whose priors are quantized noisy LLRs of the sent bits at mean magnitudes 0.5, 1, 2 and 8 by symbol
     - per-stream SINR of the unbiased estimates within 0.3 dB of float64 MMSE with the same priors, hard decisions agreeing on at least 99.9 % of the bits whose float64 LLR exceeds 2 in magnitude, estimates at ``est_q`` equal to the bit-true model's
   * - ``mmse_prior_throughput``
     - 5-symbol packets of the largest size at the build's stream count of 1,024-QAM (two prior beats a record in the large build), a first pass with ``KEEP``, another packet, the repass and two more first passes, all with random priors, then a repass right behind its own first pass, then a 64-subcarrier chain under output backpressure and holds on the prior stream
     - 2.000 cycles per vector and no output stall while the prior stream keeps up, every record bit-exact under backpressure, and no vector taken before the last beat of its prior record. The stall behind an own first pass is reported without a target, because the repass is ready only once its bank is retained (registers, "Banks and detection order")
   * - ``idd_mmse``, ``idd_drsd``
     - 32 LDPC codewords per point on rho 0.7 channels at 16-QAM and 64-QAM, MMSE 8x8 in the large build and 4x4 in the small one, DRSD 4x4 in both, at the SNRs of the numerics study, a first pass with ``KEEP`` and a repass whose priors are the decoder's feedback on the RTL's own first-pass records, random gaps on the output and the prior stream
     - records of both passes bit-exact, first-pass coded BER between 10^-3 and 10^-1, some LLR moved by the priors, completions and chain state. Coded BER and BLER of both passes are logged, and a second pass that does not lower the coded BER is logged as a known issue and does not fail the test
   * - ``idd_pair``
     - the loop of ``idd_drsd`` with pair packets, 4x4 16-QAM at 16.5 dB and 64-QAM at 24.0 dB, in both builds
     - as ``idd_drsd``, and the pass with priors must make fewer coded bit errors than the first pass
   * - ``mmse_shapes``, ``drsd_shapes``
     - one 8-subcarrier packet for every legal pair of stream and antenna counts of the build in each mode, constellations in turn, ``COUNTER_HYP`` alternating in DRSD
     - records bit-exact, completions in order
   * - ``abort_pre_outside_input``
     - ABORT.PRE of a packet still in the descriptor queue, of one in detection and of one whose vectors are all taken
     - ``ABORT_MISS`` each time, both packets bit-exact
   * - ``abort_det_before_detection``
     - ABORT.DET of a packet halfway through its channel stream and of one whose channel stream is complete but whose vectors are held
     - erasure records for both, the next packet bit-exact
   * - ``order_queue_full``
     - a packet whose vectors are held, then seven packets aborted by ABORT.DET while queued, then one more packet
     - ``STARTED`` reaches 8 and the last packet waits in the descriptor queue until the order drains, erasure records for the drained packets
   * - ``pair_descriptor_rules``
     - descriptors with ``PAIR`` and MMSE (2 and 4 streams, the build's stream count, with ``PRIOR``), with one DRSD stream (QPSK, 64-QAM, with ``KEEP``), with 256-QAM and, in the large build, with 5 streams, then 8-subcarrier pair packets of 2 to 4 streams in seven mixes of QPSK, 16-QAM and 64-QAM
     - ``DESC_ERR`` and no other ``STATUS`` bit for each refusal with nothing queued, the mixes accepted and bit-exact against the model's pair form
   * - ``pair_repass_takes_chain_form``
     - repasses of a 3-stream pair chain that stage ``PAIR`` clear (one of them also an MMSE shape of one stream), and repasses of a one-stream DRSD chain and of a 1-stream MMSE chain that stage ``PAIR`` set
     - every repass accepted and bit-exact in its chain's form, completions and chain state against the chain model
   * - ``pair_bit_exact``
     - 12 pair chains with 60 passes: 2, 3 and 4 streams of QPSK, 16-QAM, 64-QAM and mixes, ``COUNTER_HYP`` on and off, LLR scales 1, 16 and 255, first passes without priors or with random, saturated or agreeing priors, repasses with random, agreeing, disagreeing and saturated priors and new noise on every second one, random gaps on the output and the prior stream
     - every record bit-exact against the model's pair form, and at each stream count some records that differ from the one-stream form of the same pass
   * - ``pair_throughput``
     - 4 streams of 64-QAM on i.i.d. channels at 22 dB, 2 symbols of 1,024 subcarriers per packet (4 of 256 in the small build), one packet without priors and one with random priors back to back, output never stalled. Every point has one axis at level -7 or +7 and the other at any level, so that the estimates lie near the edges and corners of the constellation
     - 8.000 cycles per vector, no output gap, one subcarrier per 8 cycles in preprocessing, no vector taken before its prior record, every record bit-exact, and at least 75 % of the zero-forcing estimates at or beyond level 6 on an axis
   * - ``pair_mode_orders``
     - pair, one-stream DRSD and MMSE first passes back to back in the order pair, DRSD, MMSE, DRSD, pair, MMSE, pair, which holds every ordered pair of the three kinds, some with priors, then the repasses of a pair chain between those of a one-stream DRSD chain and those of an MMSE chain between those of a pair chain, with and without priors, under random output gaps
     - every record bit-exact and in order, completions and chain state against the chain model, the idle vector cycles at each change of kind logged
   * - ``pair_abort_det_mid_packet``, ``pair_abort_pre_mid_packet``
     - the aborts of ``drsd_abort_det_mid_packet`` and ``drsd_abort_pre_mid_packet`` on pair packets
     - erasure records by the aborted packet's own counts, the other packets bit-exact
   * - ``pair_abort_det_of_queued_repass``, ``pair_release_with_repass_queued``
     - ABORT.DET of a queued pair repass with ``PRIOR`` ahead of one with ``KEEP``, and a release of a pair chain with its end queued behind a packet whose vectors are held
     - the drained repasses as erasure records, the other passes bit-exact, completions (``OUTCOME``, ``RETAINED``, ``REPASS``), ``CHAINS``, ``LEVELS`` and ``STATUS`` against the chain model
   * - ``pair_soak``
     - two rounds (eight with ``GMD_LONG=1``) of 14 random steps on a seed (``GMD_SOAK_SEED``, 1 by default): pair, one-stream DRSD and MMSE first passes in the ratio 2:1:1, 2 to 4 streams of QPSK to 64-QAM mixed per stream in both DRSD forms and 1 to the build's streams of QPSK to 1,024-QAM in MMSE, square channels half of the time, i.i.d. or rho 0.7, 8 to 32 subcarriers, random ``COUNTER_HYP`` and LLR scales, priors on 40 % of the first passes and 75 % of the repasses (random, agreeing, disagreeing, saturated or decoder-like), chains of 1 to 3 repasses ended by a repass without ``KEEP`` or by a release, one or two ABORT.DET or ABORT.PRE part way through a first pass, ``ILL_SHIFT`` 10, 2, 3 and 4 by round, random gaps on the three inputs and random gaps or long holds on the output
     - every record bit-exact and in order against the model, completions, ``CHAINS``, ``LEVELS`` and ``STATUS`` against the chain model after every round, the answer of every abort and release, records and then erasures after an ABORT.DET, the ``ill`` bits of every pair first pass equal to those of its one-stream form, and a stimulus that reached pair records differing from the one-stream form, flagged pair records, saturated priors, repasses, releases, aborts and a change between pair mode and another kind
   * - ``pair_far_outside``
     - a 1-symbol pair packet of ``MAX_SUBCARRIERS`` subcarriers, 4 streams of 64-QAM with ``COUNTER_HYP`` on a square i.i.d. channel, every point on an edge of the grid, 5 dB SNR with the noise beat 20 dB below the channel's noise, so that the estimates spread far beyond the grid. ``GMD_LONG=1`` adds 3 streams without ``COUNTER_HYP``, 4 streams without it and the noise beat 30 dB low, and 2 streams with the true noise beat
     - every record bit-exact, at least 25 % of the layer-3 estimates (from the model's front end) beyond level 9 on an axis, a rotation with a counter-hypothesis, completions and chain state
   * - ``pair_zero_subcarriers``
     - pair packets of 4, 3 and 2 streams (QPSK with QPSK among them) with ``COUNTER_HYP``, ``REG_FLOOR`` at 0, the noise beat at 0 and every third subcarrier with an all-zero channel
     - records bit-exact, every LLR of a zero subcarrier zero and none of them flagged, by the rule that equal metrics over full partitions give a zero LLR, completions and chain state
   * - ``zero_column``, ``zero_column_prior``
     - one channel column at zero with random other columns (8 subcarriers, 2 symbols), at every position of 2 to 4 streams in both DRSD forms, every stream count with an all-zero channel, lambda from noise at 5 to 40 dB or from ``REG_FLOOR`` 0x12345 and 0x3000000 (never a power of two), ``REG_FLOOR`` 0x1 and 0x400 as well, LLR scales 16, 40 and 255, ``COUNTER_HYP`` on and off, two passes at 60 dB where the DRSD floor binds, then retained chains of a first pass and a repass on new noise, both with random priors, under random output gaps. The zero-gain stream takes a full candidate set: QPSK or 16-QAM in one-stream DRSD, or 64-QAM with ``COUNTER_HYP`` and no priors, and in pair mode a QPSK pair with a raised column that leads the order
     - records bit-exact, completions and chain state, every zero-gain LLR within 1 of zero (exhaustive float64 max-log gives zero where it is run, up to 4,096 hypotheses), no confident wrong sign against float64 DRSD on the other streams' full candidate sets, the zero-gain stream seen on layer 3 and a hard layer in one-stream DRSD and on layers 3 and 2 and a hard layer in pair mode
   * - ``zero_column_empty_partition``, ``zero_column_cut_set``
     - the same kind of packets with a zero-gain stream in a cut candidate set: ``COUNTER_HYP`` clear at one-stream 64-QAM and pair 16-QAM and 64-QAM, and ``COUNTER_HYP`` set at one-stream 64-QAM with priors and in pairs other than two QPSK streams, with and without priors
     - the checks of ``zero_column``, and every zero-gain LLR beyond 1 of zero given by the rule under test (known failures, below)

A full queue against a repass leaving
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A push acts in the cycle after its access cycle, so two pushes, or a pop and a push, act at least two cycles apart.
A full descriptor queue whose head is a repass therefore never meets a push in the cycle that repass leaves.
Either the head changed in the cycle before, and only a push accepted in that same cycle keeps the queue full, or the repass was held by the completion reservation, which only a pop frees.
We test the cases next to it instead, in ``full_queue_against_repass_start`` of ``dv/unit/job_ctrl`` (every build, against the job control model) and at the top in both builds, in ``push_against_repass_leaving_full_queue`` (the first three rows) and ``push_after_pop_frees_repass`` (the last two).

.. list-table::
   :header-rows: 1

   * - timing of the push
     - queue at the start of the push's cycle
     - outcome
   * - the first pass ahead of the repass starts in the access cycle, the repass leaves in the push's cycle
     - 7
     - taken
   * - the first pass starts in the push's cycle, the repass in the next
     - 8
     - taken
   * - the first pass starts in the cycle after the push's cycle
     - 8
     - dropped with ``OVERFLOW``
   * - the repass is held by 8 unread completions and the push comes before the pop
     - 8
     - dropped with ``OVERFLOW``
   * - a pop and the push back to back, so the repass leaves in the cycle between them
     - 7
     - taken

Weak streams against float64
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A weak stream under a binding floor has a small mu, and the steps of the stored formats reach its estimate and its SINR magnified by 1/mu, so no fixed LLR tolerance fits every setting.
``dv/top/test_weak_stream.py`` therefore gives each weak-stream LLR a band.
The reference is float64 MMSE on the whitened, normalized channel with lambda = max(lambda_0, ``REG_FLOOR``), N_k = lambda_0 \|g_k\|^2 and T from the exact soft symbols of the priors.
The band runs from the lowest to the highest float64 max-log LLR over every biased estimate, mu and V within the bounds below, rounded and saturated as the record is, and one step wider for the demapper's own rounding.

.. list-table::
   :header-rows: 1

   * - quantity
     - bound
     - from
   * - biased estimate z, per component
     - 2^-19 + (sqrt(2 ``NUM_RX``) 2^-11 + 2^-20 cond(P)) \|g_k\| \|y\| + sqrt(2) sum over j != k of (e_c \|x_bar_j\| + 2^-12 \|c_kj\|)
     - the Q5.19 rounding before and after the cancellation, the G bound of the inverter's verification, the soft-symbol bound at LLR scale 1.0
   * - coupling component, e_c
     - 2^-(9 + c_sh) + 2^-20 cond(P)
     - the inverter's bound, with two steps because c_sh is taken from the float64 terms
   * - mu
     - 2^-20 cond(P) + 2^-15 mu
     - the LDL^H core's residual bound on lambda [P^-1]_kk and the 16-bit ``bias`` mantissa
   * - V
     - the inverter's bound on N_k without its 2^-32 term, because N_k is passed on unclamped, the bound on T from e_c and from v_j within 2^-12, and 2^-12 V
     - the inverter's verification, the 16-bit stored noise, the 18-bit terms of V'' and the 20-bit reciprocal
   * - unbiased estimate
     - 2^-14, saturated to Q4.14
     - the linear detector's output

Every weak-stream LLR must also lie within 1.5 + \|LLR\| / 16 of float64, the tolerance of the model's weak-stream test, because a band can open over the whole LLR range and then cannot fail.
The three settings where the design misses that tolerance run in two tests of their own, marked as known failures (below).

We ran ``python3 -m pytest -q -n 2 -rP dv/top/test_weak_stream.py`` without coverage, and all ten items passed in 127 s, the two known failures among them as expected failures of cocotb.
Every record was bit-exact, and none was flagged.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - weak-stream LLRs
     - out of band
     - band of at most 8 steps
     - band over the whole range
     - beyond 1.5 + \|LLR\| / 16
     - largest deviation from float64
   * - ``reported_case``
     - small
     - 4
     - 0
     - 0
     - 0
     - 0
     - 0.05 (-8 and 8 against -7.95 and 7.95)
   * - ``reported_case``
     - large
     - 8
     - 0
     - 0
     - 0
     - 0
     - 1.05 (-9 and 9 on 8 antennas)
   * - ``weak_stream_sweep``
     - small
     - 328
     - 0
     - 288
     - 4
     - 0
     - 1.69
   * - ``weak_stream_sweep``
     - large
     - 624
     - 0
     - 537
     - 11
     - 0
     - 1.42
   * - ``weak_stream_prior_sweep``
     - small
     - 656
     - 0
     - 582
     - 0
     - 0
     - 1.69
   * - ``weak_stream_prior_sweep``
     - large
     - 1,248
     - 0
     - 869
     - 0
     - 0
     - 1.42
   * - ``weak_stream_below_blocks``
     - small
     - 240
     - 0
     - 0
     - 193
     - 183
     - 106.14
   * - ``weak_stream_below_blocks``
     - large
     - 96
     - 0
     - 0
     - 81
     - 57
     - 103.13
   * - ``weak_stream_estimate_step``
     - small
     - 480
     - 0
     - 106
     - 8
     - 4 (``REG_FLOOR`` 1.0)
     - 2.64
   * - ``weak_stream_estimate_step``
     - large
     - 660
     - 0
     - 119
     - 38
     - 16 (5 at 1.0, 11 at 0xFFFFFFFF)
     - 2.85

Most open bands belong to the setting at ``REG_FLOOR`` 2^-10 with the noise at its floor and the strong column at full scale, where 2^-20 cond(P) exceeds mu.
The fixed tolerance still fails there on LLRs up to 106 steps from float64, some of them of the opposite sign.
The other open bands belong to coupled weak streams at SINR 4 or less, where the bound on T reaches V, and to LLRs at SINR 1/4 and ``REG_FLOOR`` 2^-12, where the bound on mu reaches mu.

Known failures
~~~~~~~~~~~~~~

No top-level test of the flags or the DRSD corners is a known failure.
``one_antenna_corner`` was one while the first rule of the flag compared 1 + SINR with 2^ILL_SHIFT, and later at a reset ``ILL_SHIFT`` of 13, when confident LLRs kept the wrong sign on unflagged subcarriers whose largest noise enhancement lay between 2^9.8 and 2^12.8.
At the reset value of 10 these subcarriers are flagged, and the test sends 8 symbols per packet so that at least 10,000 confident unflagged bits are still checked (11,874 in the small build and 29,342 in the large one), none of the wrong sign.
``dr16_family_sweep`` sends 8 symbols per point for the same reason (7,168 bits per reference in each build).
``flag_equality`` and ``dr16_family_sweep`` pass with the flag rule of the interface section and the 20-bit stored factor.
The BER points below, the two zero-gain tests and the two weak-stream tests that follow are the only known failures of the top-level tests.

A stream whose channel column is zero has an LLR of zero in exact max-log, with and without priors, and ``zero_column`` and ``zero_column_prior`` find exactly zero on every zero-gain LLR of a full candidate set in both builds.
The DRSD rules give other values where the set is cut, and ``zero_column_empty_partition`` and ``zero_column_cut_set`` fail on those values alone in both builds:

* With ``COUNTER_HYP`` clear, the candidates of a zero-gain stream are the points nearest its estimate of zero. The 16 inner points of 64-QAM all have the middle bit of each axis at 1, and the 8 nearest points of a pair leave the low I bit of 16-QAM and three bits of 64-QAM with one value. These bits get -127 by the missing-partition rule (DRSD detector, "LLR" and "Priors", and DRSD pair mode, "SIC lanes and LLRs"), 336 of the test's zero-gain LLRs in each build.
* With ``COUNTER_HYP`` set, a cut set is not a product over the stream's bits. Because the candidates stay prior-free (DRSD detector, "Priors"), priors move the partition minima of the zero-gain stream apart, so that 39 to 51 of the 96 zero-gain LLRs of a one-stream 64-QAM pass lie beyond 1 of zero, up to 127. In pair mode this happens also without priors, because a counter-hypothesis of the zero-gain stream meets only b's first point (DRSD pair mode, "Candidates", rule 4) while its other partition takes the minimum over all of B, up to 32 at an LLR scale of 255. The test finds 253 such LLRs in the small build and 266 in the large one.

Each of these values equals the full-scale value of the missing partition, or float64 DRSD with the same candidate rule within 1, and every record is bit-exact with the model, so the design follows the specification here and the rules themselves give a confident LLR where the channel carries no information.

The weak-stream tests ``weak_stream_below_blocks`` and ``weak_stream_estimate_step`` fail in both builds on the fixed tolerance of float64 alone, with every record bit-exact and every LLR in its band.
We traced both to the stored state by comparing the model's fields with float64 on every missed LLR:

* At ``REG_FLOOR`` 2^-10 with the noise at its floor, the weak columns' power is 2^-20 to 2^-26 of P's largest entry, within a few steps of P's 24-bit blocks beside the strong columns (Linear detector, "SINR"). The weak streams' ``bias`` is zero on 42 of the 86 missed stream vectors, which gives an SINR of zero and LLRs of zero, and elsewhere gives a mu 0.006 to 1.8 times float64. Their coupling terms are zero, so T and the cancellation are lost. The G rows and N_k lie within 0.1 % of float64.
* At ``REG_FLOOR`` 1.0 and 0xFFFFFFFF, lambda is about 2^18.8 sigma^2 and the weak streams' mu 2^-18 to 2^-15, a few steps of lambda [P^-1]_kk. The biased estimate then spans only 1 to 22 steps of Q5.19 and is within about one step of float64, and the ``bias`` is 1 to 20 % off. In 19 of the 20 misses the float64 SINR with the model's estimate gives the record's LLR within the tolerance, so the estimate's step decides them. The small build misses only at 1.0, so it fails through that setting.

A prior record takes two beats only above 40 LLRs, which the small build never reaches, so the items of ``dv/top/test_prior_frame.py`` run in the large build only and the small build's items are skipped with that reason, which the pytest summary lists.
The registers section states that ``ILL_COUNT`` stops at the completion only for a packet aborted before detection took it.
``ill_count_drained_first_pass`` holds a drain made by a release of a filling first pass to the same rule, because that pass follows the abort rules.

Pair tests against faulty RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pair tests pass on the integrated RTL and must fail without pair mode, so we ran them on two copies of ``rtl/`` with ``GMD_RTL_ROOT`` pointing at the copy.

* On the RTL of commit f43047a, before pair mode, which takes a ``PAIR`` descriptor as a plain DRSD one, all 18 items failed with the tests of commits 76eb6bd (small build) and daebc9f (large build), which differ from the current ones in the rate test's packet size and, for the small build, in the refused descriptors' packet IDs and the waits between rounds of chains. The refusals were not raised, the records differed from the model's pair form (1,144 of 1,920 in ``pair_bit_exact`` in the small build and 1,007 in the large one), and ``pair_throughput`` measured 4.000 and 4.008 cycles per vector.
* With ``pair_layer_perm()`` changed so that rotation 1 at 4 streams enumerates the weaker stream of its pair first, ``pair_bit_exact`` fails on 444 of 1,920 records (the 4-stream chains) and ``pair_throughput`` on 1,901 of 2,048, in the small build.

At 2 streams of QPSK or 16-QAM both DRSD forms give exact max-log LLRs, so these shapes cannot tell the forms apart. Every pair test therefore counts the records that differ from the one-stream form of the same pass, and fails when it has none.

Pair soak
~~~~~~~~~

``dv/top/test_pair_soak.py`` draws every pass, its shape, its priors and the points of its aborts and releases from one seed, so a failing round is reproduced by running the item again with the same ``GMD_SOAK_SEED``.
The soak compares every record with the bit-true model and every completion and the chain state with the chain model, so it has to keep the chain model in step with the block:

* An abort or a release is written with the vector stream held and every record of the vectors taken at the output, because the chain model moves a bank at the last record of a pass and the block at its last state read. ABORT.PRE holds the channel stream in the middle of the victim's beats instead, and waits until the chain model has started the victim.
* A chain's first pass is pushed only once every earlier pass has completed and the channel stream is in. Without the first wait ``CHAINS.BANK1`` of a closed slot read 1 against 0 in the chain model (seed 3 in the small build). A debug print showed that the chain which had used the slot started in bank 1 in the block and in bank 0 in the model, which we put down to two banks going free close together, at different times in the two. Without the second, seed 2 of the large build failed the same way on ``CHAINS.BANK0``, because a pass drained by ABORT.PRE completes before its channel stream ends, and the model frees its bank at the last beat while the block frees it only once no subcarrier of the pass is left in flight. The other passes still follow each other without a pause.
* The chain model learns the channel beats taken only when a push, an abort, a release or a state check asks for them. In the large build at seed 2 the first record of a pass behind a pass drained by ABORT.PRE reached the model while the model still had it waiting for a bank, and the model stopped on an error. The soak now brings the model up to date before every record.
* The chain model freed the bank of a pass hit by ABORT.DET only at its last erasure record, while the registers section has the sequencer release it at the hit. The first run failed on ``CHAINS.BANK0`` of a chain whose first pass had waited for such a bank, which we read as that pass starting earlier in the block than in the model. The chain model now frees the bank at the hit, and the run passed. We ran the tests that abort a pass with the chain model on again: all 17 items of ``dv/top/test_chain.py``, ``chain_rule_corners``, ``pair_abort_det_of_queued_repass``, ``pair_release_with_repass_queued`` and ``pair_mode_orders`` in the small build (21 passed), and ``release_during_pass_then_abort``, ``abort_det_repass_while_other_bank_fills`` and ``drained_end_closes_chain`` in the large one (3 passed).

No record, completion or chain state of the design differed from the models in these runs, and the soak has no known failure.
The ``ill`` bits of every pair first pass equal those of its one-stream form, as both forms flag on the inverter's rule and the DRSD floor and differ only by a clamped pivot.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - ``python3 -m pytest -s dv/top/test_pair_soak.py::test_pair_soak_small`` (seed 1)
     - 3 passed. ``pair_soak`` sent 30 passes with 952 records, 576 of them pair records (417 differ from the one-stream form and 96 are flagged), 15 repasses, 2 releases and 3 aborts. In ``pair_far_outside`` 76.0 % of the layer-3 estimates of the 256 subcarriers lay at or beyond level 6 and 45.3 % beyond level 9, the farthest at 26.2, with up to 69 pairs in a rotation. ``pair_zero_subcarriers`` saw no nonzero LLR and no flag on a zero subcarrier
   * - ``python3 -m pytest -s dv/top/test_pair_soak.py::test_pair_soak_large`` (seed 1)
     - 3 passed. ``pair_soak`` sent 31 passes with 704 records, 296 of them pair records (244 differ and 45 are flagged), 13 repasses, 4 releases and 3 aborts. In ``pair_far_outside`` 76.1 % of the estimates of the 1,024 subcarriers lay at or beyond level 6 and 45.8 % beyond level 9, the farthest at 37.0, with up to 69 pairs in a rotation. ``pair_zero_subcarriers`` saw no nonzero LLR and no flag on a zero subcarrier
   * - ``pair_soak`` of the small build at seeds 2 to 8
     - 7 passed, with 27 to 33 passes and 556 to 904 records per seed
   * - ``GMD_LONG=1``, small build
     - ``pair_soak`` passed in 276 s with 8 rounds of 122 passes and 3,080 records, 1,608 of them pair records (1,152 differ and 467 are flagged), 42 repasses, 8 releases and 10 aborts. ``pair_far_outside`` passed in 59 s with four packets, and the estimates reached 50.8 grid units with the noise beat 30 dB low
   * - ``GMD_LONG=1``, large build
     - ``pair_soak`` passed in 780 s with 8 rounds of 114 passes and 3,232 records, 1,612 of them pair records (1,313 differ and 481 are flagged), 38 repasses, 10 releases and 11 aborts. ``pair_far_outside`` passed with four packets of 1,024 subcarriers in 720 s, 47.1 % of the estimates beyond level 9 and the farthest at 70.1 grid units with the noise beat 30 dB low, and 39.5 % at or beyond level 6 with the true noise beat at 2 streams
   * - ``python3 -m pytest -n 2 dv/unit/perm_chol/test_perm_chol.py``
     - 2 passed in 75 s

The wall times depend on the load of the shared machine, and none of the runs had coverage. At a load average of about 10 the three items took 49 s, 19 s and 22 s in the small build, and ``pair_soak`` and ``pair_far_outside`` took 78 s and 131 s in the large one. The seed 1 runs of the table, at a load average of 16 to 19, took 134 s, 44 s and 28 s in the small build and 224 s, 215 s and 26 s in the large one.
The file therefore keeps to about 2 minutes only in the small build on a lightly loaded machine.
The large build's far packet alone needs about 17,000 cycles, 8 per subcarrier to preprocess and 8 per vector to detect, and the simulator runs that build at about 80 to 130 cycles a second here, so the far test cannot be made shorter at ``MAX_SUBCARRIERS``.
With ``GMD_LONG=1`` the soak runs eight rounds and the far test four packets.
The first long runs were made before the last two changes to the soak's waits. The one of the large build stopped in round 4 of the soak on the chain model error above, so the soak of both builds was run again alone with the waits as they are, and the far tests come from the first runs.

The permuted Cholesky unit test compares the layer order of every pair rotation that the model gives with the pairs and layers table of the pair mode section, written out in the test, and checks that the two rotations of a 3- or 4-stream subcarrier differ.
It does so in ``pair_full_rate``, ``pair_random_traffic`` and ``pair_every_order``, the last of which sends every order of 2, 3 and 4 streams.
The table written out in the test disagrees with every other pairing rule of the numerics study on at least 56 of its 62 rotations, so a rule changed in the model would fail there.

Accuracy measurement
--------------------

The SINR of a stream is E|x|^2 / E|x_hat - x|^2 over a point's vectors, with x_hat the unbiased estimate read at ``gmd_top.u_linear_det.est_q``, and it is compared with float64 MMSE on the same quantized H, y and noise variances.
The LLR target counts the bits whose float64 max-log LLR, in natural-log units, has a magnitude above 2, and an 8-bit LLR agrees when it has the same sign, so a zero LLR counts as a disagreement.
The packets of the accuracy run use an LLR scale of 1.0 (16 in U4.4).

MMSE accuracy with priors
~~~~~~~~~~~~~~~~~~~~~~~~~

With priors the reference is float64 MMSE with the same cancellation: the filter of the pass without priors, soft means and variances from exact tanh of each quantized prior in natural units, the other streams' soft means cancelled and their variances added to the residual, and the per-vector SINR mu_k^2 / V_k.
Its max-log LLRs are extrinsic, so the stream's own priors are not counted.
The SINR and LLR targets are then measured as for the pass without priors.

The priors stand for a decoder's extrinsic output: for every sent bit a Gaussian LLR with mean m toward the bit's value and variance 2m, quantized at the pass's LLR scale.
Symbols take m = 0.5, 1, 2 and 8 in turn, so every point mixes weak and nearly certain priors.

DRSD accuracy
~~~~~~~~~~~~~

The DRSD target compares each 8-bit LLR with sat(round(ls x L)), where L is the natural-log LLR of the float64 DRSD model and ls the packet's LLR scale (1.0 here).
The two agree when they have the same sign, and a zero agrees only with a zero.
The float64 model sees the same quantized H, y and noise variances, scaled by the bit-true block exponent, and forms its own V-BLAST order and DRSD floor.

Only QPSK and 16-QAM give full candidate sets, so the 99.5 % target applies to them.
At 64-QAM the cut set is compared with float64 DRSD, which cuts it the same way, and with exhaustive max-log over all transmit vectors, and both figures are reported without a target.
Exhaustive max-log runs at 2 streams only, because 4 streams of 64-QAM take 64^4 metrics per vector.
``drsd_accuracy`` runs fewer points than the MMSE grid to keep the run time of ``dv/top/test_drsd.py`` down, because a DRSD vector takes 4 cycles.

The BER comparison counts hard decisions (bit 1 where the LLR is negative) against the sent bits.
A point's MMSE and DRSD packets carry the same channels, symbols and noise, and its RESULT line gives the error counts behind each rate.
Each point is a test of its own, and a known failure passes only on the BER shortfall itself, so a completion or scoreboard error still fails it and a point that starts to meet the target is reported.
The nine BER tests took 111 s of simulation in the small build and 83 s in the large build (``dv/top/test_drsd.py`` ``drsd_ber_against_mmse_*`` run alone).

The pair BER tests send the packet of the one-stream test at the same point a third time as a pair packet, so the three counts are on the same bits.

.. list-table::
   :header-rows: 1

   * - point (bits)
     - MMSE
     - one-stream DRSD
     - pair
   * - 16-QAM 20 dB (16,384)
     - 2,092
     - 1,068
     - 811
   * - 64-QAM 20 dB (24,576)
     - 5,472
     - 5,540
     - 5,380
   * - 64-QAM 25 dB (24,576)
     - 3,502
     - 2,899
     - 2,517

The counts are bit errors of ``pair_ber_against_drsd_*`` on commit 5b45d2b, the same in both builds, with every record bit-exact, so the bit-true model gives the same counts.
On these vectors pair mode has fewer errors than MMSE at 64-QAM 20 dB, where one-stream DRSD has more.
The three tests took 51 s, 52 s and 60 s of wall time in the small build and 87 s, 87 s and 84 s in the large one.
They are made in a loop, which the source scan that lists a module's cocotb tests does not see, so ``make test`` left them out until the runner of ``dv/top/test_drsd.py`` listed them by name.
The first three runs of the run-time table below were made before that change.
``test_every_cocotb_test_is_a_pytest_item`` in ``dv/top/test_env.py`` now fails when a cocotb test of ``dv/top/test_top.py``, ``dv/top/test_drsd.py`` or ``dv/top/test_cover.py`` is not a pytest item of each build, and it failed on the runner before the change.

IDD loop
~~~~~~~~

``idd_mmse`` and ``idd_drsd`` decode the block's own first-pass records with the testbench LDPC decoder and send its feedback as the priors of the repass, so the second pass depends on the RTL and not only on the model.
Coded BER counts message bits in error, and BLER the codewords with any of them.
The code, the frames and the first-pass SNRs are those of the numerics study, and the model gives the same figures when the records are bit-exact.
The first-pass range of 10^-3 to 10^-1 only checks that the SNR was fixed where the loop has something to correct.

.. list-table::
   :header-rows: 1

   * - point, build
     - first pass BER, BLER
     - second pass BER, BLER
   * - MMSE 8x8 16-QAM 21.0 dB, large
     - 1.70e-2 (548 of 32,320 bits), 8 of 32
     - 0, 0
   * - MMSE 8x8 64-QAM 28.0 dB, large
     - 2.02e-2 (654 of 32,320 bits), 9 of 32
     - 2.10e-3 (68 bits), 1 of 32
   * - MMSE 4x4 16-QAM 19.5 dB, small
     - 9.10e-3 (294 of 32,320 bits), 5 of 32
     - 0, 0
   * - MMSE 4x4 64-QAM 26.0 dB, small
     - 4.49e-3 (145 of 32,320 bits), 2 of 32
     - 1.89e-3 (61 bits), 1 of 32
   * - DRSD 4x4 16-QAM 18.5 dB, large and small
     - 1.54e-2 (497 of 32,320 bits), 8 of 32
     - 0, 0
   * - DRSD 4x4 64-QAM 26.0 dB, large and small
     - 9.93e-3 (321 of 32,320 bits), 5 of 32
     - 0, 0
   * - DRSD pair 4x4 16-QAM 16.5 dB, large and small
     - 2.86e-2 (925 of 32,320 bits), 13 of 32
     - 0, 0
   * - DRSD pair 4x4 64-QAM 24.0 dB, large and small
     - 2.48e-2 (800 of 32,320 bits), 11 of 32
     - 0, 0

Every point lowers the coded BER in the second pass, so the loop has no known issue.
The figures come from ``dv/top/test_idd.py`` run alone in each build (pytest ``-n 0 -s``) on commit 24d2e97, which has the inverter, soft-symbol, linear detector and sequencer changes merged, and every record of both passes was bit-exact.
``idd_drsd`` simulates 160 us in each build, and ``idd_mmse`` 50 us in the large build and 85 us in the small one.
The simulations took 89 s, 24 s, 56 s and 28 s of wall time in the same order.
The pair rows come from ``idd_pair`` run alone in each build on commit 5b45d2b, whose RTL is that of main with every unit of pair mode, and every record of both passes was bit-exact. It simulates 309 us in each build and took 338 s (small) and 617 s (large) of wall time. The model gives the same figures (``dv/model/test_ldpc.py``).
Pair mode reaches the first-pass range about 2 dB below one-stream DRSD, so its points are not those of ``idd_drsd``.

RAM wrappers
------------

``dv/unit/ram`` runs both RAM wrappers with the behavioural macro models against a plain array, at the shapes the design uses and at shapes that tile several rows and columns with a partial last column and row, with one and several copies of the controls.
Every cycle after the first read compares the read data with the word of the last read, so reads after a write, after an idle cycle, back to back and of the word being written in the same cycle (which returns the old word in the two-port wrapper) are all checked.

Elaboration check
-----------------

``make elab`` reads the platform macros as black boxes, as synthesis does.
With their simulation models read instead, the check warned that an unknown value written by the sources may pass an arithmetic or compare operator, 15 times in the large build and 12 in the small one, at 16 lines of the detection sequencer, job control, the LDL^H core, the matrix normalization and the rounding of the linear detector.
We read each of these lines. Every operand there is a register or port value, and the only unknown values that the sources write are the macro models' read data after a write or an idle cycle.
With the models as black boxes the check gives no warning.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 69 deliberate test bugs on lines drawn with ``shuf`` across the units, each with its old and new text and the unit test that must catch it. Rows 53 to 60 were drawn over the soft-symbol unit, the inverter's coupling unit and the linear detector when the MMSE path took priors, and rows 65 to 76 over the units that pair mode changed (see "Pair mode rows").
``make mutants`` applies every row marked ``yes`` to a copy of ``rtl/`` and runs its test, and proves every row marked ``equiv`` equivalent to the original with ``dv/mutants/equiv.py``.
A mutated copy must pass both front ends of ``make lint`` (Verilator and slang) before its test runs, so a mutant that is not legal SystemVerilog is reported as not building.
A build error or a wall-clock time-out is never counted as a kill, while the simulated-time watchdog of the unit tests is.
Only failed tests kill (pytest exit 1). An interrupt, an internal or usage error or an empty collection (exits 2 to 5) means that the test did not run, and the row fails.
The rows marked ``no`` are waived with their reasons in the table, and a row with any other mark than ``yes``, ``equiv`` or ``no`` fails the run.

``make mutants`` runs ``MUTANT_JOBS`` rows at a time, by default half the cores that the process may use, because each row compiles its unit test on two (``GMD_BUILD_JOBS``).
Rows start longest first, by the wall seconds per test in ``run.py``, and a test or proof that is not listed starts among the long ones.
A row's test has 900 s and a proof 1,800 s, and a time-out ends the simulator or solver that the row started.
Each row's line gives its wall time.
A row starts only while the memory that the kernel reports available, less the expected peak of the rows started in the last two minutes, covers its own expected peak (6 GB for a harness proof, 2 GB for another proof, 1 GB for a test row). The first row always starts.

On the shared machine at a load average of 14 to 23 on its 8 cores, ``make mutants MUTANT_JOBS=4`` with the proofs first took 1,399 s, and 44 rows were killed and 8 proved equivalent.
The harness proofs of ``gmd_min_tracker`` (rows 39 and 46) took 675 s and 647 s. Row 39 spent 440 s of it in Yosys's preparation of the two flattened copies, and both preparations held 5.5 GB when sampled.
The largest process of the run peaked at 6.3 GB (``/usr/bin/time``).
The longest test row took 139 s (``dv/unit/inverter``), and the rows took 5,486 s together.
In the next run, before the memory gate, other work on the machine grew from 8 GB to about 17 GB while the four proofs of the first wave started, and the kernel ended both harness preparations for lack of memory, so the two rows were not proved. The gate would not have held them back, because it only sees the memory available when a row starts.
With the rows in the order of the table and the memory gate, ``make mutants MUTANT_JOBS=4`` took 1,455 s at a load average of 15 to 26, with the same 44 rows killed and 8 proved equivalent.
The rows took 5,795 s together, against 5,486 s in the first run, so on this machine the order gained nothing that we could measure. At 4 workers the wall time is set by the sum of the rows and not by the longest one (752 s, row 39).

``equiv.py`` reads the original and the mutated module through Yosys, flattened, and compares them register by register (``equiv_make``, ``equiv_struct``, ``equiv_simple``, ``equiv_induct``).
Structural merging takes every RTL cell type, so only the cells that really differ are left to the solver.
Multiplexers are merged forwards only, because a backward merge of two multiplexers whose selects differ (``>`` against ``>=``) asks for equal selects, which fails even where both outputs agree.

Some mutants change nothing only because of a unit's input rules, and a proof with free inputs cannot show that.
For those units ``equiv.py`` runs a harness from ``dv/mutants/`` instead.
The harness instantiates the original and the mutant, resets both in the first cycle, assumes the input rules and asserts that the outputs agree whenever they are valid.
SBY proves the assertions with ABC's PDR for every input sequence that keeps the rules, resets included.
Before the proof the two copies are mapped to single-bit cells and merged, so the solver sees one copy of the logic they share.

The job bank harness (``dv/mutants/gmd_job_banks_legal.sv``) assumes one rule, that a retire event names a filling bank.
This is the retire position of ``helper_position_filling`` in the bank proof, and every other input of the banks stays free.
``ill_inc`` is compared outside reset only, because a retire still held in the state memory can reach the first reset cycle, and the order unit clears an entry's count when it allocates the entry again.

A unit listed under ``MERGED`` in ``equiv.py`` is proved without a solver.
Both copies are read with ``--no-implicit-memories``, so that every unpacked array is a set of plain registers, and joined into one miter with shared inputs.
``opt -fast`` then merges every cell of the mutant that has the type, parameters and inputs of a cell of the original, registers included.
The row is proved when the miter's trigger output is left as the constant 0, so every output of the mutant is driven by the same cell as the original's.
A register pair merges only once its inputs have, so the proof holds for both copies started from the same register values, which ``equiv_induct`` assumes too.
For row 49 the two netlists merged completely in 5 s at 90 MB.
A copy with the loop started at ``a = 1`` and one that reads the other axis in ``part_lo`` each left the trigger driven, so the row was not proved on either.

``equiv.py --params NAME=VALUE,...`` proves a row at other parameters than the defaults, and ``SIZES`` lists the parameter sets at which a row must hold.
A harness can also name registers at which both copies are cut.
``equiv.py`` first proves those registers and the logic in front of them equal in the original and the mutant with the register-by-register passes above, and a mutant that changes that logic is not proved there unless it is equivalent.
The proof then drives each cut register in both copies from one free input of the harness.
A free input can take any value in every cycle, so the proof holds for whatever the registers could hold, and only the logic behind the cut is doubled.
As in the proofs without a harness, the first step compares the two copies from a common state.
On row 32 of the tracker, which changes a partial product in front of the cut, this step run on its own had not ended after 24 minutes when we stopped it, so such a row ends as a time-out and not as a pass.

Rows proved equivalent
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - row
     - why the outputs cannot differ
   * - 10, 17, 20, 49, 58, 72
     - the widened loop writes past the end of its array, which changes nothing
   * - 27 (``gmd_job_banks``, link cleared at the last retire)
     - ``linked`` is read only by a retire, a retire reaches only a filling bank, and a bank fills again only after a start has set ``linked``
   * - 28
     - both branches give the largest exponent when it equals the limit
   * - 42 (``gmd_perm_chol``, normalization of the reciprocal input)
     - at beta = 30 both branches pass lambda_D on unshifted
   * - 39 (``gmd_min_tracker``, streams of the record)
     - under the tracker's input rules no stream at or above the stream count is in the table when a record completes
   * - 46 (``gmd_min_tracker``, reset of the half register)
     - the half register is read only while ``llr.valid`` is high, and by then it has taken its value from the queue

Rows 27 and 49 were proved after pair mode, each run alone with ``python3 dv/mutants/run.py ID`` under ``/usr/bin/time -v`` on the shared machine.
The peak is the largest resident set of any one process of the row.
Each proof was also run on a copy with a fault that changes an output, and failed there.

.. list-table::
   :header-rows: 1

   * - row
     - proof
     - wall time
     - peak memory
     - copy with a real fault
   * - 27
     - job bank harness, PDR
     - 52 s
     - 0.31 GB
     - a start that leaves ``linked`` at 0 (line 112) fails ``ill_inc`` at step 2
   * - 49
     - merging
     - 5 s
     - 0.09 GB
     - the loop started at ``a = 1`` leaves the trigger driven

Row 27 was drawn on the clear of ``linked`` at the last retire, then line 119. The file now holds that text twice, so ``run.py`` reported the line as gone until the row named line 125.

Row 39 lets the record take stream ``tag.num_streams`` as well, and row 46 resets the tracker's half register to 1.
The front end sends rotations 0 to N - 1 in order with ``last_rot`` on rotation N - 1, so no rotation at or above the stream count is written or completes a record, and no legal stimulus can show row 39.
Before pair mode the harness assumed exactly these rules after each reset: rotations in order from 0, each below ``tag.num_streams``, at most 4 streams, and ``last_rot`` on rotation N - 1.
Gaps, resets, data and stream counts that change between vectors stay free.
Row 38, which the unit test catches, failed the same harness proof with a counterexample at step 14 (a wrong ``ill``), so the assumptions did let records through to the comparison.
The harness now also lets pair vectors through by the slice rules: four consecutive slices per rotation, one rotation at 2 streams and two otherwise with ``last_rot`` on the last, both soft streams distinct and below the stream count, and a vector that keeps its form.

With pair mode the harness also needs the rule that a vector keeps its stream count, which holds because every rotation carries the vector's tag.
Without it, the proof of row 39 fails at step 23 on a pair vector whose first rotation ends with 4 streams and writes stream 3 into the table, and whose last rotation carries 3 streams, so the mutant puts stream 3 into the record.
The harness assumes this rule on the rotations as they reach the record stage, 8 cycles after the input, through a delay line that merges with the tracker's own pipeline.
That allows every input sequence that keeps the rule at the input, and it lets the solver relate the rule to the record table directly.

The full harness proofs of the tracker with pair mode did not finish.
Yosys took 1,166 s and 1,015 s to prepare the two complete copies, at up to 12.3 GB, and PDR gave no verdict in the rest of the 1,800 s.
A flattened copy of the tracker has 10,571 cells, and 8,355 of them, all 457 multipliers among them, lie in front of the LLR register ``slot_llr``.
The harness therefore cuts both copies at ``slot_llr`` and at the four streams of the record table (``rec_llr``), so the trees, the multipliers and the data of the table stay out of the proof.
Two earlier forms of the harness were run with ``equiv.py``.
With ``slot_llr`` cut alone, row 46 was proved in 499 s and row 39 was not proved within the 1,800 s limit, both at 0.55 GB.
With both cuts but the stream count rule taken at the input, PDR had no verdict on row 39 after 12 minutes, when we stopped it.

Each row was run with ``/usr/bin/time -v python3 dv/mutants/run.py ID`` on the shared machine, beside one other proof and other work at a load average of about 17 on its 8 cores.
The peak is the largest resident set of a single process of the row.
Run together with ``python3 dv/mutants/run.py --jobs 2 39 46``, the two rows took 302 s and 313 s, in 313 s of wall time at the same peak.

.. list-table::
   :header-rows: 1

   * - row
     - proof of the logic in front of the cut
     - harness proof (SBY, PDR)
     - wall time of the row
     - peak memory
   * - 39
     - 87 s, 0.54 GB
     - 160 s
     - 248 s
     - 0.56 GB
   * - 46
     - 77 s, 0.54 GB
     - 179 s
     - 258 s
     - 0.56 GB

The same harness fails on copies of the two lines that do change a record, each run through ``equiv.py`` like a row.
Line 345 with the last stream dropped (``s < num_streams - 1``) and line 426 with the half inverted (``out_half_q <= !queue_half_q``) both fail at step 10.
Rows 38, 69 and 73, which the unit test catches and which change the tracker behind the cut, fail it too: row 38 at step 12 (a wrong ``ill``), row 69 at step 10 (wrong LLRs and tag) and row 73 at step 1 (``llr.valid``).
``make mutants`` proves the rows at ``NUM_STREAMS`` = 8, the parameter of the flat wrapper.
For the small build's tracker we ran ``equiv.py`` once by hand with the wrapper at ``NUM_STREAMS`` = 4 (``read_slang -G``) and a copy of the harness with 2 lanes per half.
Rows 39 and 46 were proved in 383 s and 371 s at 0.56 GB, and the two copies of lines 345 and 426 above both failed at step 10.
That copy of the harness is not in the repository.

Row 36 (``gmd_perm_chol``, 1 / lambda_D of a zero lambda_D) is caught by ``zero_floor`` in ``dv/unit/perm_chol/test_perm_chol.py``.

Pair mode rows
~~~~~~~~~~~~~~

Rows 65 to 76 were drawn with ``draw.py`` over the candidate pair files, the minimum tracker, the SIC lane and array, the sequencer, job control, the permuted Cholesky unit and the DRSD front end.
No line of the SIC units, the permuted Cholesky unit or the front end was drawn.
We ran them with ``python3 dv/mutants/run.py --jobs 2`` and ``GMD_BUILD_JOBS=1`` on the shared machine, beside a coverage run and other work at a load average of 6 to 15.
The times include the mutated copy's lint and the test's compile, and they are longer than in ``make mutants`` with two build jobs per row.

.. list-table::
   :header-rows: 1

   * - row
     - line
     - test
     - outcome
     - wall time
   * - 65
     - ``gmd_det_seq``, credit count
     - ``dv/unit/det_seq``
     - killed
     - 80 s
   * - 66
     - ``gmd_job_ctrl``, record count of the completion
     - ``dv/unit/job_ctrl``
     - killed
     - 233 s
   * - 67
     - ``gmd_job_ctrl``, ``CHAIN_ERR`` status
     - ``dv/unit/job_ctrl``
     - killed
     - 242 s
   * - 68
     - ``gmd_det_seq``, ``s_axis_vec_tready``
     - ``dv/unit/det_seq``
     - killed
     - 84 s
   * - 69
     - ``gmd_min_tracker``, record queue bypass
     - ``dv/unit/min_tracker``
     - killed
     - 176 s
   * - 70
     - ``gmd_cand_pair_near``, I distance term
     - ``dv/unit/cand_gen``
     - killed
     - 348 s
   * - 71
     - ``gmd_det_seq``, streams of the prior record
     - ``dv/unit/det_seq``
     - survived, waived
     - 267 s
   * - 72
     - ``gmd_det_seq``, LLR count of the record
     - ``dv/unit/det_seq``
     - survived, proved equivalent
     - 266 s, proof 22 s
   * - 73
     - ``gmd_min_tracker``, reset of the output stage
     - ``dv/unit/min_tracker``
     - killed
     - 179 s
   * - 74
     - ``gmd_cand_pair``, levels of a over the base set
     - ``dv/unit/cand_gen``
     - survived, waived
     - 443 s
   * - 75
     - ``gmd_cand_pair_est``, conditional estimate
     - ``dv/unit/cand_gen``
     - killed
     - 371 s
   * - 76
     - ``gmd_cand_pair_near``, point list
     - ``dv/unit/cand_gen``
     - killed
     - 337 s

Row 71 widens the loop over the streams of a prior record to ``NUM_STREAMS``.
At 8 streams it writes past the end of the record, and at 4 streams it fills stream 4, whose bit count is zero for every descriptor that the registers accept, so each of its slots is cleared again.
The plain proof of ``equiv.py`` holds at the large build's parameters in 26 s.
At the small build's parameters the row needs the descriptor rule, so it has a harness of its own, ``dv/mutants/gmd_det_seq_legal.sv``, run at both builds' parameters (``SIZES``).
It assumes two rules and leaves every other input free:

* the head descriptor has at most ``NUM_STREAMS`` streams,
* a state read returns 3 cycles after its request unless a reset comes in between, as the state memory does.

With every register free at the start, PDR found a trace at the large build's parameters in which the prior outputs differed at step 7, also with every ``x`` taken as 0.
Registers without a reset start apart in the two copies, which cannot happen in the block itself, so both copies now start those registers at 0 (``SAME_START``), and reads past an array end stay free in every cycle. We did not trace which register carried the difference.
With that start PDR gave no verdict in the 1,800 s limit at the small build's parameters (at a peak of 0.38 GB), and none in 32 minutes at the large build's (the same script run by hand without the limit), where it had reached frame 63 with 3 of its 28 outputs proved.
ABC's ``scorr``, which could merge the duplicated registers, did not finish in 400 s on the large model (8,383 latches), so the row stays waived.

Row 72 is proved through ``dv/mutants/gmd_det_seq_flat.sv``, which gives the sequencer flat ports. The same flow reports row 15 of that unit as not proved.

Row 74 widens the loop that gathers the levels of a over the base set, so it also reads ``valid[8]`` of the base points of b and the used levels of a ninth estimate, past the end of both packed arrays.
In four-state simulation both reads return ``x``, and an ``if`` on an unknown condition takes no branch, so the union of levels and every output stay as in the original.
We ran ``gmd_cand_pair`` alone in the event-driven simulator for 4,000 cycles of random rotations and tags, once as the original and once as the mutant.
Both gave 2,682 outputs without an unknown bit and the same digest of every candidate list, and 557 of them held counter points of a.
No simulation test can therefore kill the row.
Synthesis may give the ``x`` either value, and with ``valid[8]`` taken as 1 the union gains the ninth estimate's levels, which can remove counter points of a with ``COUNTER_HYP``.
A proof that leaves the ``x`` free cannot hold for that reason, so the row stays waived.
This last step was read from the RTL. Neither such a proof nor a synthesis of the mutant was run.

The 17 older test rows on files that pair mode changed (rows 1, 3, 5, 8, 13, 15, 31, 32, 35 to 38, 43 to 45, 47 and 64) were run the same way, each found its line, and all were killed in 80 s to 168 s.
Rows 43 and 45 name lines that now appear twice in ``gmd_job_chains.sv``, so they give the lines' new places, and row 31 follows the front end's last-rotation compare, which now uses the rotation count of the vector's form.
The full ``make mutants`` has not been run on this RTL.

A row left the table because its mutated file does not build under ``make lint``.
It started the z delay loop of the DRSD front end two stages early, so the loop indexed outside ``z_q`` and wrote ``z_q[Z_STAGE]`` procedurally beside the output port of the rounding unit, and slang stops on both.
The comment line in the table keeps its number and text.

Record and bank assertions
--------------------------

Five bound checkers carry the record and bank properties in every simulation.

.. list-table::
   :header-rows: 1

   * - checker
     - assertion
     - what it checks
   * - ``gmd_top_chk``
     - ``records_per_packet``
     - at the last record of every packet, the packet's vectors have all been taken and number exactly its records, counted from the descriptor that the sequencer starts
   * - ``gmd_top_chk``
     - ``record_within_bound``
     - with ``tready`` high since the oldest waiting vector was taken, its record has left within 88 cycles (83 cycles to the first beat of a 4-stream DRSD record, one more beat and a margin), and within 102 cycles for a vector of a DRSD pair packet (97 cycles to the first beat at 3 and 4 streams)
   * - ``gmd_job_ctrl_chk``
     - ``completion_counts_every_vector``
     - every completion reports as many records as its packet has vectors, erasures included, with packets completing in the order they started
   * - ``gmd_llr_assembler_chk``
     - ``record_leaves_in_input_order``, ``beat_has_record``
     - every beat on ``m_axis_llr`` belongs to the oldest record that entered the assembler and has not left, with its packet ID, indices, first and last flags
   * - ``gmd_state_mem_chk``
     - ``write_only_filling``, ``read_only_draining``
     - state words are written only into a filling bank (or a squashed one, whose write the memory drops) and read only from a draining bank
   * - ``gmd_job_ctrl_chk``
     - ``drain_window_is_draining``, ``ready_head_not_draining``, ``head_desc_legal``
     - a bank is draining from the take of a packet in it that is not a drain until its release, a ready head never names a bank in such a window, and every taken descriptor is legal at the build's sizes
   * - ``gmd_job_ctrl_chk``
     - ``desc_pointers``, ``order_pointers``, ``waiting_entry_owns_bank``, ``waiting_drain_is_aborted``, ``ready_bank_not_discarded``, ``input_entry_linked``
     - the helper assertions of the bank proof that concern job control alone
   * - ``gmd_chan_ingest_chk``
     - ``counts_in_range``, ``no_noise_during_packet``, ``noise_before_start``, ``slots_in_order``, ``slot_under_fill``, ``stages_in_busy_slots``
     - the helper assertions of the bank proof that concern ingest alone
   * - ``gmd_top_chk``
     - ``input_matches_ingest``, ``noise_of_queue_head``, ``squashed_bank_no_slot``, ``squashed_rows_within_hold``
     - the helper assertions that relate job control to ingest, with rows of a squashed bank allowed within the squash hold at every size

Under Verilator the assertions of ``gmd_top_chk``, ``gmd_llr_assembler_chk`` and ``gmd_state_mem_chk`` held in ``dv/unit/state_mem``, ``dv/unit/llr_assembler`` and ``dv/unit/det_seq`` at every size, in ``back_to_back``, ``throughput``, ``abort_det_mid_packet`` and ``abort_pre_mid_packet`` of ``dv/top/test_top.py`` and in ``mode_changes``, ``drsd_short_packets`` and ``drsd_abort_det_mid_packet`` of ``dv/top/test_drsd.py`` in the small build.
In the large build ``back_to_back`` and ``throughput`` of ``dv/top/test_top.py`` and ``mode_changes``, ``drsd_short_packets`` and ``drsd_abort_pre_mid_packet`` of ``dv/top/test_drsd.py`` passed with them too.
The completion check of ``gmd_job_ctrl_chk`` held in ``dv/unit/job_ctrl`` at every build and in ``back_to_back``, ``abort_pre_mid_packet``, ``abort_det_after_last_vector``, ``completion_backlog`` and ``drain_then_other_size`` of ``dv/top/test_top.py`` in the small build.
The assertions of ``gmd_job_ctrl_chk``, ``gmd_chan_ingest_chk`` and ``gmd_top_chk`` that carry the bank proof's helpers and drain windows held under Verilator in ``dv/unit/job_ctrl`` and ``dv/unit/ingest`` at every build and in ``back_to_back``, ``abort_pre_mid_packet``, ``abort_det_mid_packet`` and ``drain_then_other_size`` of ``dv/top/test_top.py`` and in ``mode_changes``, ``drsd_short_packets``, ``drsd_abort_det_mid_packet`` and ``drsd_abort_pre_mid_packet`` of ``dv/top/test_drsd.py`` in the small build.
They also held in all 16 tests of ``make test-event``.
``register_map`` of ``dv/unit/job_ctrl`` and ``reset_mid_traffic`` of ``make test-event`` fail on the reset value of ``CONFIG``, which reads 2 where the register header gives 13, with these checkers and without them, and no checker assertion fired in either.
``first_cycle_after_reset`` in ``dv/unit/state_mem`` now reads a draining bank, and the random test frees a drained bank in the cycle after its last read, as job control does.
Before that change the test's stand-in read a ready bank and freed a bank in the cycle of its last read, which ``read_only_draining`` caught.

Event-driven simulation
~~~~~~~~~~~~~~~~~~~~~~~

``make test-event`` runs all of ``dv/top/test_top.py`` in the small build in the event-driven simulator, with every checker bound.
All 16 tests passed with the four checkers above on the RTL of commit 3f82c8e, in 234 s of simulation and 3 minutes 59 seconds for the whole target on a shared machine.
A planted assertion that fails after three records stopped ``back_to_back`` there, so the bound checkers are evaluated in this simulator too.
``tools/README.rst`` says how the results file is read.

Top-level tests on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-top`` runs ``streams_and_constellations`` of ``dv/top/test_top.py``, ``drsd_streams_and_constellations`` of ``dv/top/test_drsd.py``, ``pair_bit_exact`` of ``dv/top/test_pair.py`` (first passes and repasses with priors in pair mode) and ``idd_mmse``, ``idd_drsd`` and ``idd_pair`` of ``dv/top/test_idd.py`` (a first pass and a pass with priors in each mode) under cocotb on the netlist that ``make gate-reset`` synthesizes.
Between them they send every constellation and stream count of the build in both modes with random output backpressure, and they compare every record bit for bit with the bit-true model and every completion with the model's.
The netlist is compiled with the platform's cell models and the RAM macros' models in ``rtl/lib/macros``, and every flop starts from a random value.
Only the ports of ``gmd_top`` are visible, so no checker is bound and the tests that read internal signals cannot run on it.
The build parameters reach the testbench as plusargs.
The target reads the results file of each test and fails unless both ran and passed.

The build and the tests run under a cap on resident memory (``GATE_TOP_MEMORY``, 21 GB by default, because the build of the pair mode netlist peaked at 18.9 GB), which also stops them when the machine runs low.
The small build's netlist of the RTL of commit 3f82c8e (2,112,491 cells) passes.
With the machine otherwise idle, ``make gate-top GATE_TOP_MEMORY=20`` compiled it in about 2 minutes at a peak of 14.6 GB, and ``streams_and_constellations`` and ``drsd_streams_and_constellations`` passed in 5 s and 7 s.
On the netlist of commit 909bcd3 (2,420,670 cells), ``make gate-top GATE_TOP_MEMORY=21`` compiled at a peak of 16.2 GB (a cap of 16 GB had stopped it). ``streams_and_constellations`` and ``drsd_streams_and_constellations`` passed in 25 s and 39 s, ``idd_mmse`` in 431 s and ``idd_drsd`` in 822 s, every record bit-exact against the model.
On the netlist of the pair mode RTL (commit ed790a4, 2,674,757 cells), ``make gate-top GATE_TOP_MEMORY=21`` compiled at a peak of 18.9 GB and all six tests passed with every record bit-exact: the first two in 15 s and 23 s, ``idd_mmse`` in 338 s, ``idd_drsd`` in 686 s, ``pair_bit_exact`` (1,920 records of 12 chains) in 186 s and ``idd_pair`` in 1,275 s, whose coded BER went from 2.86e-2 to 0 at 16-QAM and from 2.48e-2 to 0 at 64-QAM as on the RTL. The simulation held under 1 GB, and the whole target took 44 minutes.
Under a cap of 12 GB, while other jobs shared the machine, the compile was stopped after 90 s, and the simulator's event-driven mode under cocotb passed the same cap before the first clock edge (``tools/README.rst`` has the measurements).
The same compiled netlist with the large build's plusargs fails ``streams_and_constellations``, so a mismatch between the netlist and the model fails the target.

Before the compiled mode was given that much memory, we also tried the open tools with plain logic in place of the cell models, by hand and under a cap of 10 GB (``memcap.py``).
None of these routes fit, and the table in ``tools/README.rst`` has the figures.

* yosys read the ASAP7 RVT Liberty files with ``read_liberty -ignore_miss_func``, so that each cell got its function and each flop its ff group, and flattened the netlist.
  On ``gmd_min_tracker`` (53,773 cells) this took 24 s and 1.0 GB, but the result has about nine assignments per cell, and Verilator's ``--lint-only`` then needed 2.13 GB where the cell models need 1.41 GB.
  On the small build yosys reached the cap after 116 s, while it was still reading the netlist.
* ``dv/gate/inline_cells.py`` replaces each cell by one assignment of its Liberty function, or one register for a flop.
  A yosys proof on one instance of each of the 92 cell types in the netlist found it equal to yosys's own reading of the Liberty files, and the same proof failed on a copy with one AND changed to an OR.
  On ``gmd_min_tracker``, ``--lint-only`` needed 0.59 GB (11 KB per cell), and still 0.50 GB with every function cut to an XOR of its inputs, so the cost is not in the expressions.
  Folding the 13,471 nets that have one reader into that reader's expression took it to 0.54 GB.
  On the small build the script took 32 s, and Verilator with the options of ``make gate-top`` and ``--output-split`` reached the cap after about 60 s, before it wrote any C++.
  Icarus Verilog reached a cap of 8 GB on the same file after 40 s.

At about 10 KB per cell Verilator would need over 20 GB for the small build in any of these forms, so ``make gate-top`` keeps the cell models in the compiled mode.

Formal proofs
-------------

``make formal`` proves the record, bank and chain properties at 2 RX and 2 streams with SymbiYosys.
The proof build has ``MAX_SUBCARRIERS`` = 2, so a packet of two subcarriers wraps the subcarrier count, and a 4-beat output buffer, which gives the sequencer 4 credits.
The descriptor queue, the detection order and the completion queue keep their 8 entries, because their depth is a package constant.
Yosys reads the RTL through ``read_slang``, and every proved property is a clocked ``assert property`` of one expression.
The bank harness is read with ``--no-implicit-memories``, because its helper assertions name the entries of the queues, which the front end cannot reach inside an inferred memory.

We split the control logic at the sequencer's two sides into three harnesses in ``dv/formal``.
Each harness holds real RTL with its neighbours replaced by stand-ins, and the rules that a stand-in follows are what the neighbouring harness proves.
One gap remains in this chain.
That each detection datapath returns one record per vector in order is asserted only in simulation.

.. list-table::
   :header-rows: 1

   * - harness
     - RTL under proof
     - stand-ins
     - method and result
   * - ``gmd_formal_seq``
     - ``gmd_det_seq`` with ``gmd_det_prior`` and the read pipeline of ``gmd_state_mem``
     - job control: any head, legal descriptor and ABORT.DET request, a head that stays until it is taken, and never a head whose bank is still draining. Prior stream: any beats, gaps and ``tlast``. Output buffer: ``rec_done`` only on a path that owes a record, one beat per record at 2 streams, and a beat returned only after its record
     - k-induction of depth 12, proved (``seq_kind``)
   * - ``gmd_formal_assembler``
     - ``gmd_llr_assembler`` with its output buffer
     - records on the three ports in any order and timing, half 1 in the cycle after half 0, within the credits (at most 4 beats between a record's half 0 and its beat's return)
     - k-induction of depth 16, proved (``assembler_kind``)
   * - ``gmd_formal_banks``
     - ``gmd_job_ctrl`` with its APB registers, queues, banks and chain slots, ``gmd_chan_ingest`` and ``gmd_state_mem``
     - preprocessing arithmetic (below). Sequencer: starts a packet only on a ready head while idle (a repass on a retained bank included), reads and releases a bank only between the take of a packet in it and the release, completes packets in order after their last vector, and reports a prior fault only while a packet runs. APB is free, so pushes with any flags, releases and aborts come in any order
     - k-induction of depth 12, proved (``banks_kind``)

The harnesses prove these properties, with the name of each assertion.

.. list-table::
   :header-rows: 1

   * - harness
     - assertions
     - property
   * - seq
     - ``one_output_per_take``, ``output_on_take_path``, ``output_tag``, ``second_half_follows``, ``second_half_same_path``, ``one_port_at_a_time``
     - every taken vector leaves the sequencer exactly once, 4 cycles after its take, on the port of its path, with the packet ID, symbol, subcarrier, first and last flags and DRSD form that a reference counter gives from the descriptor, and half 1 follows in the next cycle on the same port
   * - seq
     - ``vector_in_packet``, ``packet_after_last_vector``, ``abort_rule``
     - vectors are taken only inside a started packet, the next packet starts only after the last vector, and ABORT.DET hits exactly under the rule of the sequencer section
   * - seq
     - ``take_on_idle_paths``, ``beats_within_credits``
     - a vector is taken only while the other two paths owe no record, a DRSD vector only while the DRSD path owes no record of the other form (one-stream or pair), and the beats owed to the output never exceed the credits
   * - seq
     - ``read_in_drain_window``, ``release_in_drain_window``
     - a bank is read and released only between the take of a packet that is not a drain in that bank and the release
   * - seq
     - ``prior_stalls_only_vectors``, ``rate_without_prior``, ``rate_with_prior``
     - the prior stream only holds back a vector that a reference without priors would take (an active packet, the vector spacing over with 8 cycles after a pair vector, a credit, the other paths idle and no DRSD record of the other form owed). For a packet without ``PRIOR`` the vector ``tready`` is exactly the reference's. For a packet with ``PRIOR``, every vector after its first is taken at the reference's rate when the prior stream was valid in the cycle before and has had no fault since its last ``tlast``
   * - seq
     - ``prior_fault_names_pass``, ``no_prior_beat_in_reset``
     - ``prior_frame_err`` comes only while a packet runs and names that packet, and no prior beat is taken in reset
   * - assembler
     - ``tracked_record_in_place``, ``other_records_untagged``, ``record_has_input``
     - the k-th record to enter is the k-th record whose last beat leaves ``m_axis_llr``, and no other record leaves with its tag
   * - assembler
     - ``tracked_done_in_place``, ``done_has_input``, ``done_before_out``, ``buffer_in_range``
     - the k-th ``rec_done`` and completion event carry the k-th record's path, packet ID, last flag and erasure flag, and the buffer never overflows
   * - assembler
     - ``tracked_record_in_time``
     - with ``tready`` high from a record's half 0 on, its last beat leaves within 12 cycles
   * - banks
     - ``drain_window_is_draining``, ``ready_head_not_draining``, ``head_desc_legal``
     - a bank between the take of its packet and the release is draining, a ready head never names such a bank, and the head's descriptor is legal
   * - banks
     - ``write_only_filling``, ``read_only_draining``, ``pre_slots_suffice``
     - state words are written only into a filling bank or a squashed one, whose write the memory drops, and read only from a draining bank, and the stand-in always has a free slot
   * - banks
     - ``retained_not_written``, ``retained_not_read``
     - a retained bank is neither written nor read
   * - banks
     - ``retained_has_chain``, ``chain_bank_held``, ``closed_chain_empty``, ``one_chain_per_bank``
     - a retained bank belongs to an open chain that is not released, the bank of an open chain whose first pass has started is never free, a closed chain counts no pass, and no two open chains share a bank
   * - banks
     - ``chain_queued_exact``, ``chain_running_exact``, ``released_chain_running``
     - a chain's queued count equals its passes in the descriptor queue and waiting in the detection order, its running count is one exactly while a pass of it is between its take and its bank release, and a released chain with no running pass is closed
   * - banks
     - ``first_pass_head_not_stuck``
     - a first pass at the head of the descriptor queue never finds both banks held by chains that are open, not released and without a pass lacking ``KEEP`` in the detection order, so some bank goes free without software
   * - banks
     - ``head_held_until_take``
     - the head of the detection order stays, with its descriptor and bank, until it is taken
   * - banks
     - ``abort_pre_only_outstanding``
     - an ABORT.PRE never acts on the packet in channel input once that packet has completed, as a drain can before ingest has taken its last channel beat

The requirements' properties follow from these.

* One record per vector, in order: the sequencer sends every taken vector once, in take order, to one path, and takes it only while the other paths owe nothing. Each detection datapath returns one record per vector in order (below). The assembler lets records out one for one in the order they came in and reports each with its path, which is the rule the sequencer harness assumes for its path counts. Records of two paths are therefore never in flight together, and the output order is the take order.
* No bank written while it is read: reads happen only in a bank's drain window, the drain window is the draining state, and writes land only in filling banks or in squashed banks whose writes are dropped. A retained bank is outside both, and it always has its chain.
* No deadlock at the head: the refusal rule for first passes keeps one bank free of stuck chains. This is a safety form. Progress from there also needs the sequencer to take a ready head whenever it is idle, which is how ``gmd_det_seq`` drives ``head_take``, and no property states it.
* Progress: with ``tready`` held high from the take, a record leaves within 4 + L + 12 cycles, with and without ``PRIOR``, where L is the time from half 0 entering its datapath to half 0 leaving it. From the latencies of the specification L is 51 cycles for MMSE and 64 plus the stream count for DRSD, when the minimum tracker's record queue is empty.

The stand-ins cut these parts, for these reasons.

.. list-table::
   :header-rows: 1

   * - part
     - in the proof
     - why the properties keep
   * - Gram array, block inverter, permuted Cholesky unit
     - ``gmd_formal_pre`` writes word 0 and then word 1 of every subcarrier whose last row leaves ingest, in order, one word per cycle, after any delay the solver picks, with a free ill-conditioned flag
     - bank use depends on the state words only through their bank, subcarrier, order and the retire event of word 1. Any delay includes the inverter's fixed one
   * - linear detector and demapper, DRSD front end, candidate generator, SIC lanes and minimum tracker
     - not in any harness. The sequencer harness proves what enters them and the assembler harness takes records at any time
     - the assembler proof holds for every timing, so for the MMSE latency of 20 cycles and the DRSD latency of 64 plus the stream count. What it needs of a datapath is one record per vector, in order, on the vector's own path. That is asserted in simulation only, by the latency assertions of ``gmd_linear_det_chk``, ``gmd_demapper_chk`` and ``gmd_cand_gen_chk`` and by ``drsd_records_in_vector_order`` in ``gmd_top_chk``
   * - state data, received vectors, LLR values
     - zero or free
     - no control decision reads them

All three proofs hold for every input sequence from reset of any length, with resets free after the first cycle.
``banks_cover`` reaches one MMSE and one DRSD packet each filled and drained, both banks used, and an ABORT.PRE, first at step 65.
``chains_cover`` runs the same harness with short packets (every descriptor of one subcarrier and one symbol, one stream, all byte lanes written, and no ABORT.DET answer or framing error from the sequencer side).
It reaches a release with a queued pass at step 8, both chain slots open at step 10, a first pass refused by a chain rule with both open at step 11, a release with a running pass at step 43 and a repass taken on its retained bank at step 44.
The cover tasks drop every assertion before the search, because the proof tasks check them.
The other cover tasks show that the sequencer proof reaches MMSE, DRSD and erasure takes, a pair take after the first vector of its packet, a pair vector held back by one-stream records in flight, a one-stream take after a pair take, a pair erasure after an ABORT.DET hit, an erasure after an ABORT.DET hit, releases of both banks, all credits in use, a DRSD take of a packet with ``PRIOR`` after its first vector and a reported prior fault, and that the assembler proof reaches a tracked record behind three others, a full, stalled buffer and a drain's last erasure record followed by a DRSD record.

A drained end, the sequencer taking a drain without ``KEEP`` that still belongs to its chain, has no formal cover.
The search stalled at step 27 or 28 for several minutes with yices, bitwuzla and boolector, with and without the short packets, so the case is covered in simulation only (``release_by_drained_end``, test ``drained_end_closes_chain``).
The k-induction harnesses also prove helper assertions (``helper_*``), which tie the registers of the RTL to the harness's reference so that the induction closes.
Those of the bank harness add no assumption, and each is an assertion in its own right.

* ``helper_desc_queue`` and ``helper_desc_legal``: the descriptor queue's write pointer is its read pointer plus its level of at most 8, and every queued descriptor is legal at the proof sizes.
* ``helper_order``: the detection order's pointers agree with its started and waiting counts, the packets taken and not yet completed are the stand-in's open packet and those whose last vector it has taken, and job control's open-packet flag is the stand-in's.
* ``helper_entry_legal``: every started entry of the detection order holds a legal descriptor.
* ``helper_entry_owns_bank``: a waiting first pass that is not a drain is not aborted, and its bank is filling or ready, not retained, linked to that entry, neither discarded nor squashed, outside any drain window and held by no chain but its own.
* ``helper_waiting_drain``: a waiting entry that is aborted is a drain, a drain that is not aborted was turned out of its chain by a release, and an entry is linked to a chain only if it is a repass or has ``KEEP``.
* ``helper_waiting_member``, ``helper_waiting_repass``, ``helper_queued_member`` and ``helper_queued_link``: a queued or waiting pass linked to a chain finds it open and not released, a first pass still queued finds it not started, a waiting repass follows the chain's bank, which is not free, and a queued pass stays linked until a release drains it.
* ``helper_chain_first``, ``helper_chain_first_bank``, ``helper_first_leads`` and ``helper_end_last``: an open chain has exactly one first pass, queued or started, whose entry holds the bank until it is taken, the first pass leads its chain in both queues, and a pass without ``KEEP`` is the last of its chain.
* ``helper_chain_closed``, ``helper_chain_shape``, ``helper_chain_end`` and ``helper_chain_bank``: a closed slot is neither released, ended nor started, an open slot holds a legal shape, ``END`` is set exactly while a pass without ``KEEP`` is queued, waits or runs (or the chain is released), and the bank of a started chain is neither squashed nor discarded, with at most one running pass, and when retained is ready, unreleased and outside any drain window.
* ``helper_ids_unique`` and ``helper_first_pass_way_out``: outstanding packet IDs are unique and an ID equal to an open chain's name is that chain's first pass, and every first pass in the descriptor queue, not only the head, has a bank that passes ahead of it will free.
* ``helper_run_keep``: job control's record of ``KEEP`` for the pass in a bank's drain window is the harness's.
* ``helper_input_retired``: job control's flag for a packet in channel input that has completed is the harness's.
* ``helper_bank_flags``: a ready bank is never discarded, a squashed bank is filling, and the squash age stays within its hold of 16 cycles.
* ``helper_inflight``: each bank's in-flight count equals its subcarriers held by the preprocessing stand-in, on the last row leaving ingest and in the retire register.
* ``helper_pre_ring``: the stand-in's busy slots run without a hole from its head to its tail, and it writes word 1 only of a held subcarrier.
* ``helper_input``: job control's packet in channel input is ingest's packet, with the same bank and with ingest discarding exactly when the bank is squashed, and its bank is filling, not yet at the end of its input and linked to its entry, which is aborted, a drain or a waiting entry of that bank, or has already completed as a drain.
* ``helper_ingest_idle`` and ``helper_ingest_noise``: during a packet no noise beat, whitening or ready noise is pending and the row and subcarrier counts stay below the packet's sizes, and the fields that ingest took with a noise beat are those of the queue head.
* ``helper_ingest_slots``: ingest's two slots fill and empty in order, the slot under fill holds the packet's bank, the newer slot holds that bank whenever the older does, and every whitening and exponent stage belongs to a busy slot that is not yet ready.
* ``helper_squash_ingest``: a squashed bank holds no ingest slot, and a subcarrier of it still in emission had started before the abort.
* ``helper_position_filling``, ``helper_position_order`` and ``helper_ingest_future``: every subcarrier between an ingest slot and its retire event belongs to a filling bank, of two subcarriers of one bank the younger has the higher index, none is younger than the last subcarrier of a bank that is not squashed, and the next subcarrier that ingest takes is younger than all of its bank's.

Together they make every bank property inductive at a depth of 12.
The sequencer harness adds helpers for the prior side: ``helper_prior_buffer`` (two slots, one-beat records, the write slot after the read slot), ``helper_prior_counters`` and ``helper_prior_ahead_shape`` (the prior side's counters against its pass), ``helper_prior_open`` and ``helper_prior_position`` (a pass that still needs records is open on the prior side with its position ahead of the vector count by the records buffered, or has them all buffered), ``helper_prior_ghost`` (records of a pass opened ahead sit behind those of the active pass, and a cut mark only ends a pass), ``helper_prior_ahead`` (a pass opened ahead is the held head, a held fault belongs to it) and ``helper_prior_discard`` (a discard after a missing ``tlast`` follows a reported or held fault).
``helper_form`` ties the sequencer's form of the DRSD records in flight and its spacing counter to the reference.
They are formal-only.
The rest of the RTL helpers are bound into every simulation through the checkers above, split between ``gmd_job_ctrl_chk``, ``gmd_chan_ingest_chk`` and ``gmd_top_chk``.
Formal-only are the helpers that count or order the stand-in's subcarriers (``helper_inflight``, ``helper_pre_ring``, ``helper_ingest_future`` and the two ``helper_position_*``), the parts of ``helper_order`` and ``helper_entry_owns_bank`` that name the stand-in's open packet and drain windows, and the emission part of ``helper_squash_ingest``, which counts on the 2-RX emission timing.
Simulation checks a looser form of that part at every size, that rows of a squashed bank appear only within its squash hold.
``helper_desc_legal``, ``helper_entry_legal`` and the age bound of ``helper_bank_flags`` are formal-only too, and ``head_desc_legal`` checks the descriptor rule at every take in simulation.
Of the bank properties, ``write_only_filling`` and ``read_only_draining`` run in simulation in ``gmd_state_mem_chk``, and ``drain_window_is_draining``, ``ready_head_not_draining`` and ``head_desc_legal`` in ``gmd_job_ctrl_chk``, with drain windows that the checker tracks from the real sequencer's takes and releases.
``pre_slots_suffice`` concerns the stand-in alone and is formal-only.
The chain properties and chain helpers of the bank harness are formal-only as written here, and ``gmd_job_ctrl_chk`` checks chain invariants of its own in every simulation.
With a one-line fault that frees every draining bank on any release, the induction fails on ``drain_window_is_draining``, and with the squash hold cut to 2 cycles it fails on ``helper_position_filling`` for a subcarrier still in emission.
A planted fault in the path check of ``gmd_det_seq`` fails ``take_on_idle_paths`` at step 5, and one in the skid shift of ``gmd_llr_assembler`` fails the assembler proof at step 14.
These planted faults were run before the chain rules and the prior stream were added, and not again since.
With pair mode we planted two faults in copies of ``gmd_det_seq`` and ran ``seq_kind`` on each. Without the form check in ``tready`` the base case fails on ``prior_stalls_only_vectors`` at step 7, and with a pair vector spaced 4 cycles instead of 8 it fails on ``helper_form`` at step 4.
In ``dv/unit/det_seq`` at 4/4 the first fault fails ``pair_slower_form_changes`` and ``pair_faster_form_changes`` and the second all four pair tests, and with the test's own checks of form and spacing taken out of a copy the checker's ``form_change_on_idle_path`` and ``pair_take_spacing`` fire.
On the first version of the chain rules the cover search reached, at step 29, an ABORT.PRE acting on a first pass that had already completed as a drain, which ``abort_pre_only_outstanding`` now rules out.

.. list-table::
   :header-rows: 1

   * - task of ``make formal``
     - result
     - wall time
   * - ``seq_kind``
     - proved by k-induction of depth 12
     - 14 s
   * - ``seq_cover``
     - 7 of 7 cover statements reached, by step 10
     - 3 s
   * - ``assembler_kind``
     - proved by k-induction of depth 16
     - 9 s
   * - ``assembler_cover``
     - 4 of 4 cover statements reached, by step 15
     - 3 s
   * - ``banks_kind``
     - proved by k-induction of depth 12 (bitwuzla)
     - 319 s
   * - ``banks_cover``
     - the scenario above reached at step 65
     - 163 s
   * - ``chains_cover``
     - 5 of 5 cover statements reached, by step 44
     - 60 s (50 s in a run of its own after a narrower cover of the refused push)

The times are SymbiYosys's elapsed wall times of one ``make formal`` run on the shared machine, at a load average of 7 to 11 on its 8 cores with one of our simulation runs beside it.
The tasks then ran one after another, and the whole target took 9 minutes 35 seconds, against 2 minutes 42 seconds before the chain rules.
``banks_kind`` is the longest task. It took 378 s in the CI run of the chain rules (``.ci/run`` on a clean clone, the machine otherwise idle), 70 % of the 540 s timeout the target had then, so the timeout per task (``FORMAL_TIMEOUT``) is now 1,200 s.

Running the tasks
~~~~~~~~~~~~~~~~~

``make formal`` takes its tasks from ``sby --dumptasks`` and runs them side by side, the three bank tasks first, ``FORMAL_JOBS`` tasks at a time (half the cores by default).
A k-induction task runs its base case and induction step side by side, so it takes two cores.
sby is kept off make's job slots, because when it shared them the induction step of ``banks_kind`` waited for a slot while ``chains_cover`` held the third of three.
Each task writes ``build/formal/<task>.log`` and passes only on sby's ``DONE (PASS, rc=0)``.
A failed, undecided or timed-out task fails the target with the last 30 lines of its log, and the other tasks still run to their end.

On the shared machine at a load average of 9 to 22 on its 8 cores, ``make formal FORMAL_JOBS=4`` with sby on make's job slots (at most four solver processes) passed every task in 522 s.
``banks_kind`` took 521 s of it (base case 135 s, induction step 446 s), ``banks_cover`` 335 s, ``chains_cover`` 164 s and the other four tasks 83 s together.
The tasks used 563 CPU seconds in all, so the load left them about one core on average, and the target took as long as its longest task.
With sby off the job slots, ``make formal FORMAL_JOBS=2`` (two tasks at a time, as ``make ci`` runs them on 8 cores) passed every task in 380 s at a load average of 10 to 22.
``banks_kind`` took 379 s, its base case and induction step starting together and ending after 93 s and 330 s. ``banks_cover`` took 243 s, ``chains_cover`` 90 s and the other four tasks 35 s together, one after another beside ``banks_kind``.

Limits
~~~~~~

* At the proof size every prior record is one beat. Two-beat records are not in the proof. At the top they come with MMSE passes of more than 40 LLRs per vector.
* The prior values on ``det.prior`` are not checked in the proof. ``gmd_det_seq_chk`` compares them with its own unpacking of the beats in every simulation.
* The rule against a deadlock at the head is proved in its safety form, as above.

Other forms were tried and are not in ``make formal``.
The bank proof closes with bitwuzla. With yices its induction step ran for more than 5 minutes at step 3 without an answer, and at depth 8 the induction fails on the older subcarrier helpers, which need depth 12.
A harness of the whole detection side with fixed-latency stand-ins for both datapaths reached only 24 steps of bounded model checking in several minutes, and PDR did not close it in 3 minutes, nor an earlier form of the bank harness with the real sequencer in about 10.
PDR (``abc pdr``) on the present bank harness without its helpers reached frame 66 and had proved none of its assertions when it was stopped after 25 minutes on the shared machine.
The bounded check of that harness to depth 66 with ``abc bmc3``, which the k-induction replaces, took 250 s on a quiet machine, and in a CI run on a loaded one it reached only step 60 in 462 s before the 540 s timeout stopped it.

Coverage
--------

``make coverage`` runs the whole test suite once with every model built for line, branch and user coverage (Verilator ``--coverage-line --coverage-user``).
CI runs ``make test`` with ``GMD_COVERAGE=1``, which builds the same models, and then ``make coverage-report``, so the suite runs once.
Every simulation writes its own coverage file into its model's build folder under ``build/cov``.
``dv/coverage/report.py`` merges them with ``verilator_coverage --write`` and ``--write-info`` into ``build/cov/merged.dat`` and ``build/cov/merged.info``, and judges the merged result.
The target fails when line or branch coverage is below 90 %, when a functional point is never hit, or when a test failed.
It leaves the missed lines and branches in ``build/cov/missed.txt`` and every functional point with its count in ``build/cov/points.txt``.
``make coverage-report`` judges the files of an earlier run again without simulating.

Line and branch figures count the files under ``rtl/`` from the lcov file.
A line counts as covered when any simulation ran it, and a branch when any simulation took it.
The checkers, the testbenches and the models under ``dv/`` are never counted.
Exclusions are listed in ``dv/coverage/exclusions.tsv`` with their reasons, by file, by function body or by a line pattern, never by line number.

.. list-table::
   :header-rows: 1

   * - excluded
     - reason
   * - ``rtl/lib/macros/*``
     - behavioural models of the platform macros, which synthesis replaces by the macros
   * - cover point ``buffer_nearly_full`` of ``gmd_llr_assembler_chk.sv``
     - not reachable. The sequencer's 128 credits cover every beat up to the output handshake, and with the output held the output register and the two-entry skid hold 3 of them, so the buffer RAM never holds more than 125 beats where the point asks for 126. ``output_held_at_limit`` covers the limit instead.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - figure
     - result
     - target
   * - RTL lines, large and small builds, unit and top-level tests merged
     - 3,338 of 3,469 (96.2 %)
     - 90 %
   * - RTL branches, the same
     - 3,806 of 3,903 (97.5 %)
     - 90 %
   * - functional points of the checkers (123 in ``gmd_top_cov.sv``)
     - 136 of 136 hit
     - all

These figures come from the test run of a full ``.ci/run`` (``make test`` with ``GMD_COVERAGE=1``, then ``make coverage-report``), on the RTL of release 1.0 (commit 434b84b, tests of commit c4d3ea8), in which every test passed apart from the listed known failures, 153 coverage files in all.
No RTL line or branch is excluded besides the macro models.
The lines left uncovered are of these kinds, and all of them count as misses:

* constant functions evaluated only at elaboration, such as the schedule functions of ``gmd_inv_pkg`` and ``gmd_ldl_pkg``, ``state_word_w``, the macro choice of the RAM wrappers and the reciprocal seed table,
* ``rec_llr_count`` of ``gmd_pkg``, which no RTL calls,
* branches of parameters that no build takes, such as the padding of ``gmd_inv_front`` and the conjugate and negated forms of ``gmd_ldl_cdot``,
* the case items of ``k_of`` in the DRSD front end, which every DRSD test runs but which the simulator records as never taken,
* the saturation of the normalized whitened value in ingest and a few single branches of the inverter, the minimum tracker and the SIC layers, which no test has reached.

Chain and prior points
~~~~~~~~~~~~~~~~~~~~~~

``gmd_top_cov.sv`` also samples the chain slots, the prior side of the sequencer and the DRSD datapath.
Its module ``gmd_min_tracker_cov``, bound into ``gmd_min_tracker``, covers a bit whose partition is empty while its prior is not zero.
A chain refusal point is hit only when the push sets ``CHAIN_ERR``.
The counts below are of one run of ``dv/top/test_chain.py``, ``dv/top/test_prior.py`` and ``dv/top/test_cover.py`` on the small build with coverage (``GMD_COVERAGE=1``, pytest ``-n 2``, 25 items passed in 315 s, then ``test_cover.py::drained_end_closes_chain`` again after a change).
The large build and a full ``make coverage`` were not run for these points.

.. list-table::
   :header-rows: 1

   * - point
     - event
     - hits
   * - ``repass_start``, ``retained_take``
     - a repass enters the detection order, a repass is taken from its retained bank
     - 77, 72
   * - ``release_idle_chain``, ``release_running_pass``, ``release_queued_pass``
     - a release acts with no pass running, with one running, with passes queued
     - 3, 2, 2
   * - ``release_by_abort``, ``release_by_drained_end``, ``release_missed``
     - an abort of a first pass releases its chain, a drained end is taken, a release misses
     - 1, 1, 3
   * - ``retained_bank_freed``, ``completion_drained``, ``completion_retained``
     - a closing chain frees its retained bank, completions with ``DRAINED`` and with ``RETAINED``
     - 3, 4, 74
   * - ``refuse_open_name``, ``refuse_repass_no_chain``, ``refuse_repass_released``, ``refuse_repass_end``
     - a push refused for the name of an open chain, a repass of no open chain, of a released chain, of a chain with its end queued
     - 2, 2, 1, 1
   * - ``refuse_keep_two_chains``, ``refuse_first_two_chains``
     - a first pass refused with two chains open, with ``KEEP`` and without
     - 1, 2
   * - ``refuse_prior_mmse``, ``refuse_prior_scale_zero``
     - ``PRIOR`` on an MMSE first pass, ``PRIOR`` with ``LLR_SCALE`` 0
     - 3, 3
   * - ``prior_one_beat_record``, ``prior_two_beat_record``
     - a vector taken with its one-beat or two-beat prior record
     - 47,839, excluded
   * - ``prior_early_tlast``, ``prior_missing_tlast``
     - an early and a missing ``tlast`` on the prior stream
     - 1, 1
   * - ``drsd_nonzero_prior``, ``empty_partition_with_prior``
     - a DRSD vector with a prior that is not zero, an empty partition with a prior
     - 95,023, 1,465

The saturation of A(s, j) in the SIC coefficients has no point, because it is not visible at the top and a top-level point would have to reach into the generate blocks of ``gmd_sic_coef``.

Functional points
~~~~~~~~~~~~~~~~~

``dv/checkers/gmd_top_cov.sv`` is bound into ``gmd_top`` in every top-level simulation.
Its points sample job control at a packet start, a descriptor push or an abort write, and the detection paths at the assembler's inputs.
Hit counts are of an earlier ``make coverage`` run at ``JOBS=2``, large and small builds together, made before the DRSD corner tests were added to the suite. The full ``.ci/run`` of the figures above hit all 136 points again, and its counts are in ``build/cov/points.txt``.

.. list-table::
   :header-rows: 1

   * - point
     - counts
     - hits
   * - ``cg_top_qam.cp_mmse``
     - streams of MMSE packets at QPSK, 16, 64, 256 and 1024-QAM
     - 275, 291, 302, 198, 277
   * - ``cg_top_qam.cp_drsd``
     - streams of DRSD packets at QPSK, 16 and 64-QAM
     - 163, 164, 151
   * - ``cg_top_shape.cp_mmse_s<N>``, bin k
     - MMSE packets of N streams and N + k antennas
     - every one of the 36 pairs at least once (N = 1 and 8 antennas: 5 and 1, N = 8 and 8 antennas: 92)
   * - ``cg_top_shape.cp_drsd_s<N>``, bin k
     - DRSD packets of N streams and N + k antennas
     - every one of the 26 pairs at least once (N = 4 and 4 antennas: 47)
   * - ``counter_hyp_on``, ``counter_hyp_off``
     - DRSD packets with a 64-QAM stream, ``COUNTER_HYP`` set and clear
     - 64, 20
   * - ``err_streams_zero``, ``err_streams_over``, ``err_rx_below_streams``, ``err_rx_over``
     - pushes with no stream, more streams than the build, fewer antennas than streams, more antennas than the build
     - 2, 3, 5, 2
   * - ``err_qam_none``, ``err_qam_over``, ``err_sc_zero``, ``err_sc_over``, ``err_sym_zero``
     - pushes with a used stream of code 0, of code 6 or 7, no subcarrier, more subcarriers than the build, no symbol
     - 5, 8, 2, 2, 2
   * - ``err_drsd_streams``, ``err_drsd_qam``
     - DRSD pushes with more than 4 streams, with 256 or 1024-QAM on a used stream
     - 3, 6
   * - ``err_dup_queued``, ``err_dup_started``, ``err_overflow``
     - pushes of an ID in the descriptor queue, of an ID in the detection order, into a full queue
     - 2, 2, 2
   * - ``desc_queue_full``, ``desc_queue_empties``
     - cycles with the descriptor queue full, and the queue going empty
     - 233,094, 110
   * - ``order_queue_full``, ``order_queue_empties``
     - cycles with 8 packets started, and the order going empty
     - 1,187, 92
   * - ``cmpl_queue_full``, ``cmpl_queue_empties``
     - cycles with the completion queue full, and the queue going empty
     - 4,464, 256
   * - ``cg_top_abort.x_stage_phase``
     - abort writes by stage (PRE, DET) and by the named packet's phase: in the descriptor queue, in channel input, started and not taken, in detection, every vector taken, none
     - PRE 2, 4, 2, 2, 2, 4; DET 16, 2, 2, 4, 2, 4
   * - ``bank_swap_other_busy``
     - detection takes a bank while the other one is not free
     - 303
   * - ``output_held_at_limit``
     - output held with the sequencer out of credits
     - 2,075
   * - ``mmse_ill_record``, ``drsd_ill_record``
     - records flagged ill-conditioned on each path
     - 27,264, 37,493
   * - ``mmse_llr_top``, ``mmse_llr_bottom``, ``drsd_llr_top``, ``drsd_llr_bottom``
     - records with an LLR at 127 and at -127 on each path
     - 59,273, 59,875, 95,051, 95,936
   * - ``cg_top_cands.cp_count``
     - rotations with 16, 17 and 18 DRSD candidates
     - 178,315, 50,158, 4,249

The other checkers hold 14 cover points. 13 of them were hit in that run, and ``buffer_nearly_full`` is the exclusion above.

Pair mode points
~~~~~~~~~~~~~~~~

The checkers of the candidate generator, the sequencer, the front end, job control, the minimum tracker and the SIC array hold 45 cover points of pair mode, and ``gmd_top_cov.sv`` holds none.
``make coverage`` has not been completed on the pair mode RTL. At ``JOBS=2`` on the shared machine, beside mutant proofs and other work, the two top-level models took about 22 minutes to build and the first two items about 40 minutes, so the run was stopped.
The counts below are of the unit tests of the pair path alone: ``dv/unit/cand_gen``, ``det_seq``, ``min_tracker``, ``sic``, ``drsd_front``, ``perm_chol``, ``drsd_chain``, ``job_ctrl`` and ``llr_assembler`` with ``GMD_COVERAGE=1``, pytest ``-n 2``, 38 items passed in 517 s, judged by ``dv/coverage/report.py``.
The report counts 56 points in the checkers that these tests bind, 39 of them of pair mode, and every one was hit.

.. list-table::
   :header-rows: 1

   * - checker
     - pair points
     - fewest hits
   * - ``gmd_cand_gen_chk``
     - 9 stream mixes, a single counter point, a counter point of a, three counter points of b
     - 401 (three counter points of b)
   * - ``gmd_det_seq_chk``
     - ``pair_at_rate``, ``pair_waits_for_form``, ``pair_after_one_stream``, ``one_stream_after_pair``, ``pair_erasure``
     - 12 (``one_stream_after_pair``)
   * - ``gmd_drsd_front_chk``
     - 7, from ``pair_vector_streams`` to ``pair_with_priors``
     - 38 (``pair_after_one_stream``)
   * - ``gmd_job_ctrl_chk``
     - ``pair_pass_taken``, ``pair_repass_taken``, ``pair_refused``, ``repass_staged_pair_ignored``
     - 9 (``pair_repass_taken``)
   * - ``gmd_min_tracker_chk``
     - 8, vectors of 2, 3 and 4 streams to a change of form
     - 34 (change of form)
   * - ``gmd_sic_array_chk``
     - 9, vectors of 2, 3 and 4 streams to both changes of form
     - 2 (one-stream after pair)

Verilator merges the instances of a generate loop whose body holds a cover property, so the nine stream mixes of the candidate generator are counted as three points, one per constellation of a.
A mix of b that no test sends would not show there, and ``pair_random_mixes`` asserts every mix itself.
The same run covered 2,667 of 2,749 lines (97.0 %) and 2,695 of 2,780 branches (96.9 %) of the files these tests simulate. These are not the figures of the whole RTL.
The branches missed in the files that pair mode changed are:

* the constellation case items of ``axis_bits`` in ``gmd_cand_pair_counter`` and of ``axis_levels`` in ``gmd_cand_pair_near``, which are constant functions,
* early returns of functions: the clamps of r in ``gmd_drsd_front`` (lines 93, 94, 102, 103), the guard saturation and the partition merge in ``gmd_min_tracker`` (96, 97, 103, 104) and the rotation count in ``gmd_perm_chol`` (135, 136),
* the removal of a one-stream counter point that another bit already names, in ``gmd_cand_gen`` (189, 190),
* the else branches at lines 367 and 368 of ``gmd_min_tracker``, where a pair rotation's stream was already written by an earlier rotation of the vector. The tracker's unit test sends 3-stream pair vectors (858 hits of that point) and still leaves both branches untaken, and the top-level tests were not run with coverage.

Run time
~~~~~~~~

Every model is built once per configuration under a file lock and reused by later runs while its sources, options and parameters are unchanged.
``make test`` builds the two top-level models side by side, which takes four compile jobs for a few minutes, and runs the model-only tests of ``dv/model`` on the other cores meanwhile (``MODEL_JOBS``, the cores less four and at least one).
The pytest run of the unit and top-level tests starts once both are done, and every cocotb test of ``dv/top`` is its own pytest item, so parallel workers share the models.
The four tests of ``dv/top/test_drsd_corners.py`` are the exception and run as one item per build.
Run as items of their own they saved little, and the large build then missed two lines and a branch of ``gmd_inv_pkg`` that the four tests reach only in one simulation, so they stay together.
``GMD_BUILD_JOBS`` sets the compile jobs of one model (2 by default).
Models are built with ``--output-split-cfuncs 2000``, because without it the compiler spent more than 14 minutes on a single generated function of the large build's coverage model, and the whole step waited for it.

Parallel workers take one item at a time (``--maxschedchunk=1`` in ``pytest.ini``), longest first.
``dv/conftest.py`` orders the items by the wall times of the slowest ones in a coverage run, and a top-level simulation that is not in its table yet is placed among the long ones, so that no long item starts near the end of a run.
The table only orders the items and is refreshed when the slow items change.
pytest-xdist still sends every worker two neighbouring items at the start, so the conftest pairs the longest of these first items with the shortest, the second longest with the second shortest and so on, because otherwise both ``drsd_accuracy`` items ran one after the other on one worker.

``make ci`` starts ``make formal`` and ``make mutants`` side by side in the tail of the test run.
The pytest controller writes the number of workers left without an item to ``GMD_IDLE_FILE`` each time an item ends, and ``.ci/steps.py`` starts both targets once that number reaches half the workers, with ``FORMAL_JOBS`` at 2 and ``MUTANT_JOBS`` at 5 for every 8 cores.
The two proof tasks take three cores, the base case and the induction step of ``banks_kind`` beside ``banks_cover``, and the shorter tasks follow ``banks_cover``.
The test then holds at most half the cores, and fewer as its last items end, so the machine is oversubscribed by up to half for the rest of the test run.
A mutant row used 0.86 cores on average while it ran (4,740 CPU seconds over 5,486 row seconds in ``make mutants`` at 4 workers on the shared machine), so five rows about fill the cores that the proofs leave once they end.
An earlier form of the bank proof (``banks_bmc``, bounded to depth 66 by ``abc bmc3``) beside a test run at 4 workers reached step 61 of 66 when its 540 s time-out ended it, on a shared machine at a load average of 11 to 15. ``banks_kind``, which replaced it, has 1,200 s.

.. list-table::
   :header-rows: 1

   * - run, ``JOBS=2``, ``GMD_BUILD_JOBS=1``, from an empty build folder unless stated
     - wall time
     - of which top-level models
     - result
   * - ``make test``
     - 1,296 s
     - 237 s
     - 407 passed, 3 known failures
   * - ``make coverage``
     - 2,450 s
     - 951 s
     - 3 items failed on errors of the test code, fixed since
   * - ``make coverage`` again, every model already built
     - 758 s
     - reused
     - 407 passed, 3 known failures, coverage passed
   * - ``make test`` with ``GMD_COVERAGE=1`` as a step of the last full ``.ci/run``, with the BER tests collected
     - 1,861 s
     - built in the same step
     - 582 passed, 17 known failures, coverage passed
   * - the two commands of ``make test`` with ``GMD_COVERAGE=1``, pytest at ``-n 4``, ``GMD_BUILD_JOBS=2``, before the split functions and the item order
     - 3,460 s
     - 1,132 s
     - 577 passed, 17 known failures, 5 failed on the reset value of ``CONFIG``, coverage figures met
   * - the same after them, from an empty build folder
     - 1,146 s
     - 203 s
     - 577 passed, 17 known failures, the same 5 failed, coverage figures and missed lines the same
   * - ``make test`` with ``GMD_COVERAGE=1`` as a step of the full ``.ci/run`` of release 1.0 (tests of ``c4d3ea8``), 8 workers, beside a layout and a long top-level run
     - 1,183 s
     - built in the same step
     - 602 passed, 15 known failures, coverage passed

The runs shared the 8-core machine with other work at a load average of 8 to 30 (5 to 17 for the last two), so a dedicated 2-core machine can be faster or slower.
The longest single item is ``drsd_accuracy`` of the large build (158 s in ``make test``, 311 s in the last run of the table).
The last row is the only run with 8 workers, as ``make ci`` takes them, and its pytest part took 876 s.

Long runs
~~~~~~~~~

``GMD_LONG=1`` lengthens five top-level tests and leaves the others as they are.
``back_to_back`` sends four 3-symbol packets of up to 1,024 subcarriers instead of three 2-symbol packets of 128, ``throughput`` and ``drsd_throughput`` send five packets instead of three, and in ``dv/top/test_pair_soak.py`` the soak runs eight rounds instead of two and the far test four packets instead of one.
It is not part of ``make test`` or CI.

We ran all of ``dv/top`` with it in both builds (``GMD_LONG=1 python3 -m pytest -n 2 dv/top`` after ``dv/top/build_models.py``), once on the RTL before the inverter's input registers, twice after them, at seeds 1 and 7, and once on the RTL of release 1.0.
Every item passed, with the listed known failures (``one_antenna_corner`` until release 1.0, and three BER points per build) failing as expected.
The run on the release RTL was made without ``-s``, so its RESULT lines were not kept.

.. list-table::
   :header-rows: 1

   * - RTL
     - items
     - model build
     - pytest wall time
     - load average
   * - ``4deed7b``
     - 83 of 83 passed, then the 18 BER items, 18 of 18 passed
     - 274 s
     - 565 s and 73 s
     - 8 to 11
   * - ``3f82c8e`` (inverter input registers)
     - 101 of 101 passed
     - 520 s
     - 1,528 s
     - 9 to 16
   * - ``3f82c8e``, seed 7
     - 104 of 104 passed, with the 3 new collection self-tests of ``dv/top/test_env.py``
     - reused
     - 1,192 s
     - 10 to 16
   * - ``434b84b`` (release 1.0, tests of ``c4d3ea8``)
     - 116 of 116 passed
     - inside the run
     - 1,434 s
     - not recorded, beside a CI run and a layout

The 101 items are 84 simulations and the 17 tests of ``dv/top/test_env.py``.
Every RESULT line of the three runs is the same, 293 in each, the simulated times included.
The long ``throughput`` measured 2.000 cycles per vector over 25,600 vectors in the large build and 6,400 in the small one, and ``drsd_throughput`` 4.000 over 15,360 and 3,840, with no output stall cycle across the five packets in any of them.
Preprocessing took 8.000 cycles per subcarrier in the large build and 7.961 in the small one, for every packet of both tests.
The simulated times are equal, so the longer wall time of the second run comes from the shared machine, on which ``drsd_accuracy`` of the small build took 461 s against 150 s in the first.

Pair mode code review
---------------------

We read the RTL that pair mode added or changed as a whole and held it against the DRSD pair mode section and the DRSD section.
The reading covered ``gmd_cand_pair`` and its engines, counter unit, estimate unit and generated shape table with its generator, the pair paths of ``gmd_min_tracker``, ``gmd_sic_array``, ``gmd_sic_lane`` and ``gmd_sic_coef``, ``gmd_perm_chol``, ``gmd_drsd_front``, ``gmd_det_seq``, the ``PAIR`` rule and chain shape in job control and the register file, the two packages and the bound checkers of these units.
The RTL of ``gmd_sic_layer``, ``gmd_min_tracker_tree`` and ``gmd_perm_chol_layer``, which pair mode did not change, was not read again.

We looked in particular at 2 and 3 streams, mixed constellations, ``COUNTER_HYP`` clear with a missing partition, saturated priors, an abort or a drain between the two rotations of a vector and output back-pressure during a change of form.
None of them gave a fault.

* At 3 streams the tracker takes a's LLRs from rotation 0 and only c's from rotation 1, and streams past the packet's count stay zero.
* A bit with one empty partition gets +127 or -127 whatever its prior, and a prior of -128 is read as -127 before the front end (``in_prior_no_min_code``).
* An abort or a drain turns only later takes into erasures, so a pair vector already taken finishes both rotations, and an erasure waits until the DRSD records in flight have retired.
* The in-flight count of a record drops when the assembler writes it into the output buffer, so a change of form does not wait on ``m_axis_llr`` and back-pressure only holds the credits.
* The widths of the pair path hold their worst values. The conditional estimate of a stays below 2^26.5 in 28 signed bits, the multiples of rho_23 below 2^24.9 in 26, the level weights of the eight-nearest engine below 2^30.5 in 33, and the sequencer's hold counter needs 3 bits for 7.

No bug was found, that is, nothing by which a record or a completion can be wrong or the block can hang.
The table lists the findings.

.. list-table::
   :header-rows: 1

   * - where
     - finding
     - kind
     - action
     - covered by
   * - ``gmd_min_tracker_chk.sv``
     - Of the 24 partition minima of a rotation the checker asserted only those on each bit's hard-decision side, so a wrong minimum on the other side went unseen.
     - missing property
     - ``partition_minima`` rebuilds every minimum from the candidates over all slices of a rotation (slot j of layer 3 below 2 c_b, of layer 2 below 2 c_a).
     - ``dv/unit/min_tracker`` at 4 and 8 streams passes with it. It fires on a copy of the tracker that also counts slot 2 c_a of layer 2, which the hard-side assertion lets through.
   * - ``gmd_min_tracker_chk.sv``
     - No checker asserted which rotation's LLRs a stream takes or where they go in the record. Only the scoreboards of the tests compared records with the model.
     - missing property
     - ``record_llrs_placed`` builds each record from the rotations' LLRs (stream r from rotation r, or in pair mode from the first rotation with the stream in layer 3 or 2) and compares both halves.
     - ``dv/unit/min_tracker`` at 4 and 8 streams passes with it. It fires on a copy whose record takes a stream from the latest rotation that has it in layer 3.
   * - ``gmd_perm_chol_chk.sv``
     - The layer order of a pair rotation was checked only for used soft layers and two different rotations, not against the pairing rule.
     - missing property
     - ``pair_layer_order`` derives the order of each pair rotation from the subcarrier's V-BLAST order and the pairing table.
     - ``dv/unit/perm_chol`` at 4 and 8 streams passes with it. It fires on a copy that swaps the two hard layers of rotation 0 at 4 streams.
   * - ``gmd_perm_chol.sv``, ``gmd_drsd_front.sv``
     - The number of rotations a vector makes was written out in both units, which must agree on it.
     - risk
     - One function ``rotations_made`` in ``gmd_drsd_pkg`` serves both.
     - ``dv/unit/perm_chol``, ``dv/unit/drsd_front``, ``dv/top/test_pair.py`` (small build)
   * - ``gmd_cand_gen.sv``
     - The output gives the pair path priority without a check, so a one-stream rotation meeting a pair slice would be lost silently. The sequencer's wait at a change of form prevents this.
     - risk
     - None in the RTL.
     - ``in_form_change`` (``gmd_cand_gen_chk``) and ``form_change_on_idle_path`` (``gmd_det_seq_chk``)
   * - ``gmd_cand_pair.sv``, ``gmd_drsd_front.sv``
     - The rotation ring, the estimate phases and the front end's held vector depend on pair vectors at least 8 cycles apart.
     - risk
     - None in the RTL.
     - ``pair_take_spacing``, ``in_pair_rate`` and ``in_pair_spacing``
   * - ``gmd_cand_pair.sv``
     - The test ``position < LIST_SLOTS`` is always true (base positions reach 63 of 72), and the tag's ``counter_hyp`` is delayed twice, in ``counter_hyp_b_q`` and in ``rot_code_q``.
     - style
     - Left, because synthesis removes the test and merges the lines.
     - none
   * - ``gmd_perm_chol.sv``
     - Pair rotations 2 and 3 get the one-stream layer order, which is never used because they leave as zero factors. The comment said they keep that order.
     - style
     - Comment corrected.
     - ``dv/unit/perm_chol``
   * - ``gmd_drsd_front.sv``, ``gmd_perm_chol.sv``
     - Not in Verible's format.
     - style
     - Formatted, and the mutant rows on both files follow their lines.
     - ``dv/unit/drsd_front``, ``dv/unit/perm_chol``, ``make lint``
   * - ``gmd_det_seq.sv``, ``gmd_job_ctrl.sv``, ``gmd_pkg.sv``, ``gmd_chan_ingest.sv``, ``gmd_cand_gen.sv``
     - Not in Verible's format, mostly from before pair mode. The sequencer's ``PAIR_W`` counts LLR pairs and has nothing to do with pair mode.
     - style
     - Left, because formatting would move many lines that other work changes.
     - none

Every file of the pair path stays below 600 lines of logic, holds one module, connects its ports by name and keeps its multiplies in stages of their own.

Each new assertion was run against a copy of ``rtl/`` outside the repository with one line changed, through ``GMD_RTL_ROOT``, and fired there.
The unit test's own scoreboard sees a misplaced record half a cycle before ``record_llrs_placed`` does and ends the test, so that assertion was run on its copy with a test that only logs the scoreboard's mismatches.
We also ran the nine items of ``dv/top/test_pair.py`` once in the event-driven simulator (small build, every checker bound, ``make test-event``'s command with the pair test module).
Eight passed, with the three new assertions holding, and ``pair_descriptor_rules`` failed with 64 of 112 records wrong.
The fault is not in pair mode.
A DRSD packet of either form with fewer antennas than the build (2 streams of QPSK on 3 of 4 antennas, 8 subcarriers, 2 symbols) gives unknown LLRs there, and with 4 antennas both forms pass.
Probes bound for that run outside the repository traced it back to the ingest.
The padded row of the unused antenna leaves ``gmd_chan_ingest`` with an unknown ``h_fold``, because ``e_fold_prod`` multiplies the zeroed ``e_norm_2`` of that row by ``e_white_2``, which is read from a RAM slot that the packet never wrote, and zero times an unknown value stays unknown in a four-state simulator.
The row reaches the inverter's row delay line, ``gmd_inv_gnorm_chk`` reports an unknown result (``result_known``), and the front end receives state word 0 with the ``hw`` entries of that antenna unknown (bits 96 to 127 and 230 to 261), where the ingest section counts such rows as zero.
From there the unknown value reaches the candidate generator (``out_pair_slice``, ``out_pair_levels_legal``) and the records.
In two-state simulation and in hardware the product is zero, and under Verilator every record matches the model.
The ingest now clears ``e_white_2`` on a padded row, as it already cleared the row's noise variance, which changes no bit in two-state simulation.
With that change ``pair_descriptor_rules`` passes in the event-driven simulator (``make test-event EVENT_SIM_MODULE=test_pair EVENT_SIM_FILTER=pair_descriptor_rules``), and the same command on the ingest without it fails, and ``dv/unit/ingest`` passes.
All nine items of ``dv/top/test_pair.py`` then passed in the event-driven simulator with every checker bound (``make test-event EVENT_SIM_MODULE=test_pair``).

With the changes of the review, ``dv/unit/min_tracker``, ``dv/unit/perm_chol`` and ``dv/unit/drsd_front`` at 4 and 8 streams, ``dv/unit/drsd_chain``, ``dv/unit/sic``, ``test_cand_gen`` and ``test_cand_pair`` of ``dv/unit/cand_gen``, the small build's ``pair_packets`` of ``dv/unit/pre_chain`` and the nine small-build items of ``dv/top/test_pair.py`` passed, and ``make lint`` and ``make elab`` were clean.
The large-build items of ``dv/top/test_pair.py`` and the rest of ``make test`` were not run on them.

Not yet run
-----------

* The formal record proof leaves out the detection datapaths, whose one record per vector in order is asserted in simulation only.
* The long runs (``GMD_LONG=1``) are made by hand, so a later change is not checked by them until they are run again.
* Six top-level tests run on the small build's netlist (``make gate-top``), without checkers, and no test runs on a routed netlist.
