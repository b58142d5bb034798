Interface
=========

Garganey-MIMO takes per-subcarrier channel matrices and received vectors on two AXI4-Stream inputs and emits one record of 8-bit LLRs per received vector on an AXI4-Stream output.
Software configures it and pushes packet descriptors through an APB4 slave.
Everything runs on one clock.

Builds
------

.. list-table::
   :header-rows: 1

   * - build
     - ``NUM_RX``
     - ``NUM_STREAMS``
     - ``MAX_SUBCARRIERS``
     - stream width ``AXIS_W``
   * - large
     - 8
     - 8
     - 1,024
     - 256
   * - small
     - 4
     - 4
     - 256
     - 128

``AXIS_W`` is 32 bits times the larger of ``NUM_RX`` and ``NUM_STREAMS``.
A 2x2 build with a few subcarriers exists only for formal proofs.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock, 360 MHz target
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - byte address, word aligned
   * - ``pwdata``
     - in
     - 32
     - write data
   * - ``pstrb``
     - in
     - 4
     - write strobes
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``prdata``
     - out
     - 32
     - read data
   * - ``pready``
     - out
     - 1
     - transfer done
   * - ``pslverr``
     - out
     - 1
     - transfer error
   * - ``s_axis_chan_tdata``
     - in
     - ``AXIS_W``
     - noise beat or channel row
   * - ``s_axis_chan_tvalid``, ``s_axis_chan_tready``
     - in, out
     - 1
     - channel stream handshake
   * - ``s_axis_chan_tlast``
     - in
     - 1
     - last beat of a packet's channel stream
   * - ``s_axis_vec_tdata``
     - in
     - ``AXIS_W``
     - received vector
   * - ``s_axis_vec_tvalid``, ``s_axis_vec_tready``
     - in, out
     - 1
     - vector stream handshake
   * - ``s_axis_vec_tlast``
     - in
     - 1
     - last vector of a packet
   * - ``s_axis_prior_tdata``
     - in
     - 320
     - 40 prior LLR lanes of 8 bits, lane 0 in bits 7:0
   * - ``s_axis_prior_tkeep``
     - in
     - 40
     - one bit per lane in use, ignored
   * - ``s_axis_prior_tvalid``, ``s_axis_prior_tready``
     - in, out
     - 1
     - prior stream handshake
   * - ``s_axis_prior_tlast``
     - in
     - 1
     - last beat of a pass's priors
   * - ``m_axis_llr_tdata``
     - out
     - 320
     - 40 LLR lanes of 8 bits, lane 0 in bits 7:0
   * - ``m_axis_llr_tkeep``
     - out
     - 40
     - one bit per valid lane
   * - ``m_axis_llr_tuser``
     - out
     - 34
     - record sideband, below
   * - ``m_axis_llr_tvalid``, ``m_axis_llr_tready``
     - out, in
     - 1
     - LLR stream handshake
   * - ``m_axis_llr_tlast``
     - out
     - 1
     - last beat of a record
   * - ``irq``
     - out
     - 1
     - level interrupt

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk`` and must be held low for at least ``RESET_LATENCY`` + 1 cycles.
Reset empties the descriptor queue, the completion queue and the output buffer, frees both banks, closes every retained chain, clears every status bit and returns every register to its reset value.

The inverter registers ``rst_n`` at its boundary, so its registers enter and leave reset one cycle after the rest of the block.
``RESET_LATENCY`` in ``gmd_pkg`` is the number of cycles from the first clock edge that samples ``rst_n`` high until every register has left reset, and it is 1.
The handshake outputs ``s_axis_chan_tready``, ``s_axis_vec_tready``, ``s_axis_prior_tready``, ``pready``, ``m_axis_llr_tvalid`` and ``irq`` are held low for that time:

* They are low in every cycle in which ``rst_n`` is low, including the first, so no port accepts or offers a transfer in reset.
* Cycle 1 is the first cycle in which ``rst_n`` is high. The handshake outputs stay low in cycles 1 to ``RESET_LATENCY``, whatever the inputs.
* From cycle ``RESET_LATENCY`` + 1 they follow the state of the block.

