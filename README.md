# Garganey-MIMO

Garganey-MIMO is a soft-output MIMO detector for OFDM receivers with up to eight receive antennas and eight spatial streams.
It sits between the channel estimator and the LDPC decoder and emits one record of 8-bit LLRs for every received subcarrier vector.
This release provides unbiased MMSE detection with max-log LLRs for QPSK to 1024-QAM at any stream count.
Dimension-reduction near-ML soft detection (DRSD) is specified but not built yet.

```
              APB4                                                         irq
               |                                                            ^
        +--------------+  descriptors, banks, order, aborts, completions    |
        |  job control |-------------------------------------------------+--+
        +--------------+                                                 |
               | start                                                   | records
 s_axis_chan   v                                                         |
 ---->[ channel ingest ]--rows-->[ Gram array ]--P-->[ block Hermitian inverter ]
        whitening, block            P = Hn^H Hn        LDL^H core, Schur complement,
        exponent e                  + lambda I         G, bias, SINR, order
                                                              | state words
                                                              v
                                              [ channel-state memory, 2 banks ]
                                                              | read
 s_axis_vec                                                   v
 ---->[ detection sequencer ]--vector + state-->[ linear detector ]-->[ max-log demapper ]
        credits, paths, erasures                  s = G y, bias          SINR, scale, 8 bits
               |                                                              |
               +---------------- erasure records ---------------+             |
                                                                v             v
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
