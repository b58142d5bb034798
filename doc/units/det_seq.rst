Detection sequencer
===================

The detection sequencer ``gmd_det_seq`` takes received vectors from ``s_axis_vec`` and sends each one, with its subcarrier's state, a tag and its prior record, to the MMSE datapath, to the DRSD datapath or to the erasure path.
It works on one packet at a time, the head of job control's detection order, and counts the packet's vectors from the descriptor held in that order entry.
It never reads a descriptor or any per-packet value from a bank.
The prior stream is handled by ``gmd_det_prior`` inside it.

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
   * - ``s_axis_vec_tdata``
     - input, ``AXIS_W``
     - received vector, antenna k in bits 32k + 31 : 32k, {Q, I} Q1.15
   * - ``s_axis_vec_tvalid``, ``s_axis_vec_tready``
     - input, output
     - vector handshake
   * - ``s_axis_vec_tlast``
     - input
     - last vector of a packet, only checked
   * - ``s_axis_prior_tdata``
     - input, 320
     - prior record beat, lane n in bits 8n + 7 : 8n
   * - ``s_axis_prior_tvalid``, ``s_axis_prior_tready``
     - input, output
     - prior handshake
   * - ``s_axis_prior_tlast``
     - input
     - last beat of a pass's priors, checked and used to realign
   * - ``ctrl``
     - ``gmd_det_ctrl_if.seq``
     - detection order head, bank release, ABORT.DET and framing errors of both streams
   * - ``rd``
     - ``gmd_state_rd_if.seq``
     - state word reads
   * - ``det``
     - ``gmd_det_if.src``
     - vector halves with their state words to the linear detector
   * - ``drsd_det``
     - ``gmd_det_if.src``
     - vector halves with their state words to the DRSD front end
   * - ``erase``
     - ``gmd_llr_if.src``
     - erasure halves to the LLR assembler, ``LANES`` = ``NUM_STREAMS`` / 2
   * - ``credit``
     - ``gmd_credit_if.seq``
     - output buffer credits and record retirement

``AXIS_W`` is 32 bits times the larger of ``NUM_RX`` and ``NUM_STREAMS``, and only the low ``NUM_RX`` antennas are passed on.
``s_axis_prior_tkeep`` stops at the top, because the lanes past a record's LLR count are ignored.
Parameters are ``NUM_RX``, ``NUM_STREAMS``, ``MAX_SUBCARRIERS`` and ``CREDITS`` (128, the output buffer depth in beats).

Packets
-------

``ctrl.head_take`` is asserted for one cycle when no packet is active and the head entry has ``head_valid`` and ``head_ready`` set.
The sequencer copies ``head_desc``, ``head_bank`` and ``head_drain`` in that cycle, and job control must show the next entry (or ``head_valid`` low) from the following cycle.
The first vector of the packet can be taken in the cycle after ``head_take``.

A packet has ``num_sym`` x ``num_sc`` vectors, subcarrier index running fastest.
The packet stays active until its last vector is taken, and ``ctrl.vec_done`` is asserted in the cycle after that.
``head_take`` for the next packet comes at the earliest in the cycle after the last take, so at full rate there is no gap between packets.
The next packet is never taken while the active one still has vectors to take, whatever its path, drain or ``PRIOR`` setting.

Vectors
-------

A vector's path is the erasure path when its packet is a drain or has been hit by ABORT.DET, the DRSD path when the descriptor's ``mode`` is ``MODE_DRSD``, and the MMSE path otherwise.
A DRSD packet with ``pair`` set is a pair packet, and its DRSD vectors are pair vectors.
``s_axis_vec_tready`` is high when all of these hold, and it never depends on ``tvalid``:

* a packet is active and has vectors left,
* no vector was taken in the previous cycle, none in the previous ``VEC_PERIOD`` - 1 = 3 cycles when the last vector was a one-stream DRSD vector, and none in the previous ``PAIR_VEC_PERIOD`` - 1 = 7 cycles when it was a pair vector,
* the credit count is at least the record's beats (1 when ``rec_llrs`` is at most 40, else 2),
* the in-flight record counts of the paths other than the vector's own path are zero,
* for a DRSD vector, the DRSD records in flight, if any, are of the vector's own form,
* the packet has no ``PRIOR``, or its prior stream was cut short by an early ``tlast`` at a record already taken, or a prior record waits in the buffer.

