Job control sits behind the APB4 slave.
Software writes a descriptor into staging registers and pushes it into an 8-deep descriptor queue.
Job control starts the packet at the head of the queue in a free bank, keeps every started packet in an 8-entry detection-order queue until its last LLR record reaches the output buffer, and then writes its outcome into an 8-deep completion queue that software reads and pops.
A packet pushed with ``KEEP`` keeps its bank after detection, so that later repasses detect the same channel state again with priors (below, "Retained chains and repasses").
Status bits are sticky and raise ``irq`` through an enable mask.

Every register is 32 bits wide at a word-aligned byte address.
``paddr[1:0]`` are ignored.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - contents
   * - 0x000
     - ``ID``
     - RO
     - 0x474D0102
     - block ID and version
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - build parameters
   * - 0x008
     - ``LEVELS``
     - RO
     - 0x00000000
     - queue levels and bank states
   * - 0x00C
     - ``CHAINS``
     - RO
     - 0x00000000
     - the two chain slots: name, open, released, end queued, bank
   * - 0x010
     - ``DESC0``
     - RW
     - 0x00000000
     - staging: packet ID, mode, pass flags, stream and antenna counts, LLR scale
   * - 0x014
     - ``DESC1``
     - RW
     - 0x00000000
     - staging: constellation code per stream, chain named by a repass
   * - 0x018
     - ``DESC2``
     - RW
     - 0x00000000
     - staging: subcarrier and symbol counts
   * - 0x01C
     - ``PUSH``
     - WO
     - none
     - any write validates the staged descriptor and pushes it
   * - 0x020
     - ``STATUS``
     - W1C
     - 0x00000000
     - sticky status
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - interrupt enable per status bit
   * - 0x028
     - ``FRAME_ID``
     - RO
     - 0x00000000
     - packet IDs of the last framing errors
   * - 0x030
     - ``REG_FLOOR``
     - RW
     - 0x00000400
     - regularization floor
   * - 0x034
     - ``CONFIG``
     - RW
     - 0x0000000A
     - ill-conditioning threshold
   * - 0x038
     - ``ABORT``
     - WO
     - none
     - abort one packet in one stage
   * - 0x03C
     - ``RELEASE``
     - WO
     - none
     - release one retained chain
   * - 0x040
     - ``CMPL0``
     - RO
     - 0x00000000
     - completion queue head: valid, packet ID, outcome, ill-conditioned count
   * - 0x044
     - ``CMPL1``
     - RO
     - 0x00000000
     - completion queue head: records
   * - 0x048
     - ``CMPL2``
     - RO
     - 0x00000000
     - completion queue head: erasure records
   * - 0x04C
     - ``CMPL_POP``
     - WO
     - none
     - any write pops the completion queue head

Bits not listed in the field tables below read as zero and ignore writes.

