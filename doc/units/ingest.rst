Channel ingest
==============

The channel ingest ``gmd_chan_ingest`` takes a packet's channel stream, turns its noise beat into one whitening factor per antenna and sends every subcarrier on to the Gram array and the inverter as ``NUM_RX`` normalized rows on consecutive cycles.

A packet goes through ingest in three steps:

* The noise beat is taken while the packet is at the head of the descriptor queue. The noise path floors the variances, finds the quietest antenna and forms the whitening factors w_k with one pipelined reciprocal square root. It then raises ``noise_ready``.
* Job control pops the packet with ``start`` and passes its bank, ``REG_FLOOR`` and ``ILL_SHIFT``. Ingest then takes the packet's row beats, one per cycle at most, and whitens each row as it arrives.
* The whitened rows of a subcarrier are held in one of two row slots until the last row is in, so the block exponent e of the whole matrix is known before the first row leaves. The rows are then shifted by e, rounded and sent out with the subcarrier's tag.

Rows of the next subcarrier are taken into the other slot while the current one is emitted, so ingest sustains one subcarrier per ``SC_PERIOD`` = 8 cycles in every build.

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
     - synchronous reset, active low
   * - ``s_axis_chan_tdata``
     - input, ``AXIS_W`` bits
     - noise beat or channel row, ``AXIS_W`` = 32 max(``NUM_RX``, ``NUM_STREAMS``)
   * - ``s_axis_chan_tvalid``, ``s_axis_chan_tready``
     - input, output
     - channel stream handshake
   * - ``s_axis_chan_tlast``
     - input
     - checked only
   * - ``ctrl``
     - ``gmd_pre_ctrl_if.ingest``
     - queue head, start, abort, progress and framing errors
   * - ``rows``
     - ``gmd_row_if.src``
     - normalized rows to the Gram array and the inverter

Parameters are ``NUM_RX``, ``NUM_STREAMS`` and ``MAX_SUBCARRIERS``. The unit elaborates at 8/8, 4/4 and 2/2.

Channel stream
--------------

A packet's channel stream is one noise beat and then ``num_sc`` x ``num_rx`` row beats, with the counts taken from the descriptor.
Antenna k's variance sits in bits 32k + 31 : 32k of the noise beat, and stream s's gain in bits 32s + 31 : 32s of a row beat ({Q, I}, Q1.15).
Variances of antennas at or above ``num_rx`` and gains of streams at or above ``num_streams`` are ignored and treated as zero.

Ingest takes a beat only when it belongs to a claimed packet:

* The noise beat is taken while ``head_valid`` is high, every beat of the previously started packet has been taken, and the noise path holds no result that is waiting for ``start``.
* Row beats are taken after ``start``, while the target row slot can be written (see Timing).
* Once ``abort`` has been seen, the packet's remaining beats are taken on every cycle and discarded.

``s_axis_chan_tready`` depends only on registered state and ``head_valid``, never on ``tvalid``.
It is low in reset and whenever no beat can be taken.

The descriptor fields ``pkt_id``, ``num_rx``, ``num_streams`` and ``num_sc`` are copied from ``head_desc`` when the noise beat is taken.
The bank, floor and ``ILL_SHIFT`` are copied from ``start_bank``, ``start_floor`` and ``start_ill_shift`` at ``start``.
``start`` must only come while ``noise_ready`` is high, and it drops ``noise_ready`` in the next cycle.

Arithmetic
----------

All values below are integers, and a signal name stands for its integer value.
We use these helpers:

* floor(v) rounds toward minus infinity, and ``>>`` is an arithmetic shift, so v >> n = floor(v / 2^n),
* round_n(v) = (v + 2^(n-1)) >> n, which rounds to nearest with ties toward plus infinity,
* clz_n(v) is the number of leading zero bits of v in an n-bit field, n when v is zero.

Whitening factors
~~~~~~~~~~~~~~~~~

Each variance X_k of an antenna k < ``num_rx`` (U0.32, so the value is X_k / 2^32) is first raised to the noise floor, X_k' = max(X_k, 16), so the smallest variance used is 2^-28.
The quietest antenna m is the one with the smallest X_k', and the lowest index wins a tie.
sigma_min^2 is X_m', still U0.32.

Every X' is normalized by an even shift so that its reciprocal square root needs no odd power of two:

.. list-table::
   :header-rows: 1

   * - step
     - value
     - format
   * - shift
     - z = clz_32(X') >> 1, from 0 to 13
     -
   * - mantissa
     - M = (X' x 4^z) >> 12, in [2^18, 2^20)
     - U0.20, value in [0.25, 1)
   * - seed
     - y0 = SEED[M >> 14], index 16 to 63
     - U1.8
   * - first iteration
     - s0 = y0^2, q0 = (M s0) >> 16, t0 = 3 x 2^20 - q0, y1 = (y0 t0) >> 9
     - s0 U2.16, q0 and t0 20 fraction bits, y1 U2.20
   * - second iteration
     - s1 = (y1^2) >> 20, q1 = (M s1) >> 20, t1 = 3 x 2^20 - q1, r = (y1 t1) >> 21
     - 20 fraction bits each, r U2.20

r is the reciprocal square root of M / 2^20 after two Newton-Raphson steps y (3 - M y^2) / 2, so 1 / sqrt(X' / 2^32) is close to r 2^z / 2^20.
The seed table holds SEED[i] = floor(256 / sqrt((i + 0.5) / 64) + 1/2) for i = 16 to 63, the reciprocal square root at the middle of each interval (504 at i = 16, 257 at i = 63).
The table is generated by ``rtl/units/gen/gen_rsqrt_seed.py``.

With r_k, z_k and M_k those of antenna k, and r_m, z_m and M_m those of the quietest antenna:

.. list-table::
   :header-rows: 1

   * - step
     - value
     - format
   * - square root of the minimum
     - s_min = (M_m r_m) >> 20
     - U0.20, about sqrt(M_m / 2^20)
   * - product
     - p_k = r_k s_min
     - 40 fraction bits
   * - factor
     - w_k = min(2^16, round_(24 + d_k)(p_k)), with d_k = z_m - z_k
     - U1.16, at most 1.0

Antennas at or above ``num_rx`` get w_k = 0. d_k is never negative because X_m' is the smallest variance.

Row whitening and block exponent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For row k of a subcarrier and each stream s < ``num_streams``, each component h (I or Q, signed 16 bits) is whitened exactly:

* v = w_k h, signed 32 bits with 31 fraction bits (Q1.31). v = -2^31 only when w_k = 1.0 and h = -1.0.

Gains of streams at or above ``num_streams`` give v = 0, and rows at or above ``num_rx`` are not sent and count as all zero.

The block exponent e is the largest left shift, capped at 15, that leaves every v of the subcarrier inside the signed 32-bit range:

* u = v when v >= 0 and -v - 1 otherwise (the bitwise inverse), a 31-bit value,
* U = the bitwise OR of u over both components of every stream of every row of the subcarrier,
* e = min(15, clz_31(U)).

An all-zero matrix gives e = 15.

Emitted rows
~~~~~~~~~~~~

Every row k < ``NUM_RX`` is sent, and for every stream s < ``NUM_STREAMS`` and each component:

.. list-table::
   :header-rows: 1

   * - output
     - value
     - format
   * - ``h_norm``
     - n = min(32767, round_16(v 2^e))
     - Q1.15, equal to 2^e w_k h
   * - ``h_fold``
     - f = round_16(w_k n)
     - Q1.15, equal to 2^e w_k^2 h

Rows at or above ``num_rx`` carry n = f = 0, as do streams at or above ``num_streams``.
round_16 of v 2^e can reach 32768 only from a positive value, so the clamp is one-sided, and f never needs a clamp.

Every row also carries one field for its antenna:

.. list-table::
   :header-rows: 1

   * - output
     - value
     - format
   * - ``noise_var``
     - X_k' = max(X_k, 16), the floored variance of "Whitening factors", for k < ``num_rx``, and 0 for rows at or above ``num_rx``
     - U0.32

The inverter weights each antenna's contribution to the filtered noise by this variance. The Gram array and the DRSD path ignore it.

Tag
~~~

Every row of a subcarrier carries the same ``tag``:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``bank``
     - ``start_bank`` of the packet
   * - ``sc``
     - subcarrier index within the packet, from 0
   * - ``last``
     - the subcarrier is number ``num_sc`` - 1
   * - ``e``
     - block exponent
   * - ``lambda``
     - min(2^36 - 1, max((sigma_min^2 x 4^e) >> 2, F)), unsigned with 30 fraction bits (F is ``start_floor``, U2.30)
   * - ``num_streams``
     - from the descriptor
   * - ``ill_shift``
     - ``start_ill_shift`` of the packet

The cap on lambda keeps a diagonal entry of P below 2^37, so it fits the 38-bit signed P format.
Note that sigma_min^2 x 4^e >> 2 drops the two low bits of the U0.32 variance when e = 0.

``row`` counts 0 to ``NUM_RX`` - 1 and ``last_row`` is high on row ``NUM_RX`` - 1.
``valid`` is high for exactly ``NUM_RX`` consecutive cycles per subcarrier, and the other outputs are undefined while it is low.

Timing
------

.. list-table::
   :header-rows: 1

   * - event
     - cycle
   * - noise beat taken
     - t
   * - ``noise_ready`` rises
     - t + L_w, with L_w = 2 ``NUM_RX`` + 13 (29, 21 and 17 cycles at 8, 4 and 2 antennas)
   * - last row beat of a subcarrier taken
     - a
   * - row 0 of that subcarrier on ``rows``, when the row spacing allows it
     - a + 11
   * - ``sc_issue`` with ``sc_issue_bank``
     - the cycle row 0 is on ``rows``
   * - ``chan_done``
     - the cycle after the packet's last channel beat is taken
   * - ``frame_err`` with ``frame_err_id``
     - the cycle after a beat with a wrong ``tlast`` is taken

The ingest share of L_pre is 11 cycles from the last row beat to the first row, plus ``NUM_RX`` - 1 cycles to the last row.

Row 0 of a subcarrier is read from its slot 5 cycles before it appears on ``rows``, and this read starts the subcarrier's emission.
Emission of a subcarrier starts at least ``SC_PERIOD`` cycles after the previous one started, so first rows are at least 8 cycles apart.
A slot is written from the cycle after its emission starts, so row 0 of a subcarrier is taken only when its slot is empty or its emission has started.
Slots are used alternately.

Storage
-------

Both slots sit in one ``gmd_ram_1r1w`` of 2 ``NUM_RX`` words, and slot j holds row k at address j ``NUM_RX`` + k.
A word holds the whitened row (32 bits per component, stream s at bit 64s, I below Q), w_k above it and X_k' at the top, so it is 64 ``NUM_STREAMS`` + 49 bits wide (561 bits and 8,976 bits in all in the large build, 305 and 2,440 in the small one).
Rows are written two cycles after their beat is taken and read once, in order, when the subcarrier is emitted.
The noise path keeps r, z, M and X' of every antenna in flops and uses one reciprocal square root pipeline of 10 stages, fed one antenna per cycle.
Rows take X_k' straight from the noise path, since the next packet's noise beat is taken only after the last row beat of the current one.

Abort
-----

``abort`` refers to the most recently started packet.
When it is high in a cycle:

* a beat taken in that cycle and every later beat of the packet is discarded, and the remaining beats are taken by count on every cycle,
* whitened rows still on their way into a slot are dropped, as is every subcarrier of the packet whose emission has not started,
* a subcarrier whose emission has started is emitted in full, so ``sc_issue`` can still pulse for the packet up to 4 cycles after the abort,
* ``chan_done`` still pulses after the packet's last beat.

An abort after every subcarrier of the packet has started changes nothing.
An abort in the same cycle as ``start`` refers to the packet started before, never to the one being started.
Note that the subcarrier with ``last`` set is not emitted when it was dropped.
The other packet in ingest (an older one still in a slot, or the next one in the noise path) is not touched.

Framing errors
--------------

``tlast`` is expected on the packet's last row beat only.
A taken beat whose ``tlast`` differs from that (missing on the last beat, or high on any other beat including the noise beat) pulses ``frame_err`` with the packet's ID and changes nothing else.
Discarded beats after an abort are checked too.

Reset
-----

Reset empties both slots and the noise path, clears every valid bit and forgets the packet being taken.
``s_axis_chan_tready`` is low while ``rst_n`` is low, and a beat offered in the first cycle after reset is taken if the conditions above hold.

Verification
------------

The unit test ``dv/unit/ingest/test_ingest.py`` runs at 8/8, 4/4 and 2/2 and checks every row with its ``noise_var``, every tag and every event against the reference model.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``random_packets``
     - 14 packets of random shape with random gaps on ``tvalid`` and random start delays, subcarriers at 1, 0.2 and 0.01 of full scale, one loud antenna with the rest near zero, variances at and below the floor, a beat offered before any descriptor, and L_w
   * - ``stream_counts``
     - every stream count from 1 to ``NUM_STREAMS`` with 1, as many and ``NUM_RX`` antennas
   * - ``whitening_sweep``
     - 60 noise beats of every kind, each with one full-scale subcarrier, so every whitening factor shows in the rows
   * - ``sustained_rate``
     - two back-to-back 40-subcarrier packets with no gaps: first rows exactly 8 cycles apart, row 0 11 cycles after its last beat, and no stall of the row beats in the large build
   * - ``single_antenna_burst``
     - one antenna, so both slots fill at once and intake waits for a slot, first rows still 8 cycles apart
   * - ``tlast_faults``
     - ``tlast`` missing, early, on the noise beat and late, each with its packet ID
   * - ``abort_mid_packet``
     - eight abort points from right after the noise beat to after the last beat, with the packets before and after checked bit for bit
   * - ``abort_when_finished``
     - an abort after the packet was emitted changes nothing
   * - ``reset_mid_packet``
     - reset in the middle of a packet, ``tready`` low during reset, and the following packets exact

Checker
-------

``gmd_chan_ingest_chk`` is bound to every instance and asserts:

* ``tready`` is low in reset and ``tvalid`` is never taken while ``head_valid`` is low and no packet is started,
* ``start`` comes only with ``noise_ready``,
* ``rows.valid`` is high for exactly ``NUM_RX`` consecutive cycles with ``row`` counting from 0, ``last_row`` on the last one, and a constant tag,
* first rows are at least ``SC_PERIOD`` cycles apart and ``sc_issue`` pulses exactly with row 0.
