Microarchitecture
=================

The block has two halves joined by a two-bank channel-state memory.
Preprocessing turns each subcarrier's channel matrix into detection state and writes it into the filling bank.
Detection reads the draining bank once for every received vector.
Both halves run on ``clk`` and work on different packets, so the next packet's preprocessing overlaps the current packet's detection.

The descriptor's mode selects MMSE or DRSD detection for the whole packet.
Both modes share the ingest, the Gram array and the inverter.
In DRSD mode the permuted Cholesky unit works beside the inverter and returns the rotations' factors for the inverter to pack, and the detection sequencer sends the packet's vectors to the DRSD chain instead of the linear detector.
Both detection paths and the erasure path end in the LLR assembler.

A bank can also be retained after detection, so that repasses of the same packet read it again with priors (registers, "Retained chains and repasses").
Job control keeps the two chain slots beside the banks, and a repass enters the detection order without preprocessing.
The sequencer's prior side (``gmd_det_prior``) frames the prior stream by count and holds up to two records, and each vector of a pass with ``PRIOR`` leaves the sequencer with its whole prior record.
In DRSD mode the front end forms the prior scale f per vector and sends each rotation its layers' priors, the SIC array adds the prior terms of every lane's hypothesis to its metric, and the minimum tracker subtracts each bit's own prior.
In MMSE mode the soft-symbol unit turns each vector's priors into soft means and variances, and the linear detector cancels the other streams' interference with the first-pass filter and forms the SINR of each estimate for that vector.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - rate
   * - job control
     - ``gmd_job_ctrl``
     - one APB transfer at a time
   * - channel ingest
     - ``gmd_chan_ingest``
     - one row per cycle, one subcarrier per 8 cycles
   * - Gram array
     - ``gmd_gram_array``
     - one 8x8 upper triangle per 8 cycles
   * - block Hermitian inverter
     - ``gmd_inverter`` with ``gmd_ldl_core``
     - one subcarrier per 8 cycles
   * - permuted Cholesky unit
     - ``gmd_perm_chol``
     - four rotations per subcarrier in 8 cycles
   * - channel-state memory
     - ``gmd_state_mem``
     - one word written and one read per cycle, never in the same bank
   * - detection sequencer
     - ``gmd_det_seq``
     - one MMSE vector per 2 cycles, one DRSD vector per 4 cycles, one pair vector per 8 cycles
   * - linear detector
     - ``gmd_linear_det``
     - one vector per 2 cycles
   * - max-log demapper
     - ``gmd_demapper``
     - 40 LLRs per cycle
   * - DRSD front end
     - ``gmd_drsd_front``
     - one rotation per cycle, one vector per 4 cycles
   * - candidate generator
     - ``gmd_cand_gen``
     - one rotation per cycle
   * - SIC lane array
     - ``gmd_sic_array``
     - one rotation of up to 18 candidates per cycle
   * - minimum tracker
     - ``gmd_min_tracker``
     - one record per 4 cycles
   * - LLR assembler and output buffer
     - ``gmd_llr_assembler``
     - one beat per cycle

Units connect through the interfaces in ``rtl/if``.

.. list-table::
   :header-rows: 1

   * - interface
     - from
     - to
     - contents
   * - ``gmd_pre_ctrl_if``
     - job control
     - channel ingest
     - queue head, packet start, ABORT.PRE, channel progress and framing errors
   * - ``gmd_row_if``
     - channel ingest
     - Gram array, inverter
     - one normalized row per cycle with its antenna's noise variance and the subcarrier tag
   * - ``gmd_gram_if``
     - Gram array
     - inverter, permuted Cholesky unit
     - upper triangle of P with the tag
   * - ``gmd_order_if``
     - inverter
     - permuted Cholesky unit
     - V-BLAST order and the inverter's ill-conditioning flag of a DRSD subcarrier
   * - ``gmd_chol_if``
     - permuted Cholesky unit
     - inverter
     - one rotation's factor per cycle, lambda_D, 1 / lambda_D and the flag
   * - ``gmd_ldl_if``
     - inverter schedule
     - LDL^H core
     - one 4x4 Hermitian matrix in, its inverse out
   * - ``gmd_state_wr_if``
     - inverter
     - state memory
     - two state words per subcarrier
   * - ``gmd_bank_if``
     - job control
     - state memory
     - bank states, squash, write retirement
   * - ``gmd_det_ctrl_if``
     - job control
     - detection sequencer
     - head of the detection order, bank release, ABORT.DET
   * - ``gmd_state_rd_if``
     - detection sequencer
     - state memory
     - state word reads
   * - ``gmd_det_if``
     - detection sequencer
     - linear detector, DRSD front end
     - one vector half and its state word per cycle
   * - ``gmd_est_if``
     - linear detector
     - demapper
     - unbiased estimates and SINRs of half the streams
   * - ``gmd_rot_if``
     - DRSD front end
     - candidate generator
     - one rotation: z, g, s, rho, mu and the layer map
   * - ``gmd_cand_if``
     - candidate generator
     - SIC lane array
     - a rotation with its soft-layer candidates
   * - ``gmd_metric_if``
     - SIC lane array
     - minimum tracker
     - the metric D of every candidate of a rotation
   * - ``gmd_llr_if``
     - demapper, minimum tracker, erasure path
     - LLR assembler
     - LLRs of half the streams
   * - ``gmd_credit_if``
     - LLR assembler
     - detection sequencer
     - output beat credits and per-path record retirement
   * - ``gmd_cmpl_if``
     - LLR assembler
     - job control
     - one event per record written into the output buffer

Number formats
--------------

All fixed-point values are two's complement unless marked unsigned.
``Qm.n`` has m integer bits including the sign and n fraction bits, ``Um.n`` is unsigned.
A complex value packs the real part in the low half and the imaginary part in the high half.

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - channel gains H, received vector y
     - Q1.15
   * - noise variance per antenna
     - U0.32
   * - normalized rows H_n and folded rows H_n W
     - Q1.15
   * - block exponent e
     - unsigned, 0 to 15
   * - Gram entries P, regularization lambda
     - 38 bits, 30 fraction bits (lambda unsigned)
   * - regularization floor register
     - U2.30
   * - inverter matrices
     - 24-bit mantissas per component with one signed 8-bit exponent per matrix
   * - unsigned float ``ufloat_t``
     - 16-bit mantissa in [2^15, 2^16) or zero, signed 6-bit exponent, value mant x 2^(exp-15)
   * - stored G
     - 12-bit signed mantissas with a signed 6-bit exponent per row
   * - coupling terms lambda [P^-1]_kj
     - 10-bit signed mantissas with one 4-bit shift per subcarrier
   * - soft mean of a stream
     - Q2.14, in units of the normalized constellation
   * - soft variance of a stream
     - U2.14
   * - unbiased estimates
     - Q4.14, in units of the normalized constellation
   * - LLR
     - 8 bits, saturated to [-127, 127]