Fields
~~~~~~

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - contents
   * - ``ID``
     - 31:16
     - ``BLOCK``
     - 0x474D
   * - ``ID``
     - 15:8
     - ``MAJOR``
     - 1
   * - ``ID``
     - 7:0
     - ``MINOR``
     - 2
   * - ``BUILD``
     - 3:0
     - ``NUM_RX``
     - receive antennas of the build
   * - ``BUILD``
     - 7:4
     - ``NUM_STREAMS``
     - streams of the build
   * - ``BUILD``
     - 26:16
     - ``MAX_SUBCARRIERS``
     - subcarriers per packet of the build
   * - ``LEVELS``
     - 3:0
     - ``DESC_LEVEL``
     - descriptors in the descriptor queue, 0 to 8
   * - ``LEVELS``
     - 7:4
     - ``STARTED``
     - packets started and not completed, 0 to 8
   * - ``LEVELS``
     - 11:8
     - ``CMPL_LEVEL``
     - entries in the completion queue, 0 to 8
   * - ``LEVELS``
     - 17:16
     - ``BANK0``
     - state of bank 0 (0 free, 1 filling, 2 ready or retained, 3 draining)
   * - ``LEVELS``
     - 19:18
     - ``BANK1``
     - state of bank 1, same encoding
   * - ``LEVELS``
     - 21:20
     - ``SQUASH``
     - bit b is set while bank b drops its writes after an ABORT.PRE
   * - ``LEVELS``
     - 25:24
     - ``RETAINED``
     - bit b is set while bank b is retained (``BANK<b>`` then reads 2)
   * - ``CHAINS``
     - 16c + 7 : 16c
     - ``NAME<c>``
     - name of the chain in slot c, c = 0 or 1 (the ID of its first pass)
   * - ``CHAINS``
     - 16c + 8
     - ``OPEN<c>``
     - slot c holds an open chain
   * - ``CHAINS``
     - 16c + 9
     - ``RELEASED<c>``
     - the chain is released (by ``RELEASE``, an abort of its first pass or a drained end) and waits for its bank to be free of readers
   * - ``CHAINS``
     - 16c + 10
     - ``END<c>``
     - a pass of the chain without ``KEEP`` is queued, so no repass can join it
   * - ``CHAINS``
     - 16c + 11
     - ``BANK<c>``
     - bank of the chain, valid once its first pass has started
   * - ``CHAINS``
     - 16c + 12
     - ``STARTED<c>``
     - the chain's first pass has started, so ``BANK<c>`` is valid
   * - ``DESC0``
     - 7:0
     - ``PKT_ID``
     - packet ID
   * - ``DESC0``
     - 8
     - ``MODE``
     - 0 MMSE, 1 DRSD
   * - ``DESC0``
     - 9
     - ``COUNTER_HYP``
     - DRSD counter-hypotheses enabled
   * - ``DESC0``
     - 10
     - ``KEEP``
     - after the pass the bank is retained for repasses instead of being freed
   * - ``DESC0``
     - 11
     - ``PRIOR``
     - the pass takes one prior record per vector from ``s_axis_prior``
   * - ``DESC0``
     - 12
     - ``REPASS``
     - the pass is a detection-only repass of the chain named ``SOURCE_ID``
   * - ``DESC0``
     - 13
     - ``PAIR``
     - DRSD pair mode, two soft streams per rotation
   * - ``DESC0``
     - 19:16
     - ``STREAMS``
     - streams in the packet
   * - ``DESC0``
     - 23:20
     - ``ANTENNAS``
     - receive antennas in the packet
   * - ``DESC0``
     - 31:24
     - ``LLR_SCALE``
     - LLR scale, U4.4
   * - ``DESC1``
     - 3s + 2 : 3s
     - ``QAM<s>``
     - constellation code of stream s, s = 0 to 7 (0 none, 1 QPSK, 2 16-QAM, 3 64-QAM, 4 256-QAM, 5 1024-QAM)
   * - ``DESC1``
     - 31:24
     - ``SOURCE_ID``
     - with ``REPASS``, the name of the chain the pass detects again
   * - ``DESC2``
     - 10:0
     - ``SUBCARRIERS``
     - subcarriers in the packet
   * - ``DESC2``
     - 27:16
     - ``SYMBOLS``
     - OFDM symbols in the packet
   * - ``STATUS``, ``IRQ_ENABLE``
     - 0
     - ``DESC_ERR``
     - a pushed descriptor was illegal and dropped
   * - ``STATUS``, ``IRQ_ENABLE``
     - 1
     - ``OVERFLOW``
     - a legal descriptor was pushed into a full queue and dropped
   * - ``STATUS``, ``IRQ_ENABLE``
     - 2
     - ``ABORT_MISS``
     - an abort found no packet to act on
   * - ``STATUS``, ``IRQ_ENABLE``
     - 3
     - ``ABORTED``
     - an abort acted on a packet
   * - ``STATUS``, ``IRQ_ENABLE``
     - 4
     - ``CHAN_FRAME``
     - ``tlast`` of the channel stream was missing, early or late
   * - ``STATUS``, ``IRQ_ENABLE``
     - 5
     - ``VEC_FRAME``
     - ``tlast`` of the vector stream was missing, early or late
   * - ``STATUS``, ``IRQ_ENABLE``
     - 6
     - ``ILL``
     - a subcarrier was flagged ill-conditioned
   * - ``STATUS``, ``IRQ_ENABLE``
     - 7
     - ``CMPL_AVAIL``
     - the completion queue is not empty (a level in ``STATUS``, not sticky, not cleared by a write)
   * - ``STATUS``, ``IRQ_ENABLE``
     - 8
     - ``PRIOR_FRAME``
     - ``tlast`` of the prior stream was missing or early
   * - ``STATUS``, ``IRQ_ENABLE``
     - 9
     - ``CHAIN_ERR``
     - a push was refused by a chain rule (``DESC_ERR`` is set too)
   * - ``STATUS``, ``IRQ_ENABLE``
     - 10
     - ``RELEASED``
     - a ``RELEASE`` write acted on a chain (releases by aborts and drained ends set only ``CHAIN_CLOSED`` when the chain closes)
   * - ``STATUS``, ``IRQ_ENABLE``
     - 11
     - ``RELEASE_MISS``
     - a ``RELEASE`` write found no open chain that was not already released
   * - ``STATUS``, ``IRQ_ENABLE``
     - 12
     - ``CHAIN_CLOSED``
     - a chain closed and its name stopped being outstanding
   * - ``FRAME_ID``
     - 7:0
     - ``CHAN_ID``
     - packet ID of the last channel framing error
   * - ``FRAME_ID``
     - 15:8
     - ``VEC_ID``
     - packet ID of the last vector framing error
   * - ``FRAME_ID``
     - 23:16
     - ``PRIOR_ID``
     - packet ID of the last prior framing error
   * - ``REG_FLOOR``
     - 31:0
     - ``FLOOR``
     - regularization floor REG_FLOOR, U2.30 (reset value 2^-20)
   * - ``CONFIG``
     - 3:0
     - ``ILL_SHIFT``
     - threshold s of the ill-conditioning flag, which marks a subcarrier with a stream whose noise enhancement reaches 2^s (Interface, "Ill-conditioning flag")
   * - ``ABORT``
     - 7:0
     - ``PKT_ID``
     - packet to abort
   * - ``ABORT``
     - 8
     - ``STAGE``
     - 0 PRE (preprocessing), 1 DET (detection)
   * - ``RELEASE``
     - 7:0
     - ``CHAIN_ID``
     - name of the chain to release
   * - ``CMPL0``
     - 7:0
     - ``PKT_ID``
     - packet ID
   * - ``CMPL0``
     - 9:8
     - ``OUTCOME``
     - 0 OK, 1 ABORTED, 2 DRAINED
   * - ``CMPL0``
     - 10
     - ``RETAINED``
     - the pass had ``KEEP`` and left its chain open with the bank retained
   * - ``CMPL0``
     - 11
     - ``REPASS``
     - the pass was a repass
   * - ``CMPL0``
     - 12
     - ``PRIOR_FRAME``
     - the pass's prior stream had a missing or early ``tlast``
   * - ``CMPL0``
     - 26:16
     - ``ILL_COUNT``
     - subcarriers flagged ill-conditioned
   * - ``CMPL0``
     - 31
     - ``VALID``
     - the completion queue is not empty
   * - ``CMPL1``
     - 22:0
     - ``RECORDS``
     - LLR records of the packet
   * - ``CMPL2``
     - 22:0
     - ``ERASURES``
     - erasure records among them

