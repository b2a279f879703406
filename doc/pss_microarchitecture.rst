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
     - ``pss_slot_t``, ``pss_sig_t [BANK_NUM][SIG_NUM]``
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