Whitening and normalization
---------------------------

With W the diagonal of whitening factors w_k = sqrt(sigma_min^2 / sigma_k^2) and e the block exponent of the subcarrier, ingest delivers H_n = 2^e W H for the Gram array and H_n W for the inverter's delay line.
The Gram array forms P = H_n^H H_n + lambda I with lambda = max(4^e sigma_min^2, REG_FLOOR).
The inverter forms P^-1 and the stored MMSE weights G = 2^e P^-1 H_n^H W, so detection computes G y on the raw received vector.
While the floor does not bind, lambda is the noise variance of the scaled, whitened system.
The bias uses lambda, and the MMSE SINR uses each antenna's own variance through the filtered noise.

State layout
------------

Every subcarrier has two state words in its bank, at addresses 2 sc and 2 sc + 1.
A word is 1,280 bits in builds with more than four receive antennas and 1,024 bits otherwise.
Word h holds the streams h S/2 to (h + 1) S/2 - 1, with S the build's stream count, so each half of the linear detector reads one word.

MMSE state
~~~~~~~~~~

Each stream k has a block of B = 24 NUM_RX + 50 bits (242 in the large build, 146 in the small one).
The block of the j-th stream of a word starts at bit j B.

.. list-table::
   :header-rows: 1

   * - field
     - bits within the block
     - contents
   * - ``g``
     - 24 NUM_RX - 1 : 0
     - row k of G, antenna 0 in the low 24 bits, 12-bit signed mantissas per component
   * - ``g_exp``
     - 24 NUM_RX + 5 : 24 NUM_RX
     - signed row exponent, G_kj = mantissa x 2^(g_exp - 11)
   * - ``bias``
     - 24 NUM_RX + 27 : 24 NUM_RX + 6
     - ``ufloat_t``, beta_k = 1 / mu_k with mu_k = 1 - lambda [P^-1]_kk
   * - ``noise``
     - 24 NUM_RX + 49 : 24 NUM_RX + 28
     - ``ufloat_t``, N_k x 4^(b_e + 1), the filtered noise of stream k in units of the normalized constellation scaled by the exponent b_e of ``bias``

The coupling terms c_kj = lambda [P^-1]_kj for k < j form the upper triangle of a Hermitian matrix, so stream k takes c_jk as conj(c_kj) for j < k.
Each word carries a coupling block after its S/2 stream blocks, at bit S/2 x B (968 in the large build, 292 in the small one):

.. list-table::
   :header-rows: 1

   * - field
     - bits from the block start
     - contents
   * - ``c_sh``
     - 3 : 0
     - unsigned shift of the subcarrier, the same in both words
   * - pair n of the word's list
     - 20 n + 23 : 20 n + 4
     - c_kj as 10-bit signed mantissas, real part in the low 10 bits, value mantissa x 2^(-10 - c_sh)

Word 0 lists the pairs k < j < S/2 and then the pairs with k < ceil(S/4) and j >= S/2.
Word 1 lists the pairs S/2 <= k < j and then the pairs with ceil(S/4) <= k < S/2 <= j.
Within each group the pairs run by k and then by j.
The large build has 6 + 8 pairs in each word, the small build 1 + 2, and a build of two streams holds its one pair in word 0.
Every stream of a half needs pairs from both words, which is why the linear detector holds word 0 until word 1 arrives.

Word 1 carries two more fields after its coupling block, starting at bit S/2 x B + 4 + 20 n_1 with n_1 the pairs of word 1 (1,252 in the large build, 356 in the small one).

.. list-table::
   :header-rows: 1

   * - field
     - width
     - contents
   * - ``order``
     - 3 S
     - V-BLAST order, entry 0 in the low 3 bits: used streams by ascending [P^-1]_kk, ties to the lower index, then unused streams in index order
   * - ``ill``
     - 1
     - the subcarrier is ill-conditioned

Bits above the last field of a word are zero.
Streams at or above the packet's stream count carry zero ``g``, ``g_exp``, ``bias`` and ``noise``, and every pair that names one of them is zero.
The large MMSE state takes 2,529 of the 2,560 bits.
The inverter section gives c_sh and N_k, and the linear detector section how detection uses them.

Latencies and gap-free packets
------------------------------

The unit sections give each latency, and the block-level figures below are their sums for the large build.

.. list-table::
   :header-rows: 1

   * - figure
     - cycles
     - made of
   * - L_w, noise beat to ``noise_ready``
     - 29
     - 2 ``NUM_RX`` + 13 in ingest
   * - L_pre, a subcarrier's last channel beat to its state retired
     - 332
     - ingest 11 to row 0 and 7 more rows, Gram array 4, inverter at most 309 to word 1 in either mode, retirement 1
   * - L_det, a vector taken to its record's first beat
     - 62
     - sequencer 4 to half 0 and 1 more to half 1, linear detector 40, demapper 11, assembler 6
   * - L_det_drsd, a DRSD vector of 4 streams taken to its record's first beat
     - 83
     - sequencer 4 to half 0, front end 38 to rotation 3, candidate generator 8, SIC array 17, minimum tracker 9 to half 0 and 1 more to half 1, assembler 6

A packet of N subcarriers occupies preprocessing for 8N + 1 cycles of channel beats plus L_w and L_pre, and one symbol of 8-stream MMSE detection takes 2N cycles.
The output therefore runs without a gap across back-to-back packets when each has at least S_min = ceil((8N + 1 + L_w + L_pre + L_det) / 2N) symbols.
At N = 1,024 that is ceil(8,616 / 2,048) = 5 symbols.
Within a packet and across packets of one path, the 128 credits of the output buffer cover the credit loop of the MMSE path, so with ``m_axis_llr_tready`` high the output takes one beat per cycle without a gap at 8 streams of 1024-QAM, with and without ``PRIOR`` (LLR assembler, "Output buffer and credits").

With fewer than 4 streams the last rotation comes earlier, and L_det_drsd is 79 plus the stream count.
One symbol of DRSD detection takes 4N cycles, so DRSD packets need S_min = ceil((8N + 1 + L_w + L_pre + L_det_drsd) / 4N) symbols.
At N = 1,024 that is ceil(8,637 / 4,096) = 3 symbols.
These bounds hold between packets of one path only.
The sequencer starts a vector of another path only when the records of the old path have retired (DR-04), so a change between MMSE and DRSD costs about L_det or L_det_drsd cycles of output.
The one-stream and pair forms of DRSD count as separate paths here, so a change of form costs about the DRSD latency of the old form.

