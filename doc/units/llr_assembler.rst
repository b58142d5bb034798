LLR assembler and output buffer
===============================

The LLR assembler ``gmd_llr_assembler`` packs the two LLR halves of each vector into one record of 40-lane beats and queues the beats in the output buffer, which drives ``m_axis_llr``.
Records come from the demapper, from the DRSD minimum tracker or from the erasure path, and the detection sequencer makes sure that only one of them is active at a time.
The datapaths upstream never stall, so the buffer is protected by credits that the sequencer spends before it takes a vector.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - type
     - description
   * - ``clk``, ``rst_n``
     - input
     - clock and synchronous reset, active low
   * - ``demap``
     - ``gmd_llr_if.dst``
     - MMSE LLR halves from the demapper, ``LANES`` = ``NUM_STREAMS`` / 2
   * - ``drsd``
     - ``gmd_llr_if.dst``
     - DRSD LLR halves from the minimum tracker
   * - ``erase``
     - ``gmd_llr_if.dst``
     - erasure halves from the detection sequencer
   * - ``credit``
     - ``gmd_credit_if.buffer``
     - beat returns and record retirement
   * - ``cmpl``
     - ``gmd_cmpl_if.src``
     - one event per record entering the buffer
   * - ``m_axis_llr_tdata``
     - output, 320
     - 40 LLR lanes, lane 0 in bits 7:0
   * - ``m_axis_llr_tkeep``
     - output, 40
     - valid lanes
   * - ``m_axis_llr_tuser``
     - output, ``TUSER_W``
     - ``llr_user_t``
   * - ``m_axis_llr_tvalid``, ``m_axis_llr_tready``
     - output, input
     - LLR handshake
   * - ``m_axis_llr_tlast``
     - output
     - last beat of a record

The parameters are ``NUM_STREAMS`` and ``DEPTH`` (128), the buffer depth in beats, which must equal the sequencer's ``CREDITS``.

Input
-----

A vector arrives as half 0 and then half 1 on one port.
Idle cycles may separate the halves, but the next vector's half 0 comes only after half 1, and it may come on another port in the next cycle.
No two ports may be valid in the same cycle.
The demapper and the minimum tracker send their halves on consecutive cycles, and the DRSD record uses the same lanes as an MMSE record of the same descriptor.
Half h carries streams h S/2 to (h + 1) S/2 - 1 (S is ``NUM_STREAMS``), and lane j of a stream is bit j of that stream in the interface bit order.
The tag, taken from half 1, must be the same in both halves, and ``ill`` of the record is the OR of the two halves.

Packing
-------

With c_s the bits per axis of stream s (``qam_axis_bits(qam[s])``, and 0 for s at or above ``num_streams``), stream s fills record lanes o_s to o_s + 2 c_s - 1, where o_s is the sum of 2 c_k over k < s.
Lanes j at or above 2 c_s of an input stream are ignored.
The record length n is ``tag.rec_llrs``, which the sequencer sets to the same sum.

Record lane n goes to lane n mod 40 of beat n div 40.
A record of n at most 40 takes one beat and a longer one takes two.

.. list-table::
   :header-rows: 1

   * - beat field
     - value
   * - ``tdata``
     - the record lanes of the beat, unused lanes zero
   * - ``tkeep``
     - all ones on a first beat of two, the low n - 40 b lanes on beat b when it is the last
   * - ``tlast``
     - 1 on the last beat
   * - ``tuser``
     - ``{last, first, erasure, ill, sc, sym, pkt_id}`` from the tag, the same on both beats

An erasure record has every lane zero, ``erasure`` set, ``ill`` low and the same n as the record it replaces.

Output buffer and credits
-------------------------

The buffer is a ``gmd_ram_1r1w`` of 128 beats, 395 bits each (``tdata``, ``tkeep``, ``tuser`` and ``tlast``), followed by an output register and a two-beat skid register.
A read is issued only while the output register, the skid and the read in flight hold fewer than three beats, so ``tready`` does not reach the RAM enable.
Beats leave in the order they were written, under any pattern of ``tready``.

.. list-table::
   :header-rows: 1

   * - event
     - cycle
   * - half 1 of a vector arrives
     - a
   * - last beat written, ``credit.rec_done`` with ``rec_path``, ``cmpl.rec``
     - a + 3 for one beat, a + 4 for two
   * - first beat on ``m_axis_llr`` when the buffer is empty
     - a + 6
   * - ``credit.beat_return``
     - the cycle after each beat is taken on ``m_axis_llr``

``rec_path`` is ``PATH_MMSE`` for records from ``demap``, ``PATH_DRSD`` for records from ``drsd`` and ``PATH_ERASE`` for records from ``erase``.
The path travels with the record through the input and placement registers, so it always belongs to the record being written.
``cmpl.rec_id``, ``rec_erasure`` and ``rec_last`` are the record's packet ID, erasure flag and last flag.

The credit loop from a vector being taken to its last beat's credit coming back to the sequencer is 14 + L cycles, with L the latency from ``det`` half 1 to ``demap`` half 1 through the linear detector and the demapper.
At full rate (8 streams of 1024-QAM, 2 beats every 2 cycles) with ``m_axis_llr_tready`` always high, the output never stalls while the loop fits the credits, 14 + L at most ``DEPTH``, so while L is at most 114 cycles.
The MMSE path has L = ``LIN_LATENCY`` + 11 = 51 (linear detector and demapper), with and without ``PRIOR``.
DRSD records take one beat every 4 cycles, so the DRSD path is never limited by the credits (see the detection sequencer).

Reset
-----

While ``rst_n`` is low ``m_axis_llr_tvalid`` is low.
Reset empties the pipeline and the buffer, and records in flight are lost.

Checks
------

The bound checker ``gmd_llr_assembler_chk`` asserts the output handshake (``tvalid`` and the beat held until taken), ``tvalid`` low in reset, no write into a full buffer, one port valid at a time, half 0 before half 1 on the same port, a known ``rec_path`` with the erasure flag set exactly on ``PATH_ERASE``, and records leaving in vector order within a packet.

Tests
-----

``dv/unit/llr_assembler`` drives the three input ports from a stand-in that spends credits as the sequencer does, and compares every beat with the reference model's record packer and every ``rec_done`` with the path of its record.
The tests run at 8, 4 and 2 streams.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - result
   * - ``random_records_under_backpressure``
     - mixed constellations (QPSK and 1024-QAM in one record), stream counts, DRSD records and erasures, idle cycles between halves, random and long-held ``tready`` low, ``rec_done``, ``rec_path`` and ``cmpl`` per record
     - passed
   * - ``paths_interleaved_under_backpressure``
     - a port picked at random for every record (DRSD records with 1 to 4 streams of QPSK to 64-QAM), half 0 of the next record right after half 1 of the last one, random and long-held ``tready`` low, over 300 port changes
     - passed
   * - ``full_rate_never_stalls``
     - one vector every 2 cycles with ``tready`` high gives a beat every cycle at 8 streams of 1024-QAM
     - passed
   * - ``reset_in_traffic``
     - reset in mid-record, ``tvalid`` low in reset, a vector in the first cycle after reset
     - passed
   * - ``latencies``
     - ``rec_done``, the first beat and ``beat_return`` at the cycles in the table above, from ``demap`` and from ``drsd``
     - passed