MMSE and erasure vectors can therefore be taken every 2 cycles, one-stream DRSD vectors every 4 cycles and pair vectors every 8 cycles, also across back-to-back packets of one form.
The spacing applies to whatever vector comes next, so an erasure after a pair vector also waits 8 cycles.
A vector taken in cycle t gets the tag below.

.. list-table::
   :header-rows: 1

   * - tag field
     - value
   * - ``pkt_id``, ``num_streams``, ``qam``, ``llr_scale``
     - from the packet's descriptor
   * - ``sym``, ``sc``
     - symbol and subcarrier index of the vector
   * - ``first``, ``last``
     - first and last vector of the packet
   * - ``erasure``
     - 1 on the erasure path
   * - ``counter_hyp``
     - from the packet's descriptor
   * - ``pair``
     - 1 for every vector of a pair packet, erasures included
   * - ``rec_llrs``
     - ``rec_llr_count(qam, num_streams)``

MMSE and DRSD vectors read the state words of their subcarrier from the packet's bank, word 0 in cycle t + 1 and word 1 in cycle t + 2.
Half 0 with word 0 comes out in cycle t + 4 and half 1 with word 1 in cycle t + 5, both with the same ``y`` (the low ``NUM_RX`` antennas of ``tdata``) and tag.
MMSE vectors leave on ``det`` to the linear detector and DRSD vectors on ``drsd_det`` to the DRSD front end.
The two ports carry the same data, and only ``valid`` tells them apart.
``prior`` holds the vector's prior record on both halves (next section), and zero for a packet without ``PRIOR``.

Erasure vectors read nothing.
The erasure port carries half 0 in cycle t + 4 and half 1 in cycle t + 5, with every LLR zero, ``ill`` low and ``tag.erasure`` set.

``ctrl.bank_release`` is asserted with ``release_bank`` in cycle t + 2 of the packet's last vector, together with its word-1 read.
A drain never reads its bank and never asserts ``bank_release``.
DRSD vectors release the bank in the same way as MMSE vectors.

Priors
------

A packet with ``PRIOR`` takes one prior record per vector, in vector order, whatever its path, so drains and the vectors after an ABORT.DET hit take theirs as well.
A record has the beats of the vector's LLR record, one beat when ``rec_llrs`` is at most 40 and two otherwise, LLR n in lane n mod 40 of beat n div 40, with the streams in index order and 2c LLRs each.

The prior side follows the detection order on its own, one pass at a time.
It opens a pass with ``PRIOR`` when all of these hold in a cycle c:

* no pass is open on the prior side, or the open one takes its last beat in c,
* no pass opened ahead is still waiting for its ``head_take``,
* ``head_valid`` is high and ``head_desc.prior`` is set.

The opened pass is the head entry, which is either started by ``head_take`` in c or becomes the next packet.
Its records can therefore be buffered while the vectors of the packet before it are still taken, which keeps back-to-back packets with ``PRIOR`` at full rate.
Nothing further is opened until that entry's ``head_take``, and a packet without ``PRIOR`` at the head holds the prior side until it is started.

``s_axis_prior_tready`` is high from cycle c + 1 while the pass is open and one of these holds:

* the next beat is the second of a two-beat record,
* fewer than two whole records wait in the buffer.

It depends only on registers, never on ``tvalid`` or on the vector stream.
A record whose last beat is taken in cycle c can go with a vector taken in c + 1 or later, and the vector take frees its slot at the end of its cycle.
Two slots are enough for one beat per cycle with two-beat records at one vector every 2 cycles, and for any one-beat rate.
With both streams always valid the rates are therefore those of packets without ``PRIOR``: 2 cycles per MMSE or erasure vector and ``VEC_PERIOD`` cycles per DRSD vector, also across packets.
A slow prior stream only holds ``s_axis_vec_tready`` low, and once a vector is taken nothing on its way to the datapaths waits.

The record taken with a vector in cycle t is unpacked in t + 1 from its slot, which cannot be written again before t + 2, and held in two registers that put it on ``det.prior`` and ``drsd_det.prior`` in t + 4 and t + 5.
Slot j of stream s is LLR o_s + j of the record, with o_s the sum of 2c over the streams below s, for j below 2c_s.
The other slots and the streams at or above ``num_streams`` are zero, and -128 is passed on as -127, so the DRSD datapath never sees -128.

