Permuted Cholesky unit
======================

The permuted Cholesky unit ``gmd_perm_chol`` forms the DRSD floor lambda_D and the four rotations' factors R of every DRSD subcarrier.
It follows the DRSD detector section (DRSD floor, Preprocessing in DRSD mode and Arithmetic, Permuted Cholesky) bit for bit.
The unit watches the Gram interface next to the inverter and keeps the A block of P in a ring.
When the inverter sends a subcarrier's V-BLAST order, the unit reads that subcarrier back, raises the diagonal and factors one rotation every ``ROT_PERIOD`` = 2 cycles in a fixed-latency pipeline without a stall.

The unit has no parameters.
It takes the Gram array's stream count from the ``gram`` interface, so the same RTL serves the large build (``NUM_STREAMS`` = 8) and the small one (4).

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
     - synchronous reset, active low, clears the valid pipeline and the order count
   * - ``gram``
     - ``gmd_gram_if.dst``
     - upper triangle of P and the subcarrier tag, the same packets the inverter takes
   * - ``order``
     - ``gmd_order_if.dst``
     - V-BLAST order, subcarrier index and A-block flag of one DRSD subcarrier
   * - ``chol``
     - ``gmd_chol_if.src``
     - rotations 0 to 3 of the subcarrier, then lambda_D, 1 / lambda_D and ``ill`` with rotation 3

Operation
---------

Ring
~~~~

Every ``gram.valid`` writes the A block (the real parts of the four diagonal entries and the six entries above it), ``tag.lambda``, ``tag.num_streams`` and ``tag.ill_shift`` to address ``tag.sc[4:0]`` of a ``gmd_ram_1r1w`` of ``CHOL_RING`` = 32 words of 653 bits.
MMSE subcarriers are written too, so the ring needs no mode.
An ``order.valid`` reads the word at ``order.sc[4:0]``, and the order's ``sc`` travels with the result.

Front
~~~~~

Four register stages follow the order:

1. ring read
2. the largest diagonal entry over the used streams (P_max) and the layer order of each rotation
3. lambda_D = max(lambda, P_max >> 16) and the raise lambda_D - lambda
4. the raised diagonal of the used streams, the floor flag (lambda_D > lambda x 2^ILL_SHIFT) and the normalized input of ``gmd_recip``

The raised A block is then held for the order's four rotations.
Rotation r leaves the hold register 2r cycles after it is loaded, permuted into P_r at 48 fraction bits, with the entry conjugated where the layer order runs against P's upper triangle.
Layer 3 holds stream r, layers 2 down to 4 - N hold the other used streams in the order given, strongest first, and the unused streams take the low layers by index.
1 / lambda_D leaves ``gmd_recip`` 13 cycles after the hold and waits in a table of 16 orders, with the order's ``sc``, lambda_D and its flags, until rotation 3 leaves.

Layer steps
~~~~~~~~~~~

Each layer j has its own step ``gmd_perm_chol_layer``.
The working matrix carries, for every entry (j, k) with j <= k, the exact value P_r x 2^18 less the products of the rows above (48 fraction bits, 60 bits signed), so each step subtracts its own row's contribution from the trailing entries.

.. list-table::
   :header-rows: 1

   * - stage
     - cycles
     - work
   * - pivot
     - 1
     - d_j = P_jj - rnd(s_j, 18), formed as (A_jj + 2^17 - 1) >> 18
   * - clamp
     - 1
     - flag below lambda_D x 2^ILL_SHIFT, clamp to lambda_D, root input d_j >> 4
   * - root
     - 10
     - ``gmd_rsqrt``, the channel ingest's reciprocal square root
   * - row products
     - 2
     - d_j q and n_jk q, each split in two partial products (``gmd_ldl_mul``)
   * - row rounding
     - 1
     - r_jj, the saturated r_jk and 1 / r_jj as ``ufloat_t``
   * - update products
     - 2
     - the real products of conj(r_jk) r_jl, layers 0 to 2 only
   * - complex sum
     - 1
     - real and imaginary sums, and |r_jk|^2
   * - accumulate
     - 1
     - subtraction from the trailing entries

A padded layer takes d_j = 1.0, r_jj = 1.0, 1 / r_jj = 1.0 and a zero row, and is never clamped or flagged.
Its entries in P are not read, so live values in the padded rows and columns of P have no effect.

Stored exponent
~~~~~~~~~~~~~~~

``gmd_perm_chol_exp`` takes four stages.
It first finds E, the smallest exponent at which every truncated mantissa fits, from the bit length of the OR of the diagonal entries and of the one's-complement magnitudes of the off-diagonal parts.
Rounding can move the smallest exponent that fits to E - 1 (a negative part just below -32,768) or E + 1 (a positive part that rounds up to the limit), so all three are rounded in parallel from one aligned value and the smallest that fits is stored.

Output
~~~~~~

