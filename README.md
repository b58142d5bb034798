# Garganey-MIMO

Garganey-MIMO is a soft-output MIMO detector for OFDM receivers with up to eight receive antennas and eight spatial streams.
It sits between the channel estimator and the LDPC decoder and emits one record of 8-bit LLRs for every received subcarrier vector.
It provides unbiased MMSE detection with max-log LLRs for QPSK to 1024-QAM at any stream count, and dimension-reduction near-ML soft detection (DRSD) for up to four streams of QPSK, 16-QAM or 64-QAM.

```
              APB4                                                             irq
               |                                                                ^
        +--------------+  descriptors, banks, order, aborts, completions        |
        |  job control |-----------------------------------------------------+--+
        +--------------+                                                     |
               | start                                                       | records
 s_axis_chan   v                                                             |
 ---->[ channel ingest ]--rows-->[ Gram array ]--P--+-->[ block Hermitian inverter ]
        whitening, block            P = Hn^H Hn     |     LDL^H core, Schur complement,
        exponent e                  + lambda I      |     G, bias, noise, couplings
                                                    |       order |   ^ R factors  |
                                                    |             v   |            | state words
                                                    +-->[ permuted Cholesky ]      |
                                                          DRSD floor, 4 rotations  v
                                                      [ channel-state memory, 2 banks ]
                                                        |
 s_axis_vec                         state words         |
 ---->[ detection sequencer ]<--------------------------+
 ---->  credits, paths,  |
 s_axis_prior            |
        erasures, priors +--MMSE vector + state-->[ linear detector ]-->[ max-log demapper ]
               |         |                          soft symbols, G y,     SINR, scale, 8 bits
               |         |                          cancellation, SINR              |
               |         +--DRSD vector + state-->[ DRSD front end ]                |
               |                                    matched filter, R^H z = b       |
               |                                              v                     |
               |                                  [ candidate generator ]           |
               |                                    16 nearest points, or pairs     |
               |                                              v                     |
               |                                  [ SIC lane array ]                |
               |                                    18 lanes, metric D              |
               |                                              v                     |
               |                                  [ minimum tracker ]               |
               |                                    max-log LLRs                    |
               |                                              |                     |
               +----------- erasure records ---------+        |                     |
                                                     v        v                     v
                                               [ LLR assembler, output buffer ]--> m_axis_llr
```

## Features

- One clock, one synchronous reset, APB4 configuration, AXI4-Stream channel, vector and LLR streams.
- Large build (8 RX, 8 streams, 1,024 subcarriers) and small build (4 RX, 4 streams, 256 subcarriers) from one parameterized RTL.
- Per-antenna noise whitening, per-subcarrier block floating point, regularization lambda = max(4^e sigma^2, floor).
- Gram array, 4x4 LDL^H core with Newton-Raphson reciprocals, block Hermitian inversion through the Schur complement, V-BLAST order.
- Two-bank channel-state memory, so the next packet's preprocessing overlaps the current packet's detection.
- Linear detector with interference cancellation by the soft symbols of a priori LLRs, bias removal and a per-vector SINR, per-axis max-log demapper for QPSK to 1024-QAM, a constellation per stream.
- DRSD: a DRSD floor on the noise term, a permuted Cholesky factor per soft-stream rotation, matched filter and forward substitution, the 16 nearest 64-QAM points plus counter-hypotheses, 18 SIC lanes and per-bit partition minima, one vector every 4 cycles.
- Descriptor queue, detection-order queue, completion queue, aborts by packet ID, erasure records, framing checks, ill-conditioning flags on a stream's noise enhancement, a clamped pivot or a binding DRSD floor.
- DRSD pair mode (`PAIR`): two soft streams per rotation over the other streams' SIC, 2 to 4 streams of QPSK to 64-QAM, one vector every 8 cycles (below).
- A priori input for iterative detection and decoding in both modes: retained chains of repasses over one channel state, a prior stream `s_axis_prior` with one prior record per vector, and extrinsic LLRs (below).

## Release 1.0

Release 1.0 is cut from commit 434b84b, whose `ID` register reads 0x474D0100 (block 0x474D, version 1.0). The synthesis, layout and gate-level figures below that name no other commit were measured on its RTL. The test, coverage, proof and mutant figures come from the current RTL, which adds the a priori input and DRSD pair mode of the next sections and keeps every release figure of the tests.

It contains:

- the MMSE path of both builds, with the next packet's preprocessing overlapping the current packet's detection in the other bank,
- DRSD with its permuted Cholesky unit, candidate generator, SIC lanes and minimum tracker,
- aborts, the ill-conditioning flags and the small build, closed through layout (`make pnr`), equivalence of every routed block and the gate-level tests, except that the small build's inverter laid out from the release RTL missed setup by 6.3 ps on its reset input. The reset is now registered at the inverter's boundary, and the inverter is laid out unit by unit (measured results).

In release 1.0 the flag's first rule measures a stream's noise enhancement with a 4-bit `ILL_SHIFT` that resets to 10, and the LDL^H core's elimination rounds in a stage of its own, so the inverter meets the clock alone with the default synthesis margin. The bank proof is unbounded. What the release does not meet is under "Known issues".

## A priori LLR input

After release 1.0 the block takes a priori LLRs for iterative detection and decoding, so that a packet can be detected again after the decoder has seen it.
With this input the `ID` register read 0x474D0101, and pair mode (next section) advanced it to 0x474D0102.

- A first pass pushed with `KEEP` keeps its bank after detection and opens a retained chain named by its packet ID. A repass (`REPASS` with `SOURCE_ID`) is a detection-only pass of the chain with its own packet ID, symbol count, LLR scale and vectors, and no channel stream. The last repass has `KEEP` clear, or software ends the chain with `RELEASE`. At most two chains are open, one per bank, and a push that could leave the descriptor queue's head waiting forever for a bank is refused (registers, "Retained chains and repasses").
- A pass with `PRIOR` takes one prior record per vector on `s_axis_prior`, in the layout of its LLR record and at its LLR scale. `tlast` is checked per pass with `STATUS.PRIOR_FRAME`, `FRAME_ID.PRIOR_ID` and `CMPL0.PRIOR_FRAME`, and the stream realigns at the pass boundary (interface, "Prior stream").
- A DRSD pass with `PRIOR` adds the prior terms of every lane's whole hypothesis to its metric, takes the partition minima over the augmented metrics and returns the extrinsic LLRs L_D - L_A, saturated, with full-scale extrinsics on bits with a missing partition. With every prior at zero its records equal those of the same pass without `PRIOR`, bit for bit.
- An MMSE pass with `PRIOR` turns each stream's priors into a soft mean and variance (soft-symbol unit), cancels the other streams' interference with the first-pass filter, z_k = [G y]_k + sum over j != k of lambda [P^-1]_kj x_bar_j, and demaps the unbiased estimate at its per-vector SINR. Stream k's own prior is not used, so its LLRs are extrinsic. To hold the coupling terms and each stream's filtered noise, the MMSE state has 12-bit G mantissas and no stored SINR (2,529 of the 2,560 bits per subcarrier), and every MMSE packet, with or without priors, uses this layout and datapath. Each stream's filtered noise N_k is formed in the inverter as the sum over antennas of \|G_kr\|^2 times that antenna's noise variance, which the ingest carries with the rows, so the per-vector variance is a sum of non-negative terms from the state to the demapper. The state holds N_k scaled by 4^(b_e + 1), with b_e the exponent of the stream's bias, so that it keeps its range against mu_k^2 however far `REG_FLOOR` binds above the noise, and detection adds the interference on the same scale as a floating-point sum (linear detector, "SINR"). A pass without priors equals one with zero priors bit for bit, and the first release's MMSE targets are measured again on it (results below).
- The inverter registers its reset at its boundary, as it registers its data inputs, so every register has left reset one cycle after `rst_n` rises. The handshake outputs stay low for that cycle as well (`RESET_LATENCY`, interface, "Reset").
- The testbench has an LDPC decoder model (a rate-1/2 (3,6)-regular code of 2,016 bits built on a fixed seed, sum-product decoding with extrinsic output) and runs the whole iterative loop on the RTL: encode, map, channel, first pass, decode, priors from the decoder's extrinsic LLRs at the packet's scale, a repass with `PRIOR`, decode again (`dv/top/test_idd.py`).

## DRSD pair mode

A DRSD descriptor with `PAIR` set enumerates two soft streams in each rotation, so the ordered SIC resolves only the others (DRSD pair mode section of the specification, after the DRSD chapter, Section 8.3.2.2).
The `ID` register reads 0x474D0102.

