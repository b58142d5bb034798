Permuted Cholesky unit
======================

The permuted Cholesky unit ``gmd_perm_chol`` forms the DRSD floor lambda_D and the rotations' factors R of every DRSD subcarrier.
It follows the DRSD detector section (DRSD floor, Preprocessing in DRSD mode and Arithmetic, Permuted Cholesky) bit for bit.
A subcarrier of a pair packet makes one or two rotations in the layer order of the pair section (DRSD pair mode, "Pairs and layers") with the same arithmetic.
The unit watches the Gram interface next to the inverter and keeps the A block of P in a ring.
When the inverter sends a subcarrier's V-BLAST order, the unit reads that subcarrier back, raises the diagonal and factors one rotation every ``ROT_PERIOD`` = 2 cycles in a fixed-latency pipeline without a stall.
The layer steps pass each rotation as two beats on consecutive cycles, so the row and update multipliers of a step serve both cycles of a rotation.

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
     - rotations 0 to 3 of the subcarrier, zero for a rotation it does not make, then lambda_D, 1 / lambda_D and ``ill`` with rotation 3

Operation
---------

Ring
~~~~

Every ``gram.valid`` writes the A block (the real parts of the four diagonal entries and the six entries above it), ``tag.lambda``, ``tag.num_streams``, ``tag.ill_shift`` and ``tag.pair`` to address {``tag.bank``, ``tag.sc[4:0]``} of a ``gmd_ram_1r1w`` of ``CHOL_RING`` = 64 words of 655 bits, and an order reads the ring at its own bank and subcarrier index.
MMSE subcarriers are written too, so the ring needs no mode.
An ``order.valid`` reads the word at ``order.sc[4:0]``, and the order's ``sc`` travels with the result.

Front
~~~~~

Four register stages follow the order:

1. ring read
2. the largest diagonal entry over the used streams (P_max) and the layer order of each rotation
3. lambda_D = max(lambda, P_max >> 16) and the raise lambda_D - lambda
4. the raised diagonal of the used streams, the floor flag (lambda_D > lambda x 2^ILL_SHIFT), the number of rotations the subcarrier makes and the normalized input of ``gmd_recip``

The floor flag shifts lambda left by ``ILL_SHIFT`` in a 54-bit word (``THRESH_W``, 38 bits plus 16), so the comparison is exact for every shift up to 15.

The raised A block is then held for the order's four rotations.
Rotation r leaves the hold register 2r cycles after it is loaded, permuted into P_r at 48 fraction bits, with the entry conjugated where the layer order runs against P's upper triangle.
Layer 3 holds stream r, layers 2 down to 4 - N hold the other used streams in the order given, strongest first, and the unused streams take the low layers by index.
With ``pair`` set in the ring word, rotations 0 and 1 take their order from ``gmd_drsd_pkg::pair_layer_perm`` instead, which holds the pairing rule in one place, and rotations 2 and 3 keep the order above because their factors are never stored.
A pair subcarrier makes two rotations at 3 and 4 streams and one at 2 streams, and a subcarrier of the other form makes one per stream.
1 / lambda_D leaves ``gmd_recip`` 13 cycles after the hold and waits in a table of 16 orders, with the order's ``sc``, lambda_D and its flags, until rotation 3 leaves.

Beats
~~~~~

A rotation enters the layer steps as two beats of one format (``chol_beat_t``) on consecutive cycles.

.. list-table::
   :header-rows: 1

   * - field
     - first beat
     - second beat
   * - ``acc_off``, ``r_off``
     - real parts of the six pairs
     - imaginary parts
   * - ``acc_diag``, ``r_diag`` (two lanes)
     - entries 0 and 2
     - entries 1 and 3
   * - ``used``, ``lambda_d``
     - same in both beats
     - same in both beats
   * - ``ill``
     - flags of layers 0 and 2
     - flags of layers 1 and 3
   * - ``second``
     - 0
     - 1

