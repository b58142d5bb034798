Soft-symbol unit
================

The soft-symbol unit ``gmd_soft_sym`` turns the prior record of a vector into the soft mean x_bar_j and the soft variance v_j of every stream, which the linear detector uses to cancel interference.
It sits inside ``gmd_linear_det`` and sees the same ``det`` port.

Each axis of a stream is Gray coded on its own (Interface, "Constellations and bit order"), so with the bits of an axis independent, its mean and variance follow from tanh(L/2) of its bits by a product form, with no search over levels.
The priors are first brought to natural units by the reciprocal of the pass's LLR scale, the R_ls of the DRSD section, so that tanh and the related values come from constant tables.

A pass without ``PRIOR`` presents zero priors, and the unit then gives x_bar = 0 and v = 1.0 exactly, so passes with and without priors share one datapath.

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
     - the linear detector's input, one vector half per cycle, ``prior`` and ``tag`` the same on both halves
   * - ``symbols``
     - ``gmd_soft_if.src``
     - x_bar and v of every stream of a vector, once per vector

The only parameter is ``NUM_STREAMS`` (S), and the unit elaborates at 8, 4 and 2.
The output port is named ``symbols`` because ``soft`` is a keyword of SystemVerilog.

Arithmetic
----------

round(v) = floor(v + 1/2) and rnd(v, n) = floor(v / 2^n + 1/2) throughout, with rnd(v, n) = v x 2^-n for n <= 0.

Natural units and tables
~~~~~~~~~~~~~~~~~~~~~~~~

Stream s has constellation code c = ``tag.qam[s]`` and m = c bits per axis.
Bit p of an axis (0 is the least significant label bit) has the prior L_p from the record's lane ``c - 1 - p`` for the I axis and ``2c - 1 - p`` for the Q axis, 8 bits signed, with -128 read as -127 (Interface, "Prior stream").
With R_ls = ``R_LS_TABLE[tag.llr_scale]`` (the reciprocal table of the DRSD section, round(2^22 / ls)), the table index is

  q_p = min(511, rnd(\|L_p\| R_ls, 14)),

so q_p / 32 is \|L_p\| / 2 in natural units, and q_p = 16 \|L_p\| exactly at an LLR scale of 1.0.
Three constant tables of 512 unsigned 16-bit entries give, with 2^15 standing for 1.0,

* ``TANH[q]`` = round(2^15 tanh(q / 32)),
* ``SECH2[q]`` = round(2^15 / cosh^2(q / 32)),
* ``TANH2[q]`` = round(2^15 tanh^2(q / 32)).

Then t_p = ``TANH[q_p]`` for L_p > 0, -``TANH[q_p]`` for L_p < 0 and 0 for L_p = 0, u_p = ``SECH2[q_p]`` and w_p = ``TANH2[q_p]``.
With the prior L = ln(P(0) / P(1)), t_p is the mean of (-1)^b and u_p its variance.

Product form
~~~~~~~~~~~~

Level i of an axis has amplitude a_i = 2i - (M - 1) and Gray label i xor (i >> 1) (Interface, "Constellations and bit order").
With s_p = (-1)^(b_p), the amplitude is a = -s_(m-1) r_(m-1), where r_0 = 1 and r_p = 2^p + s_(p-1) r_(p-1).
Independent bits give the mean E_p, the mean square S_p and the variance V_p of r_p as sums of products of t and u, each term non-negative in the variance.
All three carry 15 fraction bits, and for p = 1 to m - 1:

* E_0 = 2^15, S_0 = 2^15, V_0 = 0,
* a_p = rnd(t_(p-1) E_(p-1), 15),
* E_p = 2^(p + 15) + a_p,
* S_p = 2^(2p + 15) + 2^(p + 1) a_p + S_(p-1),
* V_p = rnd(u_(p-1) S_(p-1) + w_(p-1) V_(p-1), 15).

The axis has the mean mu = -rnd(t_(m-1) E_(m-1), 15) and the variance sigma^2 = rnd(u_(m-1) S_(m-1) + w_(m-1) V_(m-1), 15), both in level units with 15 fraction bits.
For QPSK (m = 1) these are -t_0 and u_0.

