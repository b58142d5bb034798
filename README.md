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
It installs the Python packages of `dv/requirements.txt` and runs `make ci`, which is `make lint coverage elab mutants`.
The coverage target runs the same tests as `make test`, built with coverage, so CI runs the suite once.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds |
| `make test` | pytest over `dv/`: model self-tests and word-length study, unit tests and top-level tests under Verilator with assertions on |
| `make coverage` | the same tests with line, branch and user coverage, then the merged figures against 90 % of RTL lines and branches and every functional point |
| `make coverage-report` | the merged figures of the last coverage run, without simulating |
| `make elab` | the synthesis tool's elaboration check for latches, loops, undriven and multiply driven nets on both builds |
| `make mutants` | the mutants of the table that are enabled in CI, each against its test |
| `make formal` | SymbiYosys proofs at 2 RX and 2 streams of record order and count, a progress bound and bank ownership (verification section of the specification) |
| `make test-event` | `dv/top/test_top.py` in the event-driven simulator, small build, every checker bound |
| `make synth-unit UNIT=...` | synthesis of one unit at the ASAP7 slow corner against 2.78 ns |
| `make synth` | synthesis of the whole large build at the same corner |
| `make pnr [PNR_BLOCKS=...]` | layout of each block to GDS at the slow and fast corners, equivalence of each routed netlist with its RTL, and the sign-off table (not part of `make ci`) |
| `make gate-reset` | the small build's synthesized netlist started from unknown values in the simulator, checking that every handshake and status output is known through reset and after it |

