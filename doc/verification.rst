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
   * - unit tests
     - ``dv/unit/<unit>/``
     - each unit against the bit-true model at 8/8, 4/4 and 2/2, with random gaps, full rate, corner values, reset in traffic and the first cycle after reset
   * - top-level tests
     - ``dv/top/test_top.py`` (MMSE), ``dv/top/test_drsd.py`` (DRSD and mode changes), ``dv/top/test_cover.py`` (shapes, abort phases, full detection order)
     - ``gmd_top`` in the large and small builds against the model, every record bit for bit, throughput and accuracy targets, descriptor errors, framing, aborts and reset
   * - bound checkers
     - ``dv/checkers/``
     - concurrent assertions on every handshake, FIFO and invariant, bound into every simulation, and the top-level cover points of ``gmd_top_cov.sv``
   * - mutants
     - ``dv/mutants/``
     - 38 deliberate one-line RTL faults, each applied to a copy of ``rtl/`` and run against the unit test named in its row

Every simulation starts its flops from random values (``--x-initial unique``) and checks assertions.
Channels, symbols and noise come from generators seeded by readable names, so every run is repeatable.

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
   * - ``reset_mid_traffic``
     - reset asserted in traffic
     - every port offers and accepts a transfer in the first cycle after reset
   * - ``drsd_throughput``
     - three back-to-back 3-symbol DRSD packets of ``MAX_SUBCARRIERS`` subcarriers, 4 streams of 64-QAM with counter-hypotheses, output never stalled
     - one vector per 4 cycles, no output gap across packets, one subcarrier per 8 cycles in preprocessing
   * - ``drsd_accuracy``
     - QPSK and 16-QAM at 4 streams on i.i.d. and rho 0.7 channels at 10, 20, 30 and 35 dB and at 2 and 3 streams on rho 0.7 at 20 dB, 64-QAM at 2 streams on rho 0.7 at 30 dB, 2,000 vectors per point
     - LLR sign agreement with float64 DRSD of at least 99.5 % at QPSK and 16-QAM
   * - ``drsd_ber_against_mmse``
     - rho 0.7 4x4 channels, QPSK at 16 dB, 16-QAM at 24 dB and 64-QAM at 30 dB with 1,000 vectors per point, each point sent once in each mode (with ``GMD_LONG=1`` also 12, 20 and 26 dB, 10,000 vectors per point)
     - DRSD makes no more uncoded bit errors than MMSE at any point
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
     - reset asserted with DRSD vectors in flight
     - ports quiet in reset, a read and a DRSD packet in the first cycle after it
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

Accuracy measurement
--------------------

The SINR of a stream is E|x|^2 / E|x_hat - x|^2 over a point's vectors, with x_hat the unbiased estimate read at ``gmd_top.u_linear_det.est_q``, and it is compared with float64 MMSE on the same quantized H, y and noise variances.
The LLR target counts the bits whose float64 max-log LLR, in natural-log units, has a magnitude above 2, and an 8-bit LLR agrees when it has the same sign, so a zero LLR counts as a disagreement.
The packets of the accuracy run use an LLR scale of 1.0 (16 in U4.4).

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

The mutant table ``dv/mutants/mutants.tsv`` holds 38 deliberate test bugs on lines drawn with ``shuf`` across the units, each with its old and new text and the unit test that must catch it.
``make mutants`` applies every row marked for CI to a copy of ``rtl/`` and runs its test.
A build error or a wall-clock time-out is never counted as a kill, while the simulated-time watchdog of the unit tests is.
A row that survives is either proved equivalent by ``dv/mutants/equiv.py`` or waived with its reason in the table, and the table says which.

``equiv.py`` reads the original and the mutated module through Yosys, flattened, and compares them register by register (``equiv_make``, ``equiv_struct``, ``equiv_simple``, ``equiv_induct``).
Structural merging takes every RTL cell type, so only the cells that really differ are left to the solver.
Multiplexers are merged forwards only, because a backward merge of two multiplexers whose selects differ (``>`` against ``>=``) asks for equal selects, which fails even where both outputs agree.
With these settings the ingest wrapper of row 17 is proved in under 2 minutes (``python3 dv/mutants/equiv.py 17``), where the earlier script had not finished in 15, so row 17 is now proved instead of waived and row 27 holds the only waiver.

Some mutants change nothing only because of a unit's input rules, and a proof with free inputs cannot show that.
For those units ``equiv.py`` runs a harness from ``dv/mutants/`` instead.
The harness instantiates the original and the mutant, resets both in the first cycle, assumes the input rules and asserts that the outputs agree whenever they are valid.
SBY proves the assertions with ABC's PDR for every input sequence that keeps the rules, resets included.
Before the proof the two copies are mapped to single-bit cells and merged, so the solver sees one copy of the logic they share.

DRSD rows
~~~~~~~~~

Rows 31 to 42 were drawn over the DRSD units.

.. list-table::
   :header-rows: 1

   * - rows
     - outcome
   * - 31 to 35, 37, 38, 41
     - caught by their unit tests as drawn, in CI
   * - 36 (``gmd_perm_chol``, 1 / lambda_D of a zero lambda_D)
     - caught by ``zero_floor`` in ``dv/unit/perm_chol/test_perm_chol.py``, in CI
   * - 39 (``gmd_min_tracker``, stream guard of the record)
     - proved equivalent under the rotation rules (``gmd_min_tracker_legal.sv``) in 9 minutes 21 seconds (``python3 dv/mutants/equiv.py 39``)
   * - 40 (``gmd_drsd_front_rot``, z delay loop)
     - not settled, see below
   * - 42 (``gmd_perm_chol``, normalization of the reciprocal input)
     - proved equivalent on the unit's flat test wrapper in 9 minutes 12 seconds (``python3 dv/mutants/equiv.py 42``)