Prior framing
-------------

The prior side counts ``num_sym`` x ``num_sc`` records for the pass it has open, and checks ``tlast`` on each beat it takes.

* Early ``tlast``: a beat taken in cycle c with ``tlast`` that is not the pass's last beat by count closes the pass in c. The buffer entry it ends is marked as the pass's last. When it ends a whole record, the vector of that record gets it. When it is the first beat of a two-beat record, the entry is marked empty and that vector gets zero priors. The vector that takes the marked entry sets the packet's cut flag, and every later vector of the packet takes no entry and gets zero priors.
* Missing ``tlast``: when the pass's last beat by count is taken in cycle c without ``tlast``, the pass closes normally and from c + 1 every beat is taken and dropped, up to and including the next beat with ``tlast``. A pass can be opened meanwhile, and it takes beats from the beat after that ``tlast``.

In both cases ``ctrl.prior_frame_err`` is asserted in cycle c + 1 with ``prior_frame_err_id`` set to the pass's ID, when the pass has been started by ``head_take`` in c or before.
Job control marks the packet it last handed over, so the fault of a pass opened ahead is held and asserted in the cycle after that pass's ``head_take``.
Either way the pulse names the active packet, and it comes at the latest in the cycle of the packet's last vector take, so before its ``vec_done``.
A pass sets it at most once, because it is closed by either fault.

Credits and paths
-----------------

The credit count starts at ``CREDITS`` after reset.
A taken vector removes its record's beats, and every ``credit.beat_return`` pulse adds one.

The sequencer keeps an in-flight record count for each path (MMSE, DRSD, erasure).
A taken vector adds one to its own path, and every ``credit.rec_done`` pulse removes one from ``credit.rec_path``, which the LLR assembler sets from the port the record came in on.
Because a vector is only taken while the other paths have no record in flight, records reach the output buffer in the order their vectors were taken, whatever the latencies of the paths.
A path change therefore waits for the old path to empty.
This covers a change between packets and the change to erasures inside a packet hit by ABORT.DET.

The two DRSD forms have different latencies, so they are treated as separate paths as well.
The LLR assembler sets ``credit.rec_path`` from its port and cannot tell the forms apart, so the sequencer keeps one register with the form of the last DRSD vector taken.
While the DRSD count is not zero every DRSD record in flight is of that form, and a DRSD vector of the other form waits until the count is zero.
Without this wait a pair vector and a one-stream vector would meet in the SIC lanes and the minimum tracker, or the later record would overtake the earlier one.

The DRSD datapath is much longer than the MMSE one, so a change from DRSD to MMSE or to erasures costs about the DRSD latency in idle input cycles.
Back-to-back packets of one path keep their full rate.

A DRSD record has at most 24 LLRs (4 streams of 64-QAM) and always takes one beat.
At one vector every 4 cycles the 128 credits therefore cover a credit loop of about 512 cycles, which is far longer than the DRSD datapath.
L_drsd, the latency from ``drsd_det`` half 1 to the minimum tracker's half 1, is 200 cycles in the unit test's full-rate case.

ABORT.DET
---------

An ABORT.DET in cycle t hits when all of these hold:

* ``abort_id`` equals the active packet's ID,
* the packet is not a drain and has not been hit before,
* the packet still has at least one vector to take after any vector taken in cycle t.

Exactly one of ``abort_hit`` and ``abort_miss`` is asserted in cycle t + 1.
A vector taken in cycle t is detected normally, and every vector taken from cycle t + 1 on goes to the erasure path.
After a hit, ``bank_release`` is asserted in cycle t + 2, which is at or after the packet's last state read.
An abort of a packet that job control has not yet handed over with ``head_take``, or whose last vector has been taken, is a miss.

Framing
-------

``tlast`` of every taken vector is compared with the count.
On a mismatch ``ctrl.frame_err`` is asserted in cycle t + 1 with ``frame_err_id`` set to the packet ID, and nothing else changes.

Reset
-----

