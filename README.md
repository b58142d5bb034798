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
        exponent e                  + lambda I      |     G, bias, SINR, order
                                                    |       order |   ^ R factors  |
                                                    |             v   |            | state words
                                                    +-->[ permuted Cholesky ]      |
                                                          DRSD floor, 4 rotations  v
                                                      [ channel-state memory, 2 banks ]
                                                        |
 s_axis_vec                         state words         |
 ---->[ detection sequencer ]<--------------------------+
        credits, paths,  |
        erasures         +--MMSE vector + state-->[ linear detector ]-->[ max-log demapper ]
               |         |                          s = G y, bias          SINR, scale, 8 bits
               |         +--DRSD vector + state-->[ DRSD front end ]                |
               |                                    matched filter, R^H z = b       |
               |                                              v                     |
               |                                  [ candidate generator ]           |
               |                                    16 nearest points               |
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
- Linear detector with bias removal and per-stream SINR, per-axis max-log demapper for QPSK to 1024-QAM, a constellation per stream.
- DRSD: a DRSD floor on the noise term, a permuted Cholesky factor per soft-stream rotation, matched filter and forward substitution, the 16 nearest 64-QAM points plus counter-hypotheses, 18 SIC lanes and per-bit partition minima, one vector every 4 cycles.
- Descriptor queue, detection-order queue, completion queue, aborts by packet ID, erasure records, framing checks, ill-conditioning flags.

## Layout

| folder | contents |
|---|---|
| `rtl/` | `gmd_pkg`, interfaces (`rtl/if`), RAM wrappers and FIFO (`rtl/lib`), units (`rtl/units`), `gmd_top`, file lists `gmd_large.f` and `gmd_small.f` |
| `dv/` | reference model (`dv/model`), unit tests (`dv/unit`), top-level testbench (`dv/top`), bound checkers (`dv/checkers`), mutants (`dv/mutants`) |
| `doc/` | specification in reStructuredText, starting at `doc/index.rst`, register header `doc/gmd_regs.h` |
| `syn/` | timing constraints for synthesis (`gmd.sdc`) and layout (`layout.sdc`) |
| `pnr/` | layout flow config, its hooks, block settings and the sign-off report reader |
| `tools/` | commands of the synthesis, layout, simulation and equivalence tools, see `tools/README.rst` |

## Running the checks

The test command is `bash .ci/run`.
It installs the Python packages of `dv/requirements.txt`, checks that the simulators and the formal tools are on the path, and runs `make ci`.
`make ci` runs `lint`, `test`, `elab`, `coverage`, `formal` and `mutants`, with `test` built for coverage (`GMD_COVERAGE=1`) and `coverage` judging that run (`make coverage-report`), so the suite runs once.
The last full run of `.ci/run` took 46 minutes on 8 cores that other jobs were sharing, and the table gives each step's wall time as `make ci` printed it.

| target | what it runs | last full run |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds | 17 s |
| `make test` | pytest over `dv/`: model self-tests and studies, unit tests and top-level tests under Verilator with assertions on, each model built once and shared | 1,861 s (with coverage) |
| `make elab` | the synthesis tool's elaboration check for latches, loops, undriven and multiply driven nets on both builds | 2 s |
| `make coverage` | the same tests with line, branch and user coverage, then the merged figures against 90 % of RTL lines and branches and every functional point (`make coverage-report` judges an earlier run's files) | 2 s (judging the test run's files) |
| `make formal` | SymbiYosys proofs at 2 RX and 2 streams of record order and count, a progress bound and bank ownership | 425 s |
| `make mutants` | every mutant row marked `yes` against its test, and every row marked `equiv` proved equivalent | 444 s |
| `make test-event` | `dv/top/test_top.py` in the event-driven simulator, small build, every checker bound | not in CI |
| `make synth-unit UNIT=...` | synthesis of one unit at the ASAP7 slow corner against 2.78 ns | not in CI |
| `make synth` | synthesis of the whole large build at the same corner | not in CI (30 minutes and 8.8 GB with `SYNTH_THREADS=2`) |
| `make pnr [PNR_BLOCKS=...]` | layout of each block to GDS at the slow and fast corners, equivalence of each routed netlist with its RTL, and the sign-off table | not in CI |
| `make gate-reset` | the small build's synthesized netlist started from unknown values in the simulator, checking that every handshake and status output is known through reset and after it | not in CI |
| `make gate-top` | one MMSE and one DRSD top-level test under cocotb on the netlist of `make gate-reset`, every record compared bit for bit with the model | not in CI |

