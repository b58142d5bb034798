Linear detector
===============

The linear detector ``gmd_linear_det`` turns each received vector into unbiased MMSE estimates of its streams.
A vector arrives as two halves on consecutive cycles, and half h carries state word h, which holds the streams h S/2 to (h + 1) S/2 - 1 (S is ``NUM_STREAMS``).
Each half is processed on its own, so the unit is a plain pipeline with one half per cycle, a fixed latency and no stall.

For every stream k of a half we form

* the biased estimate s_k = sum_j G_kj y_j over the ``NUM_RX`` antennas,
* the unbiased estimate x_k = beta_k s_k, in Q4.14 (``EST_W`` = 18, ``EST_FRAC`` = 14),
* the SINR, which is passed on from the state unchanged.

The whitening is folded into G, so y is used exactly as received.
A half uses S/2 x ``NUM_RX`` complex multipliers for G y (32 in the large build) and S real multipliers for the bias (8 in the large build).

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
   * - ``det``
     - ``gmd_det_if.dst``
     - one vector half per cycle from the detection sequencer, ``WORD_W`` = ``state_word_w(NUM_RX)``
   * - ``est``
     - ``gmd_est_if.src``
     - estimates of one half per cycle, ``LANES`` = S/2

Parameters are ``NUM_RX`` and ``NUM_STREAMS``, and the unit elaborates at 8/8, 4/4 and 2/2.

Input contract
~~~~~~~~~~~~~~

* A vector is two cycles with ``det.valid`` high, half 0 and then half 1, back to back.
* ``det.y`` and ``det.tag`` carry the same vector in both halves.
* ``det.valid`` may be low for any number of cycles between vectors.

The checker ``gmd_linear_det_chk`` asserts the alternation on both ports.

Arithmetic
----------

Lane l of half h is stream k = h S/2 + l, and its fields come from the block at bit l B of the state word, as laid out in the Microarchitecture note, section "State layout".
All values below are integers, and a complex value is worked on per component with the real part in the low half.
We use two helpers:

* round(v) = floor(v + 1/2), so ties go toward plus infinity,
* sat_n(v) clamps v to the two's complement range of n bits, [-2^(n-1), 2^(n-1) - 1].

With m_j the 16-bit signed mantissa of G_kj, y_j the received sample of antenna j, ``g_exp`` the row exponent, and (b_m, b_e) the mantissa and exponent of ``bias``:

.. list-table::
   :header-rows: 1

   * - step
     - value
     - format
   * - complex products and sum
     - A = sum over j < ``NUM_RX`` of m_j y_j, exact
     - 36 bits per component, 30 fraction bits before the row exponent
   * - biased estimate
     - s = sat_24(round(A x 2^(g_exp - 11)))
     - Q5.19
   * - bias product
     - P = s x b_m, exact
     - 40 bits
   * - unbiased estimate
     - x = sat_18(round(P x 2^(b_e - 20)))
     - Q4.14

When the shift count is negative the value is an exact left shift, and saturation then applies.
A zero bias mantissa gives x = 0, so streams at or above the packet's stream count come out as zero because their state is zero.
The state's mantissas are used as they are, with no check that ``bias`` is normalized.

Sideband
~~~~~~~~

* ``est.sinr[l]`` is the ``sinr`` field of lane l, bit for bit.
* ``est.tag`` and ``est.half`` are those of the input half.
* ``est.ill`` is the ``ill`` bit of state word 1 (bit S/2 B + 3S), and both output halves of a vector carry it. Word 0 has no ``ill`` bit, so the unit takes it from the half 1 input while the half 0 result is still in the pipeline.

Latency
-------

A half presented on ``det`` in cycle t appears on ``est`` in cycle t + 9, whatever the build.
``est.valid`` follows ``det.valid`` by exactly 9 cycles, and the other outputs are undefined while it is low.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - input registers
   * - 2
     - real products m_j y_j, four per complex product
   * - 3
     - complex products completed and the first level of the antenna sum
   * - 4
     - the last two levels of the antenna sum
   * - 5
     - row exponent shift with one guard bit
   * - 6
     - rounding and saturation to Q5.19
   * - 7
     - bias multiply
   * - 8
     - bias exponent shift with one guard bit
   * - 9
     - rounding and saturation to Q4.14, output registers

The antenna sum is built for eight inputs in every build, with zeros for missing antennas, so the latency does not change with ``NUM_RX``.

Observation point
-----------------

The accuracy tests read the estimates through fixed hierarchical names in the top-level instance ``u_linear_det``.

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - description
   * - ``gmd_top.u_linear_det.est_q``
     - ``logic [S/2-1:0][2*EST_W-1:0]``
     - lane l holds x of stream ``est_half_q`` S/2 + l as {imag, real}, Q4.14
   * - ``gmd_top.u_linear_det.est_valid_q``
     - ``logic``
     - ``est_q`` holds a result in this cycle
   * - ``gmd_top.u_linear_det.est_half_q``
     - ``logic``
     - the half that ``est_q`` holds

These are the output registers themselves, so they carry the same values as ``est`` in the same cycle.
A test samples them after the rising edge of ``clk`` in any cycle with ``est_valid_q`` high.

Implementation notes
--------------------

* Both roundings share one two-stage block, ``gmd_lindet_round``. The first stage shifts with one guard bit and clamps shifts that can no longer change the result, and the second adds the half and saturates.
* Synthesis of the large build at the ASAP7 slow corner meets the 2.78 ns clock by the layout estimate, with about 88,000 cells, 9,900 of them registers.

Verification
------------

The unit test ``dv/unit/linear_det/test_linear_det.py`` runs at 8/8, 4/4 and 2/2 and takes its expected values from the reference model.
It checks every output half in the cycle the latency fixes, including ``est_q``, ``est_valid_q`` and ``est_half_q``.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
     - result
   * - ``full_rate``
     - 400 vectors back to back, random stream counts with zero state above them, 10 % with extreme exponents and samples
     - pass at all three sizes
   * - ``gaps_and_extremes``
     - 300 vectors with idle cycles between them, 60 % extreme, saturation of x reached
     - pass at all three sizes
   * - ``ill_follows_word_one``
     - alternating ``ill`` with the opposite value planted at the same bit of word 0
     - pass at all three sizes
   * - ``reset_under_traffic``
     - reset with vectors in flight, then two exact vectors
     - pass at all three sizes

Checker
-------

``gmd_linear_det_chk`` is bound to every instance and asserts:

* half 1 directly after half 0, on both ports,
* ``est.valid``, ``est.half`` and ``est.tag`` equal to the input 9 cycles earlier, with an empty pipeline for 9 cycles after reset,
* the same ``est.ill`` on both halves of a vector.