Normalization
~~~~~~~~~~~~~

Two constants per constellation bring the values to the normalized constellation, with M = 2^m levels per axis and k_mod = sqrt(3 / (2 (M^2 - 1))):

.. list-table::
   :header-rows: 1

   * - c
     - K1_c = round(2^20 k_mod)
     - K2_c = round(2^24 x 3 / (2 (M^2 - 1)))
   * - 1
     - 741455
     - 8388608
   * - 2
     - 331589
     - 1677722
   * - 3
     - 161799
     - 399458
   * - 4
     - 80422
     - 98690
   * - 5
     - 40152
     - 24600

* x_bar_s = (rnd(mu_I K1_c, 21), rnd(mu_Q K1_c, 21)), Q2.14 per component,
* v_s = rnd((sigma^2_I + sigma^2_Q) K2_c, 25), U2.14.

A stream at or above ``tag.num_streams``, or with a code outside 1 to 5, has x_bar = 0 and v = 2^14.

Zero priors
~~~~~~~~~~~

With every L_p = 0, t = w = 0 and u = 2^15 exactly, so E, S and V are exact integers, mu = 0 and sigma^2 = 2^15 (M^2 - 1) / 3.
The sum of the two axes is then 2^15 V0 with V0 = 2 (M^2 - 1) / 3, and V0 K2_c differs from 2^24 by at most V0 / 2 < 2^9, so v = 2^14 exactly.
A pass without ``PRIOR`` is therefore bit for bit a pass with zero priors.

Timing
------

The unit works on the streams of one half per cycle.
It reads the rows of streams 0 to S/2 - 1 of ``prior`` and ``tag.qam`` in the cycle of half 0 and those of streams S/2 to S - 1 in the cycle of half 1, with ``tag.num_streams`` and ``tag.llr_scale`` of the same cycle, so both halves must carry the same record and tag.
A vector whose half 0 is on ``det`` in cycle t has ``symbols.valid`` high in cycle t + ``SOFT_LATENCY`` (16, in ``gmd_pkg``) with the values of all its streams, and ``symbols.valid`` is low in every other cycle.
Valid vectors on ``det`` are at least 2 cycles apart, so ``symbols.valid`` is too.
The other outputs are undefined while ``symbols.valid`` is low.

Implementation notes
--------------------

The S/2 lanes of the datapath take the streams of half 0 in one cycle and those of half 1 in the next.
Each lane has two axis blocks (``gmd_soft_axis``), and each axis block runs the product form as a first step without products, since E_0 = S_0 = 2^15 and V_0 = 0, and four steps (``gmd_soft_step``) of a product stage and a sum stage.
The tables of bit k are read one cycle ahead of the step that uses them, from an index held for 2k - 1 cycles, so an axis has five copies of ``gmd_soft_sym_tables``.
An axis with m bits takes mu and sigma^2 at step m and carries them unchanged through the later steps, so that every constellation has the same latency.
The results of half 0 are held for one cycle and leave with those of half 1.

.. list-table::
   :header-rows: 1

   * - stage (cycle of half 0)
     - work
   * - t + 1
     - the half's rows of ``prior`` and ``tag.qam``, ``tag.num_streams`` and ``tag.llr_scale`` registered
   * - t + 2
     - lanes of each bit by the code, \|L\| and its sign, silent streams marked, R_ls read
   * - t + 3
     - \|L\| R_ls + 2^13
   * - t + 4
     - q saturated to 511, tables of bit 0
   * - t + 5
     - first step (E_1 = 2^16 + t_0, S_1 = 2^17 + 2^15 + 4 t_0, V_1 = u_0, mu of QPSK), tables of bit 1
   * - t + 2p + 2, t + 2p + 3
     - step p = 2 to 5: products t E, u S and w V, then the sums of E_p, S_p, V_p and mu, tables of bit p in the second cycle
   * - t + 14
     - mu K1 and the four quarter products of sigma^2 K2 of each axis
   * - t + 15
     - roundings of x_bar and v, silent streams set to x_bar = 0 and v = 2^14
   * - t + 16
     - half 0 held, ``symbols.valid``

The streams of half 1 are one cycle behind, and their rounding register drives ``symbols`` directly in cycle t + 16.