The tool commands behind `elab`, `synth`, `synth-unit`, `test-event`, `pnr`, `gate-reset` and `gate-top` are in `tools/`, and `tools/README.rst` says which tool runs each step.
`GMD_LONG=1` lengthens three top-level tests: `throughput` and `drsd_throughput` send five packets instead of three, and `back_to_back` sends four 3-symbol packets of up to 1,024 subcarriers.
The specification starts at `doc/index.rst`. `doc/interface.rst` is what is seen at the ports and registers, and software includes `doc/gmd_regs.h`.

## Measured results

Targets are the requirements' figures. Each result names the make target that measured it.

| figure | result | target | measured by |
|---|---|---|---|
| MMSE detection rate, 8 streams of 1024-QAM, 15,360 vectors, output never stalled | 2.000 cycles per vector | 2 | `make test`, `dv/top/test_top.py` `throughput` (large build) |
| output stall cycles across three back-to-back 5-symbol 1,024-subcarrier packets | 0 | no gap | same |
| preprocessing rate | 8.000 cycles per subcarrier | 8 | same |
| per-stream SINR of the RTL's unbiased estimates against float64 MMSE, worst of 12 points (i.i.d. and rho 0.7, 10 to 35 dB, 2,000 vectors each) | 0.007 dB | within 0.3 dB | `make test`, `dv/top/test_top.py` `accuracy` |
| LLR hard-decision agreement with float64 max-log on bits with float LLR magnitude above 2, every point | 100.000 % | at least 99.9 % | same |
| SINR gap at 5, 6 and 7 streams, 35 dB | at most 0.002 dB, no subcarrier flagged | within 0.3 dB | `make test`, `dv/top/test_top.py` `corner_channels` |
| bit-true model against float64, worst stream deviation over the same 12 points | 0.008 dB | within 0.3 dB | `make test`, `dv/model/test_wordlength.py` |
| DRSD detection rate, 4 streams of 64-QAM, 9,216 vectors, output never stalled | 4.000 cycles per vector | 4 | `make test`, `dv/top/test_drsd.py` `drsd_throughput` (large build) |
| DRSD output stall cycles across three back-to-back 3-symbol 1,024-subcarrier packets | 0 | no gap | same |
| DRSD preprocessing rate | 8.000 cycles per subcarrier (7.961 in the small build) | 8 | same |
| DRSD LLR sign agreement with the float64 DRSD model, worst of 20 QPSK and 16-QAM points (2 to 4 streams, i.i.d. and rho 0.7, 10 to 35 dB) | 100.000 % (99.991 % in the small build) | at least 99.5 % | `make test`, `dv/top/test_drsd.py` `drsd_accuracy` |
| DRSD at 64-QAM (cut candidate set), 2 streams, rho 0.7, 30 dB, agreement with float64 DRSD and with exhaustive float64 max-log | 100.000 % and 100.000 % | reported only | same |
| DRSD bit-true model against float64 DRSD, worst QPSK or 16-QAM point of the word-length study | 99.97 % | at least 99.5 % | `make test`, `dv/model/test_drsd_wordlength.py` |
| one dominant antenna (raised 8 times, the others lowered 8, 16 or 64 times), 30 and 35 dB, 2 to 4 streams of QPSK and 16-QAM, bit-true model against float64 DRSD | 28 of 36 points meet both rules (at least 99.5 % sign agreement, no confident wrong sign on an unflagged subcarrier) | every point | `make test`, `dv/model/test_drsd_wordlength.py` |
| the same kind of channel on the RTL, both builds, confident wrong signs on unflagged subcarriers | 2 of 12,501 checked LLRs (small), 2 of 20,007 (large) | none | `make test`, `dv/top/test_drsd_corners.py` `one_antenna_corner` |
| DR-16 channel family with the DRSD floor active and the subcarrier unflagged, confident wrong signs against float64 DRSD and exhaustive max-log | 0 of 12,616 and 0 of 13,304 checked LLRs, both builds | none | `make test`, `dv/top/test_drsd_corners.py` `dr16_family_sweep` |
| MMSE and DRSD packets of the same channels, subcarriers where the floor does not bind and the flags differ | 0 of 1,204 (small), 0 of 1,185 (large) | none | `make test`, `dv/top/test_drsd_corners.py` `flag_equality` |
| uncoded BER on rho 0.7 4x4 channels, DRSD against MMSE over the same channels and vectors, bit-true model, QPSK to 64-QAM from 10 to 35 dB in steps of 5 dB, at least 200 MMSE bit errors per point | no worse at 14 of 18 points. Worse at 16-QAM 10 dB and 64-QAM 10, 15 and 20 dB, by 10 %, 3.5 %, 1.6 % and 1.5 % more errors | DRSD no worse | `make test`, `dv/model/test_drsd_ber.py` |
| the same on the RTL at LLR scale 255: QPSK, 16-QAM and 64-QAM at 10, 20 and 30 dB, 1,024 vectors per point | no worse at 6 of 9 points. Worse at 16-QAM 10 dB, 4,646 against 4,256 of 16,384 bits, and 64-QAM 10 dB, 8,572 against 8,353, and 20 dB, 5,540 against 5,470 of 24,576 | DRSD no worse | `make test`, `dv/top/test_drsd.py` `drsd_ber_against_mmse_*` (both builds) |
| RTL line and branch coverage, unit and top-level tests, both builds | 3,316 of 3,447 lines (96.2 %) and 3,778 of 3,875 branches (97.5 %) | 90 % and 90 % | `make coverage` |
| functional cover points hit | 136 of 136 | all | `make coverage` |
| record order, record count per packet and progress within 12 cycles in the assembler, sequencer ordering and bank reads, at 2 RX and 2 streams | proved by k-induction (depths 12 and 16) | proved | `make formal` |
| no bank written while it is read, at 2 RX and 2 streams | proved to a depth of 66 cycles, which covers an MMSE and a DRSD packet with a bank swap and an abort | proved | `make formal` |
| deliberate one-line RTL faults (mutants) | 30 of 30 test rows killed, 6 rows proved equivalent, 1 waived | every row, at most 2 waived | `make mutants` |
| estimated clock period of the large build after synthesis, slow corner | 1,639 ps, with synthesis aiming at 92 % of the period | 2,780 ps | `make synth` |
| worst setup slack with an ideal clock and unbuffered wires, large build | 941.3 ps | 0 | `make synth` |
| units synthesized alone that meet the ideal clock and the layout estimate, large build | 13 of 14. `gmd_inverter` misses the ideal clock by 18.9 ps (known issues) | all | `make synth-unit` |
| blocks laid out to GDS with every net routed, no router DRC violation and no negative setup or hold slack at the slow and fast corners (12 units of the large build whole, the LDL^H core alone, the SIC lane array as its coefficient tables and one lane, the inverter at the small build's size) | 16 of 16 | all | `make pnr` |
| least setup and hold slack of the passing blocks, slow and fast corners | 47.0 ps setup (`gmd_inverter.small`), 5.4 ps hold (`gmd_drsd_front`) | 0 | `make pnr` |
| routed netlists proved equal to their RTL, macros at their pins | 16 of 16 | all | `make pnr` |
| handshake and status outputs of the small build's netlist, started from unknown values, through 16 reset and 200 idle cycles | all known, and all but `pslverr` low during reset, on the RTL of commit 3f82c8e | known | `make gate-reset` |
| one MMSE and one DRSD top-level test on the small build's netlist, every record bit-exact | both pass (`streams_and_constellations`, `drsd_streams_and_constellations`), RTL of commit 3f82c8e | both pass | `make gate-top` |

The numerics study (`doc/numerics_study.rst`), the synthesis section of `doc/microarchitecture.rst`, the layout results of `doc/physical.rst` and the verification section (`doc/verification.rst`) have the full tables.

## Known issues

- DRSD makes more uncoded bit errors than MMSE on rho 0.7 4x4 channels at 16-QAM 10 dB and 64-QAM 10, 15 and 20 dB, against the target that it be no worse (listed known failures of `dv/model/test_drsd_ber.py` and of the top-level `drsd_ber_against_mmse_*`). At the first three, exhaustive float64 max-log makes more errors than MMSE as well. At 64-QAM 20 dB it makes fewer, so the SIC is the cause there. Ordering each rotation's hard layers for the reduced problem does not help, and the SIC in all six orders closes only 64-QAM 20 dB at six times the lanes (numerics study, hard-layer order).
- The requirements name 24 SIC lanes. The lane array has 18, one per candidate slot, because a rotation brings at most 18 candidates and the next rotation follows in the next cycle (DRSD section of the specification).
- On the one-antenna grid of the numerics study 8 of 36 points miss a target (listed known failures of `dv/model/test_drsd_wordlength.py`). With the others lowered 16 times at 30 dB, 3 and 4 streams of 16-QAM keep 2 and 18 confident wrong signs on unflagged subcarriers, 15 of the 18 on one subcarrier whose fixed-point V-BLAST order differs from float64's. With the others lowered 64 times, sign agreement falls to 94.0 to 99.35 % at five points, all of it on flagged subcarriers. On the RTL, `one_antenna_corner` keeps 2 confident wrong signs per build on unflagged 4-stream 16-QAM subcarriers (a listed known failure).
- At the reset value of `ILL_SHIFT` (2) the flag marks every subcarrier of the duplicated-column channels and, in DRSD mode, of a column that is a combination of three others, but an MMSE packet of that last channel is flagged on only 18 to 20 of 32 subcarriers, because 1 + SINR of each stream tends to 4 from below. The flag means a stream at or below an SINR of 2^ILL_SHIFT - 1, so at 10 to 20 dB most subcarriers of the accuracy grid's 8x8 channels are flagged (counts in the numerics study). No value of `ILL_SHIFT` flags the corners and only a few grid subcarriers.
- The bank properties are proved only to a depth of 66 cycles, and the formal record proof leaves out the detection datapaths, whose one record per vector in order is asserted in simulation. Queue depths stay at 8 in the proofs because they are package constants.
- The cover point `buffer_nearly_full` of the assembler's checker asks for 62 beats in the output buffer, which the sequencer's credits never allow (61 at most), so `make coverage` leaves it out with that reason (verification section).
- Synthesized alone with the default margin (`SYNTH_AIM=0.92`, `tools/README.rst`), `gmd_inverter` misses the ideal clock by 18.9 ps since its input registers were added (`make synth-unit`). Both failing endpoints are in the LDL^H core's elimination, which the change did not touch, from the shift count `u_ldl.g_step[1].g_elim.u_elim.g_trail[2].g_norm[1].count` through the shifter and rounding into `s_out[639]`. The unit meets the layout estimate (2,714 ps), and the other units meet both timings. After layout the small build's inverter, which holds the full-size core, meets the slow corner with 47.0 ps to spare, and the core laid out alone with 110.5 ps (`make pnr`). This is the second round of timing work on the inverter alone, and the ideal-clock miss is left as it is. A 10 % margin moves the miss to the block multiplier (-117.2 ps), and without a margin the inverter misses by 231.1 ps and `gmd_ldl_core` by 135.3 ps. The large build has 224 nets with 16 or more register pins, left to layout buffering (`make synth`). The widest (2,600 pins) is a constant tie net into registers that hold constants, which synthesis keeps, so no register copies were added for it. `make pnr` synthesizes without the margin unless `SYNTH_AIM` is given on its command line, and the LDL^H core laid out alone from such a netlist meets the slow corner with 110.5 ps to spare.
- `gmd_inverter.small` passes layout with 47.0 ps of setup slack at the slow corner, the least of all blocks, in the input conversion of the inverter (`make pnr`). Its detailed routing needs about 13.6 GB with 2 threads, and it stopped twice at an address-space limit of 14 and 20 GiB (the latter with 4 threads), so the run was resumed from its global route. Its equivalence proof was undecided within the 30-minute budget of that run and passed in 16 minutes with the 80-minute budget that `make pnr` now gives and 4 threads, at a peak of 16.6 GB (`doc/physical.rst`).
- The SIC lane array is laid out as its coefficient tables and one lane, the inverter only at the small build's size, and the top level not at all (`make pnr`). `doc/physical.rst` gives the RTL commit of every row: the small inverter and the LDL^H core come from the current RTL of their units, and the other blocks from RTL that has not changed since.
- Hold repair with the 50 ps clock uncertainty adds many buffers: 11,520 of the 43,874 um2 of `gmd_perm_chol` and 12,116 of the 50,884 um2 of `gmd_drsd_front` after layout. `gmd_drsd_front` is laid out at 30 % utilization, because global routing overflowed at 45 %.
- `make gate-top` needs about 15 GB of memory for the small build's netlist (14.6 GB peak while it compiles), so it passes only on a machine with that much to spare, and under a 12 GB cap on a shared machine it stopped. Only the ports are visible on the netlist, so no checker is bound there, and no test has run on a routed netlist (verification section).
- In the permuted Cholesky unit the d_j x q products and the reciprocal square roots still work on one cycle in two, because sharing them between layers would clash when two orders are an odd number of cycles apart.
- The stored SINR and bias fields deviate from float64 by up to 2.1 % and 0.44 % on single subcarriers whose P has a condition number above 10^4 (rho 0.7 at 30 to 35 dB). LLR signs are not affected.
- The demapper's grid value has 10 fraction bits of a grid step, so a QPSK LLR near a decision boundary at a post-detection SINR near 39 dB can round to zero.
- The ill-conditioned count in the completion of a packet aborted before detection covers only the subcarriers retired by then.
- The long top-level runs (`GMD_LONG=1 python3 -m pytest -n 2 dv/top`) are not part of CI and are made by hand. On RTL `3f82c8e` (the inverter's input registers) all of `dv/top` passed with them in both builds, 101 of 101 pytest items in 1,528 s, with the same results as on `4deed7b` before it. A second run at `GMD_SEED=7` passed 104 of 104 items, the new collection self-tests included, in 1,192 s. The verification section has the figures.
- The unit tests and the bit-true model were written from the same unit sections of the specification, so a mistake in a section itself would not be seen by them. The float64 checks of the accuracy tests are independent of the sections.