``CMPL0`` to ``CMPL2`` read as zero while the completion queue is empty.
``REG_FLOOR`` and ``ILL_SHIFT`` are copied when a packet starts, so a write affects only packets started after it.

Bus behaviour
~~~~~~~~~~~~~

Every transfer completes with zero wait states.
``pready`` is low while ``rst_n`` is low and in the first cycle after it rises, and high otherwise.
A transfer whose setup phase falls in that first cycle is therefore not delayed.
A transfer to an address outside the map completes with ``pslverr`` high, reads zero and writes nothing.
Every mapped address completes without error.
Writes to RO registers are ignored, and WO registers read as zero.
``pprot`` is ignored.

A write to an RW register updates only the byte lanes whose ``pstrb`` bit is set.
A write to ``STATUS`` clears only bits that are one in ``pwdata`` within lanes whose ``pstrb`` bit is set.
``PUSH``, ``ABORT``, ``RELEASE`` and ``CMPL_POP`` act on every write whatever ``pstrb`` holds, and ``ABORT`` and ``RELEASE`` take all of ``pwdata``.

Reads return the registers as they are in the access cycle.
A write to an RW or W1C register takes effect at the end of its access cycle.
``PUSH``, ``ABORT``, ``RELEASE`` and ``CMPL_POP`` act in the cycle after the access cycle, which is before the next transfer can complete, so software always reads their effect.
The exception is the answer to an ABORT.DET passed to the detection sequencer, which sets ``ABORTED`` or ``ABORT_MISS`` in the second cycle after the access cycle.

