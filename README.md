# Garganey-MIMO

Garganey-MIMO is a soft-output MIMO detector for OFDM receivers with up to eight receive antennas and eight spatial streams.
It sits between the channel estimator and the LDPC decoder and emits one record of 8-bit LLRs for every received subcarrier vector.
This release provides unbiased MMSE detection with max-log LLRs for QPSK to 1024-QAM at any stream count.
Dimension-reduction near-ML soft detection (DRSD) is specified but not built yet.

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
- Descriptor queue, detection-order queue, completion queue, aborts by packet ID, erasure records, framing checks, ill-conditioning flags.

## Layout

| folder | contents |
|---|---|
| `rtl/` | `gmd_pkg`, interfaces (`rtl/if`), RAM wrappers and FIFO (`rtl/lib`), units (`rtl/units`), `gmd_top`, file lists `gmd_large.f` and `gmd_small.f` |
| `dv/` | reference model (`dv/model`), unit tests (`dv/unit`), top-level testbench (`dv/top`), bound checkers (`dv/checkers`), mutants (`dv/mutants`) |
| `doc/` | specification in reStructuredText, starting at `doc/index.rst`, register header `doc/gmd_regs.h` |
| `syn/` | timing constraints |
| `tools/` | commands of the synthesis tool, see `tools/README.rst` |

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

The tool commands behind `elab`, `synth` and `synth-unit` are in `tools/`, and `tools/README.rst` says which tool runs each step.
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
| estimated clock period of the large build after synthesis, slow corner | 1,363 ps | 2,780 ps | `make synth` |
| worst setup slack with an ideal clock and unbuffered wires, large build | -815.7 ps | 0 | `make synth` |
| deliberate one-line RTL faults caught by their unit tests | 24 of the 24 rows in CI; 4 more proved equivalent, 2 waived | 30 rows, at most 2 waived | `make mutants` |

The numerics study (`doc/numerics_study.rst`) and the synthesis section of `doc/microarchitecture.rst` have the full tables.
No place and route, gate-level simulation or equivalence check has been run.

## Known issues

- DRSD is not built. The permuted Cholesky unit, the DRSD front end, the SIC lane array and the minimum tracker do not exist, and a DRSD descriptor is refused with the descriptor error. Its algorithm and state layout are specified in `doc/units/drsd.rst`.
- Timing with an ideal clock misses in three places, while the layout estimate meets 2.78 ns everywhere: the state memory address fans out to the 40 macros of a bank (-815.7 ps in `make synth`), the write pointer of an inverter block delay drives 28 register files (-379.6 ps in `make synth-unit UNIT=gmd_inverter`), and one demapper product stage (-221.1 ps in `make synth-unit UNIT=gmd_demapper`, 17 ps to spare in the estimate). Hold timing has not been checked.
- The LDL^H core accepts a request every cycle and the bias and SINR unit serves all streams at once, four and eight times the rate the inverter needs, so both are larger than a time-shared version.
- Line and branch coverage is not measured in CI, and no formal proof exists yet. Record order and bank exclusivity are checked by concurrent assertions in simulation only.
- That every vector yields exactly one record is counted by the top-level scoreboard at the end of each test. The concurrent assertions check record order and that no record comes before its vector.
- The stored SINR and bias fields deviate from float64 by up to 2.1 % and 0.44 % on single subcarriers whose P has a condition number above 10^4 (rho 0.7 at 30 to 35 dB). LLR signs are not affected.
- The demapper's grid value has 10 fraction bits of a grid step, so a QPSK LLR near a decision boundary at a post-detection SINR near 39 dB can round to zero.
- The ill-conditioned count in the completion of a packet aborted before detection covers only the subcarriers retired by then.
- The longer top-level variants (`GMD_LONG=1`, back-to-back 1,024-subcarrier packets) have not been run.
- The RAM wrappers and their macro tiling have no test of their own. They are exercised only through the unit and top-level tests.
- The elaboration check passes but reports 19 warnings where an unknown value written by the RTL may pass an arithmetic operator. They have not been reviewed one by one.
- The unit tests and the bit-true model were written from the same unit sections of the specification, so a mistake in a section itself would not be seen by them. The float64 checks of the accuracy tests are independent of the sections.