Rotation r of an order whose ``order.valid`` is in cycle T has ``chol.valid`` in cycle T + ``CHOL_LATENCY`` + 2r, so the four beats are 2 cycles apart and ``chol.valid`` is low in between.
Rotations at or above ``num_streams`` give an all-zero ``factor``.
``chol.ill`` is the OR of ``order.ill``, the floor flag and the pivot flags of the used rotations, and it is complete on rotation 3.
``lambda_d``, ``lambda_inv`` and ``sc`` are driven on every beat.

Latency and rate
----------------

.. list-table::
   :header-rows: 1

   * - part
     - cycles
   * - order register and ring read to the hold register
     - 4
   * - rotation issue
     - 1
   * - layer steps 0, 1 and 2
     - 19 each
   * - layer step 3
     - 15
   * - stored exponent
     - 4
   * - output register
     - 1
   * - ``CHOL_LATENCY``, order to rotation 0
     - 82

``CHOL_LATENCY`` is set in ``gmd_drsd_pkg``, and the unit stops elaboration when it is below the pipeline's own count.
A larger value is taken up by a delay before the output register.

The unit accepts one order every ``SC_PERIOD`` = 8 cycles.
Each layer step accepts a rotation every cycle, so the rotations' 2-cycle spacing leaves every stage idle half the time.
Sharing the products of a step across the two cycles of a rotation would halve the multipliers and has not been done.

Input rules
~~~~~~~~~~~

* ``order.valid`` is at least 8 cycles after the previous one.
* An order comes at least one cycle after its subcarrier's ``gram.valid``, because a read in the write's cycle returns the old word.
* An order comes before the Gram packet of subcarrier ``sc`` + 32 overwrites the ring word, so within 256 cycles of its own Gram packet at the full rate.

Special values
~~~~~~~~~~~~~~

* A pivot of 64 or more (lambda near its cap of 64) gives a root input above 32 bits, which is saturated to 2^32 - 1.
* A lambda_D of zero stores the largest ``ufloat_t`` as 1 / lambda_D. The channel ingest never sends a lambda below 2^-28.
* A root input of zero is raised to 1.

Checker
-------

``gmd_perm_chol_chk`` is bound to every instance and asserts:

* ``order.valid`` at least 8 cycles apart,
* ``chol.valid`` exactly at ``CHOL_LATENCY`` + 2r after each order for r = 0 to 3 and in no other cycle, with the order's ``sc`` and ``rot`` = r,
* ``rot`` counting up by one from the beat 2 cycles before,
* an all-zero ``factor`` for rotations at or above the stream count, which the checker keeps in its own copy of the ring,
* a nonzero ``r_diag`` on every layer of a used rotation that holds a used stream.

Verification
------------

The unit test ``dv/unit/perm_chol/test_perm_chol.py`` runs at ``NUM_STREAMS`` = 8 and 4.
P and lambda come from random channels through the reference model's ingest and Gram array.
The orders are the float64 V-BLAST order or random permutations of the used streams.
Every output bit of every beat is compared with ``gmd_model.drsd.perm_chol``, together with the beat's cycle.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``random_traffic``
     - 60 subcarriers of 1 to 4 streams on up to 8 antennas, -10 to 60 dB, correlated and uncorrelated, three floors, random ``ILL_SHIFT`` and ``order.ill``, random gaps, orders 2, 40, 90 and 200 cycles after their Gram packets
   * - ``full_rate``
     - 45 subcarriers with an order every 8 cycles, and R^H R of the stored factor against the raised, permuted P in float64 where no pivot was clamped (error below 2^-12 of the largest diagonal)
   * - ``corner_channels``
     - rank-deficient H with the noise at its floor, two identical columns, one antenna at full scale with the others near 2^-13, noise at full scale (lambda at its cap), the DR-16 channel (2 streams, h1 = h0 + delta, delta orthogonal to h0, \|\|delta\|\|^2 = 10 lambda, \|\|h0\|\|^2 = 1, ``REG_FLOOR`` at reset) in both orders, and 12 subcarriers with live values in every padded entry of P
   * - ``reset_in_traffic``
     - a reset with eight orders in flight, none of which may come out, then a Gram packet and an order in the first cycle after the reset

All four pass in both builds bit for bit, and the checker's assertions hold throughout.
Coverage, formal proofs and a gate-level simulation have not been run.

Synthesis
---------

``make synth-unit UNIT=gmd_perm_chol`` at the slow corner against 2.78 ns gives:

.. list-table::
   :header-rows: 1

   * - figure
     - result
   * - area
     - 45,050 um2 (0.045 mm2), 46 % of it in registers
   * - cells
     - 303,051, of which 70,944 are registers
   * - RAM macros
     - 15 ``fakeregfile_32x46`` for the ring
   * - worst setup slack, ideal clock
     - +1,330.9 ps
   * - period reached by the layout estimate
     - 1,137 ps

The latest path of the estimate is a partial product of the first layer's update, from the rounded row to the multiplier's register.
By the run's rough count, the delay lines that carry a rotation past the reciprocal square root take about 40 % of the gates.
Hold timing, layout and an equivalence check have not been run.