Synthesis
---------

We synthesize for the ASAP7 slow corner (RVT cells) against the 2.78 ns clock of ``syn/gmd.sdc``, which also sets 700 ps input and output delays and 50 ps of clock uncertainty.
The synthesis script, its make include and the tool versions are in ``tools/``.
``make synth-unit UNIT=<module>`` builds one unit with the large build's parameters, and ``make synth`` builds ``gmd_top``.

RAM macros
~~~~~~~~~~

An array of up to 4,096 bits stays in flops.
A larger one is tiled onto the platform's macros: one-port ``fakeram7_*`` macros for ``gmd_ram_1p`` and ``fakeregfile_*`` register files, with one read and one write port, for ``gmd_ram_1r1w``.
The wrapper picks the macro at elaboration from ``WIDTH`` and ``DEPTH``, out of the candidate table of ``gmd_ram_pkg``, which both wrappers share.
It takes the candidate whose tiles cover the array in the least area, counting the platform's 10 um placement halo on every side, because many small macros cost more floorplan than a few large ones of the same bit count.
Tiles form columns across the word and rows across the addresses, and the upper address bits select the row.
The top bits of the last column are written as zero, and the register file write mask is tied high.
``gmd_ram_1p_macro`` and ``gmd_ram_1r1w_macro`` hold the instance of each candidate.

The wrappers keep the timing of the flop arrays, with read data registered one cycle after the request.
The macro libraries do not say what the read port shows after a write, after an idle cycle or on a read of the word being written, so we treat all three as undefined and cover them in the wrapper:

- ``gmd_ram_1p`` keeps a copy of the last word read and shows it after a write or an idle cycle, so a write leaves ``rdata`` unchanged.
- ``gmd_ram_1r1w`` holds every write in a staging register for one cycle before it reaches the macro. A read of the staged address is answered from that register and does not enable the macro. No macro then reads the word it is writing, and a read in the cycle of a write to the same address still returns the old word. After a cycle without ``re`` the wrapper shows a held copy of the last word.

The held copy costs ``WIDTH`` flops per wrapper, and the staging register ``WIDTH`` plus the address bits.

The behavioural models in ``rtl/lib/macros/`` take the macro names and pins from the platform's LEF and Liberty files.
They return unknown data in the three undefined cases, so a simulation that depends on one of them fails.
They are listed in ``rtl/gmd.f`` ahead of the wrappers, and synthesis leaves them out to link the Liberty cells instead.
The large build maps its arrays as follows.

.. list-table::
   :header-rows: 1

   * - array
     - words x bits
     - mapping
   * - ingest row buffer (``u_rows``)
     - 16 x 561
     - 9 ``fakeregfile_64x64``
   * - inverter H delay line (``u_hline``)
     - 128 x 1,152
     - 18 ``fakeregfile_128x64``
   * - inverter block delays ``u_bd_delay``, ``u_a_inv_delay``, ``u_x_delay``
     - 8 x 1,264, 16 x 488, 16 x 776
     - 28, 11 and 17 ``fakeregfile_32x46``
   * - inverter block delays ``u_e_inv_delay``, ``u_y_delay``
     - 8 x 488, 4 x 776
     - flops
   * - state memory, one array per bank
     - 2,048 x 1,280
     - 40 ``fakeram7_256x256`` per bank, 5 columns by 8 rows
   * - inverter word delay of the MMSE words (``u_word_delay``)
     - up to 32 x 1,280
     - 28 ``fakeregfile_32x46``
   * - Cholesky ring of P (``u_ring``)
     - 64 x 654
     - 11 ``fakeregfile_64x64``
   * - SIC array sideband (``u_side_ram``)
     - 32 x 268
     - 6 ``fakeregfile_32x46``
   * - LLR output buffer (``u_buffer``)
     - 128 x 395
     - 7 ``fakeregfile_128x64``
   * - candidate generator pair rotation ring (``u_pair.u_ring``)
     - 8 x 1,176
     - 26 ``fakeregfile_32x46``

``make synth`` counted 80 one-port macros and 136 register files before the rows carried their noise variances.
The wider row arrays then took 9 and 18 register files in place of 12 and 16 (``make synth-unit`` of ``gmd_chan_ingest`` and ``gmd_inverter``).
With pair mode the SIC array's sideband takes 12 register files (SIC lane array and minimum tracker), and ``make synth`` of commit 8e56266 counts 80 one-port macros and 167 register files.

Results
~~~~~~~

Each figure below comes from the make target in the first column (``make synth-unit UNIT=<module>`` for a unit).
Synthesis reports two timings.
The first takes the clock as ideal and wires by fan-out, and leaves out the buffers that layout adds on wide nets.
The second is an estimate of the layout with wires, clock tree and port buffers, and it is the one to hold against 2.78 ns.
Areas include the macros.

