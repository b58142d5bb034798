Channel-state memory
====================

The channel-state memory ``gmd_state_mem`` holds the detection state of two packets, one per bank.
Preprocessing writes the filling bank through ``gmd_state_wr_if`` and the detection sequencer reads the draining bank through ``gmd_state_rd_if``.
Job control owns the bank states and tells the memory which bank to squash.

Each bank is ``WORD_W`` bits wide (``state_word_w(NUM_RX)``, 1,280 in the large build and 1,024 in the small one) and 2 ``MAX_SUBCARRIERS`` words deep.
Word ``word`` of subcarrier ``sc`` sits at address 2 sc + word.
Each bank is one ``gmd_ram_1p``, which tiles it onto the platform's one-port macros.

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
     - synchronous reset, active low, clears the request pipeline but not the RAM contents
   * - ``wr``
     - ``gmd_state_wr_if.dst``
     - state words from the inverter, one per valid cycle
   * - ``bank``
     - ``gmd_bank_if.mem``
     - bank states and squash from job control, retire events back
   * - ``rd``
     - ``gmd_state_rd_if.mem``
     - read requests from the detection sequencer and their responses

Parameters are ``NUM_RX``, ``NUM_STREAMS`` and ``MAX_SUBCARRIERS``.

Writes
------

A write presented in cycle t is registered and reaches the RAM in cycle t + 1.
It is dropped when ``bank.squash`` of its bank is set in cycle t, or when its bank is in the ``BANK_DRAINING`` state in cycle t.
A dropped write changes nothing in either bank.
The second case is a protocol fault that the checker reports, and the drop keeps the packet under detection intact.

Every word-1 write, written or dropped, makes one retire event in cycle t + 1.

.. list-table::
   :header-rows: 1

   * - signal
     - value in cycle t + 1
   * - ``retire``
     - 1 for one cycle
   * - ``retire_bank``
     - ``wr.bank`` of cycle t
   * - ``retire_last``
     - ``wr.last_sc`` of cycle t
   * - ``retire_ill``
     - ``wr.ill`` of cycle t
   * - ``retire_dropped``
     - ``bank.squash[wr.bank]`` of cycle t (a drop in a draining bank is not flagged)

A read request presented in the retire cycle or later returns the new word.
Word-0 writes make no event, and the memory does not check that word 0 came first.

Reads
-----

A read request presented in cycle t returns its word with ``rsp_valid`` in cycle t + 3 (``STATE_RD_LAT`` = 3).
One request can be presented every cycle, to either bank, and responses come back in request order.
``rsp_data`` is only meaningful while ``rsp_valid`` is high.
The three cycles are the request register, the RAM and the output register after the bank select.

Bank rules
----------

Job control and the sequencer must keep three rules, and the bound checker ``gmd_state_mem_chk`` asserts each of them:

* a write that is not dropped never targets a bank in the ``BANK_DRAINING`` state,
* a read never targets a bank in the ``BANK_FILLING`` state,
* a write that is not dropped and a read never reach the same bank in the same cycle.

Writes and reads are allowed in the ``BANK_READY`` and ``BANK_FREE`` states, because the state changes a cycle after the event that moves it.
If the third rule is broken anyway, the write wins and the read returns an undefined word.

Reset
-----

Reset drops the write and the read held in the request registers, and no retire event or response comes out of them.
The RAM keeps its contents, but no bank holds valid state after reset because job control frees both banks.

Tests
-----

``dv/unit/state_mem`` runs at 8 and 4 antennas with 16 subcarriers per bank.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - result
   * - ``random_fill_drain``
     - random fills, drains and squashes that keep the bank rules, every response against a Python copy of both banks, every retire event, and a reset in mid-traffic
     - passed
   * - ``first_cycle_after_reset``
     - a write held during reset is not taken, then taken in the first cycle after reset, retired and read back
     - passed