Descriptors
~~~~~~~~~~~

A push takes the descriptor from ``DESC0`` to ``DESC2`` as they stand.
The staging registers keep their values, so software rewrites only the fields that change between packets.
The descriptor is dropped and ``DESC_ERR`` is set when any of the following holds:

* ``STREAMS`` is 0 or above the build's ``NUM_STREAMS``
* ``ANTENNAS`` is below ``STREAMS`` or above the build's ``NUM_RX``
* a stream s below ``STREAMS`` has ``QAM<s>`` outside 1 to 5
* ``SUBCARRIERS`` is 0 or above the build's ``MAX_SUBCARRIERS``
* ``SYMBOLS`` is 0
* ``MODE`` is DRSD and ``STREAMS`` is above 4
* ``MODE`` is DRSD and a stream s below ``STREAMS`` has ``QAM<s>`` above 3 (64-QAM)
* ``PKT_ID`` equals the ID of an outstanding packet, that is, one in the descriptor queue or one started and not yet completed
* ``PKT_ID`` equals the name of an open chain
* ``PRIOR`` is set and ``LLR_SCALE`` is 0
* ``PAIR`` is set and ``MODE`` is MMSE or ``STREAMS`` is below 2

A first pass (``REPASS`` clear) is also dropped when:

* ``KEEP`` is set and two chains are open
* two chains are open and neither has its end queued (``END``) or is released

A repass (``REPASS`` set) is checked only for ``PKT_ID``, ``SYMBOLS``, ``PRIOR`` and ``LLR_SCALE`` as above, and is also dropped when:

* ``SOURCE_ID`` names no open chain
* the chain named ``SOURCE_ID`` is released or has its end queued