``zero_floor`` drives lambda = 0 on the Gram tag with every diagonal entry of P below 2^16, so that lambda_D is zero and 1 / lambda_D must be stored as the largest ``ufloat_t``.
The channel ingest cannot produce this case, because it raises every noise variance to 2^-28 (an all-zero channel with zero noise gives e = 15 and lambda = 4).
P is not zero in this test, because zero pivots would trip the checker's assertion of a nonzero ``r_diag`` on every used layer.

Row 39 lets the record take stream ``tag.num_streams`` as well.
The front end sends rotations 0 to N - 1 in order with ``last_rot`` on rotation N - 1, so no rotation at or above the stream count is written or completes a record, and no legal stimulus can show the mutant.
The harness assumes exactly these rules after each reset: rotations in order from 0, each below ``tag.num_streams``, at most 4 streams, and ``last_rot`` on rotation N - 1.
Gaps, resets, data and stream counts that change between vectors stay free.
Row 38, which the unit test catches, fails the same harness proof with a counterexample at step 14 (a wrong ``ill``), so the assumptions do let records through to the comparison.

Row 40 starts the z delay loop two stages early, so it reads and writes ``z_q`` outside its declared range and gives ``z_q[Z_STAGE]`` a procedural write beside the output port of the rounding unit.
This is not legal SystemVerilog, and slang stops on it with index and mixed-assignment errors, so the equivalence script cannot read the mutant and ``make lint`` would fail on it.
Verilator accepts it with range warnings.
It evaluates the port's continuous assignment after the flops in every cycle, so ``z_q[Z_STAGE]`` always holds the rounded value and no test under Verilator can see the fault.
The row stays out of CI, neither proved nor waived.

Coverage
--------

``make coverage`` runs the whole test suite once with every model built for line, branch and user coverage (Verilator ``--coverage-line --coverage-user``), so CI runs it in place of ``make test``.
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
     - not reachable. The sequencer's 64 credits cover every beat up to the output handshake, and with the output held the output register and the two-entry skid hold 3 of them, so the buffer RAM never holds more than 61 beats where the point asks for 62. ``output_held_at_limit`` covers the limit instead.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - figure
     - result
     - target
   * - RTL lines, large and small builds, unit and top-level tests merged
     - 3,224 of 3,357 (96.0 %)
     - 90 %
   * - RTL branches, the same
     - 3,675 of 3,771 (97.5 %)
     - 90 %
   * - functional points of the checkers (123 in ``gmd_top_cov.sv``)
     - 136 of 136 hit
     - all

These figures come from one ``make coverage`` run at ``JOBS=2`` in which every test passed apart from the 3 known failures, 125 coverage files in all.
No RTL line or branch is excluded besides the macro models.
The lines left uncovered are of these kinds, and all of them count as misses:

* constant functions evaluated only at elaboration, such as the schedule functions of ``gmd_inv_pkg`` and ``gmd_ldl_pkg``, ``state_word_w``, the macro choice of the RAM wrappers and the reciprocal seed table,
* ``rec_llr_count`` of ``gmd_pkg``, which no RTL calls,
* branches of parameters that no build takes, such as the padding of ``gmd_inv_front`` and the conjugate and negated forms of ``gmd_ldl_cdot``,
* the case items of ``k_of`` in the DRSD front end, which every DRSD test runs but which the simulator records as never taken,
* the saturation of the normalized whitened value in ingest and a few single branches of the inverter, the minimum tracker and the SIC layers, which no test has reached.

Functional points
~~~~~~~~~~~~~~~~~

``dv/checkers/gmd_top_cov.sv`` is bound into ``gmd_top`` in every top-level simulation.
Its points sample job control at a packet start, a descriptor push or an abort write, and the detection paths at the assembler's inputs.
Hit counts are of the same run, large and small builds together.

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

The other checkers hold 14 cover points. 13 of them were hit in the same run, and ``buffer_nearly_full`` is the exclusion above.

Run time
~~~~~~~~

Every model is built once per configuration under a file lock and reused by later runs while its sources, options and parameters are unchanged.
The two top-level models are built side by side before pytest starts, and every cocotb test of ``dv/top`` is its own pytest item, so parallel workers share the models.
``GMD_BUILD_JOBS`` sets the compile jobs of one model (2 by default).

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

The runs shared the 8-core machine with other work at a load average of 8 to 30, so a dedicated 2-core machine can be faster or slower.
The longest single item is ``drsd_accuracy`` of the large build (158 s in ``make test``).
Runs with 8 workers have not been timed.

Not yet run
-----------

* The only formal proofs are the mutant equivalences. Record order and bank exclusivity are asserted in simulation only.
* ``dv/top/test_top.py`` with ``GMD_LONG=1`` was run once in both builds, before the DRSD units were added, and all its tests passed in 926 s. In ``dv/top/test_drsd.py`` only ``drsd_ber_against_mmse`` has been run with ``GMD_LONG=1``, in the small build. The five-packet ``drsd_throughput`` has not been run.
* No test runs on a synthesized netlist.