While ``rst_n`` is low ``s_axis_vec_tready`` and ``s_axis_prior_tready`` are low.
Reset drops the active packet, every vector in the pipeline and the counts, and the credit count returns to ``CREDITS``.
It also empties the prior buffer, drops a partly taken record and ends a discard after a missing ``tlast``.
No pass is open on the prior side in the first cycle after reset, so a prior beat offered then is not taken in that cycle.
It is taken from the cycle after a packet with ``PRIOR`` shows at the head of the detection order, which is the first beat of that packet's priors when the upstream restarted at a packet boundary.
The output buffer and job control must be reset with the sequencer.

Synthesis
---------

The prior path adds two record slots of 640 bits and two 640-bit stages of ``prior_rec_t`` to the large build, with the unpacking selector in front of the first stage.
``make synth-unit UNIT=gmd_det_seq`` gave these figures for the large build at the 2,780 ps clock, on commit d57f8aa with 128 credits.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells
     - 25,740
   * - registers
     - 4,215
   * - area
     - 3,359.7 um2
   * - worst setup slack, ideal clock
     - 1,205.5 ps
   * - period by the synthesis estimate of the layout
     - 704 ps

The longest path runs from the buffer's read pointer through the unpacking selector into ``prior_mid``.

Checks
------

The bound checker ``gmd_det_seq_chk`` asserts:

* the vector handshake (``tvalid`` and ``tdata`` held until taken) and ``tready`` low in reset,
* one output vector four cycles after each take, on exactly one port and on the path of the take, with half 1 in the cycle after half 0,
* no take in the ``VEC_PERIOD`` - 1 cycles after a DRSD take, and no DRSD half 0 in the ``VEC_PERIOD`` - 1 cycles after another,
* the word order of the reads and the abort answer,
* the credit range, at most one path with records in flight, a take only while the other paths are empty, and no ``rec_done`` on a path without a record in flight,
* no take in the ``PAIR_VEC_PERIOD`` - 1 cycles after a pair take and no DRSD half 0 in the 7 cycles after a pair half 0, ``tag.pair`` on the DRSD port equal to the form of the take, and a DRSD take of the other form only when the DRSD count that the checker keeps from takes and ``rec_done`` is zero,
* the prior handshake and ``tready`` low in reset,
* a take of a vector that needs priors only with a record in the buffer, and pops only with such takes,
* a record written only into a free slot, never into the slot popped in the same cycle, and ``tready`` high whenever the open pass has room,
* ``prior_frame_err_id`` equal to the active packet's ID,
* the priors on both halves at the output equal to the checker's own unpacking of the beats it saw taken, one record's worth per vector needing priors and stopping at a ``tlast``,
* per pass, the beats taken between its opening and its close equal ``num_sc`` x ``num_sym`` records when it ends by count, and fewer with ``tlast`` when it ends early.

Tests
-----