A repass takes its mode, ``PAIR``, stream and antenna counts, constellations and subcarrier count from its chain, copied into its queue entry at the push, and ignores those fields of the staging registers.
Its own descriptor gives its packet ID, symbol count, LLR scale, ``COUNTER_HYP``, ``KEEP`` and ``PRIOR``.
A drop by one of the chain rules (the rules that name a chain, ``PKT_ID`` equal to an open chain's name among them, and the two rules for first passes) sets ``CHAIN_ERR`` as well as ``DESC_ERR``, also when another rule drops the descriptor too.
All rules are judged on the state at the start of the cycle in which the push acts, so a chain that closes in that cycle still counts as open.

Codes of streams at or above ``STREAMS`` are ignored, and so is ``COUNTER_HYP`` in MMSE mode.
A DRSD descriptor with 1 to 4 streams and QPSK, 16-QAM or 64-QAM on every used stream is accepted with ``COUNTER_HYP`` set or clear.
With ``PAIR`` set it needs 2 to 4 streams, in any mix of these constellations.
A legal descriptor pushed while the queue holds 8 is dropped and sets ``OVERFLOW``.
An illegal descriptor sets only ``DESC_ERR``, whatever the queue level.
A dropped descriptor claims no stream beats and never produces a completion.

Packet start
~~~~~~~~~~~~

A packet starts in a cycle in which all of these hold:

* the descriptor queue is not empty
* a bank is free
* channel ingest reports the packet's noise beat taken (``noise_ready``)
* packets started and not completed plus entries in the completion queue number fewer than 8

The packet takes bank 0 if it is free and bank 1 otherwise.
Its descriptor leaves the descriptor queue for the detection-order queue together with its bank, and the bank goes from free to filling.

A repass at the head of the descriptor queue starts in any cycle in which the last condition holds, without a bank or a noise beat: it leaves for the detection-order queue with its chain's bank.
Channel ingest never sees a repass, so the channel stream goes on with the next first pass.
Ingest receives the bank, ``REG_FLOOR`` and ``ILL_SHIFT`` with the start.
Because every started packet has a completion entry reserved, the completion queue never overflows, and packets wait to start (stalling the channel stream) while software leaves completions unread.

Banks and detection order
~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank moves through five states, which ``LEVELS`` shows.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - event
   * - free
     - filling
     - a packet starts in the bank
   * - filling
     - ready
     - the state memory retires the packet's last subcarrier (not dropped)
   * - ready
     - draining
     - the sequencer takes the packet, unless it is a drain
   * - draining
     - free
     - the sequencer releases the bank after the pass's last state read, or after an ABORT.DET that it hit, and the pass has no ``KEEP`` or its chain is released
   * - draining
     - retained
     - as above, but the pass has ``KEEP`` and its chain is not released
   * - retained
     - draining
     - the sequencer takes a repass of the chain, unless it is a drain
   * - retained
     - free
     - the chain is released (``RELEASE``, or a drained end)
   * - filling
     - free
     - an ABORT.PRE has squashed the packet (below)
   * - filling or ready
     - free
     - the packet was aborted by ABORT.DET before detection took it (below)

Detection takes packets strictly in start order, which is push order.
The packet at the head of the detection-order queue is offered to the sequencer with its descriptor, its bank and a drain flag.
It is ready to be taken when its bank is ready (a first pass), retained (a repass) or when it is a drain.
The sequencer takes the next packet only once the packet before it has all of its vectors.
A drain never reads its bank, and every one of its vectors yields an erasure record.

Retained chains and repasses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Iterative detection and decoding runs the detector again on a packet after the decoder has seen it.
The channel state of the packet stays in its bank, so a repass costs no preprocessing, and the upstream sends the received vectors again with the decoder's extrinsic LLRs as priors.

A first pass pushed with ``KEEP`` opens a chain in a free chain slot (slot 0 if it is free).
The chain is named by that pass's ID for its whole life, and its name counts as outstanding while the chain is open, so no packet and no other chain can take it.
The slot records the chain's shape (mode, ``PAIR``, stream and antenna counts, constellations, subcarrier count) at the push, and its bank when the first pass starts.
Each chain counts its queued passes (pushed and not yet taken by the sequencer) and its running passes (taken, not drained, and not yet released by the sequencer).

A repass names the chain in ``SOURCE_ID``.
It joins the chain at its push, and the chain's end is queued when a pass without ``KEEP`` joins, after which no repass can join.
Every pass is a packet of its own ID with its own records, completion entry and abort rules.

When the sequencer releases the bank after a pass's last state read (or after an ABORT.DET that it hit), the chain's running count falls by one, and then:

* a pass without ``KEEP`` closes the chain and frees the bank,
* otherwise, if the chain is released and no other pass of it runs, the chain closes and the bank is freed,
* otherwise a pass with ``KEEP`` leaves the bank retained.

A chain is released by a ``RELEASE`` write naming it, by an abort that acts on its first pass before the sequencer has taken it (ABORT.PRE, or ABORT.DET of a queued or waiting first pass), and by the sequencer taking a drained pass of the chain that has no ``KEEP``.
In the cycle the release acts, every queued pass of the chain becomes a drain and leaves the chain, its queued count becomes 0, and ``RELEASED<c>`` is set.
If no pass of the chain is running, the chain closes in that cycle, and a retained bank goes free in it.
If one is running, the chain closes and the bank goes free when that pass ends, and an ABORT.DET of the running pass then frees the bank rather than retaining it.
A first pass that is still filling or waiting follows the abort rules below, and its bank goes free as theirs does.
A release of a chain that is not open, or is already released, changes nothing but ``RELEASE_MISS``, and every release write sets exactly one of ``RELEASED`` and ``RELEASE_MISS``.

An ABORT.DET that marks a queued repass as a drain does not release its chain: the drain still belongs to the chain, and when the sequencer takes it, a drain without ``KEEP`` releases the chain as above, while one with ``KEEP`` leaves the chain as it was.
A drain takes its vectors, and with ``PRIOR`` its priors, by count from its own queue entry and returns erasure records.

``CHAIN_CLOSED`` is set in the cycle a chain closes.
A closed slot reads ``OPEN``, ``RELEASED``, ``END`` and ``STARTED`` as zero and keeps ``NAME`` and ``BANK`` of its last chain, and a chain that opens reads ``BANK`` as zero until its first pass starts.
A chain is closed by reset too, which frees both banks.

The head of the descriptor queue waits for a free bank when it is a first pass.
A chain whose bank is retained holds it until a later descriptor (a repass without ``KEEP``) or a release frees it, so the rules of the descriptor section refuse a first pass that could wait forever: with two chains open, a first pass is accepted only while one of them has its end queued or is released.
Both conditions are read from the chain slots, not from the history of pushes.
No bank is written while a pass reads it, and a retained bank is neither written nor read.

Completions
~~~~~~~~~~~

The LLR assembler reports every record that enters the output buffer with its packet ID and erasure flag.
Records arrive in start order, so they always belong to the oldest started packet.
Job control counts the records and erasure records of that packet.
At its last record it writes a completion entry into the completion queue and the packet stops being outstanding.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``PKT_ID``
     - the descriptor's packet ID
   * - ``OUTCOME``
     - ABORTED if any abort acted on the packet, DRAINED if a release of its chain made it a drain and no abort acted on it, OK otherwise
   * - ``RETAINED``
     - the pass had ``KEEP`` and its chain was open and not released when the sequencer released the bank after it
   * - ``REPASS``
     - the descriptor's ``REPASS``
   * - ``PRIOR_FRAME``
     - the pass's prior stream had a missing or early ``tlast``
   * - ``RECORDS``
     - every record of the packet, ``SUBCARRIERS`` x ``SYMBOLS``
   * - ``ERASURES``
     - erasure records among them
   * - ``ILL_COUNT``
     - subcarriers retired into the bank with the ill-conditioned flag, not counting dropped ones (0 for a repass, whose records carry the ``ill`` bits stored by the first pass)

``ILL_COUNT`` is exact for every packet that detection took as a normal packet.
For a packet aborted before detection took it, and for a first pass that a release turned into a drain, the count stops at its completion and covers only the subcarriers retired by then.
A drained repass counts 0.

Aborts
~~~~~~

A write to ``ABORT`` names a packet and a stage.
An abort acts on that packet only when it is in the named stage and has not been aborted before.
When it acts, ``ABORTED`` is set and the packet's outcome becomes ABORTED.
Otherwise it changes nothing but ``ABORT_MISS``.
Exactly one of the two bits is set by every abort write.

ABORT.PRE acts when the named packet is the one whose channel stream ingest is receiving, from its start up to ingest's last channel beat of the packet (``chan_done``).
Ingest discards the packet's remaining channel beats by count and drops the subcarriers it still buffers, and the bank drops the writes of the packet's subcarriers in flight.
Ingest still reports the packet's last channel beat (``chan_done``) when it discards it.
The bank stays filling while it drops writes.
It goes free once the packet's channel stream is complete, no subcarrier of the packet remains in flight (counted from ingest's issues and the state memory's retirements) and at least 16 cycles have passed since the abort.
The 16 cycles cover a subcarrier that had already left ingest's buffer when the abort arrived, so ingest must issue such a subcarrier within 16 cycles of the abort.
The packet stays in the detection order as a drain.

ABORT.DET acts in two ways.

* If the packet is in the descriptor queue or started and not yet taken by the sequencer, job control marks it as a drain. It is still preprocessed normally, so its channel stream is consumed, but its bank goes free when its last subcarrier retires (or at once if the bank is already ready) and is never read.
* If the sequencer has taken the packet and has not yet taken its last vector (``vec_done``), the abort is passed to the sequencer, which answers one cycle later. The vectors taken before it complete normally, and each remaining vector of the packet is taken and yields an erasure record. Once the packet's last vector has been taken the abort misses without reaching the sequencer.

A packet that is not outstanding, or that has completed, is never hit, so an abort with a stale ID always misses even when a later packet is being processed.

Passes of a chain follow the same rules, with these additions:

* ABORT.PRE of a repass always misses, because a repass has no channel stream.
* An abort that acts on a chain's first pass before the sequencer takes it releases the chain (section "Retained chains and repasses").
* ABORT.DET of a queued or waiting repass makes it a drain of its chain without releasing the chain.
* ABORT.DET of a running pass ends it as any detection, and the bank then follows the pass's ``KEEP`` unless the chain is released.
* An abort names a packet, never a chain: the chain's name is the first pass's ID, so an abort with that ID acts on the first pass only while the first pass is outstanding.

Status and interrupt
~~~~~~~~~~~~~~~~~~~~

``STATUS`` bits 0 to 6 are set by their events and stay set until software writes one to them.
``CMPL_AVAIL`` follows the completion queue.
``CHAN_FRAME``, ``VEC_FRAME`` and ``PRIOR_FRAME`` also load the packet ID into their field of ``FRAME_ID``, which keeps the last ID of each stream.
``ILL`` is set by every subcarrier retired with the ill-conditioned flag and not dropped.

``irq`` is high while any bit of ``STATUS`` is set together with its bit in ``IRQ_ENABLE``.
It is a level, so a handler clears the status bits it served, or pops the completion queue empty, before it returns.

Driver sequences
~~~~~~~~~~~~~~~~

To submit a packet:

#. Read ``LEVELS`` and wait while ``DESC_LEVEL`` is 8.
#. Write ``DESC0``, ``DESC1`` and ``DESC2`` (only those that change).
#. Write ``PUSH``.
#. Read ``STATUS``. If ``DESC_ERR`` or ``OVERFLOW`` is set, the packet was not taken and its upstream must not send it. Write one to the bit to clear it.

To collect completions, enable ``CMPL_AVAIL`` in ``IRQ_ENABLE`` or poll ``CMPL0``, then repeat while ``CMPL0.VALID`` is set:

#. Read ``CMPL0``, ``CMPL1`` and ``CMPL2``.
#. Write ``CMPL_POP``.

To abort a packet, write ``ABORT`` with its ID and stage, read ``STATUS`` and check ``ABORTED`` or ``ABORT_MISS``, and clear the bit that is set.

To detect a packet again with priors:

#. Push the first pass with ``KEEP`` and send its channel and vector streams.
#. Decode its records and quantize the decoder's extrinsic LLRs at the pass's LLR scale.
#. Push a repass with ``REPASS``, ``SOURCE_ID`` the first pass's ID, a new ``PKT_ID`` and ``PRIOR``, with ``KEEP`` set if a further repass follows, and send the vectors again with the priors on ``s_axis_prior``.
#. The last repass has ``KEEP`` clear, and the chain closes after it. To end a chain early, write ``RELEASE`` with its name.

Keep at most one chain open without its end queued while first passes are pushed, so that the deadlock rule never refuses them.

Requests in the same cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~

"The cycle" of a push, abort or pop below is the cycle in which it acts, one after its access cycle.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - push and packet start
     - Both happen. A push to a full queue from which a packet starts in the same cycle is accepted.
   * - push and the completion of the packet with the same ID
     - The completing packet still counts as outstanding, so the push is a descriptor error.
   * - push and an abort
     - Cannot meet, because both are APB writes and act in different cycles.
   * - a status event and a write of one to the same bit
     - The bit stays set.
   * - a read of ``CMPL0`` to ``CMPL2`` and a completion entering the queue
     - The read returns the queue as it was before the entry, so an empty queue reads ``VALID`` = 0.
   * - ``CMPL_POP`` and a completion entering the queue
     - Both happen.
   * - ``CMPL_POP`` on an empty queue
     - Ignored.
   * - ABORT.PRE and the packet's last channel beat (``chan_done``)
     - The abort misses, because the channel input is complete.
   * - ABORT.PRE and the start of the named packet
     - The abort misses, because the packet is not yet filling.
   * - ABORT.DET and the sequencer taking the named packet
     - The abort acts in job control and the packet is taken as a drain.
   * - ABORT.DET and the packet's last vector being taken
     - The abort misses, in the cycle the last vector is taken and in the next one (``vec_done``).
   * - ABORT.DET marking a packet and its last subcarrier retiring
     - The bank goes free.
   * - framing errors on two or three streams
     - Every bit is set and every ID is loaded.
   * - push and a release, or a release and an abort
     - Cannot meet, because all are APB writes and act in different cycles.
   * - push of a repass and its chain closing
     - The chain counts as open with its end queued or released, so the repass is dropped with ``CHAIN_ERR``.
   * - push of a first pass and a chain closing
     - The closing chain still counts as open, so the first pass is judged with both chains open.
   * - push of a first pass and a repass without ``KEEP`` starting
     - The chain's end was queued at that repass's push, so the first pass is judged as before.
   * - release and the sequencer taking a queued pass of the chain
     - The pass is taken as a drain.
   * - release and a repass of the chain starting from the descriptor queue
     - The repass enters the detection order as a drain.
   * - release and the sequencer releasing the bank after a pass of the chain
     - The running count falls and the release acts, so the bank goes free when no other pass runs.
   * - release and the chain's first pass starting
     - The first pass starts as a drain, and its bank goes free when its last subcarrier retires.
   * - release and the chain's first pass retiring its last subcarrier
     - The bank goes free.
   * - an ABORT.DET answer and a release of the chain of the hit pass
     - Cannot meet, because the answer comes in the second cycle after the abort's access cycle, a release acts in the cycle after its own, and two access cycles are at least two cycles apart. A release that acts while the hit pass still runs frees the bank when the hit pass's bank release comes.
   * - the sequencer taking a drained end and releasing the bank after the pass before it
     - Both happen. The bank goes free, and the pass before it completes with ``RETAINED`` clear.
   * - an ill-conditioned retire and the completion of a packet aborted before detection
     - The retire is counted in ``STATUS.ILL`` but not in the completion entry.

Reset
~~~~~

``rst_n`` empties the descriptor, detection-order and completion queues, frees both banks, closes both chain slots, clears ``STATUS`` and returns every register to the reset value in the map.
The staging registers are cleared too.
Packets that were outstanding at reset produce no completion.