- The pairing rule takes the strongest stream with the weakest from the V-BLAST order, the stronger enumerated first. 4 streams make two rotations, each pair soft over the other pair's two hard layers, 3 streams two rotations, and 2 streams one rotation with no hard layer. The numerics study chose the rule from pairs of neighbours and both orders within a pair on float64 pair DRSD over the rho 0.7 BER grid (numerics study, "Pairing rule").
- The permuted Cholesky unit stores one factor per rotation in the DRSD layout, so the state and preprocessing are unchanged (8 cycles per subcarrier, 2,560 bits per subcarrier).
- The candidate generator lists, per rotation, all 16 pairs of two QPSK streams, or otherwise b's 8 nearest points with a's 8 nearest given each of them, from up to 11 conditional estimates of a at three per cycle, and with `COUNTER_HYP` one counter-hypothesis for every bit of the pair left with one value, at most 70 pairs in 4 cycles of the 18 SIC lanes. The 8 nearest points come from per-axis ranks and a generated constant table of staircase shapes, with no sort.
- The lanes place both soft symbols as fixed layers, and the minimum tracker keeps 24 partition minima per rotation and returns the LLRs of both soft streams, extrinsic with `PRIOR`. Each stream takes its LLRs from the first rotation in which it is soft.
- `PAIR` with MMSE or with one stream is refused with `DESC_ERR`, it is part of a retained chain's shape, and a repass copies it. Priors, repasses, drains, aborts and erasures work as for the other DRSD form.
- The sequencer takes a pair vector at most once every 8 cycles, and the two DRSD forms are separate paths for its in-flight rule, so a change of form waits for the DRSD records in flight (94 idle vector cycles from pair to one-stream and 80 back, `pair_mode_orders`).

## Layout

| folder | contents |
|---|---|
| `rtl/` | `gmd_pkg`, interfaces (`rtl/if`), RAM wrappers and FIFO (`rtl/lib`), units (`rtl/units`), `gmd_top`, file lists `gmd_large.f` and `gmd_small.f` |
| `dv/` | reference model (`dv/model`), unit tests (`dv/unit`), top-level testbench (`dv/top`), bound checkers (`dv/checkers`), formal harnesses (`dv/formal`), coverage report (`dv/coverage`), gate-level testbenches (`dv/gate`), shared test helpers (`dv/common`), mutants (`dv/mutants`) |
| `doc/` | specification in reStructuredText, starting at `doc/index.rst`, register header `doc/gmd_regs.h` |
| `syn/` | timing constraints for synthesis (`gmd.sdc`) and layout (`layout.sdc`) |
| `pnr/` | layout flow config, its hooks, block settings and the sign-off report reader |
| `tools/` | commands of the synthesis, layout, simulation and equivalence tools, see `tools/README.rst` |

## Running the checks

The test command is `bash .ci/run`.
It installs the Debian packages it uses when they are missing (make, g++, perl, and the system Python with click, on which SymbiYosys runs) and the Python packages of `dv/requirements.txt`, checks that the simulators and the formal tools are on the path, and runs `make ci`.
`make ci` runs `lint` and `elab`, then `test` built for coverage (`GMD_COVERAGE=1`) and `coverage` judging that run (`make coverage-report`), so the suite runs once.
`formal` and `mutants` run side by side in the tail of the test run. They start once half of the test's parallel workers have no item left, with 2 proof tasks (3 solver processes) and 5 mutant rows at a time for every 8 cores.
A failed lint stops CI. Every other step runs to its end, and a failure of any of them fails CI.
The output of `test`, `formal` and `mutants` goes to `build/ci/<step>.log`, and the CI log shows each step's summary lines, or the last 60 lines of its log if it failed, and its wall time (`ci: STEP took N s`).
The parallelism of every step is derived from the number of cores that the process may use (`nproc`), and no step assumes 8. The flow has not been run on 2 cores.
The last full run of `.ci/run`, on a clean clone of commit f5258ef with an empty HOME, passed in 87 minutes on 8 cores with no other job, against the 30 minutes we aim for. The table gives each step's wall time as `make ci` printed it. The test step took 63 minutes, of which the model tests took 3 minutes beside the two top-level model builds, and the proofs and mutants started in its tail and ended about 24 minutes after it. After that run only documents changed, none of which CI reads. The run before it, on commit cfda9b8 on a machine shared with layouts at a lower priority, took 52 minutes.

| target | what it runs | last full run |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds | 59 s |
| `make test` | pytest over `dv/`: model self-tests and studies beside the two top-level model builds, then unit tests and top-level tests under Verilator with assertions on, each model built once and shared, the longest items first, and `reset_when_idle` of both builds again at seeds 2, 5 and 10 | 3,805 s (with coverage): 1,709 passed, 10 skipped (two-beat prior records in the small build, 64-QAM max-log of the pair BER list without `GMD_LONG`), 41 known failures (the cocotb known failures of the top-level tests pass at pytest level as expected failures)
| `make elab` | the synthesis tool's elaboration check for latches, loops, undriven and multiply driven nets on both builds | 2 s |
| `make coverage` | the same tests with line, branch and user coverage, then the merged figures against 90 % of RTL lines and branches and every functional point (`make coverage-report` judges an earlier run's files) | 39 s (judging the test run's files) |
| `make formal` | SymbiYosys proofs at 2 RX and 2 streams of record order and count, a progress bound with and without priors, bank ownership and the chain rules, every task of `dv/formal/gmd_formal.sby` side by side, `FORMAL_JOBS` tasks at a time (half the cores) | 501 s |
| `make mutants` | every mutant row marked `yes` against its test, and every row marked `equiv` proved equivalent, `MUTANT_JOBS` rows at a time (half the cores), longest first | 1,323 s: 56 killed, 11 proved equivalent, 2 waived |
| `make test-event [EVENT_SIM_MODULE=...]` | a top-level test module (`test_top` unless named) in the event-driven simulator, small build, every checker bound | not in CI |
| `make synth-unit UNIT=...` | synthesis of one unit at the ASAP7 slow corner against 2.78 ns | not in CI |
| `make synth` | synthesis of the whole large build at the same corner | not in CI (28 minutes and 9.1 GB with `SYNTH_THREADS=2`) |
| `make pnr [PNR_BLOCKS=...]` | layout of each block to GDS at the slow and fast corners, equivalence of each routed netlist with its RTL, and the sign-off table | not in CI |
| `make gate-reset` | the small build's synthesized netlist started from unknown values in the simulator, checking that every handshake and status output is known through reset and after it | not in CI |
| `make gate-top` | one MMSE, one DRSD and one pair mode top-level test and the IDD loop of each of the three modes (a first pass and a pass with priors) under cocotb on the netlist of `make gate-reset`, every record compared bit for bit with the model | not in CI |

The tool commands behind `elab`, `synth`, `synth-unit`, `test-event`, `pnr`, `gate-reset` and `gate-top` are in `tools/`, and `tools/README.rst` says which tool runs each step.
`GMD_SEED=N` sets the seed of the random flop start values (1 by default).
`GMD_LONG=1` lengthens five top-level tests: `throughput` and `drsd_throughput` send five packets instead of three, `back_to_back` sends four 3-symbol packets of up to 1,024 subcarriers, and the pair soak runs eight rounds and its far test four packets (`dv/top/test_pair_soak.py`). It also runs the six 64-QAM items of `test_maxlog_against_mmse_is_the_listed_one` in `dv/model/test_drsd_pair_figures.py`, which are skipped without it.
The specification starts at `doc/index.rst`. `doc/interface.rst` is what is seen at the ports and registers, and software includes `doc/gmd_regs.h`.

## Measured results

Targets are the requirements' figures. Each result names the make target that measured it.

