Gram array
==========

The Gram array ``gmd_gram_array`` forms the upper triangle of the regularized Gram matrix

  P = H_n^H H_n + lambda I

of one subcarrier from the ``NUM_RX`` normalized rows that ingest sends on consecutive cycles.
Each of the S (S+1)/2 entries (S is ``NUM_STREAMS``, 36 in the large build) has its own complex multiply-accumulate, and every entry takes one row per cycle.
The array is a plain pipeline with a fixed latency and no stall.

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
   * - ``rows``
     - ``gmd_row_if.dst``
     - normalized rows, ``h_norm`` only
   * - ``gram``
     - ``gmd_gram_if.src``
     - one upper triangle per subcarrier

Parameters are ``NUM_RX`` and ``NUM_STREAMS``, and the unit elaborates at 8/8, 4/4 and 2/2.

Input contract
~~~~~~~~~~~~~~

* A subcarrier is ``NUM_RX`` cycles with ``rows.valid`` high, ``row`` counting from 0, ``last_row`` on the last one.
* ``tag`` is the same on every row of a subcarrier.
* Subcarriers may follow each other back to back.

Arithmetic
----------

With a_k = ``h_norm[k][i]`` and b_k = ``h_norm[k][j]`` (Q1.15 {imag, real} pairs as signed integers), the entry (i, j) with i <= j is

  A_ij = sum over k < ``NUM_RX`` of conj(a_k) b_k

  Re = sum (a_re b_re + a_im b_im), Im = sum (a_re b_im - a_im b_re)

Every product is exact with 30 fraction bits, which is P's format, and the sum is exact.
A diagonal entry has Im = 0.
The output entry is then

.. list-table::
   :header-rows: 1

   * - entry
     - real part
     - imaginary part
   * - i = j < ``num_streams``
     - Re + ``lambda``
     - 0
   * - i = j >= ``num_streams``
     - 2^30 (1.0)
     - 0
   * - i < j < ``num_streams``
     - Re
     - Im
   * - i < j, j >= ``num_streams``
     - 0
     - 0

Each part is a 38-bit two's complement value with 30 fraction bits and never wraps.
\|Re\| and \|Im\| are at most 2 ``NUM_RX`` x 2^30 (2^34 in the large build), and ``lambda`` is below 2^36, so every entry is below 2^37.

Entry (i, j) is element n = i S - i (i - 1) / 2 + (j - i) of ``p_upper``, row-major over i <= j, with the real part in bits P_W - 1 : 0 and the imaginary part in bits 2 P_W - 1 : P_W.
``gram.tag`` is the tag of the subcarrier's rows, unchanged.

Latency
-------

``gram.valid`` is high for one cycle per subcarrier, 4 cycles after the cycle in which the subcarrier's last row is on ``rows``.
That is the Gram array's share of L_pre.
The other outputs are undefined while ``gram.valid`` is low.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - real products, four per off-diagonal entry and two per diagonal entry
   * - 2
     - complex product sums
   * - 3
     - accumulation over the rows, restarted by row 0
   * - 4
     - regularization, padding and output registers

Verification
------------

The unit test ``dv/unit/gram/test_gram.py`` runs at 8/8, 4/4 and 2/2 against the reference model.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``random_subcarriers``
     - 120 subcarriers back to back or with gaps, rows at full scale, small, sparse and at -1.0, random stream counts and lambda up to its cap
   * - ``full_scale_corners``
     - every gain at -1.0 with the largest lambda, every gain at +1.0, one stream with the rest padded, and an all-zero matrix
   * - ``reset_mid_subcarrier``
     - reset between rows of a subcarrier, then three exact subcarriers

Checker
-------

``gmd_gram_array_chk`` is bound to every instance and asserts the input contract and that ``gram.valid`` follows each ``last_row`` by exactly 4 cycles.