.. list-table::
   :header-rows: 1

   * - target
     - RTL commit
     - worst slack, ideal clock (ps)
     - estimated period (ps)
     - cells
     - registers
     - macros
     - area (um2)
   * - ``gmd_job_ctrl``
     - 3cc5f9c
     - 1,035.7
     - 1,057
     - 9,185
     - 2,153
     - 0
     - 1,300.6
   * - ``gmd_chan_ingest``
     - 3cc5f9c
     - 916.2
     - 1,167
     - 49,072
     - 5,978
     - 12
     - 7,595.6
   * - ``gmd_gram_array``
     - 3cc5f9c
     - 960.8
     - 1,094
     - 146,307
     - 11,633
     - 0
     - 18,718.2
   * - ``gmd_inverter``
     - 434b84b
     - 8.3
     - 2,554
     - 1,374,017
     - 207,424
     - 100
     - 218,078.2
   * - ``gmd_state_mem``
     - 3cc5f9c
     - 1,493.5
     - 555
     - 39,153
     - 5,268
     - 80
     - 225,252.9
   * - ``gmd_det_seq``
     - d57f8aa
     - 1,205.5
     - 704
     - 25,740
     - 4,215
     - 0
     - 3,359.7
   * - ``gmd_linear_det``
     - 3cc5f9c
     - 1,495.4
     - 1,092
     - 142,962
     - 9,936
     - 0
     - 18,696.5
   * - ``gmd_demapper``
     - 3cc5f9c
     - 98.0
     - 2,550
     - 94,511
     - 13,108
     - 0
     - 13,630.9
   * - ``gmd_llr_assembler``
     - d57f8aa
     - 1,304.4
     - 677
     - 18,073
     - 4,168
     - 7
     - 4,579.0
   * - ``gmd_perm_chol``
     - 3cc5f9c
     - 1,355.1
     - 1,261
     - 205,622
     - 46,766
     - 11
     - 32,028.8
   * - ``gmd_drsd_front``
     - 3cc5f9c
     - 1,208.9
     - 1,380
     - 265,630
     - 45,295
     - 0
     - 37,338.6
   * - ``gmd_cand_gen``
     - 3cc5f9c
     - 1,225.1
     - 1,067
     - 85,463
     - 11,696
     - 0
     - 11,527.8
   * - ``gmd_sic_array``
     - 3cc5f9c
     - 1,585.3
     - 1,035
     - 514,474
     - 73,373
     - 6
     - 72,051.1
   * - ``gmd_min_tracker``
     - 3cc5f9c
     - 1,289.2
     - 1,366
     - 53,773
     - 6,213
     - 0
     - 7,311.8
   * - ``gmd_job_ctrl``
     - c749314
     - 906.8
     - 1,406
     - 11,280
     - 2,566
     - 0
     - 1,580.7
   * - ``gmd_inverter``
     - e7fc5b0
     - 46.7
     - 2,542
     - 1,499,294
     - 221,357
     - 100
     - 235,023.5
   * - ``gmd_linear_det``
     - 152d706
     - 51.3
     - 2,536
     - 355,920
     - 58,897
     - 0
     - 52,640.6
   * - ``gmd_soft_sym``
     - e8269d5
     - 14.4
     - 2,548
     - 138,045
     - 14,716
     - 0
     - 19,038.4
   * - ``make synth`` (``gmd_top``)
     - 434b84b
     - 895.3
     - 1,648
     - 3,015,267
     - 442,483
     - 216
     - 667,893.6
   * - ``gmd_chan_ingest``
     - 43849c9
     - 1,006.9
     - 1,187
     - 50,428
     - 6,483
     - 9
     - 8,882.8
   * - ``gmd_inverter``
     - 43849c9
     - 21.3
     - 2,534
     - 1,573,257
     - 231,301
     - 102
     - 246,779.4
   * - ``make synth`` (``gmd_top``)
     - b03a46b
     - 594.1
     - 1,846
     - 3,589,152
     - 540,939
     - 216
     - 755,416.3
   * - ``gmd_inverter``
     - b03a46b
     - 32.8
     - 2,543
     - 1,577,140
     - 231,889
     - 102
     - 247,577.4
   * - ``make synth`` (``gmd_top``)
     - 909bcd3
     - 865.7
     - 1,730
     - 3,489,401
     - 528,343
     - 217
     - 739,685.3
   * - ``gmd_job_ctrl``
     - 90466e3
     - 972.7
     - 1,252
     - 12,149
     - 2,584
     - 0
     - 1,717.1
   * - ``gmd_det_seq``
     - 90466e3
     - 1,191.7
     - 711
     - 25,762
     - 4,222
     - 0
     - 3,357.7
   * - ``gmd_apb_regs``
     - 90466e3
     - 1,073.4
     - 831
     - 1,065
     - 203
     - 0
     - 140.8
   * - ``gmd_chan_ingest``
     - 90466e3
     - 1,133.7
     - 1,172
     - 51,014
     - 6,492
     - 9
     - 8,970.6
   * - ``gmd_llr_assembler``
     - 90466e3
     - 1,304.4
     - 665
     - 17,910
     - 4,168
     - 7
     - 4,550.6
   * - ``gmd_cand_gen``
     - 20ed7d9
     - -1.2
     - 2,554
     - 164,792
     - 29,450
     - 26
     - 25,494.4
   * - ``gmd_cand_gen``
     - 9e7d367
     - 42.3
     - 2,556
     - 143,821
     - 28,339
     - 26
     - 22,590.4
   * - ``gmd_cand_pair``
     - 20ed7d9
     - 30.0
     - 2,554
     - 90,539
     - 15,666
     - 26
     - 14,948.0
   * - ``gmd_cand_pair_near``
     - 20ed7d9
     - 1,281.9
     - 1,051
     - 22,705
     - 1,879
     - 0
     - 2,893.6
   * - ``gmd_cand_pair_est``
     - 20ed7d9
     - 1,621.3
     - 677
     - 3,945
     - 596
     - 0
     - 544.1
   * - ``gmd_cand_pair_counter``
     - 20ed7d9
     - 1,598.7
     - 649
     - 686
     - 27
     - 0
     - 75.8
   * - ``make synth`` (``gmd_top``)
     - 8e56266
     - 702.2
     - 1,771
     - 3,705,616
     - 563,419
     - 247
     - 778,553.7
   * - ``make synth`` (``gmd_top``)
     - a82de01
     - 679.1
     - 1,834
     - 3,676,965
     - 562,308
     - not counted
     - 773,369.0

