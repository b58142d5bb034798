Max-log demapper
================

The demapper ``gmd_demapper`` turns the unbiased estimates of one half of the streams into max-log LLRs, 40 per cycle in the large build.
Each axis of a stream is demapped on its own.
The estimate is moved onto the integer grid of its constellation, every bit's LLR is taken from the piecewise-linear max-log function of that grid value, and the result is scaled by the stream's SINR, the constellation's k_mod^2 and the packet's LLR scale.
The unit is a pipeline with a fixed latency and no stall, and every stream may use its own constellation.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - type
     - description
   * - ``clk``
     - input
     - clock
   * - ``rst_n``
     - input
     - synchronous reset, active low, clears the valid pipeline
   * - ``est``
     - ``gmd_est_if.dst``
     - estimates and SINRs of one half per cycle, ``LANES`` = S/2
   * - ``llr``
     - ``gmd_llr_if.src``
     - LLRs of one half per cycle, ``MAX_SYM_BITS`` = 10 lanes per stream

The only parameter is ``NUM_STREAMS`` (S).
Halves are processed independently, and ``est.half`` and ``est.tag`` tell the unit which streams it sees.

Arithmetic
----------

Lane l of half h is stream k = h S/2 + l with constellation code c = ``tag.qam[k]`` and M = 2^c levels per axis.
The axis value x is the 18-bit signed real part (I axis, bits 17:0) or imaginary part (Q axis, bits 35:18) of ``est.est[l]``, in Q4.14.
round(v) = floor(v + 1/2) throughout, so ties go toward plus infinity.

Constants
~~~~~~~~~

R_c is 1/k_mod in U5.11, and K_c = k_m 2^k_e is k_mod^2 with a 16-bit mantissa.

.. list-table::
   :header-rows: 1

   * - c
     - constellation
     - R_c
     - k_m
     - k_e
   * - 1
     - QPSK
     - 2896
     - 32768
     - -16
   * - 2
     - 16-QAM
     - 6476
     - 52429
     - -19
   * - 3
     - 64-QAM
     - 13273
     - 49932
     - -21
   * - 4
     - 256-QAM
     - 26703
     - 49345
     - -23
   * - 5
     - 1024-QAM
     - 53484
     - 49200
     - -25

Grid value
~~~~~~~~~~

The grid value of an axis is Z = round(x R_c / 2^15), a signed integer in units of 2^-10 (Q9.10, \|Z\| < 2^18).
The grid value is never clamped, so estimates beyond the outermost level keep their distance from it.

Max-log function
~~~~~~~~~~~~~~~~

Level i of an axis has amplitude a_i = 2i - (M - 1) and Gray label g_i = i xor (i >> 1).
For label bit p (0 is the least significant), with D_i = (Z - 1024 a_i)^2,

  L_p = (min over i with bit p of g_i equal to 1 of D_i - min over i with bit p of g_i equal to 0 of D_i) / 1024.

The division is exact, and L_p is the max-log metric difference in units of 2^-10.
The hardware finds the nearest level of each partition by slicing and computes L_p = (a0 - a1)(2Z - 1024 (a0 + a1)), which is the same value.
A grid value on a decision boundary gives the same L_p whichever neighbor is taken.

Scale
~~~~~

With (s_m, s_e) the mantissa and signed exponent of ``est.sinr[l]`` and ``ls`` the 8-bit ``tag.llr_scale``:

.. list-table::
   :header-rows: 1

   * - step
     - value
   * - SINR times k_mod^2
     - t = floor(s_m k_m / 2^16)
   * - LLR scale
     - u = t ls, below 2^24
   * - normalization
     - n = 23 - floor(log2 u), the leading zeros of u in 24 bits
   * - scale mantissa
     - w = floor(u 2^n / 2^8), in [2^15, 2^16)
   * - shift count
     - q = 5 + n - s_e - k_e

The product of SINR, k_mod^2 and the LLR scale is then w 2^(-q) x 2^10.
When u is zero every LLR of the stream is zero.

LLR
~~~

For each bit, v = L_p w and

  LLR = min(127, max(-127, round(v / 2^q)))

When q is zero or negative the division is an exact left shift by -q.
The value -128 never appears.

Lanes
~~~~~

Lane j of stream k carries:

* j < c: the I-axis bit p = c - 1 - j,
* c <= j < 2c: the Q-axis bit p = 2c - 1 - j,
* 2c <= j < 10: zero.

