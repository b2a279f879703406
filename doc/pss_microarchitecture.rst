Payload signature scanner microarchitecture
===========================================

Every segment slot runs the same pipeline every cycle and nothing between the
bus and the result queue stalls. The units and the cycle in which each one's
outputs are valid, for a frame that closes in bus cycle c, are:

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
     - Outputs valid in
   * - ``gec_pss_ing``
     - Bus register, frame tracking per slot, the 15 preceding bytes of each segment, frame closing, table bank and epoch latched at SOP
     - c + 2
   * - ``gec_pss_cmp``
     - One per slot. 32 signatures at the 64 end positions of the segment, window masks, any-match vector and first match
     - c + 5
   * - ``gec_pss_acc``
     - Frame accumulation across slots and cycles, up to five results a cycle in order, signature counters
     - c + 7
   * - ``gec_pss_out``
     - Result queue with a flop head, stream packing, loss
     - c + 10 (``o_axis_tvalid``)
   * - ``gec_pss_tbl``
     - Active and shadow banks, commit and completion, epochs
     -
   * - ``gec_pss_csr``
     - AXI4-Lite slave, registers, statistics, interrupts
     -

The figures are ``ING_LAT``, ``CMP_LAT``, ``ACC_LAT`` and ``OUT_LAT`` in
``gec_pss_pkg`` and add up to ``LATENCY``.

Unit ports
----------

Types are those of ``gec_pss_pkg``. A per-slot port has ``SEG_NUM`` entries,
and a close port ``CLOSE_NUM`` entries in sequence order: entry 0 is the
frame that was open at the start of the bus cycle, and entry k + 1 the frame
that starts in slot k.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Port
     - Type
     - Meaning
   * - ``gec_pss_ing.o_slot``
     - ``pss_slot_t [SEG_NUM]``
     - Per slot: scan this segment, bank, segment index in the frame, valid bytes, 79-byte view (15 preceding bytes of the same frame, then the segment)
   * - ``gec_pss_ing.o_track``
     - ``pss_track_t [SEG_NUM]``
     - Per slot: scanned segment, first scanned segment of a frame, segment index
   * - ``gec_pss_ing.o_close``
     - ``pss_close_t [CLOSE_NUM]``
     - Frames closed in the bus cycle, with sequence number, handle, scanned length, epoch and flags
   * - ``gec_pss_ing.o_bank_busy``
     - ``logic [BANK_NUM]``
     - A frame seen by the ingress and not yet past its outputs uses the bank
   * - ``gec_pss_ing.o_bus_err``, ``o_discard``
     - counts
     - Events for the statistics
   * - ``gec_pss_ing.i_active_bank``, ``i_epoch``, ``i_scan_enable``
     - from ``gec_pss_tbl`` and ``gec_pss_csr``
     - Latched for a frame in the cycle its SOP leaves the bus register
   * - ``gec_pss_cmp.i_slot``, ``i_sig``
     - ``pss_slot_t``, ``pss_sig_t [BANK_NUM][SIG_NUM_MAX]``
     - One slot and both banks
   * - ``gec_pss_cmp.o_hit``
     - ``pss_hit_t``
     - Match vector and first match of the slot
   * - ``gec_pss_acc.i_hit``, ``i_track``, ``i_close``
     - as above
     - ``i_track`` and ``i_close`` are delayed by ``CMP_LAT`` inside the unit
   * - ``gec_pss_acc.o_push_num``, ``o_push_data``
     - count, ``pss_result_t [CLOSE_NUM]``
     - Results of the cycle packed from entry 0 in sequence order
   * - ``gec_pss_acc.o_sig_count``
     - ``[SIG_NUM][SIG_CNT_W]``
     - Signature counters, cleared by ``i_count_clear`` and ``i_count_clear_all``
   * - ``gec_pss_out.o_lost``
     - count
     - Results lost this cycle
   * - ``gec_pss_tbl.o_sig``
     - ``pss_sig_t [BANK_NUM][SIG_NUM]``
     - Both banks to every compare
   * - ``gec_pss_tbl.i_bank_busy``
     - from ``gec_pss_ing``
     - Extended by ``CMP_LAT`` cycles to decide completion