The tool commands behind `elab`, `synth`, `synth-unit`, `pnr` and `gate-reset` are in `tools/`, and `tools/README.rst` says which tool runs each step.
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
| uncoded BER on rho 0.7 4x4 channels, DRSD against MMSE over the same channels and vectors at LLR scale 255: QPSK, 16-QAM and 64-QAM at 10, 20 and 30 dB, 1,024 vectors per point | no worse at 6 of 9 points. Known failures at 16-QAM 10 dB, 4,647 against 4,256 of 16,384 bits, 64-QAM 10 dB 8,574 against 8,353 and 20 dB 5,540 against 5,470 of 24,576 | DRSD no worse | `make test`, `dv/top/test_drsd.py` `drsd_ber_against_mmse_*` (both builds) |
| the same in the bit-true model, QPSK to 64-QAM from 10 to 35 dB in steps of 5 dB, at least 200 MMSE bit errors per point | no worse at 14 of 18 points. Known failures at 16-QAM 10 dB and 64-QAM 10, 15 and 20 dB, with 10 %, 3.5 %, 1.6 % and 1.5 % more errors | DRSD no worse | `make test`, `dv/model/test_drsd_ber.py` |
| DRSD bit-true model against float64 DRSD, worst QPSK or 16-QAM point of the word-length study | 99.97 % | at least 99.5 % | `make test`, `dv/model/test_drsd_wordlength.py` |
| estimated clock period of the large build with DRSD after synthesis, slow corner | 1,507 ps | 2,780 ps | `make synth` |
| worst setup slack with an ideal clock and unbuffered wires, large build | 892.4 ps | 0 | `make synth` |
| RTL line and branch coverage, unit and top-level tests, both builds | 96.0 % and 97.5 % | 90 % and 90 % | `make coverage` |
| functional cover points hit | 136 of 136 | all | `make coverage` |
| worst setup slack with an ideal clock and unbuffered wires, large build | 774.5 ps | 0 | `make synth` |
| blocks laid out to GDS with every net routed, no router DRC violation and no negative setup or hold slack at the slow and fast corners (12 units of the large build whole, the SIC lane array as its tables and one lane, the inverter at the small build's size) | 14 of 15. Known failure: `gmd_inverter.small` laid out from the current RTL (`doc/physical.rst` gives the RTL commit of each block) | all | `make pnr` |
| least setup slack after layout, slow corner | -59.6 ps (`gmd_inverter.small`), 319.5 ps in the large build's units | 0 | `make pnr` |
| least hold slack after layout, fast corner | -6.0 ps (`gmd_inverter.small`), 5.4 ps in the large build's units | 0 | `make pnr` |
| routed netlists proved equal to their RTL, macros at their pins | 15 of 15 | all | `make pnr` |
| handshake and status outputs of the small build's netlist, started from unknown values, through 16 reset and 200 idle cycles | all known, and low during reset | known | `make gate-reset` |
| deliberate one-line RTL faults caught by their unit tests | 30 of the 30 rows in CI; 6 more proved equivalent, 1 waived, 1 not settled | 30 rows, at most 2 waived | `make mutants`, `dv/mutants/equiv.py` |

The numerics study (`doc/numerics_study.rst`), the synthesis section of `doc/microarchitecture.rst` and the layout results of `doc/physical.rst` have the full tables.
The top-level tests have not been run on a netlist.

## Known issues

- DRSD is worse than MMSE in uncoded BER on rho 0.7 4x4 channels at 16-QAM 10 dB and 64-QAM 10, 15 and 20 dB, against the target that it be no worse (`dv/model/test_drsd_ber.py`, listed known failures). At the first three, exhaustive float64 max-log makes more errors than MMSE as well. At 64-QAM 20 dB it makes fewer, so the SIC is the cause there. Ordering each rotation's hard layers for the reduced problem does not help (numerics study, hard-layer order).
- The requirements name 24 SIC lanes. The lane array has 18, one per candidate slot, because a rotation brings at most 18 candidates and the next rotation follows in the next cycle (DRSD section of the specification).
- On the one-antenna grid of the numerics study (antenna 0 raised 8 times, the others divided by 8, 16 or 64, 30 and 35 dB, 2 to 4 streams of QPSK or 16-QAM), 8 of 36 points miss a target (listed known failures of `dv/model/test_drsd_wordlength.py`). At 1/16 and 30 dB, 3 and 4 streams of 16-QAM keep 2 and 18 confident wrong signs on unflagged subcarriers, 15 of the 18 on one subcarrier whose V-BLAST order differs from float64's. At 1/64 every wrong sign lies on a subcarrier that the post-detection SINR part of the ill-conditioning flag would mark, which the inverter does not apply yet, and agreement with float64 DRSD falls to 94.01 % on flagged subcarriers.
- On the DRSD review's channel (DR-16) the DRSD floor flags every subcarrier, so the top-level check that no unflagged LLR has the wrong sign covers no bit. With the 20-bit stored factor none of the 1,024 LLRs of its 32 subcarriers has a float magnitude above 2 and the wrong sign against float64 max-log in the small build, where the 16-bit factor gave 168 (`dv/top/test_drsd.py` `dr16_channel_end_to_end` prints them).
- The one-antenna corner also fails at the top level: 86 of 11,583 confident LLRs on unflagged subcarriers have the wrong sign against float64 DRSD in the small build and 85 of 19,893 in the large one, mostly at 3 and 4 streams of 16-QAM (`dv/top/test_drsd_corners.py` `one_antenna_corner`, a listed known failure).
- Synthesized alone (`make synth-unit`), `gmd_inverter` misses the ideal-clock timing by 175.9 ps and `gmd_ldl_core` by 101.2 ps, on products and adders wider than 40 bits that synthesis builds just fast enough for its layout estimate, which both units meet. With `SYNTH_AIM=0.92`, a margin that is not the default, both meet the ideal clock as well (17.1 ps and 2.7 ps to spare). `gmd_demapper` meets both timings. Inside `make synth` the whole large build meets both timings. Hold timing has not been checked, and 224 nets with 16 or more register pins are left to layout buffering, which has not been run. The widest (2,472 pins, into `gmd_cand_gen`) is a constant tie net into registers that hold constants, which synthesis keeps.
- The SIC lane array is laid out as its coefficient tables and one lane, the inverter only at the small build's size, and the top level not at all (`make pnr`).
- Hold repair with the 50 ps clock uncertainty adds many buffers: 11,520 of the 43,874 um2 of `gmd_perm_chol` after layout.
- Laid out from the current RTL, `gmd_inverter.small` misses setup at the slow corner by 59.6 ps, from the input `chol.rot[0]` through 67 hold buffers to `rots_in[825]`, and hold at the fast corner by 6.0 ps in the tag delay line of `gmd_inv_single` (`make pnr`, known failure). Its passing row in `doc/physical.rst` comes from the RTL before the inverter's timing changes and ill-conditioning flag.
- In the permuted Cholesky unit the d_j x q products and the reciprocal square roots still work on one cycle in two, because sharing them between layers would clash when two orders are an odd number of cycles apart.
- Mutant row 40 (the z delay loop of the DRSD front end started two stages early) is not settled. The mutant writes outside its array and gives one register two drivers, which the simulator resolves exactly like the original, so no test can kill it and the equivalence script cannot read it.
- With lambda = 0 and P = 0, an input that ingest cannot produce, no pivot is below lambda_D = 0, so the permuted Cholesky unit does not flag the subcarrier.
- The bank properties are proved only to a depth of 66 cycles at 2 RX and 2 streams (`make formal`). The record proof takes from simulation that each detection datapath returns one record per vector in order, which its checker asserts there.
- The cover point `buffer_nearly_full` of the assembler's checker asks for 62 beats in the output buffer, which the sequencer's credits never allow (61 at most), so `make coverage` leaves it out with that reason (verification section).
- The stored SINR and bias fields deviate from float64 by up to 2.1 % and 0.44 % on single subcarriers whose P has a condition number above 10^4 (rho 0.7 at 30 to 35 dB). LLR signs are not affected.
- The demapper's grid value has 10 fraction bits of a grid step, so a QPSK LLR near a decision boundary at a post-detection SINR near 39 dB can round to zero.
- The ill-conditioned count in the completion of a packet aborted before detection covers only the subcarriers retired by then.
- `dv/top/test_top.py` with `GMD_LONG=1` was run once, before the DRSD units were added, and passed in both builds. No test of `dv/top/test_drsd.py` has been run with `GMD_LONG=1`.
- The unit tests and the bit-true model were written from the same unit sections of the specification, so a mistake in a section itself would not be seen by them. The float64 checks of the accuracy tests are independent of the sections.