Diagonal entry k is carried in beat k mod 2, so the pivot of layers 0 and 2 comes from the first beat and that of layers 1 and 3 from the second.
Only the fields still live at a layer are kept by synthesis, so the beat width shrinks along the chain.
Layers 0 and 2 write a zero to the second beat's entry of their ``r_diag`` lane, which the next layer fills, because synthesis keeps a register that only ever holds zero and the lane would otherwise be carried from the issue on.
After layer 3 the first beat waits one cycle and both beats are joined into the whole rows for the stored exponent.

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
     - d_j = P_jj - rnd(s_j, 18), formed as (A_jj + 2^17 - 1) >> 18 from the beat that carries it
   * - clamp
     - 1
     - clamp to lambda_D and flag below it, root input d_j >> 4
   * - root
     - 10, 11 in layers 1 and 3
     - ``gmd_rsqrt``, the channel ingest's reciprocal square root, then a wait until the first beat meets the root
   * - row products
     - 2
     - n_jk q with the real part on the first beat and the imaginary part on the second through one multiplier, and d_j q on the pivot's beat (``gmd_ldl_mul``)
   * - row rounding
     - 1
     - r_jk of the beat and the saturated r_jj on the pivot's beat
   * - second beat
     - 1
     - wait until both beats of the row exist, layers 0 to 2 only
   * - update products
     - 2
     - two multipliers per pair (k, l): re re and im im on the first cycle, re im and im re on the second
   * - complex sum
     - 1
     - the real sum on the first cycle and the imaginary difference on the second
   * - accumulate
     - 1
     - subtraction from the trailing entries of each beat

The root is live for the first beat and held one cycle for the second.
Each \|r_jk\|^2 has one multiplier that squares the real part and then the imaginary part.
It starts from the rounded row for an even k and one cycle later for an odd k, so each sum meets the beat that carries its diagonal entry.

A padded layer takes d_j = 1.0, r_jj = 1.0 and a zero row, and is never clamped or flagged.
Its entries in P are not read, so live values in the padded rows and columns of P have no effect.

The table below gives the multipliers of the four layer steps.

.. list-table::
   :header-rows: 1

   * - multiplier
     - size
     - one rotation per cycle
     - two beats per rotation
   * - row products n_jk q
     - 60 x 22
     - 12
     - 6
   * - row products d_j q
     - 39 x 22
     - 4
     - 4
   * - update products
     - 28 x 28
     - 28
     - 14
   * - reciprocal square roots
     - 32-bit input
     - 4
     - 4

A step has one pivot per rotation, so its d_j q multiplier and its reciprocal square root still work on one cycle of the two.
Sharing them between two layers would need the layers' pivots on opposite cycles.
That holds within one order but not across orders, because two orders can be any number of cycles from 8 up apart.

Stored exponent
~~~~~~~~~~~~~~~

``gmd_perm_chol_exp`` takes four stages.
It first finds E, the smallest exponent at which every truncated mantissa fits, from the bit length of the OR of the diagonal entries and of the one's-complement magnitudes of the off-diagonal parts.
Rounding can move the smallest exponent that fits to E - 1 (a negative part just below -2^19) or E + 1 (a positive part that rounds up to the limit), so all three are rounded in parallel from one aligned value and the smallest that fits is stored.
An all-zero factor stores -32, which a nonzero factor never reaches.

Output
~~~~~~

Rotation r of an order whose ``order.valid`` is in cycle T has ``chol.valid`` in cycle T + ``CHOL_LATENCY`` + 2r, so the four beats are 2 cycles apart and ``chol.valid`` is low in between.
This holds in both forms, so a pair subcarrier still takes the four beats, and the rotations it does not make are factored from their own order and then dropped.
Rotations that the subcarrier does not make give an all-zero ``factor``, ``perm`` included.
The inverter's DRSD packer therefore needs no change, because it writes every rotation block below ``num_streams`` from these beats and zeros the others, and the unused blocks of a pair packet come out zero either way.
``chol.ill`` is the OR of ``order.ill``, the floor flag and the clamp flags of the rotations made, and it is complete on rotation 3.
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
   * - layer steps 0 and 2
     - 20 each
   * - layer step 1
     - 21
   * - layer step 3
     - 16
   * - second beat leaving layer 3
     - 1
   * - stored exponent
     - 4
   * - output register
     - 1
   * - ``CHOL_LATENCY``, order to rotation 0
     - 88