With ``RESET_LATENCY`` = 1, a transfer offered on a stream in cycle 1 is not accepted in that cycle and is accepted in cycle 2 at the earliest, and nothing is offered on ``m_axis_llr`` before cycle 2.
An APB setup phase in cycle 1 has its access phase in cycle 2 answered with no wait state, as in any other cycle.
Beats that were in flight on any input stream when reset was asserted are not remembered, so the upstream must restart every stream at a packet boundary.
There is one clock domain and one reset.

Packets and streams
-------------------

Every packet is announced by a descriptor (see the register map) before its beats arrive.
Descriptors claim packets on the input streams in the order they were pushed.
A packet is one detection pass.
A first pass has a channel stream and a vector stream, a repass (registers, "Retained chains and repasses") has only a vector stream, and a pass with ``PRIOR`` also has a prior stream.
Every stream is framed by the descriptor's counts.
``tlast`` is expected on a packet's last beat of each stream and is only checked.
A missing, early or late ``tlast`` sets the framing-error status with the packet ID and changes nothing else, so a fault upstream never makes the block consume another packet's beats.
A descriptor that is rejected claims no beats, and software must not let the upstream send its packet.
A DRSD packet (``MODE`` 1) must have 1 to 4 streams with QPSK, 16-QAM or 64-QAM on each, and any other DRSD descriptor is rejected with the descriptor error.
With ``PAIR`` set it must have 2 to 4 streams, and its vectors are taken at most once every 8 cycles (DRSD pair mode).

Channel stream
~~~~~~~~~~~~~~

A packet's channel stream is one noise beat followed by ``num_sc`` x ``num_rx`` row beats, subcarrier by subcarrier.

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - contents
   * - noise beat
     - 32k + 31 : 32k
     - noise variance of antenna k, U0.32, in the units of \|y\|^2
   * - row beat k of a subcarrier
     - 32s + 31 : 32s
     - H[k][s], the gain from stream s to antenna k, {Q, I} with I in the low half, Q1.15

Fields of antennas at or above ``num_rx`` and of streams at or above ``num_streams`` are ignored.

Vector stream
~~~~~~~~~~~~~

A packet's vector stream is ``num_sym`` x ``num_sc`` beats, every subcarrier of a symbol before the next symbol.
Bits 32k + 31 : 32k of a beat hold y[k], the received sample of antenna k, {Q, I} Q1.15.
Every beat taken yields exactly one LLR record, in the order the beats were taken.

Prior stream
~~~~~~~~~~~~

A pass whose descriptor has ``PRIOR`` set takes one prior record per vector from ``s_axis_prior``, in vector order.
A prior record has exactly the layout of the LLR record of the same vector (below): the same LLR count, lanes, stream order, bit order and beats, one beat for at most 40 LLRs and two beats otherwise.
Its LLRs are 8-bit two's complement with the sign convention of the LLR records and at the pass's LLR scale, so a decoder's extrinsic LLR quantized like the block's output is fed back as it is.
A prior of -128 is read as -127.
Lanes past the record's LLR count and ``s_axis_prior_tkeep`` are ignored.
A pass without ``PRIOR`` takes no prior beats.

A pass takes ``SYMBOLS`` x ``SUBCARRIERS`` prior records by count, whether it is detected, drained or aborted.
``tlast`` is expected on the last beat of the pass's last prior record and is only checked, with its own status bit ``PRIOR_FRAME`` and the pass's ID in ``FRAME_ID.PRIOR_ID``.
The block then realigns the stream at the pass boundary:

* An early ``tlast`` (on a beat before the pass's last one by count, which a record lost upstream gives) sets ``PRIOR_FRAME``, and the pass's remaining vectors take no more prior beats: each is detected as if its priors were zero. A record that the ``tlast`` beat leaves incomplete (``tlast`` on the first beat of a two-beat record) counts as lost, so its vector is detected with zero priors too.
* A missing ``tlast`` (on the pass's last beat by count, which an extra record upstream gives) sets ``PRIOR_FRAME``, and the block discards prior beats up to and including the next beat with ``tlast`` before the next pass with ``PRIOR`` takes any.

Both cases set the bit once per pass, and the next pass with ``PRIOR`` starts on the beat after the faulty pass's ``tlast``.
A stray ``tlast`` inside a pass whose beat count is right ends that pass as an early ``tlast``. The next pass with ``PRIOR`` takes the beats after it and meets the pass's real ``tlast`` early as well, so it also reports ``PRIOR_FRAME``, and the passes after it take the priors of the pass before them, one pass out of step, until a reset of the block and the upstream.
When the fault is a whole record lost or added upstream, that beat is the next pass's first, so the next pass is detected exactly as with a clean stream.
A ``tlast`` placed on the wrong beat of a stream whose beat count is right does not realign it: with ``tlast`` one beat early, the beat left over becomes the next pass's first, so that pass is shifted by one beat and reports ``PRIOR_FRAME`` of its own, and the pass after it is aligned again; with ``tlast`` missing, the discard runs into the next pass and takes its priors up to its ``tlast``, so the passes after it stay one pass out of step, which only a reset of the block and the upstream clears.
The pass's completion entry shows the fault in ``CMPL0.PRIOR_FRAME``.

A vector of a pass with ``PRIOR`` is taken only together with its complete prior record.
A stalled prior stream stalls the vector stream and never a datapath.
The block holds at most two prior records ahead of their vectors, and it takes the records of the next pass with ``PRIOR`` in the order of detection as soon as the pass before it has all of its own, so the upstream must offer the vector and prior streams side by side.
An upstream that sends a pass's whole prior stream before its vectors stalls both streams for good.
After reset ``s_axis_prior_tready`` stays low until a pass with ``PRIOR`` has reached the head of the detection order, so a prior beat offered in the first cycle after reset waits at least one cycle.

LLR records
~~~~~~~~~~~

A record holds the LLRs of one vector.
Stream s contributes 2c_s LLRs, with c_s the bits per axis of its constellation, and the record holds the streams in index order.
A record of at most 40 LLRs takes one beat, a longer one takes two (eight streams of 1024-QAM give 80).
LLR n of the record is lane n mod 40 of beat n div 40.
``tkeep`` is all ones on a full beat and marks the low lanes in use on the last beat, and unused lanes carry zero.
``tlast`` marks the record's last beat, and ``tuser`` is the same on both beats of a record.

.. list-table::
   :header-rows: 1

   * - ``tuser`` bits
     - field
     - contents
   * - 7:0
     - ``pkt_id``
     - packet ID from the descriptor
   * - 19:8
     - ``sym``
     - symbol index within the packet
   * - 29:20
     - ``sc``
     - subcarrier index
   * - 30
     - ``ill``
     - the subcarrier is flagged ill-conditioned (below)
   * - 31
     - ``erasure``
     - the vector was discarded after an abort and every LLR is zero
   * - 32
     - ``first``
     - first record of the packet
   * - 33
     - ``last``
     - last record of the packet

An erasure record has the same length, ``tkeep`` and indices as the record it replaces.

Ill-conditioning flag
~~~~~~~~~~~~~~~~~~~~~

Every subcarrier gets one ill-conditioning flag in preprocessing, with the same definition in both modes.
It is the ``ill`` bit of the subcarrier's records, it sets ``STATUS.ILL`` and it is counted in ``CMPL0.ILL_COUNT``.
With s the packet's ``ILL_SHIFT``, a subcarrier is flagged when any of these holds:

1. a used stream k has a noise enhancement P_kk [P^-1]_kk >= 2^s, where P is the regularized Gram matrix that the inverter inverts in both modes and [P^-1]_kk comes from the inverse it forms,
2. a pivot was clamped, that is an unpadded LDL^H pivot of the inverter fell below lambda (both modes) or a pivot of the permuted Cholesky unit fell below lambda_D (DRSD mode),
3. in DRSD mode, lambda_D > lambda x 2^s.

The noise enhancement equals (1 + SNR_k) / (1 + SINR_k), with SNR_k the SNR of stream k's matched filter and SINR_k its unbiased MMSE SINR.
It is 1 for a stream orthogonal to the others and tends to 1 at low SNR, where the regularization dominates, so rule 1 measures how much the other streams cost stream k and not how noisy the subcarrier is.
Dependent columns at high SNR, or with only the floor as lambda, drive it far above 1.
In exact arithmetic no pivot falls below its floor, and rule 2 only catches rounding.

The comparisons are bit-true:

* Rule 1 takes Q_k, the integer P_kk as the inverter receives it (38 bits with 30 fraction bits, lambda included), and m_k 2^(x_k - 22), the inverter's Re [P^-1]_kk with its 24-bit mantissa and matrix exponent. Stream k counts when m_k > 0 and bitlen(Q_k m_k) + x_k >= 53 + s. For Q_k > 0 this is Q_k m_k 2^(x_k - 52) >= 2^s exactly. A stream with m_k <= 0 does not count under rule 1, and one with Q_k = 0 (a zero column with lambda = 0) counts when x_k >= 53 + s.
* Rule 2 compares the raw pivot with its floor at the working scale of the unit that forms it (step 2 of the LDL^H core's factorization, and the permuted Cholesky unit).
* Rule 3 compares lambda_D with lambda x 2^s, both unsigned with 30 fraction bits.

Rules 1 and 2 in the inverter use the same values in both modes.
On the same channel with at most 4 streams, an MMSE packet and a DRSD packet are therefore flagged alike on every subcarrier where lambda_D = lambda and no Cholesky pivot is clamped.
The reset value of ``ILL_SHIFT`` and the number of subcarriers it flags are in the numerics study, section "Ill-conditioning threshold".
The accuracy figures hold on the channels of the targets (i.i.d. and rho 0.7 correlated, 10 to 35 dB), and elsewhere nothing is promised of an unflagged subcarrier, since strongly correlated or nearly dependent columns at high SNR can leave one unflagged at the reset ``ILL_SHIFT`` with confident wrong signs in both modes.

Constellations and bit order
----------------------------

Each axis of a stream with constellation code c (1 to 5 for QPSK to 1024-QAM) carries c bits.
Level i of an axis, for i = 0 to 2^c - 1, has amplitude a_i = 2i - (2^c - 1) in grid units and the Gray label g = i xor (i >> 1).
The grid is scaled to unit average symbol energy by k_mod = 1 / sqrt(2 (4^c - 1) / 3).
The most significant label bit of an axis is therefore 1 for positive amplitudes.
A stream's 2c LLRs are the I-axis bits from the most significant down, then the Q-axis bits in the same order.
No standard's bit order is claimed.

An LLR is positive when bit 0 is the more likely value.
The block computes the max-log LLR of each bit per axis from the unbiased MMSE estimate, scales it by the stream's post-detection SINR and by the packet's LLR scale (U4.4 from the descriptor), rounds it and saturates it to [-127, 127].
The unit sections fix every rounding point.

A DRSD pass with ``PRIOR`` returns extrinsic LLRs: the max-log a posteriori LLR of each bit with every bit's prior counted in each hypothesis, less the bit's own prior, saturated to [-127, 127] (DRSD detector, "Priors").
With every prior zero it returns exactly the records of the same pass without ``PRIOR``.
An MMSE pass with ``PRIOR`` also returns extrinsic LLRs.
The interference of the other streams is cancelled with soft symbols formed from their priors, the SINR that scales the LLRs counts the interference that remains, and a stream's own priors are not used (Linear detector and Soft-symbol unit).
With every prior zero an MMSE pass returns exactly the records of the same pass without ``PRIOR``.

Registers
---------

.. include:: registers.rst
