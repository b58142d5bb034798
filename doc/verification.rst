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
   * - ill-conditioning threshold
     - ``dv/model/test_ill_flag.py``
     - the reset value of ``ILL_SHIFT`` against the corner channels, the flag against float64 1 / (lambda [P^-1]_kk) on the accuracy grid, MMSE and DRSD flags alike where the DRSD floor does not bind, see the numerics study
   * - unit tests
     - ``dv/unit/<unit>/``
     - each unit against the bit-true model at 8/8, 4/4 and 2/2, with random gaps, full rate, corner values, reset in traffic and the first cycle after reset
   * - top-level tests
     - ``dv/top/test_top.py`` (MMSE), ``dv/top/test_drsd.py`` (DRSD and mode changes), ``dv/top/test_drsd_corners.py`` (flags and DRSD corners)
     - ``gmd_top`` in the large and small builds against the model, every record bit for bit, throughput and accuracy targets, descriptor errors, framing, aborts and reset
   * - bound checkers
     - ``dv/checkers/``
     - concurrent assertions on every handshake, FIFO and invariant, bound into every simulation
   * - mutants
     - ``dv/mutants/``
     - 37 deliberate one-line RTL faults, each applied to a copy of ``rtl/`` and run against the unit test named in its row or proved equivalent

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
   * - ``drsd_ber_against_mmse_*``
     - one test per point on rho 0.7 4x4 channels, QPSK, 16-QAM and 64-QAM at 10, 20 and 30 dB, the first packet (1,024 vectors) of the model's BER grid point sent once in each mode at LLR scale 255
     - DRSD makes no more uncoded bit errors than MMSE, with 16-QAM at 10 dB and 64-QAM at 10 and 20 dB as known failures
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
   * - ``flag_equality``
     - 2 to 4 streams on i.i.d. and rho 0.7 channels at 10, 20 and 30 dB, 64 subcarriers each, and a dependent column, a duplicated column and one antenna at full scale at 40 dB, each sent as an MMSE packet and as a DRSD packet
     - records bit-exact, equal flags in both modes on every subcarrier where the model's lambda_D equals lambda (at least 1,000 of them), ``ILL_COUNT`` equal to the flagged subcarriers of the records
   * - ``dr16_family_sweep``
     - the DR-16 channel with \|\|delta\|\|^2 at 4 to 400 lambda and ``REG_FLOOR`` at 0x1200 to 0x3C00, so that lambda_D lies between lambda and about 4 lambda, 16 subcarriers and 4 symbols per point
     - records bit-exact, no LLR of the wrong sign against float64 DRSD or exhaustive max-log where the float magnitude is above 2, the floor is active and the subcarrier is not flagged, at least 5,000 such bits per reference
   * - ``one_antenna_corner``
     - antenna 0 raised 8 times and the others lowered by 8 or 16 at 30 and 35 dB, and one antenna at full scale against 10^-3, 2 to 4 streams of QPSK and 16-QAM
     - records bit-exact, no LLR of the wrong sign against float64 DRSD on an unflagged subcarrier where the float magnitude is above 2, at least 10,000 such bits
   * - ``zero_subcarriers``
     - ``REG_FLOOR`` at 0, every noise variance at 0 and every third subcarrier with an all-zero H, MMSE at every stream count of the build and at 2 streams, DRSD at 4 and 2 streams
     - records bit-exact, every zero subcarrier flagged with all LLRs zero, completions and ``ILL_COUNT``, no assertion

Known failures
~~~~~~~~~~~~~~

Three tests of ``dv/top/test_drsd_corners.py`` check a rule that today's RTL breaks.
Each is marked with ``expect_error=RuleNotMet`` and raises ``RuleNotMet`` only after its records and completions have passed, so any other failure still fails the test, and so does a pass.

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - ``flag_equality``
     - A DRSD subcarrier is also flagged by the pivots of its permuted Cholesky factors, so DRSD packets flag more subcarriers than MMSE packets on the same channels (89 of the 1,204 subcarriers compared differ in the small build and 45 of 1,185 in the large one).
   * - ``dr16_family_sweep``
     - With lambda_D between 1.07 and 3.6 lambda and \|\|delta\|\|^2 at 10 or 20 lambda, neither the floor nor a pivot flags the subcarrier, and up to 10 of 512 confident LLRs per point have the wrong sign against float64 DRSD and up to 33 against exhaustive max-log.
   * - ``one_antenna_corner``
     - The stored R keeps too few bits on the weak layers, because a rotation shares one exponent. 16-QAM at 3 and 4 streams gives wrong signs on unflagged subcarriers, 86 of 11,583 checked LLRs in the small build and 85 of 19,893 in the large one, where a single unflagged subcarrier with the other antennas at 10^-3 adds 2 of them.