| figure | result | target | measured by |
|---|---|---|---|
| MMSE detection rate, 8 streams of 1024-QAM, 15,360 vectors, output never stalled | 2.000 cycles per vector | 2 | `make test`, `dv/top/test_top.py` `throughput` (large build) |
| output stall cycles across three back-to-back 5-symbol 1,024-subcarrier packets | 0 | no gap | same |
| preprocessing rate | 8.000 cycles per subcarrier | 8 | same |
| per-stream SINR of the RTL's unbiased estimates against float64 MMSE, worst of 12 points (i.i.d. and rho 0.7, 10 to 35 dB, 2,000 vectors each), with the MMSE state of 12-bit G and coupling terms | 0.015 dB (large), 0.034 dB (small); 0.007 dB with the release layout | within 0.3 dB | `make test`, `dv/top/test_top.py` `accuracy` |
| LLR hard-decision agreement with float64 max-log on bits with float LLR magnitude above 2, every point | 100.000 % | at least 99.9 % | same |
| SINR gap at 5, 6 and 7 streams, 35 dB | at most 0.015 dB, no subcarrier flagged (0.002 dB with the release layout) | within 0.3 dB | `make test`, `dv/top/test_top.py` `corner_channels` |
| bit-true model against float64, worst stream deviation over the same 12 points | 0.015 dB (0.008 dB with the release layout) | within 0.3 dB | `make test`, `dv/model/test_wordlength.py` |
| DRSD detection rate, 4 streams of 64-QAM, 9,216 vectors, output never stalled | 4.000 cycles per vector | 4 | `make test`, `dv/top/test_drsd.py` `drsd_throughput` (large build) |
| DRSD output stall cycles across three back-to-back 3-symbol 1,024-subcarrier packets | 0 | no gap | same |
| DRSD preprocessing rate | 8.000 cycles per subcarrier (7.961 in the small build) | 8 | same |
| DRSD pair detection rate, 4 streams of 64-QAM with every point on the constellation's edge, two packets of 2 symbols of 1,024 subcarriers back to back, without and with priors, output never stalled | 8.000 cycles per vector over 4,096 vectors, no two vectors closer than 8 cycles, no output stall (8.000 over 2,048 in the small build), on commit 20ed7d9 | 8 | `make test`, `dv/top/test_pair.py` `pair_throughput` |
| DRSD pair preprocessing rate | 8.000 cycles per subcarrier (7.961 in the small build) | 8 | same |
| DRSD pair LLR sign agreement of the bit-true model with float64 pair DRSD (same candidate rule), 108 points of the DRSD agreement grid (i.i.d. and rho 0.7, 10 to 35 dB, 2 to 4 streams, QPSK to 64-QAM) | worst 99.92 % (i.i.d., 20 dB, 3 streams of 64-QAM); at 64-QAM 92.85 % to 99.44 % agreement with exhaustive float64 max-log | 99.5 % | `make test`, `dv/model/test_drsd_pair_figures.py` |
| DRSD pair uncoded BER on the rho 0.7 4x4 grid, QPSK to 64-QAM, 10 to 35 dB, at least 200 MMSE bit errors per point, bit-true model | fewer errors than one-stream DRSD at every point with errors (z -1.0 to -11.9 on the bits only one of them gets wrong), no worse than MMSE wherever max-log is (worse means z above 3); by count 1.7 % and 0.8 % more errors than MMSE at 64-QAM 10 and 15 dB (known issues) | no worse than one-stream DRSD, and than MMSE where max-log is | `make test`, `dv/model/test_drsd_pair_figures.py` |
| DRSD pair passes against the bit-true pair model: 12 chains of 60 passes, 2 to 4 streams of QPSK to 64-QAM and mixed, `COUNTER_HYP` on and off, LLR scales 1, 16 and 255, no priors and random, agreeing, disagreeing and saturated priors | 1,920 of 1,920 records bit-exact in each build, on commit 20ed7d9 | all | `make test`, `dv/top/test_pair.py` `pair_bit_exact` |
| pair, one-stream DRSD and MMSE passes in every order of two kinds, with priors and repasses, idle vector cycles at a change of DRSD form | 2,560 of 2,560 records bit-exact and in order, 94 idle cycles from pair to one-stream and 80 back in both builds, on commit 20ed7d9 | in order, idle cycles reported only | `make test`, `dv/top/test_pair.py` `pair_mode_orders` |
| DRSD LLR sign agreement with the float64 DRSD model, worst of 20 QPSK and 16-QAM points (2 to 4 streams, i.i.d. and rho 0.7, 10 to 35 dB) | 100.000 % (99.991 % in the small build) | at least 99.5 % | `make test`, `dv/top/test_drsd.py` `drsd_accuracy` |
| DRSD at 64-QAM (cut candidate set), 2 streams, rho 0.7, 30 dB, agreement with float64 DRSD and with exhaustive float64 max-log | 100.000 % and 100.000 % | reported only | same |
| DRSD bit-true model against float64 DRSD, worst QPSK or 16-QAM point of the word-length study | 99.97 % | at least 99.5 % | `make test`, `dv/model/test_drsd_wordlength.py` |
| one dominant antenna (raised 8 times, the others lowered 8, 16 or 64 times), 30 and 35 dB, 2 to 4 streams of QPSK and 16-QAM, bit-true model against float64 DRSD | 29 of 36 points meet both rules (at least 99.5 % sign agreement, no confident wrong sign on an unflagged subcarrier) | every point | `make test`, `dv/model/test_drsd_wordlength.py` |
| the same kind of channel on the RTL, both builds, confident wrong signs on unflagged subcarriers | 0 of 11,874 checked LLRs (small), 0 of 29,342 (large) | none | `make test`, `dv/top/test_drsd_corners.py` `one_antenna_corner` |
| DR-16 channel family with the DRSD floor active and the subcarrier unflagged, confident wrong signs against float64 DRSD and exhaustive max-log | 0 of 7,168 and 0 of 7,168 checked LLRs in each build | none | `make test`, `dv/top/test_drsd_corners.py` `dr16_family_sweep` |
| MMSE and DRSD packets of the same channels, subcarriers where the floor does not bind and the flags differ | 0 of 1,204 (small), 0 of 1,185 (large) | none | `make test`, `dv/top/test_drsd_corners.py` `flag_equality` |
| ill-conditioning flag at the reset `ILL_SHIFT` (10), bit-true model: corner channels (duplicated columns, half the columns duplicated, a column combining three others, rank S/2, noise at its floor and at 60 dB, 8x8, 4x4 and 4 streams on 8 antennas, MMSE and DRSD) | every subcarrier flagged | every subcarrier | `make test`, `dv/model/test_ill_flag.py` |
| the same on the i.i.d. accuracy grid at 10 dB, 300 subcarriers each at 8x8, 4x4 and 4 streams on 8 antennas | none flagged | none | same |
| the same at 35 dB | 1 of 300 (8x8), 0 (4x4), 0 (4 on 8) | at most 1 % | same |
| the same on the rho 0.7 grid at 35 dB (30 dB and below: none) | 9 of 300 (8x8), 3 of 300 (4x4), 0 (4 on 8) | stated | same |
| flag verdicts of the bit-true rule against float64 P_kk [P^-1]_kk, every `ILL_SHIFT` from 0 to 15, corners and grid | 0 of 186,112 differ outside 1/64 of the threshold | none | same |
| the flag on the RTL at the reset value, each mode and build: a corner packet and a 10 dB i.i.d. packet, records, `STATUS.ILL` and `CMPL0.ILL_COUNT` | 24 of 24 and 0 of 24 subcarriers flagged, as the model and float64 | as the model | `make test`, `dv/top/test_ill.py` |
| DRSD detection rate with priors, 4 streams of 64-QAM, the prior stream keeping up, a repass between first passes | 4.000 cycles per vector over 12,288 vectors, no output stall (4.000 over 3,072 in the small build) | 4 | `make test`, `dv/top/test_prior.py` `prior_throughput` |
| DRSD prior passes against the bit-true model: 10 chains of 50 passes, 1 to 4 streams of QPSK to 64-QAM and mixed, `COUNTER_HYP` on and off, LLR scales 1, 16 and 255, priors random, large and agreeing, large and disagreeing, saturated, decoder-like | 1,600 of 1,600 records bit-exact in each build | all | `make test`, `dv/top/test_prior.py` `prior_bit_exact` |
| DRSD repasses with every prior at 0, and MMSE repasses without priors, against their first pass | equal bit for bit in both builds | equal | `make test`, `dv/top/test_prior.py` `prior_zero`, `dv/top/test_chain.py` `mmse_repass` |
| DRSD with priors on the RTL, LLR sign agreement with float64 DRSD with the same priors, worst of 20 QPSK and 16-QAM points at four prior strengths | 99.997 % (large), 99.994 % (small) | at least 99.5 % | `make test`, `dv/top/test_prior.py` `prior_accuracy` |
| bit-true model with priors against float64 DRSD with priors, worst of the 72 accuracy-grid points with random, agreeing and disagreeing priors (full candidate set) | 99.88 % | at least 99.5 % | `make test`, `dv/model/test_drsd_prior.py` |
| bits with a missing partition under agreeing, disagreeing and saturated priors (64-QAM, `COUNTER_HYP` clear) | 204 of 204 (large) and 217 of 217 (small) at +-127 toward the present side | all | `make test`, `dv/top/test_prior.py` `prior_empty_partition` |
| MMSE with priors on the RTL, per-stream SINR of the unbiased estimates against float64 MMSE with priors (the same cancellation and first-pass filter), worst of 12 points (i.i.d. and rho 0.7, 10 to 35 dB, 2,000 vectors each, decoder-like priors) | 0.014 dB (large), 0.016 dB (small) | within 0.3 dB | `make test`, `dv/top/test_prior.py` `mmse_prior_accuracy` |
| the same points, hard-decision agreement on bits with float LLR magnitude above 2 | 100.000 % in both builds, estimates equal to the bit-true model in every vector | at least 99.9 % | same |
| the same comparison with random, large agreeing, large disagreeing and saturated priors, i.i.d. and rho 0.7 at 10, 25 and 35 dB | worst SINR deviation 0.018 dB (large) and 0.037 dB (small), 100.000 % agreement, estimates equal to the bit-true model in every vector, on commit 43849c9 | within 0.3 dB, at least 99.9 % | `make test`, `dv/top/test_prior.py` `mmse_prior_kinds_accuracy` |
| MMSE detection rate with priors, 8 streams of 1024-QAM (two prior beats per vector) | 2.000 cycles per vector over 25,600 vectors, no output stall (2.000 over 6,400 at 4 streams in the small build) | 2 | `make test`, `dv/top/test_prior.py` `mmse_prior_throughput` |
| MMSE prior passes against the bit-true model: 1 to 8 streams, QPSK to 1024-QAM and both in one packet, first passes and repasses, priors random, large and agreeing, large and disagreeing, saturated | 2,016 records of 62 passes (large) and 1,056 of 32 (small) bit-exact | all | `make test`, `dv/top/test_prior.py` `mmse_prior_bit_exact` |
| MMSE streams without gain (a zero channel column at a lambda that is not a power of two, beside equal columns, and all-zero matrices), four `REG_FLOOR` values, 5 to 40 dB, QPSK to 1024-QAM, without priors and as first passes and repasses with random priors | 436 (small) and 440 (large) records bit-exact, every LLR of a stream without gain 0 | 0, as float64 | `make test`, `dv/top/test_zero_gain.py` |
| DRSD and pair mode streams with a zero channel column at every layer and pair position, and all-zero matrices, with full candidate sets, without and with priors | 1,600 records bit-exact in each build, every LLR of a zero-gain stream 0, no confident wrong sign on the other streams against float64 DRSD; with cut candidate sets the DRSD rules give such a stream confident LLRs (known issues) | 0, as exhaustive max-log | `make test`, `dv/top/test_zero_gain_drsd.py` |
| MMSE weak streams with `REG_FLOOR` far above the noise, bit-true model against float64 MMSE at lambda = `REG_FLOOR` with each antenna's own noise: a two-stream packet given as port words (weak stream at SINR 4, `REG_FLOOR` 1.0, noise 2^-19) in both builds, and a weak stream at SINR 1/4 to 100 beside strong streams on other antennas, QPSK and 16-QAM, `REG_FLOOR` 2^-12 to 4 - 2^-30, noise 2^-28, 2^-19 and 2^-14, orthogonal and coupled columns, without priors, with random priors and with saturated priors on the strong streams | packet: -8 -8, -8 8 (small) and -9 -9, -9 9 (large) against -7.95 and 7.95, stream 0 saturated, no flag. Sweep: 8 of 28 settings within 1.5 + \|LLR\| / 16 of float64 on all 3,456 weak-stream LLRs with no SINR of 0 or of the largest value; the other 20 are known failures of the stored fields' own limits (known issues) | every weak-stream LLR within 1.5 + \|LLR\| / 16 | `make test`, `dv/model/test_weak_stream.py` |
| MMSE weak streams under a binding `REG_FLOOR` on the RTL, both builds: the same two-stream packet as port words (and its 8-antenna form in the large build), and ten settings of `REG_FLOOR` 2^-20 (not binding) and 2^-12 to 0xFFFFFFFF with the noise from its floor up, weak streams at SINR 1/4 to 100 beside strong ones, QPSK and 16-QAM, plain passes, and first passes with random priors followed by repasses with the weak streams at full confidence, random gaps and backpressure | every record bit-exact (290 small, 292 large), none flagged, and every weak-stream LLR inside the band of float64 max-log over what the formats allow. Packet -8 -8, -8 8 (-9, 9 on 8 antennas) against -7.95 and 7.95. 7 of 10 settings within 1.5 + \|LLR\| / 16 of float64 on every weak-stream LLR. `REG_FLOOR` 2^-10 with the noise at its floor (183 and 57 LLRs off, up to 106 steps) and `REG_FLOOR` 1.0 and 0xFFFFFFFF (4 and 16 LLRs off, a few units) are known failures (known issues). | every weak-stream LLR within 1.5 + \|LLR\| / 16 | `make test`, `dv/top/test_weak_stream.py` |
| MMSE passes with every prior at 0 against the same pass without `PRIOR` | equal bit for bit, LLRs and `ill`, in both builds | equal | `make test`, `dv/top/test_prior.py` `mmse_prior_zero` |
| bit-true model with the new MMSE layout against float64 MMSE, 8x8 and 4x4, i.i.d. and rho 0.7, 10 to 35 dB; with random, agreeing and disagreeing priors against float64 MMSE with priors | worst stream deviation 0.015 dB and 100.000 % agreement without priors; 0.016 dB and at least 99.998 % with priors | within 0.3 dB, at least 99.9 % | `make test`, `dv/model/test_wordlength.py` |
| per-vector SINR given to the demapper by the bit-true model against float64 MMSE with priors, every vector of the same 24 points with random, agreeing, disagreeing, strong and saturated priors | 23 of 24 points within 0.3 dB, worst 0.449 dB (8x8, rho 0.7, 30 dB, known issues), 0.209 dB at every other point. With the difference form of N_k 22 of 24, worst 0.551 dB | within 0.3 dB | `make test`, `dv/model/test_vector_sinr.py` `test_vector_sinr_tracks_float` |
| the same at 30 and 35 dB with 10 and 20 dB noise spreads, 8x8 and 4x4, i.i.d. and rho 0.7, zero and saturated priors | 30 of 32 points within 0.3 dB, worst 0.310 dB (8x8, rho 0.7, 20 dB spread, known issues), 0.207 dB with a 10 dB spread. With N_k as lambda times the squared row norm of G, 0 of 32, 1.96 to 17.45 dB too high | within 0.3 dB | `make test`, `dv/model/test_vector_sinr.py` `test_vector_sinr_with_noise_spread` |
| IDD loop on the RTL (rate-1/2 LDPC code of 2,016 bits, 32 codewords per point, rho 0.7), coded BER and block errors after the first pass and after the pass with priors: MMSE 8x8 16-QAM 21 dB, 64-QAM 28 dB (large) | 1.58e-2 (7 of 32) to 0, and 2.02e-2 (9) to 0 (0), on commit b03a46b with N_k from the antennas' variances (1.70e-2 (8) to 0 and 2.02e-2 (9) to 2.10e-3 (1) with the difference form) | second pass lowers the error rate | `make test`, `dv/top/test_idd.py` `idd_mmse` |
| the same, MMSE 4x4 16-QAM 19.5 dB, 64-QAM 26 dB (small) | 9.13e-3 (5 of 32) to 0, and 4.49e-3 (2) to 1.83e-3 (1), on commit b03a46b (9.10e-3 (5) to 0 and 4.49e-3 (2) to 1.89e-3 (1) with the difference form) | same | same |
| the same, DRSD 4x4 16-QAM 18.5 dB, 64-QAM 26 dB (both builds) | 1.54e-2 (8 of 32) to 0, and 9.93e-3 (5) to 0 | same | `make test`, `dv/top/test_idd.py` `idd_drsd` |
| the same, DRSD pair 4x4 16-QAM 16.5 dB, 64-QAM 24 dB (both builds) | 2.86e-2 (13 of 32) to 0, and 2.48e-2 (11) to 0, on commit 5b45d2b | same | `make test`, `dv/top/test_idd.py` `idd_pair` |
| chain sequences (release, ABORT.PRE and ABORT.DET with repasses queued, release while a pass reads and then an abort, two chains open, refusals, prior records lost and added, reset mid-repass and with a chain retained, a push against a repass leaving a full descriptor queue and after a pop frees one) | 17 of 17 tests pass in both builds, every later packet bit-exact | all | `make test`, `dv/top/test_chain.py` |
| framing faults of two-beat MMSE prior records (8 streams of 1024-QAM and mixed): a record lost, a record added, `tlast` one beat early, `tlast` on the first beat of a record, alone and back to back under stream gaps | 4 of 4 tests pass in the large build, every record of the faulty pass and the next ones bit-exact with the priors the interface gives each vector, `PRIOR_FRAME`, `FRAME_ID.PRIOR_ID` and `CMPL0.PRIOR_FRAME` as specified; skipped in the small build, which has no two-beat record | all | `make test`, `dv/top/test_prior_frame.py` |
| `CMPL0.ILL_COUNT` of first passes drained by a release and aborted by ABORT.PRE or ABORT.DET, 16 of 48 subcarriers flagged by the model | 8 (the flagged subcarriers retired before the completion) with the channel stream held, 16 otherwise, as the model and the specification give, in both builds | as the model | `make test`, `dv/top/test_ill_count.py` |
| reset alone, in traffic and with a chain retained, each build: handshake outputs in reset and in the first cycle after `rst_n` rises, a transfer offered on every port in that cycle | every handshake output low in both, the transfers taken from the second cycle, the APB access answered with no wait state, everything after the reset bit-exact | as specified | `make test`, `dv/top/test_top.py` `reset_mid_traffic` and `reset_when_idle`, `dv/top/test_chain.py` `reset_mid_repass` and `reset_with_chain_retained`, `dv/top/test_drsd.py` `drsd_reset_mid_traffic` |
| uncoded BER on rho 0.7 4x4 channels, DRSD against MMSE over the same channels and vectors, bit-true model, QPSK to 64-QAM from 10 to 35 dB in steps of 5 dB, at least 200 MMSE bit errors per point | no worse at 14 of 18 points. Worse at 16-QAM 10 dB and 64-QAM 10, 15 and 20 dB, by 10 %, 3.5 %, 1.5 % and 1.5 % more errors | DRSD no worse | `make test`, `dv/model/test_drsd_ber.py` |
| the same on the RTL at LLR scale 255: QPSK, 16-QAM and 64-QAM at 10, 20 and 30 dB, 1,024 vectors per point | no worse at 6 of 9 points. Worse at 16-QAM 10 dB, 4,646 against 4,256 of 16,384 bits, and 64-QAM 10 dB, 8,572 against 8,353, and 20 dB, 5,540 against 5,470 of 24,576 | DRSD no worse | `make test`, `dv/top/test_drsd.py` `drsd_ber_against_mmse_*` (both builds) |
| DRSD pair mode on the RTL, the same packets at 16-QAM 20 dB and 64-QAM 20 and 25 dB, against one-stream DRSD and MMSE | 811, 5,380 and 2,517 bit errors, against 1,068, 5,540 and 2,899 (one-stream DRSD) and 2,092, 5,472 and 3,502 (MMSE), on commit 5b45d2b (both builds) | pair no worse than either | `make test`, `dv/top/test_drsd.py` `pair_ber_against_drsd_*` |
| RTL line and branch coverage, unit and top-level tests, both builds | 5,447 of 5,595 lines (97.4 %) and 6,159 of 6,272 branches (98.2 %) on commit f5258ef (5,428 of 5,576 and 6,146 of 6,257 on cfda9b8, 5,419 of 5,567 and 6,135 of 6,247 on e7ef635, 5,419 of 5,584 and 6,141 of 6,285 on the first pair mode RTL, 4,827 of 4,992 and 5,477 of 5,615 before it) | 90 % and 90 % | `make coverage` |
| functional cover points hit | 218 of 218 with pair mode (173 of 173 before it) | all | `make coverage` |
| pair mode cover points, the unit tests of the pair path alone with coverage | 39 of 39 as the report counts them (45 cover properties, the nine stream mixes merged into three), all 56 points of those tests' checkers hit, 38 items passed | all | `GMD_COVERAGE=1 pytest` of nine unit test folders, `dv/coverage/report.py` (verification section, "Pair mode points") |
| record order, record count per packet and progress within 12 cycles in the assembler, sequencer ordering and bank reads, and a prior stream that holds back only vectors (every vector after a pass's first at full rate while the prior stream keeps up), at 2 RX and 2 streams | proved by k-induction (depths 12 and 16) | proved | `make formal` |
| no bank written while it is read, at 2 RX and 2 streams, with retained chains, repasses, releases and aborts driven freely through APB | proved by k-induction (depth 12) for input sequences of any length, with the chain counts, retained-bank ownership and the head's way out to a free bank; cover traces reach an MMSE and a DRSD packet with a bank swap and an abort, and a chain with a release of a queued pass, a refused push with both chains open, a release with a pass running and a repass on its retained bank | proved | `make formal` |
| deliberate one-line RTL faults (mutants) | 67 rows run by `make mutants` in CI on commit f5258ef (and on cfda9b8 and e7ef635 before it): 56 test rows killed and 11 rows proved equivalent, none neither; 2 rows waived (71, 74), rows 65 to 76 drawn over the pair path. Rows 39 and 46 are proved through the tracker's harness cut at its LLR register and record table. Before pair mode: 47 of 47 test rows killed, 8 rows proved equivalent, 2 waived | every row, at most 2 waived | `dv/mutants/run.py` and `dv/mutants/equiv.py` row by row (verification section, "Pair mode rows"); `make mutants` before pair mode |
| estimated clock period of the large build after synthesis, slow corner | 1,648 ps, with synthesis aiming at 92 % of the period | 2,780 ps | `make synth` |
| worst setup slack with an ideal clock and unbuffered wires, large build | 895.3 ps | 0 | `make synth` |
| the same two figures with chains and priors (RTL of commit 273b1c8): estimated period and ideal-clock slack | 1,652 ps and 888.2 ps, 3,197,777 cells (3,015,267 at the release) | 2,780 ps and 0 | `make synth` |
| the same two figures with the MMSE path with priors (RTL of commit 909bcd3) | 1,730 ps and 865.7 ps, 3,489,401 cells, 739,685 um2, 800 s and 11.2 GB with `SYNTH_THREADS=3` | 2,780 ps and 0 | `make synth` |
| the same two figures with the filtered noise from the antennas' variances, the registered reset and the split linear detector (RTL of commit b03a46b) | 1,846 ps and 594.1 ps, 3,589,152 cells, 755,416 um2, 19 minutes and 12.7 GB with `SYNTH_THREADS=4`, latest path in a SIC lane | 2,780 ps and 0 | `make synth` |
| the same two figures with DRSD pair mode, every branch merged (RTL of commit 8e56266) | 1,771 ps and 702.2 ps, 3,705,616 cells, 778,554 um2, 247 macros, 12.4 minutes and 11.75 GB with `SYNTH_THREADS=3`, worst ideal-clock path in the linear detector | 2,780 ps and 0 | `make synth` |
| the same on the RTL of commit a82de01 (candidate generator on level weights, inverter with shared modules) | 1,834 ps and 679.1 ps, 3,676,965 cells, 773,369 um2, 10 minutes and 12.2 GB with `SYNTH_THREADS=4`, worst ideal-clock path in the Gram array | 2,780 ps and 0 | `make synth` |
| units changed by the MMSE path with priors and its closing changes, synthesized alone: ideal-clock slack | `gmd_soft_sym` +14.4 ps, `gmd_linear_det` (with the soft-symbol unit inside) +51.3 ps before and after the split of its SINR stages (commit 6aa2fe5), `gmd_det_seq` +1,205.5 ps and `gmd_llr_assembler` +1,304.4 ps with 128 credits, `gmd_job_ctrl` +906.8 ps (commit c749314, 11,280 cells), `gmd_chan_ingest` +1,006.9 ps (commit 43849c9), `gmd_inverter` +32.8 ps with the filtered noise from the antennas' variances (commit b03a46b, 1,577,140 cells; -43.2 ps on 8068437 before the second timing attempt); every one meets the layout estimate | 0 | `make synth-unit` |
| units synthesized alone that meet the ideal clock and the layout estimate, large build | 14 of 14 when last measured together (`gmd_inverter` with 8.3 ps to spare on the ideal clock). `gmd_inverter` of commit bc66d8f misses the ideal clock by 25.6 ps (row below, known issues) | all | `make synth-unit` |
| units changed by the filtered noise on the bias scale, synthesized alone: ideal-clock slack | `gmd_linear_det` +50.2 ps on commit c836d3f (354,534 cells, +70.0 ps for c510980 at the same settings), `gmd_inv_gnorm` +45.5 ps and `gmd_inv_pack` +939.9 ps on commit a577c54 (+77.8 ps and +1,138.9 ps for c510980), `gmd_inverter` -25.6 ps on commit bc66d8f (1,578,076 cells) on four endpoints of the LDL^H core's `u_solve`, whose RTL did not change (known issues), and no negative slack on the packer's paths into the word delay. Every one meets the layout estimate, `gmd_inverter` with 241 ps to spare | 0 | `make synth-unit` |
| the inverter and its LDL^H core synthesized alone without the area recovery margin (`SYNTH_AIM=`) | `gmd_inverter` -193.9 ps, `gmd_ldl_core` -75.8 ps on the ideal clock, both meet the layout estimate (known issues) | 0 | `make synth-unit` |
| blocks of release 1.0 laid out to GDS with every net routed, no router DRC violation and no negative setup or hold slack at the slow and fast corners (12 units of the large build whole, the LDL^H core alone, the SIC lane array as its coefficient tables and one lane, the inverter at the small build's size) | 16 of 16 on the RTL commits that `doc/physical.rst` gives. Laid out again from the release RTL, `gmd_ldl_core` passed and `gmd_inverter.small` missed setup at the slow corner by 6.3 ps on its reset input, which is now registered, and the inverter is now laid out unit by unit (row below) | all | `make pnr` |
| least setup and hold slack of those blocks, slow and fast corners | 47.0 ps setup (`gmd_inverter.small` of commit 3f82c8e), 5.4 ps hold (`gmd_drsd_front`) | 0 | `make pnr` |
| routed netlists proved equal to their RTL, macros at their pins | 16 of 16, and the release layouts of `gmd_ldl_core` and `gmd_inverter.small` (both layouts) | all | `make pnr` |
| blocks changed by the a priori input laid out again (`gmd_job_ctrl`, `gmd_det_seq`, `gmd_llr_assembler`, `gmd_soft_sym`, `gmd_linear_det.small`, `gmd_min_tracker`, `gmd_cand_gen`, `gmd_drsd_front`, `gmd_sic_coef`, `gmd_sic_lane`) | 10 of 10 pass at both corners with every net routed, no DRC violation and the routed netlist proved equal; least setup slack 47.7 ps (`gmd_linear_det.small`, 63.7 ps when laid out again after the split of its SINR stages, commit 6aa2fe5), least hold slack 5.5 ps (`gmd_drsd_front`) | all | `make pnr` |
| the inverter's units that changed since release 1.0 or had no layout of their own, its row delay line and the ingest, laid out from the integrated RTL (`gmd_ldl_core`, `gmd_inv_cpl`, `gmd_inv_post`, `gmd_inv_pack` on commits with the same RTL; `gmd_inv_gnorm`, `gmd_inv_gnoise`, `gmd_inv_single.small`, `gmd_inv_hline`, `gmd_cmat_mul`, `gmd_inv_front`, `gmd_chan_ingest` on b03a46b; `gmd_inv_block` not laid out) | 11 of 11 pass at both corners with every net routed, no DRC violation and the routed netlist proved equal; least setup slack 131.8 ps (`gmd_ldl_core`), least hold slack 5.2 ps (`gmd_inv_gnorm`). `gmd_inv_single.small` and `gmd_inv_hline` pass at the second attempt, with a 35 ps hold margin and the macro pin hook | all | `make pnr` |
| units changed by DRSD pair mode, synthesized alone: ideal-clock slack | `gmd_job_ctrl` +972.7 ps, `gmd_det_seq` +1,191.7 ps, `gmd_apb_regs` +1,073.4 ps, `gmd_chan_ingest` +1,133.7 ps and `gmd_llr_assembler` +1,304.4 ps on commit 90466e3. `gmd_cand_gen` with its rotation ring on register files missed by 1.2 ps on commit 20ed7d9 (164,792 cells) and meets with 42.3 ps on commit 9e7d367 (143,821 cells), where level weights replace the squared offsets of its one-stream path. Its four pair modules alone meet with 30.0 ps or more. Every one meets the layout estimate. The Cholesky unit, the front end, the SIC array and the tracker were measured in their own sections | 0 | `make synth-unit` |
| blocks changed by DRSD pair mode laid out again (`gmd_perm_chol`, `gmd_sic_lane`, `gmd_sic_coef`, `gmd_min_tracker`, `gmd_drsd_front`, `gmd_det_seq`, `gmd_job_ctrl`, `gmd_chan_ingest` and `gmd_llr_assembler` on 90466e3, `gmd_cand_gen` on 20ed7d9) | 10 of 10 pass at both corners at the first attempt, with every net routed, no DRC violation and the routed netlist proved equal. Least setup slack 56.2 ps (`gmd_cand_gen`), least hold slack 7.1 ps (`gmd_drsd_front`). `gmd_cand_gen` of commit 9e7d367, with level weights, missed setup by 9.3 ps at the first attempt and passes at both corners with its hold repair keeping 60 ps of setup slack aside (`pnr/blocks/gmd_cand_gen.mk`): setup 57.1 ps, hold 4.0 ps at the fast corner, every net routed, no DRC violation, proved equal | all | `make pnr` |
| every block of `PNR_BLOCKS` laid out from commit 59257f7 with its port delays referred to the clock pin of one of its registers, so that a port is timed against a neighbour on the same clock tree at each corner (25 blocks) | 25 of 25 pass at both corners with every net routed, no DRC violation and the routed netlist proved equal. Least setup slack 54.7 ps (`gmd_linear_det.small`), least hold slack 3.9 ps (`gmd_inv_gnoise` at the slow corner, `gmd_sic_lane` at the fast corner). `gmd_min_tracker` passes at the second attempt with a 35 ps hold margin. `gmd_inv_pack`, which has no registers, keeps its port delays on the ideal edge and passes with its core spread to 2.5 %. `gmd_state_mem` passes with 23 GB of address space for the router's grid at its second attempt. `gmd_inv_single.small` passes at its third attempt under the same limit, after two under 12 GB stopped in detailed routing | all | `make pnr` |
| clock arrival at the reference pin after clock tree synthesis, latest, in the 22 blocks with registers laid out first | 137.7 to 414.2 ps at the slow corner, 79.4 to 253.9 ps at the fast corner | reported only | `make pnr` |
| the four blocks whose RTL changed with the filtered noise on the bias scale, laid out again from commit f61585a with the same constraints (`gmd_linear_det.small`, `gmd_inv_gnorm`, `gmd_inv_gnoise`, `gmd_inv_pack`) | 4 of 4 pass at both corners at the first attempt, with every net routed, no DRC violation and the routed netlist proved equal. Least setup slack 49.7 ps (`gmd_linear_det.small`, 54.7 ps on 59257f7), least hold slack 11.5 ps (`gmd_linear_det.small` at the fast corner) | all | `make pnr` |
| handshake and status outputs of the small build's netlist, started from unknown values, through 16 reset and 200 idle cycles | all known, and all but `pslverr` low during reset, on the RTL of commit 434b84b | known | `make gate-reset` |
| one MMSE and one DRSD top-level test on the small build's netlist, every record bit-exact | both pass (`streams_and_constellations`, `drsd_streams_and_constellations`), RTL of commit 434b84b | both pass | `make gate-top` |
| the same two and the IDD loop of each mode (a first pass and a pass with priors) on the small build's netlist of commit 909bcd3 | 4 of 4 pass, every record bit-exact (`idd_mmse` 431 s, `idd_drsd` 822 s) | all pass | `make gate-top` |
| the same four, a pair mode packet (`pair_bit_exact`: 12 chains of 60 first passes and repasses with priors, 2 to 4 streams) and the pair mode IDD loop (`idd_pair`) on the small build's netlist of the pair mode RTL (commit ed790a4, 2,674,757 cells) | 6 of 6 pass, every record bit-exact (`pair_bit_exact` 1,920 records in 186 s, `idd_pair` in 1,275 s with the same coded BER as the RTL, 16-QAM 2.86e-2 to 0 and 64-QAM 2.48e-2 to 0) | all pass | `make gate-top` |
| handshake and status outputs of the same netlist from unknown values through reset | all known, all but `pslverr` low during reset and in the first cycle after `rst_n` rises | known | `make gate-reset` |
| handshake and status outputs of the small build's netlist of commit 909bcd3, with the prior stream's ports, from unknown values through reset | all known, all but `pslverr` low during reset | known | `make gate-reset` |
| the same on the netlist of commit b03a46b (2,429,028 cells), with the inverter's registered reset | all known, all but `pslverr` low during reset and in the first cycle after `rst_n` rises | known | `make gate-reset` |

The numerics study (`doc/numerics_study.rst`), the synthesis section of `doc/microarchitecture.rst`, the layout results of `doc/physical.rst` and the verification section (`doc/verification.rst`) have the full tables.

## Known issues

Each item says whether it is a missed target (a figure of the requirements not met), a limitation (a restriction the specification states), or a weakness found by a probe or by reasoning.
None of them loses, duplicates or misplaces a record, mixes the state of two packets, or hangs the block.

Missed targets:

- CI aims at half an hour once coverage, formal and mutants are in it. The last full run of `.ci/run` (commit f5258ef) took 87 minutes on 8 cores with no other job: 63 minutes of tests built for coverage, then about 24 minutes of proofs and mutant rows that started in the tests' tail. The runs before it took 52 minutes (commit cfda9b8, shared with layouts at a lower priority) and 60 minutes (commit e7ef635, no other job). Why the last run's tests took 26 minutes longer than those of cfda9b8 was not traced; the weak-stream tests add about 10 items of up to 100 s. Earlier runs took 36 minutes before the MMSE path with priors and 58 minutes with pair mode on a shared machine. The top-level tests of both builds dominate, and they have grown with every feature since.
- DRSD pair mode makes 1.7 % and 0.8 % more uncoded bit errors than MMSE at 64-QAM 10 and 15 dB on the rho 0.7 4x4 grid, where exhaustive max-log is no worse than MMSE by the same test. The model test counts pair mode as worse only when z, over the bits that only one of the two gets wrong, is above 3, a threshold fixed before the runs, and these points have z of +2.0 and +0.9. Under the plain count of the one-stream grid both would miss (numerics study, "BER in pair mode").
- DRSD makes more uncoded bit errors than MMSE on rho 0.7 4x4 channels at 16-QAM 10 dB and 64-QAM 10, 15 and 20 dB, against the target that it be no worse (listed known failures of `dv/model/test_drsd_ber.py` and of the top-level `drsd_ber_against_mmse_*`). At the first three, exhaustive float64 max-log makes more errors than MMSE as well. At 64-QAM 20 dB it makes fewer, so the SIC is the cause there. Ordering each rotation's hard layers for the reduced problem does not help, and the SIC in all six orders closes only 64-QAM 20 dB at six times the lanes (numerics study, hard-layer order).
- On the one-antenna grid of the numerics study (one antenna raised 8 times, the others lowered 8, 16 or 64 times) 7 of 36 points miss the 99.5 % sign agreement with float64 DRSD (listed known failures of `dv/model/test_drsd_wordlength.py`). Six of them lower the others 64 times, and their wrong signs lie on flagged subcarriers whose weak streams have an SINR near 0 dB. The seventh (others lowered 16 times, 30 dB, 4 streams of 16-QAM) agrees on 99.28 %, most of the misses on one subcarrier whose fixed-point V-BLAST order differs from float64's. No point has a confident wrong sign on an unflagged subcarrier at the reset `ILL_SHIFT`, and the RTL has none either (`one_antenna_corner`).
- `gmd_inverter` and `gmd_ldl_core` synthesized alone without the area recovery margin (`SYNTH_AIM=`) miss the ideal clock by 193.9 ps and 75.8 ps, on the wide products and sums of the LDL^H core's `u_solve`, the block multiplier and the flag's product in `gmd_inv_post` (`make synth-unit`). With the default margin both met, the inverter with 8.3 ps to spare, and both meet the layout estimate either way. This was the last attempt at the units alone (synthesis section of the specification). With the default margin on the RTL of commit bc66d8f (filtered noise on the bias scale, LDL^H core unchanged) the inverter misses the ideal clock by 25.6 ps on four endpoints of the same `u_solve` products, and meets the layout estimate with 241 ps to spare. No third attempt was made, because the core is laid out alone and passes (physical design notes).
- The inverter unit test's i.i.d. 8x8 packet at 35 dB with antenna noise variances up to 10 dB apart misses the 0.3 dB target for the unbiased estimates on one stream of one subcarrier, with 0.336 dB (strict known failure `test_inverter[8x8-spread-iid-35db]`). That stream has a float64 SINR of 6.4 dB and cond(P) is 5,927. G and the bias match the model bit for bit and do not depend on the filtered noise, and the other noise-spread packets meet the target (inverter section, Verification).
- The per-vector SINR of the bit-true model misses 0.3 dB at one of the 24 accuracy-grid points, 8x8 rho 0.7 at 30 dB, with 0.449 dB on one subcarrier and stream (listed known failure of `dv/model/test_vector_sinr.py`). There cond(P) is 13,202 and G's row is 4.3 % too long, so N_k is 8.8 % high and the LLRs of that stream are 10 % too small, with their signs unchanged (numerics study, MMSE with priors).

Limitations:

- The requirements name 24 SIC lanes. The lane array has 18, one per candidate slot, because a rotation brings at most 18 candidates and the next rotation follows in the next cycle (DRSD section of the specification).
- The formal record proof leaves out the detection datapaths, whose one record per vector in order is asserted in simulation. Queue depths stay at 8 in the proofs because they are package constants.
- `make pnr` lays out every unit of the large build whole except the linear detector, the SIC lane array, the inverter and the top level. The linear detector is laid out at the small build's size (`gmd_linear_det.small`) beside its soft-symbol unit whole, and the large build's `gmd_linear_det` (354,534 cells after `make synth-unit` on commit c836d3f) is not laid out. The SIC lane array is laid out as its coefficient tables and one lane, and the inverter unit by unit. Of the inverter's units, the large build's schedule `gmd_inv_block` (850,314 cells after synthesis) is not laid out, because it is about as large as the small build's whole inverter, and `gmd_inv_single.small` stands for the same kind of logic at the small build's size. The inverter's own module around its units, the lane array's side memory and valid pipeline and the top level are not laid out. The physical design notes ("Blocks") give the current row of every block with its RTL commit.
- `rst_n` must be held low for at least two cycles (`RESET_LATENCY` + 1), and no port accepts or offers a transfer in the first cycle after it rises (interface, "Reset").
- Hold repair adds many buffers, almost all on short register-to-register paths against the 50 ps clock uncertainty: from 5,035 in `gmd_sic_lane` to 116,178 in `gmd_drsd_front` and 112,782 in `gmd_perm_chol` on commit 59257f7 (`make pnr`). `gmd_drsd_front` is laid out at 30 % utilization, because global routing overflowed at 45 %.
- `make gate-top` needs about 19 GB of memory for the small build's netlist (18.9 GB peak while it compiles on commit ed790a4, where the simulation itself takes under 1 GB), so it passes only on a machine with that much to spare. Only the ports are visible on the netlist, so no checker is bound there, and no test has run on a routed netlist (verification section). `make gate-reset` and `make gate-top` have not run on the RTL with the zero G row flag of the linear detector (commit 777f9c3), whose streams without gain are tested at the top in simulation only.
- In the permuted Cholesky unit the d_j x q products and the reciprocal square roots still work on one cycle in two, because sharing them between layers would clash when two orders are an odd number of cycles apart.
- The ill-conditioned count in the completion of a packet aborted before detection covers only the subcarriers retired by then.
- The sequencer holds at most two prior records ahead of their vectors and takes the next pass's priors only once the pass before it has all of its own, so the upstream must offer the vector and prior streams side by side (interface, "Prior stream").
- A prior stream whose beat count is right but whose `tlast` is missing, or has a stray `tlast` inside a pass, leaves the passes after it one pass out of step until a reset, and one whose `tlast` is one beat early shifts the next pass by one beat. Both are reported with `PRIOR_FRAME`. Only a record lost or added upstream is fully realigned at the next pass.
- DRSD with priors slices its hard layers and picks its candidates without priors, as the specification requires, so with strong priors it departs from exhaustive max-log with priors: against exhaustive float64 max-log with priors the bit-true signs agree on 63.4 % of bits at 64-QAM, rho 0.7, with large disagreeing priors, and on 89.7 % to 99.5 % with agreeing ones. Float64 DRSD with priors agrees with the bit-true model on at least 99.81 % of them, so this is the algorithm and not the word lengths (numerics study, priors in DRSD).
- The long top-level runs (`GMD_LONG=1`) and the layouts, gate-level runs and full synthesis are made by hand outside CI. With the tests of commit c4d3ea8 on the release RTL, `GMD_LONG=1 python3 -m pytest -n 2 dv/top` passed all 116 pytest items of both builds in 1,434 s on a shared machine.

Weaknesses found by probes or by reasoning:

- At 3 streams, pairing neighbours in the V-BLAST order made 15 % fewer errors than the pairing rule in the pairing study (z down to -13.6 at 16-QAM and 64-QAM). The rule was chosen over all stream counts by a weighing fixed before the runs, and a rule that pairs neighbours only at 3 streams was not among the candidates (numerics study, "Pairing rule").
- The pair candidate generator holds each pair rotation and its tag in an 8-word ring on 26 register-file macros, because an 18-stage flop delay line would pass the 4,096-bit flop limit.
- A change between the two DRSD forms drains the DRSD path, 94 idle vector cycles from pair to one-stream and 80 back (`pair_mode_orders`), and every take after a pair take, erasures included, waits 8 cycles.
- The first rule of the ill-conditioning flag measures a stream's noise enhancement P_kk [P^-1]_kk. At the reset `ILL_SHIFT` (10) two equal columns are flagged once lambda is more than 33 dB below their energy, and the rho 0.7 8x8 grid at 35 dB is flagged on 3 % of its subcarriers (numerics study, ill-conditioning threshold). P's diagonal stays below 2^4 plus lambda, so the DRSD floor stays below 2^-12 and the third rule (the DRSD floor above lambda x 2^ILL_SHIFT) never fires at the reset values of `ILL_SHIFT` and `REG_FLOOR`, only with a lower `ILL_SHIFT` or a `REG_FLOOR` below about 2^-22. The DR-16 channels that the floor protects are flagged by the first rule instead, and with the floor active and no flag they keep every confident sign (`dr16_family_sweep`).
- The numerics study states that the 8x8 inverse keeps max |P P^-1 - I| below 2^-16 cond(P), measured on the accuracy grid (cond(P) up to 23,833). On 8x8 channels with cond(P) near 2^20 to 2^23 (a subcarrier of the `ill_threshold_sweep` channel and one of the duplicated-column corner) the bit-true inverse, in the model and the RTL alike, is far outside that bound, and its diagonal is up to 2^17 too large. The flag on both agrees with float64's.
- Outside the channels of the targets an unflagged subcarrier can carry confident wrong signs (interface, "Ill-conditioning flag"). A probe of the bit-true model by hand, on rho 0.8 to 0.99 channels, duplicated and nearly duplicated columns and one dominant antenna at 35 to 50 dB, and on i.i.d. and rho 0.7 channels at 38 to 50 dB (1,350 points of 250 subcarriers, 8x8, 4x4 and 4 streams on 8 antennas), found bits whose float64 LLR exceeds 2 in magnitude with the other sign on subcarriers left unflagged at the reset `ILL_SHIFT` in both modes: 1,619 MMSE bits in 55 of 450 points, and 6, 99 and 487 DRSD bits at QPSK, 16-QAM and 64-QAM. These subcarriers had cond(P) of 10^3 to 10^4 with noise enhancements below 2^10. With `ILL_SHIFT` at 5 or less the probe found none, and only 5 to 7 % of those subcarriers stayed unflagged. The probe's script is not part of the project, and no test checks LLR signs outside the target channels or at another `ILL_SHIFT` than the reset value.
- The stored SINR and bias fields deviate from float64 by up to 2.1 % and 0.44 % on single subcarriers whose P has a condition number above 10^4 (rho 0.7 at 30 to 35 dB). LLR signs are not affected.
- The demapper's grid value has 10 fraction bits of a grid step, so a QPSK LLR near a decision boundary at a post-detection SINR near 39 dB can round to zero. It never takes the wrong sign.
- The cover point `buffer_nearly_full` of the assembler's checker asks for 126 beats in the output buffer, which the sequencer's 128 credits never allow (125 at most), so `make coverage` leaves it out with that reason (verification section).
- `zero_subcarriers` no longer sees a flagged subcarrier, because P = lambda I has a noise enhancement of 1. Lines 97 and 98 and one branch of `gmd_inv_pkg` are covered only because the four DRSD corner tests run in one simulation and the later ones start from state the earlier ones left.
- The order in which parallel workers take the tests comes from a table of measured times in `dv/conftest.py`, which must be refreshed when slow tests change. A test missing from it is scheduled among the long ones. Mutant rows are ordered the same way by the times per test and per proved module in `dv/mutants/run.py`.
- `make mutants` proves rows 39 and 46 on the large build's tracker (`NUM_STREAMS` = 8) only, in 272 s and 336 s in the last CI run. The small build's tracker was proved once by hand (verification section).
- The top-level chain model compares bank states and levels only while the streams are idle or held, so the rows of "Requests in the same cycle" for chains are tested in the job control unit tests and the bank proof, not at the top.
- A push to a full descriptor queue cannot act in the cycle a repass leaves it, because pushes and pops act at least two cycles apart (verification notes, "A full queue against a repass leaving"). The cases on either side are tested in the job control unit test and at the top (`push_against_repass_leaving_full_queue`, `push_after_pop_frees_repass`). At the top the push is timed from the first pass's noise beat or from the pop, because a repass's start is not seen at the ports, and its outcome is judged by the test, because the chain model starts passes without waiting for the noise beat or the completion reservation.
- The drained end (the sequencer taking a drain without `KEEP` that still belongs to its chain) has no formal cover trace: the search stalled for minutes with three solvers. It is covered in simulation (`drained_end_closes_chain`). `banks_kind` proves with bitwuzla in about 6 minutes of its 1,200 s limit, because yices gave no answer within 5 minutes, and with the tasks side by side `make formal` takes about as long as `banks_kind`.
- DRSD sign agreement with priors against float64 is measured where the candidate set is full (QPSK and 16-QAM). 64-QAM with priors is checked bit for bit against the model only. The priors of these tests are synthetic (quantized noisy LLRs of the sent bits). The decoder is in the loop only in `dv/top/test_idd.py`.
- The pair engine of the candidate generator forms the multiples of z for soft stream b straight from the `rot` input. Its layout of commit 59257f7 has its latest path there, through three hold buffers into the adder, with 318.0 ps to spare at the slow corner (`make pnr`, physical design notes).
- The timer gives an input path no credit for the part of the clock tree that the reference pin shares with the capturing register, so every input hold check carries the spread between the two, about 26 ps at the slow corner and 17 ps at the fast corner in `gmd_linear_det.small` (physical design notes, "Constraints"). The input paths therefore carry a few hold buffers more than a neighbour on the same tree would need, five at most between a pin and its first logic cell.
- The candidate generator delays each rotation by 8 stages in one flop array of about 9,300 bits (7,300 before the priors), above the 4,096-bit limit the other units keep to by using RAM. It is a fixed delay line.
- The sequencer with its prior buffer has 25,611 cells, 3.4 times its size before (`make synth-unit`).
- The filtered noise unit forms 32 exact products of a_ki (34 bits) by X_i' (32 bits) per call, one multiplier for each row and antenna, and the inverter now has 246,779 um2, 7.5 % more than the last recorded row (`make synth-unit UNIT=gmd_inverter`). Sharing the multipliers over the 4 cycles between calls was not tried.
- The unit tests and the bit-true model were written from the same unit sections of the specification, so a mistake in a section itself would not be seen by them. The float64 checks of the accuracy tests are independent of the sections.
- N_k is the sum over antennas of \|G_kr\|^2 X_r' with each antenna's floored variance (inverter section), so a noise spread no longer raises the per-vector SINR. With a 20 dB noise spread two 8x8 rho 0.7 points of the bit-true model miss 0.3 dB, 0.310 dB at 35 dB with zero priors and 0.306 dB at 30 dB with saturated priors, each on one subcarrier and stream where cond(P) is near 3,000, N_k is 3.4 to 3.8 % high and the bias 0.9 to 1.7 % off (listed known failures of `dv/model/test_vector_sinr.py`). With a 10 dB spread the worst is 0.207 dB. The spreads are outside the channels of the accuracy targets, they are measured at 30 and 35 dB with zero and saturated priors only, and only on the bit-true model (numerics study, Stored fields, "Noise spread").
- The soft-symbol table index rounds |L| / 2 to 1/32 in natural units, so away from an LLR scale of 1.0 the soft means and variances can be up to about 0.016 off exact tanh. Random priors at a scale of 2.5 still meet both targets on the model.
- A repass placed directly behind its own first pass waits until the first pass's last state read has retained the bank (registers, "Banks and detection order"), which costs 2 output cycles in both builds. The throughput tests put another packet between the two and report that boundary without a target.
- `make gate-reset` and `make gate-top` have not been run on the RTL with the zero G row flag and the filtered noise on the bias scale. Their latest rows are of the netlists of commits b03a46b (reset) and ed790a4 (top-level tests). The changed blocks are laid out and their routed netlists proved equal to the RTL (physical design notes).
- A stream far weaker than the others keeps the limits of the stored fields (linear detector, "SINR"). Where its column's power is within a few steps of P's 24-bit blocks beside the strong columns, P_kk holds little more than lambda and its bias is lost or far off. On the RTL, `REG_FLOOR` 2^-10 with the noise at its floor (weak columns 2^-20 to 2^-26 of P's largest entry) gives zero or wrong biases and zero coupling terms, and LLRs up to 106 steps from float64, some with the wrong sign (known failure `weak_stream_below_blocks` of `dv/top/test_weak_stream.py`). At `REG_FLOOR` 1.0 and 0xFFFFFFFF, about 2^19 sigma^2, the weak stream's biased estimate spans a few Q5.19 steps and LLRs of a few units miss the tolerance (`weak_stream_estimate_step`). The bit-true model's sweep (`dv/model/test_weak_stream.py`) lists 20 of its 28 settings as known failures for these causes and for coupled weak streams whose coupling terms fall below their 10-bit step: every setting with the noise at 2^-28, `REG_FLOOR` 1 and 4 - 2^-30 at noise 2^-19, and 8 coupled settings. The causes were traced with the model's fields on the failing points of the top-level test and on a few points of the model sweep, not on every setting, and no subcarrier of these tests is flagged.
- With one zero channel column at 40 dB, the 8x8 inverter gives the other streams G rows up to 4.9 % off float64 in direction, against 0.09 % on 8x8 subcarriers with every column present, so their LLR signs agree with float64 on 99.38 % of the confident bits without priors and 99.37 % with random priors, below the 99.9 % of the accuracy targets (listed known failures of `dv/model/test_zero_gain.py`). At 30 dB the rows stay within 0.07 %, and the 4x4 and two-stream shapes meet the sign target at every SNR from 5 to 40 dB. The streams without gain give zero LLRs throughout. A zero column is outside the channels of the accuracy targets, and the step of the inverter that loses the precision was not traced.
- The linear detector with the soft-symbol unit has 58,889 registers (commit c836d3f), about 4.5 times its release size, mostly delay lines of up to 39 stages for the tag, bias and noise. The soft-symbol unit alone meets the ideal clock with 14.4 ps to spare.
- The IDD loop runs 32 codewords per point, so a second-pass BER of 0 only shows that it is below about 10^-4. Its feedback takes the decoder's extrinsic LLRs after 4 iterations, weighted by 0.5, a choice made on DRSD points before the MMSE path took priors. The first pass of MMSE 4x4 64-QAM lies at 4.5 x 10^-3, the nearest of the six points to the lower edge of its range.
- Prior framing faults of two-beat records are tested at the top in the large build only, because the small build's records hold at most 40 LLRs (`dv/top/test_prior_frame.py`, skipped there with that reason).
- The bound checkers ignore each module's first clock edge and arm only when a later edge samples `rst_n` low, because at 0 ns the simulator's copy of `clk` in one module can rise on random start values that the rest of the block never clocked. A testbench that starts with `rst_n` low for fewer than two edges leaves its checkers unarmed and silent. Every current testbench holds it for three or more (verification section, "Start values and seeds").
- CI runs every test at seed 1 and only `reset_when_idle` of both builds again at seeds 2, 5 and 10 (`dv/top/test_seed.py`). By hand, `reset_when_idle` passed at seeds 1 to 10 in both builds and a sample of nine top-level tests per build at seeds 5 and 9. The rest of the suite has not run at another seed since the checkers changed.
- Two mutant rows stay waived, within the target of two. Row 71 is proved at the large build's parameters, but its harness proof at the small build's gave no verdict in 1,800 s. Row 74 reads past the end of two packed arrays in a condition, which four-state simulation takes as false and synthesis may take either way, so neither a test nor a proof with the unknown free can decide it (verification section, "Pair mode rows").
- The harness proofs of rows 39 and 46 and the merge proof of row 49 compare the logic in front of a cut, or the whole unit, from a common start state of the original and the mutant, as the proofs without a harness do.
- The testbench's chain model can start a waiting first pass in a different bank than the block when two banks free close together, so its `CHAINS.BANKn` then disagrees with the block's. It was seen in the pair soak at two seeds and its cause is inferred from a debug print, not traced in full. The soak opens a chain only once every pass has completed and the channel stream is in, which avoids it (`dv/top/test_pair_soak.py`, verification section).
- A stream whose channel column is zero, as an estimator leaves an erased subcarrier, gets LLRs of exactly zero from DRSD wherever its candidate set is full, in both builds: QPSK and 16-QAM in one-stream DRSD and two QPSK streams in pair mode, with and without priors, and 64-QAM with `COUNTER_HYP` and no priors. Where the set is cut, the DRSD rules give it confident LLRs: -127 on the bits that its nearest points share with `COUNTER_HYP` clear (missing-partition rule), and with `COUNTER_HYP` set extrinsic LLRs up to 127 under priors, because the candidates stay prior-free, and in pair mode up to 32 without priors, because a counter-hypothesis of the zero-gain stream meets only the other stream's first point. The records equal the model's and float64 DRSD gives the same values, so this is the specification and not the RTL (listed known failures `zero_column_empty_partition` and `zero_column_cut_set` of `dv/top/test_zero_gain_drsd.py`, verification section, "Known failures").
- The large build's `pair_far_outside` takes 131 s at a load average of about 10 and about 466 s for the whole large soak file at 16 to 19, because its packet needs about 17,000 cycles at the largest subcarrier count.