* A negative t_p enters the sum stage as the one's complement of the unsigned product T E, and rnd(-P, 15) is then (~P >> 15) plus a carry that is set where bit 14 of P is clear or bits 13 to 0 are all zero. The sign and the rounding then share one adder per result.
* The half of the rounding of q is added in the product's own stage as a constant term.
* K1 and K2 are read one cycle ahead of their products, with one copy per axis. sigma^2 K2 is formed as four products of 13- or 12-bit parts, summed over both axes in the rounding stage, because whole products of 25 x 24 and 25 x 12 bits missed the ideal clock.
* The tables are generated by ``rtl/units/gen/gen_soft_sym_tables.py``. The model's test of its tables checks that no entry lies near a rounding tie, so float64 gives the exact entries.
* The -128 of an 8-bit prior is read as -127 here as well, although the sequencer already passes it on as -127.
* Synthesis of the unit alone at 8 streams (``make synth-unit UNIT=gmd_soft_sym`` on e8269d5, ASAP7 slow corner, 2.78 ns) gives 138,045 cells, 14,716 of them registers, and 19,038.4 um2. It meets the ideal clock with 14.4 ps to spare, worst on the w V product of step 4, and the layout estimate with 232 ps.
* Because u + w = 2^15 in every table entry, u S + w V equals 2^15 S - w (S - V), and a step could carry S - V and form one product instead of two. That form was bit-exact in the unit test and took 16,088.0 um2 (15 % less), but it missed the ideal clock by 24.5 ps on the w (S - V) product of step 4, so the unit keeps both products.

Checker
-------

``gmd_soft_sym_chk`` is bound to every instance and asserts:

* half 1 directly after half 0 on ``det``, and ``symbols.valid`` never in two cycles in a row,
* ``symbols.valid`` exactly 16 cycles after half 0 of a valid vector, with an empty pipeline for 16 cycles after reset,
* x_bar = 0 and v = 2^14 on every stream at or above ``tag.num_streams`` or with a code outside 1 to 5, and on every stream whose 2c priors are all zero,
* v below 3.0 (3 x 2^14) and each component of x_bar within 19,449 (31 k_mod of 1024-QAM, rounded up) on every stream.

Its cover points are a vector two cycles after the one before it, a silent stream, a used stream with zero priors and a vector in the first cycle after reset.

Verification
------------

The unit test ``dv/unit/soft_sym/test_soft_symbols.py`` runs at 8, 4 and 2 streams and takes its expected values from the bit-true model.
It checks every output cycle: ``symbols.valid`` in exactly the cycle the latency fixes and never otherwise, and x_bar and v of every stream.
Idle cycles carry random values on every other input, and the lanes of a record past a stream's 2c priors hold random values in about half of the vectors.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
     - result
   * - ``every_constellation``
     - each code on every stream, seven prior styles (uniform, mixed, large priors that agree on one level, the same with about half of the bits turned to small priors of the other sign, saturated, small, zero) at LLR scales 1, 16, 255 and a random one
     - pass at all three sizes
   * - ``mixed_full_rate``
     - 800 vectors back to back, a random code per stream with invalid codes among them, random stream counts and scales
     - pass at all three sizes
   * - ``idle_gaps``
     - 300 vectors with 0 to 17 idle cycles between them
     - pass at all three sizes
   * - ``zero_priors``
     - zero priors with random unused lanes at 18 scales from 0 to 255, every stream x_bar = 0 and v = 2^14
     - pass at all three sizes
   * - ``saturated_priors``
     - +127, -127 and -128 on every bit, each sign pattern of stream 0 up to 64 per code
     - pass at all three sizes
   * - ``silent_streams``
     - stream counts 0 to S and codes 0, 6 and 7 among valid codes, with large priors
     - pass at all three sizes
   * - ``float_agreement``
     - x_bar and v against the float64 moments of the same priors: within 2^-12 at scales 1.0 and 2.0, where the table index is exact, and within 0.05 at 1.5
     - pass at all three sizes
   * - ``reset_under_traffic``
     - six resets with vectors in flight, three of them between the halves of a vector, then three exact vectors from the first cycle after reset
     - pass at all three sizes