Every row was measured with the script's default margin of 8 % of the period kept out of area recovery, with ``SYNTH_THREADS=2`` except the inverter's row, which ran with ``SYNTH_THREADS=3``.
Commit 3cc5f9c holds the flags and the registered ``x_w`` of the post-processing, and commit b02d056 adds the inverter's input registers (inverter section) without changing the RTL of any other unit.
Commit fa98f8a moves the rounding increment of the LDL^H core's elimination into a stage of its own and changes no other unit.
Commit 434b84b adds the noise-enhancement rule of the ill-conditioning flag, with the pipe of P's diagonal in the inverter and a 4-bit ``ILL_SHIFT`` in the units that carry it, and is the RTL of release 1.0.
We measured the inverter and the whole large build again on 434b84b and kept the other rows.
Commit d57f8aa raises the output buffer and the sequencer's credits to 128 beats, and ``gmd_det_seq`` and ``gmd_llr_assembler`` were measured again on it. On 434b84b the wider ``ILL_SHIFT`` adds a bit to the registers that hold it in ``gmd_chan_ingest``, ``gmd_job_ctrl`` and ``gmd_perm_chol``, and 8 bits to the floor threshold shifter of ``gmd_perm_chol``, and these units were not synthesized alone again, though ``make synth`` of 434b84b contains them and meets.
Before the merge, ``gmd_job_ctrl``, ``gmd_inverter`` and ``make synth`` were run again on 3cc5f9c and gave the same figures as their earlier rows.
Commit c749314 holds job control with MMSE passes with ``PRIOR`` legal, commits 8068437, 152d706 and e8269d5 hold the inverter with the coupling terms and the filtered noise, the linear detector with the soft-symbol unit inside it, and the soft-symbol unit, and 909bcd3 is the whole large build with the MMSE path with priors.
The units of 909bcd3 differ from those rows in the axis steps of the soft-symbol unit inside ``gmd_linear_det`` (the unit's own row has them) and in three lines of the inverter's coupling unit, and were not synthesized alone again.
Commit 90466e3 is the first integration of DRSD pair mode.
We synthesized the units that pair mode changed and that have no synthesis of their own on it: job control, the sequencer, the register file ``gmd_apb_regs``, the ingest and the assembler, each with ``SYNTH_THREADS=1`` and the default margin.
All five meet the ideal clock and the layout estimate.
The permuted Cholesky unit, the DRSD front end, the SIC lane array and the minimum tracker were synthesized with pair mode in their own sections (Permuted Cholesky unit, DRSD front end and candidate generator, SIC lane array and minimum tracker), and their rows above are older.
``make synth-unit UNIT=gmd_cand_gen`` stops on 90466e3 before mapping, because the rotation ring ``u_pair.ring_rot`` of the pair path is an inferred memory of 8,784 bits and synthesis refuses one above 4,096 bits (RAM macros above).
Commit 20ed7d9 puts that ring on register file macros and changes no other unit's logic.
With the default margin its candidate generator missed the ideal clock by 1.2 ps, with -1.6 ps of total negative slack on two endpoints, and met the layout estimate with 226 ps to spare.
Both endpoints were squared offsets of the one-stream path, whose RTL did not change (``u_axis_i.offset_q[6][0]`` to ``u_axis_i.out_sq[362]`` and ``[363]``).
Before pair mode the same unit reached 1,067 ps by the estimate and met the ideal clock with 1,225.1 ps (row of 3cc5f9c).
With the pair path the estimate of the whole unit reaches the 92 % aim, so synthesis built the 27 x 27 squarers in their small form as well. The failing path runs from an offset register with 24 loads through a chain of 23 full adders, where the ideal clock is the more pessimistic timing.
Commit 9e7d367 orders the one-stream cells by level weights in place of the squared offsets (Timing of single units below), and the unit meets the ideal clock with 42.3 ps to spare and the estimate with 224 ps.
Its ten worst endpoints are then weight sums of the pair engines, whose RTL did not change.
Its four pair modules meet both timings when synthesized alone, ``gmd_cand_pair`` with 30.0 ps to spare on the ideal clock.
The rows of 20ed7d9 ran with ``SYNTH_THREADS=2`` for ``gmd_cand_gen`` and 1 for the others.
Every other unit meets the layout estimate and the ideal clock when synthesized alone.
``make synth`` of 8e56266, with every branch of pair mode merged, meets the ideal clock with 702.2 ps to spare, worst on a product term of the linear detector (``u_linear_det.cx_term_im``), and the estimate with 1,771 ps.
The square that missed in the candidate generator alone met within the whole build.
The build has 3.2 % more cells than that of b03a46b, and 31 more macros, the 26 register files of the candidate generator's ring among them.
``make synth`` of a82de01, with the level weights of the candidate generator, the cleared whitening factor of padded ingest rows and the shared multiplier and stage modules of the inverter, meets the ideal clock with 679.1 ps to spare, worst on the Gram array's products of the ingest's output, and the estimate with 1,834 ps, whose latest path is in the inverter's block multiplier. It took 10 minutes and 12.2 GB with ``SYNTH_THREADS=4``.
It ran with ``SYNTH_THREADS=3`` in 12.4 minutes and peaked at 11.75 GB of resident memory (12,029 MB by the tool's count).
The inverter of 8068437 missed the ideal clock by 43.2 ps on three sums of products in the LDL^H core's ``u_vdv``, and its row now comes from e7fc5b0, which holds the filtered noise unit, the registered reset and the timing changes below (Timing of single units).
Commit 43849c9 carries each antenna's noise variance on the rows and forms the filtered noise from it, on top of the LDL^H core's z sums registered in two parts.
Its inverter meets the ideal clock with 21.3 ps to spare (worst endpoint in the core's ``u_solve``) and 2.78 ns by the estimate with 246 ps.
It has 7.5 % more area than the inverter of 8068437, the last one recorded here, and no synthesis of the first filtered noise definition was recorded for comparison.
The synthesis log places 15 % of the unit's gates in partial products of up to 18 by 17 bits, most of them in the filtered noise unit's 32 multipliers of a_ki by X_i' (4 rows by 8 antennas).
The inverter missed the ideal clock by 18.9 ps on b02d056 and meets it with 9.7 ps to spare on fa98f8a and 8.3 ps on 434b84b (Timing of single units).

The ``make synth`` row is the whole large build with the DRSD units.
Its latest estimated path runs from the rotation phase register ``seq_q`` of the DRSD front end to the first stage of its sideband (``side_q``), and its ideal-clock timing meets with 895.3 ps to spare (941.3 ps on b02d056), where the build before the DRSD units missed by 815.7 ps on the state memory address.
That address and the block delay pointers of the inverter are registered once per macro column (``ADDR_COPIES`` of ``gmd_ram_1p``, ``RADDR_COPIES`` of ``gmd_ram_1r1w``, and a staged write copy per column), and synthesis keeps such equal registers apart.
The macros take 237,088 um2 of the top's area, 220,151 um2 of it in the state memory.
The run on 434b84b took 28 minutes and peaked at 9.1 GB of memory (9,062 MB by the tool's count), with other jobs sharing the machine's 8 cores.

Timing of single units
~~~~~~~~~~~~~~~~~~~~~~

Synthesis recovers area on every path until its layout estimate has no slack left.
The ideal-clock timing is 100 to 250 ps more pessimistic than that estimate on adders wider than about 40 bits and on nets with many loads, so such a stage can meet the estimate and miss the ideal clock.
We gave the late stages of several units narrower products, registered copies of their wide controls or one more register stage, without changing a latency, and kept the results bit-exact:

- ``gmd_demapper``: the 18 x 16 grid product is formed as two products by the halves of R_c, summed in the rounding stage, with a copy of R_c per axis. The 24 x 16 scale product is formed as four 12 x 8 products, summed over the weight halves and then over the metric halves. The shift and rounding of the LLR take one stage instead of two.
- ``gmd_cmat_mul``: each 24 x 24 real product is formed as two products by the halves of the b mantissa, which are summed in the next stage. The conjugation signs are registered with those sums in one copy per quarter of the bits, and the pair and final sums share one stage.
- ``gmd_recip_iter``: both products use four partial products.
- ``gmd_ldl_elim``: every component of S^(j+1) has its own register of the decoded block exponent shift. The shift is registered one bit short of the result, and the rounding increment is added behind that register, in the first stage of the next step.
- ``gmd_inv_post``: 1 - t and its shift count are registered, and the normalized ``x_w`` is formed one cycle after ``x_t``, each half of it from its own copy of the count. The reciprocal of ``x_w`` takes one of the two cycles in which the bias mantissa waited for the ratio, so the latency stays 24 cycles.
- ``gmd_ldl_vdv``: the rounded sum of a row of z is registered in two parts, which are added in front of the saturation, in the stage that writes z.
- ``gmd_inv_gnoise``: the product L s_k has registered operands and four partial products, which takes one of the spare cycles of ``GNOISE_LATENCY``.
- ``gmd_inv_cpl``: the product L m has four partial products.
- ``gmd_cand_gen``: the one-stream cells are ordered by the sums of the level weights g a^2 - 2 a z, as in the pair engines, in place of the sums of the squared offsets (z - g a)^2. The 27 x 27 squarers go, and the cell sums and cross comparisons narrow from 53 to 32 bits. A first attempt split each square over two stages, with the offsets formed a stage earlier from the rotation inputs. It met the ideal clock with 117.1 ps on 3fe6ab3, but its worst paths were the new three-term sums behind the pins of z_3, and the layout of 20ed7d9 had put 572 ps of hold buffers on one of those pins (physical design section), so it was not laid out.

The synthesis script keeps 8 % of the period out of area recovery by default (``SYNTH_AIM=0.92``, ``tools/README.rst``).
With that margin every unit of the results table met both timings alone on commit 3cc5f9c, on commit b02d056 the inverter missed the ideal clock, and on fa98f8a every unit meets both again.
With pair mode the candidate generator of commit 20ed7d9 missed the ideal clock by 1.2 ps on a square of its one-stream path, and with the level weights of 9e7d367 it meets it with 42.3 ps to spare (Results).
Rows with ``SYNTH_AIM=`` (empty) were synthesized without the margin and show how much of each miss comes from area recovery.
In the RTL column, 3cc5f9c is the merged sources with the clamped-pivot flag of the LDL^H core, the flag of weak streams in ``gmd_inv_post`` and the registered ``x_w``, "flag merged" is the same without ``x_w`` registered, b02d056 adds the inverter's input registers, and fa98f8a adds the separate rounding stage of the elimination.
The demapper and the LDL^H core are the same in 3cc5f9c and b02d056.
The rows of 3cc5f9c, b02d056 and flag-merged sources ran with ``SYNTH_THREADS=2``, and the rows of fa98f8a with ``SYNTH_THREADS=3``.

.. list-table::
   :header-rows: 1

   * - target
     - RTL
     - worst slack, ideal clock (ps)
     - estimated period (ps)
     - area (um2)
   * - ``make synth-unit UNIT=gmd_demapper SYNTH_AIM=``
     - before the changes
     - -191.2
     - 2,769
     - 12,076.1
   * - ``make synth-unit UNIT=gmd_demapper SYNTH_AIM=``
     - after
     - 223.7
     - 2,667
     - 13,620.3
   * - ``make synth-unit UNIT=gmd_demapper``
     - 3cc5f9c
     - 98.0
     - 2,550
     - 13,630.9
   * - ``make synth-unit UNIT=gmd_ldl_core SYNTH_AIM=``
     - before the changes
     - -142.0
     - 2,703
     - 48,850.7
   * - ``make synth-unit UNIT=gmd_ldl_core SYNTH_AIM=``
     - after
     - -101.2
     - 2,706
     - 49,195.2
   * - ``make synth-unit UNIT=gmd_ldl_core``
     - after
     - 2.7
     - 2,526
     - 49,479.8
   * - ``make synth-unit UNIT=gmd_ldl_core SYNTH_AIM=``
     - 3cc5f9c
     - -135.3
     - 2,720
     - 49,082.9
   * - ``make synth-unit UNIT=gmd_ldl_core``
     - 3cc5f9c
     - 76.9
     - 2,580
     - 49,362.3
   * - ``make synth-unit UNIT=gmd_inverter SYNTH_AIM=``
     - before the changes
     - -248.3
     - 2,810
     - 200,447.6
   * - ``make synth-unit UNIT=gmd_inverter``
     - before the changes
     - -255.6
     - 2,641
     - 203,345.9
   * - ``make synth-unit UNIT=gmd_inverter SYNTH_AIM=``
     - block multiplier and reciprocal changed
     - -218.6
     - 2,746
     - 212,552.0
   * - ``make synth-unit UNIT=gmd_inverter SYNTH_AIM=``
     - after
     - -175.9
     - 2,743
     - 212,834.2
   * - ``make synth-unit UNIT=gmd_inverter``
     - after
     - 17.1
     - 2,531
     - 214,211.0
   * - ``make synth-unit UNIT=gmd_inverter SYNTH_AIM=``
     - flag merged
     - -158.3
     - 2,828
     - 211,479.2
   * - ``make synth-unit UNIT=gmd_inverter SYNTH_AIM=``
     - 3cc5f9c
     - -222.1
     - 2,981
     - 211,675.8
   * - ``make synth-unit UNIT=gmd_inverter``
     - 3cc5f9c
     - 32.6
     - 2,619
     - 214,268.2
   * - ``make synth-unit UNIT=gmd_inverter SYNTH_AIM=``
     - b02d056
     - -231.1
     - 2,766
     - 212,879.8
   * - ``make synth-unit UNIT=gmd_inverter``
     - b02d056
     - -18.9
     - 2,714
     - 214,691.5
   * - ``make synth-unit UNIT=gmd_inverter SYNTH_AIM=0.9``
     - b02d056
     - -117.2
     - 2,488
     - 215,668.1
   * - ``make synth-unit UNIT=gmd_ldl_core``
     - fa98f8a
     - 92.9
     - 2,516
     - 49,366.9
   * - ``make synth-unit UNIT=gmd_ldl_core SYNTH_AIM=``
     - fa98f8a
     - -75.8
     - 2,682
     - 49,013.4
   * - ``make synth-unit UNIT=gmd_inverter``
     - fa98f8a
     - 9.7
     - 2,580
     - 214,228.2
   * - ``make synth-unit UNIT=gmd_inverter SYNTH_AIM=``
     - fa98f8a
     - -120.8
     - 2,777
     - 213,848.4
   * - ``make synth-unit UNIT=gmd_inverter``
     - 434b84b
     - 8.3
     - 2,554
     - 218,078.2
   * - ``make synth-unit UNIT=gmd_inverter SYNTH_AIM=``
     - 434b84b
     - -193.9
     - 2,715
     - 216,561.2
   * - ``make synth-unit UNIT=gmd_ldl_core``
     - e7fc5b0
     - 107.5
     - 2,548
     - 49,566.5

The demapper meets both timings with and without the margin.
Its worst ideal-clock path is the SINR gain product, and the area grew by 13 % with the changes, most of it in the registers of the partial products.

Without the margin the LDL^H core missed the ideal-clock timing by 101.2 ps after the changes, on 21 x 21 quarter products and on the sums of 59- to 80-bit products.
The core of 3cc5f9c misses by 135.3 ps without the margin, mostly on the products and sums of ``u_solve``, and meets with 76.9 ps to spare with it, for 0.6 % more area.

Before the changes the inverter's worst endpoint was a complex product of the block multiplier, whose conjugation sign drove a 30-load select.
After them, without the margin, the block multiplier's own worst endpoint went from -248.3 ps to -147.5 ps (the sum over k) and its complex products to -109.0 ps.
The other misses of that run were those of the LDL^H core (-173.2 ps inside the inverter) and the normalized ``x_w`` of ``gmd_inv_post`` (-175.9 ps), a leading-one shift whose count drove up to 39 loads.
The changes added 33,000 registers and 12,400 um2 to the inverter, most of them in the block multiplier's partial products.

Without the margin the inverter's timing moved by some 60 ps on the ideal clock and 150 ps by the estimate between two runs of nearly equal sources, on paths that the sources did not change.
With the flags merged it missed the ideal clock by 158.3 ps and the estimate by 48 ps, and ``x_w`` was already off its list of failing endpoints.
With ``x_w`` registered as well it missed by 222.1 ps and reached 2,981 ps by the estimate, on the same block multiplier products and sums (-222.1 ps), the LDL^H core (-139.8 ps), the products ``u_mul_t`` and ``u_mul_ratio`` of ``gmd_inv_post`` (-103.0 ps) and the front end (-29.8 ps), and ``x_w`` is not among the failing endpoints.
With the margin the inverter of 3cc5f9c meets both timings, with 32.6 ps to spare on the ideal clock, for 1.2 % more area than without it.
The margin alone is not enough for the sources before the changes, which still miss by 255.6 ps on the 24 x 24 products and by up to 141.5 ps on the reciprocal products.

The input registers of b02d056 add 1,004 registers and 423 um2 to the inverter, which now misses the ideal clock by 18.9 ps with the margin.
Both failing endpoints are in the LDL^H core's elimination, which the change did not touch (-32.5 ps in all).
The worst path starts at the shift count ``count`` of ``u_ldl.g_step[1].g_elim.u_elim.g_trail[2].g_norm[1]``, whose output and its decoded forms drive 33 to 60 loads each, and runs through the shifter and the rounding increment into ``s_out[639]``.
The other is the same path in step 0, from ``g_trail[1].g_norm[0]`` into ``s_out[351]`` (-13.7 ps).
By the estimate the unit meets 2.78 ns with 66 ps to spare, and its latest estimated path is a complex product of the block multiplier.
Without the margin it misses by 231.1 ps, worst in ``u_solve`` of the LDL^H core, then in the elimination (-157.4 ps), ``gmd_inv_post`` (-149.4 ps) and the block multiplier (-135.7 ps).
A 10 % margin (``SYNTH_AIM=0.9``) does not close it either: the elimination then meets, and 10 endpoints of the block multiplier's high-half products miss by up to 117.2 ps.

That path held the 64-bit shifter and the rounding increment of S^(j+1) in one cycle.
In fa98f8a the shifter fills a register one bit wider than the result, and the increment is added behind it, in the stage where the next step reads S^(j+1) (LDL^H core section), so the latency stays 55 cycles.
With the margin the inverter then meets the ideal clock with 9.7 ps to spare, and 2.78 ns by the estimate with 200 ps.
Its worst path ends on a partial product of ``u_mul_t`` in ``gmd_inv_post``, from the slot register of its operand select, and the elimination's worst endpoint is a partial product of its cross terms (38.6 ps).
The LDL^H core alone meets the ideal clock with 92.9 ps to spare, worst on a quarter product of ``v_13``.

Without the margin both units still miss, and no failing endpoint of either run lies on the shift or the rounding of S^(j+1).
The core misses by 75.8 ps on 133 endpoints, all of them partial products or sum stages of ``gmd_ldl_mul`` but the rounded sums of ``u_vdv`` and ``v_13`` (down to -41.8 ps).
The worst is the sum stage of a scaled product of V D^-1 (``u_vdv.g_a_row[3].u_scale``), then the quarter products of ``v_03``, ``v_13`` and ``v_02`` (down to -72.9 ps), and the elimination's only miss is the sum stage of its Gamma product (-1.2 ps).
The inverter misses by 120.8 ps on 417 endpoints.
They are the products of ``u_solve`` (down to -120.8 ps, a quarter product of ``v_13``), the block multiplier (-81.2 ps), ``u_mul_ratio`` and ``u_mul_t`` of ``gmd_inv_post`` (down to -73.8 ps), the rows of U (-31.1 ps), ``u_norm_d`` of the front end (-15.9 ps) and the sum stages of the elimination's products (-7.7 ps).
As in the earlier runs of the core, nearly all of them are products and adders of more than 40 bits, and the worst path of the core alone runs through a chain of 35 full adders.
The estimate meets 2.78 ns in both runs, with 98 ps to spare for the core and 3 ps for the inverter.
Closing these misses takes narrower partial products and one more stage per multiply (LDL^H core section), or changes to units outside the core, and we have not made them.

On 434b84b, with the noise-enhancement flag, the inverter meets the ideal clock with 8.3 ps to spare with the margin, worst on a partial product of ``u_mul_ratio`` in ``gmd_inv_post``, and 2.78 ns by the estimate with 226 ps.
Without the margin it misses by 193.9 ps on 1,000 endpoints, 674 of them in the LDL^H core (worst a quarter product of ``v_03`` in ``u_solve``), 278 in the block multiplier, 24 in the front end and 24 in ``gmd_inv_post``, where the flag's product of P_kk and the inverse's diagonal (``u_mul_diag``) misses by 172.8 ps.
The estimate meets 2.78 ns with 65 ps to spare.
This was the last attempt at the unit's timing alone without the margin, and the misses stay.

With the coupling terms (8068437) the inverter missed the ideal clock by 43.2 ps with the margin, on three row sums of z in ``u_vdv``, each an adder of up to 7 terms of 80 bits behind the slot select.
We made a second attempt on that RTL and on the filtered noise unit merged after it, each run being ``make synth-unit UNIT=gmd_inverter SYNTH_THREADS=3`` with the default margin on a shared machine:

.. list-table::
   :header-rows: 1

   * - RTL commit
     - change
     - worst slack, ideal clock (ps)
     - failing endpoints
     - estimated period (ps)
     - area (um2)
   * - b07c71c
     - sums of z in two registered parts
     - -66.6
     - 4
     - 2,531
     - 230,167.4
   * - 80bebaa
     - filtered noise unit merged
     - -246.9
     - 53
     - 2,550
     - 233,642.0
   * - 79f59c0
     - L s_k of the noise unit in four parts with registered operands
     - -45.8
     - 4
     - 2,523
     - 234,160.2
   * - 589c40a
     - L m of the coupling unit in four parts, and a copy of the block multiplier's b per row of a
     - -77.2
     - 36
     - 2,515
     - 235,136.0
   * - e7fc5b0
     - the copies of b taken out again
     - 46.7
     - 0
     - 2,542
     - 235,023.5

On b07c71c no endpoint of ``u_vdv`` misses, and the latest path by the estimate ends on the new head register of a row sum with 26.9 ps to spare.
The four misses of that run are partial products of the coupling unit's L m (-66.6 ps) and of the post-processing's t^2, which the filtered noise unit then removed.
On 80bebaa 39 of the 53 misses lie on L s_k in ``gmd_inv_gnoise``, a two-part product whose operand L drives all four lanes, and the others on the front end's ``a_lambda`` (5, down to -46.0 ps) and the block multiplier (9).
On 79f59c0 the misses are three high-half products of the block multiplier (-45.8 ps) and the coupling unit's L m (-38.0 ps).
The copies of b in 589c40a made the block multiplier worse, down to -77.2 ps on 32 of its endpoints, with 4 more misses in ``u_solve`` of the LDL^H core, so e7fc5b0 keeps only the change to L m.
It meets the ideal clock with 46.7 ps to spare, worst on a low-half product of the block multiplier, and 2.78 ns by the estimate with 238 ps.
The LDL^H core of e7fc5b0, with its sums of z in two parts, meets the ideal clock alone with 107.5 ps to spare (92.9 ps on fa98f8a), worst on a quarter product of ``v_13``, and the estimate with 232 ps.
The block multiplier's RTL is the same in 79f59c0 and e7fc5b0, so its 92 ps between the two runs is the variation of area recovery that the earlier runs showed, and a later change elsewhere in the unit can bring its misses back.

Commit 43849c9 then formed the filtered noise from each antenna's variance, and b03a46b integrates it with the changes above.
``make synth`` of b03a46b (``SYNTH_THREADS=4``, 19 minutes, 12.7 GB) meets the ideal clock with 594.1 ps to spare, down from 865.7 ps on 909bcd3, with its latest estimated path inside a SIC lane's layer, whose RTL did not change.
The integrated inverter meets the ideal clock with 32.8 ps to spare, worst on a high-half product of the block multiplier ``g_mul[1]`` behind its b operand register, and 2.78 ns by the estimate with 237 ps (``make synth-unit UNIT=gmd_inverter SYNTH_THREADS=2``, 3.6 GB).

Synthesis also reports nets that drive 16 or more data or enable pins of registers, and it leaves their buffers to layout, which runs unit by unit (physical design section).
In ``make synth`` of b02d056 there are 224 of them, as on 3cc5f9c, and the widest (2,600 pins, 2,598 on 3cc5f9c) leads into the candidate slot index ``slot_q`` of ``gmd_cand_gen``.
That net is no register's output but the constant 0 of a tie cell.
Row 0 of ``slot_q`` and many other registers hold constants, and synthesis keeps them because the script keeps equal registers apart, which also keeps constant ones.
In ``gmd_cand_gen`` alone the same tie net feeds 82 register inputs, and the unit meets the ideal clock with 1,225.1 ps to spare, so we left it as it is.
Such nets on failing paths of the single units were the conjugation signs of the block multiplier and the shift of the elimination, which now have copies.
The widest of the 8 such nets in ``gmd_inverter`` (778 pins on both commits) is the same kind of tie net, into the constant conjugation flags of the add unit.

Time-shared LDL^H core and post-processing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The LDL^H core takes one request every 4 cycles and ``gmd_inv_post`` two streams per cycle, as the inverter's schedule needs (LDL^H core section).
We ran ``make synth-unit`` for both units and for ``gmd_inverter`` on the sources just before that change and again with only that change applied, before the DRSD path was added to the inverter.
The core's latency went from 48 to 55 cycles and the post-processing's from 22 to 24, so the measured inverter writes a subcarrier's words 16 cycles later.

.. list-table::
   :header-rows: 1

   * - target
     - cells
     - registers
     - area (um2)
     - worst slack, ideal clock (ps)
     - estimated period (ps)
   * - ``gmd_ldl_core`` before
     - 520,307
     - 54,775
     - 70,570.1
     - 1,204.4
     - 1,268
   * - ``gmd_ldl_core`` after
     - 293,153
     - 43,183
     - 43,153.7
     - -229.8
     - 2,763
   * - ``gmd_ldl_core``, operand registers and four partial products per multiply
     - 333,634
     - 54,517
     - 48,850.7
     - -142.0
     - 2,703
   * - ``gmd_inv_post`` before
     - 173,816
     - 22,160
     - 23,445.2
     - 930.0
     - 991
   * - ``gmd_inv_post`` after
     - 46,499
     - 6,997
     - 6,452.8
     - 942.7
     - 1,057
   * - ``gmd_inverter`` before
     - 1,788,604
     - 171,770
     - 253,071.8
     - -256.9
     - 1,387
   * - ``gmd_inverter`` after
     - 1,425,657
     - 140,871
     - 208,135.6
     - 507.8
     - 1,476

The core takes 39 % less area and the post-processing 72 % less, and the inverter 45,000 um2 less.
Synthesized alone, the core misses the ideal-clock timing by 229.8 ps on the partial products of 40-bit multipliers (``v_02`` and the U row lanes) and meets 2.78 ns by the estimate with only 17 ps to spare.
Inside the inverter the same core meets both timings, and the inverter's latest estimated path is a column select in front of a product of ``gmd_ldl_vdv``.
The ideal-clock miss of the inverter listed above was not seen in the run after the change, which ends on the read address of ``u_a_inv_delay`` with 507.8 ps to spare.