Commit timing
-------------

A commit accepted by ``gec_pss_csr`` in cycle a reaches ``gec_pss_tbl`` as a
pulse in cycle a + 1, and the active bank changes at the end of that cycle.
A frame whose SOP is on the bus in cycle s is in the bus register in cycle
s + 1, where the ingress latches the active bank, its epoch and
``SCAN_ENABLE``. A frame with SOP in cycle a therefore takes the old bank and
a frame with SOP in cycle a + 1 the new one. ``SCAN_ENABLE`` follows the
same path with the same delay.

Result queue
------------

``gec_pss_out`` registers the results of ``gec_pss_acc``, decides loss, and
keeps the results in a ``gec_out_rec`` record store built with five pushes,
four pops and eight banks. A stream register holds the beat on the port.

.. list-table::
   :header-rows: 1

   * - Part
     - Size
     - Row of position p
   * - Head
     - 8 banks x 2 rows of 128 bits, flops
     - (p / 8) mod 2
   * - Body
     - 8 ``gec_ram_1r1w`` banks x 128 rows of 128 bits
     - (p / 8) mod 128
   * - Stream register
     - 4 results
     -

Position p counts results kept since reset and sits in bank p mod 8, so the
five positions of one push and the four of one pop fall in different banks.
The window is the twelve positions from the oldest result held. A result
inside it is written into the head, and a later one into the body, from
which it is read as the window reaches it. The store holds 1,032 results,
the 1,024 positions of the body plus the window less one cycle of pops. In
the ASAP7 build each body bank is two ``fakeregfile_128x64`` macros, 16 in
all.

For a frame closed in bus cycle c the steps are:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - c + 7
     - ``gec_pss_acc`` presents the results of the cycle, packed in sequence order
   * - c + 8
     - Input register. Loss is decided and the kept results are pushed
   * - c + 9
     - The results are held in the head and counted. ``o_lost`` carries the losses of c + 8
   * - c + 10
     - The stream register presents the beat (``o_axis_tvalid``)

The stream register loads whenever it is empty or its beat is taken in the
cycle. It then takes up to four of the oldest results held at the start of
the cycle, so results pushed in a cycle wait at least until the next one.
While ``i_axis_tready`` is low the beat is held unchanged. A cycle with five
results leaves one of them for the next beat, and the backlog clears in the
first cycle that brings three or fewer.

Result k of a cycle, counted from zero in sequence order, is lost when the
results held at the start of the cycle plus k reach 1,032. Pops of the same
cycle are not counted, because the room is taken from registered counts. The
kept results are therefore always the first ones of the cycle.

Stall absorbed before loss
~~~~~~~~~~~~~~~~~~~~~~~~~~

A stall of N cycles has ``i_axis_tready`` low from cycle S to S + N - 1 with
traffic steady before it. Until then every beat is taken, so the store holds
only the results pushed in cycle S - 1. Nothing is popped from S to
S + N - 1, and pops resume at four a cycle in S + N. No result is lost
exactly when the results that reach the queue in the N + 2 cycles from
S - 1 to S + N number at most 1,032. From then on the pops keep up.

.. list-table::
   :header-rows: 1

   * - Traffic
     - Longest stall without loss
     - First stall that loses
   * - Four results every cycle
     - 256 cycles
     - 257 cycles (four results lost)
   * - 64-byte frames at 400GbE line rate, 25 results in every 14 cycles (1.786 a cycle)
     - 575 cycles at every phase of the frame pattern, 576 cycles at 12 of the 14 phases
     - 577 cycles at every phase

The unit testbench (``make -C dv/pss/unit/acc test``) runs each of these
stalls, the line-rate ones at all 14 phases, and finds the figures above.