All ten lanes of stream k are zero when any of these holds:

* k is at or above ``tag.num_streams``,
* c is not in 1 to 5,
* ``tag.erasure`` is set.

Sideband
~~~~~~~~

``llr.half``, ``llr.ill`` and ``llr.tag`` are those of the input half, unchanged.

Latency
-------

A half presented on ``est`` in cycle t appears on ``llr`` in cycle t + 11.
``llr.valid`` follows ``est.valid`` by exactly 11 cycles, and the other outputs are undefined while it is low.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - input registers, with the stream decode and the constant lookup ahead of them
   * - 2
     - grid products x R_c as two products by the halves of R_c, SINR times k_m
   * - 3
     - sum of the two grid products and grid rounding, LLR scale product
   * - 4
     - nearest level of each axis, leading-zero count
   * - 5
     - nearest level of the other partition for each label bit, normalization
   * - 6
     - lane routing, (a0 - a1) / 2 and Z - 512 (a0 + a1)
   * - 7
     - L_p / 4, the product of those two
   * - 8
     - scale product v / 4 as four 12 x 8 products of the metric halves and the weight halves
   * - 9
     - sums over the weight halves
   * - 10
     - sum over the metric halves
   * - 11
     - shift, rounding and saturation, output registers

Implementation notes
--------------------

* Each stream has its own pipeline (``gmd_demap_stream``) with two axis slicers (``gmd_demap_axis``), ten metric multipliers and ten scale multipliers.
* A silent lane gets a zero a0 - a1, and zero stays zero through the later stages.
* Levels are odd, so both factors of L_p are even. The pipeline carries L_p / 4 and takes the factor 4 back in the shift count, which keeps the scale multiplier at 24 x 16 bits.
* The slicer takes the nearest level i, and for each label bit p the run index r = (i + 2^p) >> (p + 1). Bit p of the label is bit 0 of r, and the nearest level of the other partition lies just below or just above the run, on the side of Z. At the first and the last run only one side exists.
* The wide products are split into parts that are summed in later stages (grid product over the halves of R_c, scale product over the halves of the metric and the weight), and the shift and rounding share one stage, which keeps the latency at 11 cycles.
* ``make synth-unit UNIT=gmd_demapper`` at the ASAP7 slow corner meets the 2.78 ns clock with an ideal clock and by the layout estimate, with about 94,000 cells, 13,100 of them registers.

Verification
------------

The unit test ``dv/unit/demapper/test_demapper.py`` runs at ``NUM_STREAMS`` of 8, 4 and 2 and takes its expected values from the reference model, which finds every partition minimum by brute force over all levels.
One test also measures the LLRs against float64 max-log.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
     - result
   * - ``full_rate_mixed``
     - 600 vectors back to back, a random code per stream (unknown codes included), random stream counts, LLR scales and SINRs, estimates near points, beyond the grid, on boundaries, at the rails and uniform
     - pass at all three sizes
   * - ``every_constellation``
     - each constellation on all streams with every estimate style, with idle cycles between some vectors
     - pass at all three sizes
   * - ``decision_boundaries``
     - every estimate whose Z lands exactly on a level or a decision boundary, from -(M + 2) to M + 2 grid units
     - pass at all three sizes
   * - ``saturation_and_scale``
     - stream counts 1 to S, SINR exponents from -32 to 31, zero and full SINR mantissas, LLR scales 0, 1, 16 and 255
     - pass at all three sizes
   * - ``erasure_and_silent_streams``
     - erasure vectors and unknown codes
     - pass at all three sizes
   * - ``float_agreement``
     - noisy symbols of every constellation at 5, 15, 25 and 35 dB with an LLR scale of 1.0, the RTL against float64 max-log on the same estimates: sign agreement of at least 99.9 % where the float LLR exceeds 2 in magnitude, and at most 1.0 of error below saturation
     - pass at all three sizes, full agreement and a largest error of 0.55 at 8 streams
   * - ``reset_under_traffic``
     - reset with halves in flight, then three exact vectors
     - pass at all three sizes

Checker
-------

``gmd_demapper_chk`` is bound to every instance and asserts:

* half 1 directly after half 0, on both ports,
* ``llr.valid``, ``llr.half``, ``llr.ill`` and ``llr.tag`` equal to the input 11 cycles earlier, with an empty pipeline for 11 cycles after reset,
* zero in every lane past 2c and in every lane of a silent stream,
* no LLR equal to -128.
