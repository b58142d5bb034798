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
   * - ``soft``
     - ``gmd_soft_if.src``
     - x_bar and v of every stream of a vector, once per vector

The only parameter is ``NUM_STREAMS`` (S), and the unit elaborates at 8, 4 and 2.

Arithmetic
----------

round(v) = floor(v + 1/2) and rnd(v, n) = floor(v / 2^n + 1/2) throughout, with rnd(v, n) = v x 2^-n for n <= 0.

Natural units and tables
~~~~~~~~~~~~~~~~~~~~~~~~

Stream s has constellation code c = ``tag.qam[s]`` and m = c bits per axis.
Bit p of an axis (0 is the least significant label bit) has the prior L_p from the record's lane ``c - 1 - p`` for the I axis and ``2c - 1 - p`` for the Q axis, 8 bits signed.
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

The unit takes the vector's prior record with half 0 and may work on the streams of one half per cycle.
A vector whose half 0 is on ``det`` in cycle t has ``soft.valid`` high in cycle t + ``SOFT_LATENCY`` (16, in ``gmd_pkg``) with the values of all its streams, and ``soft.valid`` is low in every other cycle.
Valid vectors on ``det`` are at least 2 cycles apart, so ``soft.valid`` is too.