``CHOL_LATENCY`` is set in ``gmd_drsd_pkg``, and the unit stops elaboration when it is below the pipeline's own count.
A larger value is taken up by a delay before the output register.

The unit accepts one order every ``SC_PERIOD`` = 8 cycles.
A rotation takes both cycles of its slot in every layer step, so with an order every 8 cycles the shared multipliers work on every cycle.

Input rules
~~~~~~~~~~~

* ``order.valid`` is at least 8 cycles after the previous one.
* An order comes at least one cycle after its subcarrier's ``gram.valid``, because a read in the write's cycle returns the old word.
* An order comes before the Gram packet of subcarrier ``sc`` + 32 of the same bank overwrites the ring word, so within 256 cycles of its own Gram packet at the full rate. The next packet of the other bank writes the other half of the ring.

Special values
~~~~~~~~~~~~~~

* A pivot of 64 or more (lambda near its cap of 64) gives a root input above 32 bits, which is saturated to 2^32 - 1.
* A lambda_D of zero stores the largest ``ufloat_t`` as 1 / lambda_D. The channel ingest never sends a lambda below 2^-28.
* A root input of zero is raised to 1. A zero pivot, which only lambda_D = 0 lets through, gives r_jj = 0 and a zero row.
* With lambda = 0 and P = 0 at four streams every entry is zero and r_exp is -32.

Checker
-------

``gmd_perm_chol_chk`` is bound to every instance and asserts:

* ``order.valid`` at least 8 cycles apart,
* ``chol.valid`` exactly at ``CHOL_LATENCY`` + 2r after each order for r = 0 to 3 and in no other cycle, with the order's ``sc`` and ``rot`` = r,
* ``rot`` counting up by one from the beat 2 cycles before,
* an all-zero ``factor`` for rotations the subcarrier does not make, from the stream count and ``pair`` that the checker keeps in its own copy of the ring,
* a nonzero ``r_diag`` on every layer of a rotation made that holds a used stream, unless lambda_D is zero,
* ``r_exp`` = -32 on a rotation made exactly when all its mantissas are zero,
* 2 to 4 streams in a pair subcarrier, which job control refuses otherwise,
* used streams in layers 3 and 2 of every pair rotation made,
* different streams in layer 3 of the two rotations of a pair subcarrier.

Verification
------------

The unit test ``dv/unit/perm_chol/test_perm_chol.py`` runs at ``NUM_STREAMS`` = 8 and 4.
P and lambda come from random channels through the reference model's ingest and Gram array.
The orders are the float64 V-BLAST order or random permutations of the used streams.
Every output bit of every beat is compared with ``gmd_model.drsd.perm_chol``, or with ``gmd_model.drsd_pair.perm_chol`` for a pair subcarrier, together with the beat's cycle.
The pair tests set ``pair`` on the Gram tag of subcarriers of 2 to 4 streams.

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
   * - ``odd_gaps``
     - 40 subcarriers with orders 8 and 9 cycles apart in turn, 1 cycle after their Gram packets, so the first beat of a rotation falls on either cycle parity
   * - ``zero_floor``
     - lambda and the floor at zero on the Gram tag with a dominant diagonal below 2^16 of full scale, so lambda_D is zero and 1 / lambda_D is the largest ``ufloat_t``
   * - ``clamped_pivots``
     - P = G + (lambda / 2) I with G of rank n - 1 at 2 to 4 streams and the floor below lambda, so every order clamps a pivot to lambda_D and flags the subcarrier
   * - ``zero_channel``
     - lambda = 0 with P = 0 at 1 to 4 streams, and with the row and column of one used stream zero, so pivots of zero pass unclamped and a four-stream zero factor stores r_exp = -32
   * - ``floor_threshold_edges``
     - a diagonal P whose largest entry puts lambda_D exactly at lambda x 2^s or one LSB above it, for every s from 0 to 15, and the model's flag checked to be set exactly on the cases above
   * - ``reset_in_traffic``
     - a reset with eight orders in flight, none of which may come out, then a Gram packet and an order in the first cycle after the reset
   * - ``pair_random_traffic``
     - 60 pair subcarriers of mixed channels as in ``random_traffic``, random orders, gaps and lags
   * - ``pair_full_rate``
     - 36 pair subcarriers in V-BLAST order every 8 cycles, with the float64 check of R^H R of ``full_rate`` on the rotations made
   * - ``pair_every_order``
     - every order of the used streams at 2, 3 and 4 streams (32 subcarriers), so every stream takes every role of the pairing rule
   * - ``pair_clamped_pivots``
     - P = G + (lambda / 2) I with G of rank n - 1 and its null vector mostly on the stream in layer 3 of rotation 0 or 1, so that this pivot is clamped and flags the subcarrier
   * - ``pair_floor_binding``
     - the cases of ``floor_threshold_edges`` at 2 to 4 streams, with lambda_D at lambda x 2^s or one LSB above it, and those of ``zero_floor``
   * - ``mixed_forms``
     - 80 subcarriers of 1 to 4 streams every 8 cycles, half of those with 2 or more streams in the pair form, so the form changes from one order to the next

