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
It installs the Python packages of `dv/requirements.txt` and runs `make ci`, which is `make lint test elab mutants`.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds |
| `make test` | pytest over `dv/`: model self-tests and word-length study, unit tests and top-level tests under Verilator with assertions on |
| `make elab` | the synthesis tool's elaboration check for latches, loops, undriven and multiply driven nets on both builds |
| `make mutants` | the mutants of the table that are enabled in CI, each against its test |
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
| DRSD LLR sign agreement with the float64 DRSD model, worst of 20 QPSK and 16-QAM points (2 to 4 streams, i.i.d. and rho 0.7, 10 to 35 dB) | 99.981 % (99.941 % in the small build) | at least 99.5 % | `make test`, `dv/top/test_drsd.py` `drsd_accuracy` |
| DRSD at 64-QAM (cut candidate set), 2 streams, rho 0.7, 30 dB, agreement with float64 DRSD and with exhaustive float64 max-log | 100.000 % and 100.000 % | reported only | same |
| uncoded BER on rho 0.7 4x4 channels, DRSD against MMSE over the same channels and vectors: bit errors of QPSK 16 dB, 16-QAM 24 dB, 64-QAM 30 dB | 50 against 541 of 8,000 bits, 188 against 1,256 of 16,000, 527 against 2,071 of 24,000 | DRSD no worse | `make test`, `dv/top/test_drsd.py` `drsd_ber_against_mmse` |
| the same with `GMD_LONG=1`, small build, 10,000 vectors per point: QPSK 12 and 16 dB, 16-QAM 20 and 24 dB, 64-QAM 26 and 30 dB | 3,271 / 8,648, 463 / 4,844 of 80,000; 9,922 / 19,993, 1,890 / 13,060 of 160,000; 22,071 / 34,497, 5,281 / 20,823 of 240,000 (DRSD / MMSE) | DRSD no worse | same, with `GMD_LONG=1` |
| DRSD bit-true model against float64 DRSD, worst QPSK or 16-QAM point of the word-length study | 99.91 % | at least 99.5 % | `make test`, `dv/model/test_drsd_wordlength.py` |
| estimated clock period of the large build with DRSD after synthesis, slow corner | 1,593 ps | 2,780 ps | `make synth` |
| worst setup slack with an ideal clock and unbuffered wires, large build | 774.5 ps | 0 | `make synth` |
| blocks laid out to GDS with every net routed, no router DRC violation and no negative setup or hold slack at the slow and fast corners (12 units of the large build whole, the SIC lane array as its tables and one lane, the inverter at the small build's size) | 15 of 15 | all | `make pnr` |
| least setup slack after layout, slow corner | 14.4 ps (`gmd_inverter.small`), 319.5 ps in the large build's units | 0 | `make pnr` |
| least hold slack after layout, fast corner | 2.6 ps (`gmd_inverter.small`) | 0 | `make pnr` |
| routed netlists proved equal to their RTL, macros at their pins | 15 of 15 | all | `make pnr` |
| handshake and status outputs of the small build's netlist, started from unknown values, through 16 reset and 200 idle cycles | all known, and low during reset | known | `make gate-reset` |
| deliberate one-line RTL faults caught by their unit tests | 30 of the 30 rows in CI; 6 more proved equivalent, 1 waived, 1 not settled | 30 rows, at most 2 waived | `make mutants`, `dv/mutants/equiv.py` |

The numerics study (`doc/numerics_study.rst`), the synthesis section of `doc/microarchitecture.rst` and the layout results of `doc/physical.rst` have the full tables.
The top-level tests have not been run on a netlist.

## Known issues

- DRSD is worse than MMSE in uncoded BER at low SNR on rho 0.7 4x4 channels, against the target that it be no worse. In the numerics study, 64-QAM at 20 dB gives 10,486 bit errors for DRSD against 10,310 for MMSE of 48,000 bits (`dv/model/test_drsd_wordlength.py`, a listed known failure), and float64 DRSD with all 64 candidates is no better, so the SIC's hard decisions are the cause. The top-level BER test runs only at SNRs where DRSD is better.
- The requirements name 24 SIC lanes. The lane array has 18, one per candidate slot, because a rotation brings at most 18 candidates and the next rotation follows in the next cycle (DRSD section of the specification).
- With one antenna 8 to 16 times stronger than the others at 30 to 35 dB, the stored R keeps only a few bits on the weak layers, because a rotation shares one exponent. In the numerics study 7 and 40 of 3,072 confident LLRs (16-QAM, 4 streams) then have the wrong sign on unflagged subcarriers, 99.77 % and 98.70 % agreement with float64 DRSD (listed known failures). Per-layer exponents do not fit the large build's spare state bits.
- On the DRSD review's channel (DR-16) the DRSD floor flags every subcarrier, so the top-level check that no unflagged LLR has the wrong sign covers no bit. On those flagged subcarriers 168 LLRs with a float magnitude above 2 have the wrong sign against float64 max-log, up to 7 in magnitude (`dv/top/test_drsd.py` `dr16_channel_end_to_end` prints them).
- A DRSD subcarrier is flagged whenever one of its streams has an unbiased post-detection SINR below about 2^ILL_SHIFT - 1, because every stream is the last layer of one rotation. DRSD packets therefore report far more ill-conditioned subcarriers than MMSE packets on the same channels (up to 121 of 240 at some rho 0.7 points of the study).
- Synthesized alone, `gmd_inverter` misses the ideal-clock timing by 248.3 ps in a block multiplier product and its layout estimate by 30 ps, `gmd_demapper` misses the ideal-clock timing by 191.1 ps after two attempts, and `gmd_ldl_core` by 142.0 ps after two attempts (`make synth-unit`). Inside `make synth` the whole large build meets both timings. After layout the demapper meets the slow corner (`make pnr`, `doc/physical.rst`).
- The SIC lane array is laid out as its coefficient tables and one lane, the inverter only at the small build's size, and the top level not at all (`make pnr`).
- Hold repair with the 50 ps clock uncertainty adds many buffers: 12,374 of the 45,106 um2 of `gmd_perm_chol` after layout.
- In the permuted Cholesky unit the d_j x q products and the reciprocal square roots still work on one cycle in two, because sharing them between layers would clash when two orders are an odd number of cycles apart.
- Mutant row 40 (the z delay loop of the DRSD front end started two stages early) is not settled. The mutant writes outside its array and gives one register two drivers, which the simulator resolves exactly like the original, so no test can kill it and the equivalence script cannot read it.
- With lambda = 0 and P = 0, an input that ingest cannot produce, the permuted Cholesky unit stores r_exp = -25 where the model stores -26 and the specification's rule gives -32, and its checker stops on the zero pivots.
- Line and branch coverage is not measured in CI, and the only formal proofs are the mutant equivalences. Record order and bank exclusivity are checked by concurrent assertions in simulation only.
- That every vector yields exactly one record is counted by the top-level scoreboard at the end of each test. The concurrent assertions check record order and that no record comes before its vector.
- The stored SINR and bias fields deviate from float64 by up to 2.1 % and 0.44 % on single subcarriers whose P has a condition number above 10^4 (rho 0.7 at 30 to 35 dB). LLR signs are not affected.
- The demapper's grid value has 10 fraction bits of a grid step, so a QPSK LLR near a decision boundary at a post-detection SINR near 39 dB can round to zero.
- The ill-conditioned count in the completion of a packet aborted before detection covers only the subcarriers retired by then.
- `dv/top/test_top.py` with `GMD_LONG=1` was run once, before the DRSD units were added, and passed in both builds. In `dv/top/test_drsd.py` only the BER test has been run with `GMD_LONG=1`.
- The unit tests and the bit-true model were written from the same unit sections of the specification, so a mistake in a section itself would not be seen by them. The float64 checks of the accuracy tests are independent of the sections.