All four tests of the file pass in both builds, the three above as expected errors (``pytest dv/top/test_drsd_corners.py``, 221 s for the small build and 284 s for the large one, each with its build).
The model tests ``test_mmse_and_drsd_flags_agree_without_the_floor`` and ``test_flag_follows_the_sinr_rule[mmse]`` in ``dv/model/test_drsd_flag_and_candidates.py`` are strict expected failures for the same flag rule.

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
Each point is a test of its own, and a known failure passes only on the BER shortfall itself, so a completion or scoreboard error still fails it and a point that starts to meet the target is reported.
The nine BER tests took 111 s of simulation in the small build and 83 s in the large build (``dv/top/test_drsd.py`` ``drsd_ber_against_mmse_*`` run alone).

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

The mutant table ``dv/mutants/mutants.tsv`` holds 37 deliberate test bugs on lines drawn with ``shuf`` across the units, each with its old and new text and the unit test that must catch it.
``make mutants`` applies every row marked ``yes`` to a copy of ``rtl/`` and runs its test, and proves every row marked ``equiv`` equivalent to the original with ``dv/mutants/equiv.py``.
A mutated copy must pass both front ends of ``make lint`` (Verilator and slang) before its test runs, so a mutant that is not legal SystemVerilog is reported as not building.
A build error or a wall-clock time-out is never counted as a kill, while the simulated-time watchdog of the unit tests is.
The one row marked ``no`` is waived with its reason in the table.

``equiv.py`` reads the original and the mutated module through Yosys, flattened, and compares them register by register (``equiv_make``, ``equiv_struct``, ``equiv_simple``, ``equiv_induct``).
Structural merging takes every RTL cell type, so only the cells that really differ are left to the solver.
Multiplexers are merged forwards only, because a backward merge of two multiplexers whose selects differ (``>`` against ``>=``) asks for equal selects, which fails even where both outputs agree.

Some mutants change nothing only because of a unit's input rules, and a proof with free inputs cannot show that.
For those units ``equiv.py`` runs a harness from ``dv/mutants/`` instead.
The harness instantiates the original and the mutant, resets both in the first cycle, assumes the input rules and asserts that the outputs agree whenever they are valid.
SBY proves the assertions with ABC's PDR for every input sequence that keeps the rules, resets included.
Before the proof the two copies are mapped to single-bit cells and merged, so the solver sees one copy of the logic they share.

Rows proved equivalent
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - row
     - why the outputs cannot differ
   * - 10, 17, 20
     - the widened loop writes past the end of its array, which changes nothing
   * - 28
     - both branches give the largest exponent when it equals the limit
   * - 39 (``gmd_min_tracker``, stream guard of the record)
     - proved under the rotation rules of ``gmd_min_tracker_legal.sv``, see below
   * - 42 (``gmd_perm_chol``, normalization of the reciprocal input)
     - at beta = 30 both branches pass lambda_D on unshifted

Row 39 lets the record take stream ``tag.num_streams`` as well.
The front end sends rotations 0 to N - 1 in order with ``last_rot`` on rotation N - 1, so no rotation at or above the stream count is written or completes a record, and no legal stimulus can show the mutant.
The harness assumes exactly these rules after each reset: rotations in order from 0, each below ``tag.num_streams``, at most 4 streams, and ``last_rot`` on rotation N - 1.
Gaps, resets, data and stream counts that change between vectors stay free.
Row 38, which the unit test catches, fails the same harness proof with a counterexample at step 14 (a wrong ``ill``), so the assumptions do let records through to the comparison.

Row 36 (``gmd_perm_chol``, 1 / lambda_D of a zero lambda_D) is caught by ``zero_floor`` in ``dv/unit/perm_chol/test_perm_chol.py``.

A row left the table because its mutated file does not build under ``make lint``.
It started the z delay loop of the DRSD front end two stages early, so the loop indexed outside ``z_q`` and wrote ``z_q[Z_STAGE]`` procedurally beside the output port of the rounding unit, and slang stops on both.
The comment line in the table keeps its number and text.

Not yet run
-----------

* Line and branch coverage is not measured in CI yet. The runner collects it with ``GMD_COVERAGE=1``.
* The only formal proofs are the mutant equivalences. Record order and bank exclusivity are asserted in simulation only.
* ``dv/top/test_top.py`` with ``GMD_LONG=1`` was run once in both builds, before the DRSD units were added, and all its tests passed in 926 s. In ``dv/top/test_drsd.py`` no test has been run with ``GMD_LONG=1``, and the BER tests do not use it. The five-packet ``drsd_throughput`` has not been run.
* No test runs on a synthesized netlist.