All fifteen pass in both builds bit for bit (``python3 -m pytest -q -n 2 dv/unit/perm_chol/test_perm_chol.py``), and the checker's assertions hold throughout.
A planted fault was run on a copy of the RTL at ``NUM_STREAMS`` = 4. With ``pair`` ignored where the layer order is formed, all six pair tests failed and the nine others passed.
Coverage, formal proofs and a gate-level simulation have not been run.
The preprocessing chain test ``dv/unit/pre_chain`` adds ``pair_packets``, pair packets of 4, 3 and 2 streams between MMSE and one-stream DRSD packets, whose state words must equal those of ``packet.preprocess``.
It needs the ingest to carry the descriptor's ``PAIR`` into the Gram tag, which is not on this branch, so it was run on a copy of the sources with that ingest change applied, where all six cases of the test passed in both builds.

Synthesis
---------

``make synth-unit UNIT=gmd_perm_chol`` at the slow corner against 2.78 ns gives the figures below.
The first column is the earlier pipeline, in which every stage took a rotation per cycle, and the second the two-beat pipeline that still formed 1 / r_jj, both measured by the same target.
The third is the unit with 20-bit stored mantissas and without 1 / r_jj, synthesized by the same script with two threads.
The fourth is the unit with pair mode, from ``make synth-unit UNIT=gmd_perm_chol SYNTH_THREADS=2``.

.. list-table::
   :header-rows: 1

   * - figure
     - one rotation per cycle
     - two beats per rotation
     - 20-bit mantissas, no 1 / r_jj
     - pair mode
   * - area
     - 45,050 um2, 46 % of it in registers
     - 31,549 um2, 45 % of it in registers
     - 31,908 um2, 43 % of it in registers
     - 31,714 um2, 43 % of it in registers
   * - cells
     - 303,051
     - 209,504
     - 204,371
     - 202,660
   * - registers
     - 70,944
     - 48,972
     - 46,665
     - 46,774
   * - RAM macros
     - 15 ``fakeregfile_32x46`` for the ring
     - 15 ``fakeregfile_32x46`` for the ring
     - 11 ``fakeregfile_64x64`` for the ring
     - 11 ``fakeregfile_64x64`` for the ring
   * - worst setup slack, ideal clock
     - +1,330.9 ps
     - +1,281.8 ps
     - +1,353.7 ps
     - +1,310.7 ps
   * - period reached by the layout estimate
     - 1,137 ps
     - 1,250 ps
     - 1,174 ps
     - 1,323 ps

Sharing saves 13,501 um2 (30 %), net of the operand selects and the longer layer steps.
Register area and logic area each fall by about 30 %, since the delay lines carry half a rotation per cycle and 20 multipliers are gone.

The latest path of the estimate runs from the beat flag of the first layer's row taps, through an operand select, to a partial product of that layer's update.
It is the same path with pair mode, so the pair layer order at the ring read is not on it.
By the run's rough count, the delay lines that carry a rotation past the reciprocal square root still take about 30 % of the gates.
Hold timing, layout and an equivalence check have not been run.