``dv/unit/det_seq`` runs the sequencer together with the state memory and the LLR assembler.
Python stand-ins play job control, the inverter, the linear detector with the demapper, and the DRSD datapath.
The MMSE stand-in returns each half L cycles after it was on ``det``, with LLRs that are a fixed function of the state word and ``y`` of the half.
The DRSD stand-in takes both halves, checks that word 1 follows word 0 in the next cycle, and returns the record's two halves a fixed latency later, with LLRs that depend on both words and ``y``.
The latency L_pair of pair vectors is set apart from L_drsd, and the stand-in fails when a record would leave no later than the record before it, which is what a change of form with records in flight would cause.
A wrong word, vector or path therefore shows up in the record.
Expected records are packed by the reference model's record packer, and every ``rec_done`` is compared with the path of its vector.
The tests run at 8/8, 4/4 and 2/2.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - result
   * - ``packets_in_order``
     - 48 random packets with mixed constellations and stream counts, random and long-held ``tready`` low, every record and every control event
     - passed
   * - ``drains_and_framing``
     - packets squashed while filling become drains, early and missing ``tlast``
     - passed
   * - ``abort_det_hits_and_misses``
     - hits in mid-packet, misses on another ID, on a drain, on a second abort and on the last vector
     - passed
   * - ``same_cycle_abort_on_last_vector``
     - an abort in the cycle of the last take misses and the vector is detected
     - passed
   * - ``full_rate_never_stalls``
     - four back-to-back 5-symbol packets of 1024-QAM on every stream with L = 114, the longest latency the credits cover, one take every 2 cycles and no output gap
     - passed
   * - ``reset_in_traffic``
     - reset in mid-packet, ``tready`` low in reset, a vector offered in the first cycle after reset
     - passed
   * - ``drsd_packets_in_order``
     - 16 random DRSD packets (1 to 4 streams, QPSK to 64-QAM) under random backpressure, both words of the subcarrier per vector, closest takes exactly 4 cycles apart, records on ``PATH_DRSD``
     - passed
   * - ``drsd_full_rate_never_stalls``
     - four back-to-back 5-symbol DRSD packets of 64-QAM on up to 4 streams with L_drsd = 200, one take and one output beat every 4 cycles
     - passed
   * - ``path_changes_keep_order``
     - MMSE, DRSD, MMSE, a DRSD drain, MMSE, a DRSD packet hit by ABORT.DET, DRSD and MMSE in turn with L = 8 and L_drsd = 70, every path change seen and waited for
     - passed
   * - ``drsd_abort_mid_packet``
     - ABORT.DET after 5 DRSD vectors with L_drsd = 90, the first erasure taken only after the DRSD records retired, bank release two cycles after the hit
     - passed
   * - ``reset_in_drsd_traffic``
     - reset with DRSD records in flight, ``tready`` low in reset, then an MMSE and a DRSD packet run normally
     - passed
   * - ``pair_full_rate_never_stalls``
     - four back-to-back 5-symbol pair packets of 64-QAM at 2 to 4 streams with L_drsd = 60 and L_pair = 90, one take and one output record every 8 cycles
     - passed
   * - ``pair_slower_form_changes``
     - 14 packets in turn (one-stream DRSD, pair, MMSE, a pair drain, a pair packet hit by ABORT.DET, three with ``PRIOR``) with L_drsd = 50 and L_pair = 80, every change between the forms, MMSE and erasures seen, and changes of form waited for
     - passed
   * - ``pair_faster_form_changes``
     - the same plan with L_drsd = 80 and L_pair = 45
     - passed
   * - ``pair_abort_mid_packet``
     - ABORT.DET after 5 pair vectors with L_pair = 90, the first erasure taken only after the pair records retired, then a one-stream DRSD packet
     - passed

Every test also checks that no vector is taken for one path while another path has records in flight, that no DRSD vector is taken while DRSD records of the other form are in flight, that no take comes sooner than 2 cycles (4 after a one-stream DRSD take, 8 after a pair take) after the last one, and that the beats in flight never exceed ``CREDITS``.

The prior tests drive ``s_axis_prior`` from a Python model of the upstream.
It builds each record from random LLRs (with -128 in some records and junk in the unused lanes), and its expected ``prior`` word per vector is built by walking the record's LLRs stream by stream.
Both halves on ``det`` or ``drsd_det`` are compared with it, every vector of a packet with ``PRIOR`` is checked to be taken after the last beat of its record, and every ``prior_frame_err`` is expected in the cycle after its faulty beat with the packet's ID.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - result
   * - ``prior_passes_random_gaps``
     - 24 MMSE and DRSD packets, 18 of them with ``PRIOR``, random gaps on both input streams and random backpressure
     - passed
   * - ``prior_full_rate_mmse``
     - four back-to-back 5-symbol packets with ``PRIOR``, 1024-QAM on every stream, L = 51 as in the MMSE datapath, one take every 2 cycles across the packets, no output gap, and at 8 streams (two-beat records) a prior beat in every cycle from the first take on
     - passed
   * - ``prior_full_rate_drsd``
     - four back-to-back DRSD packets with ``PRIOR`` and one-beat records, one take and one output record every 4 cycles
     - passed
   * - ``prior_drains_and_abort``
     - drains and packets hit by ABORT.DET on both paths, all with ``PRIOR``, take their records by count and the packets after them stay aligned
     - passed
   * - ``prior_tlast_faults``
     - early ``tlast`` on MMSE and DRSD packets, missing ``tlast`` with 1 to 3 extra records, packets with and without ``PRIOR`` after them, at 8 streams an early ``tlast`` on the first beat of a two-beat record, and an early and a missing ``tlast`` taken ahead behind long packets without ``PRIOR``, reported after their ``head_take``
     - passed
   * - ``prior_reset_partial_record``
     - reset with part of a prior record taken, ``tready`` low in reset and in the first cycle after it, then a packet with ``PRIOR`` aligned from its first beat
     - passed

