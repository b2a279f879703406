Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who received only the requirements and the plan. Each finding below is a
concrete case that the unfixed plan gets wrong. The fix is part of the
specification, and the last column names the test or run that would fail on
the unfixed design. A second review of the plan added DR11 to DR15. A review
of the move of the output record FIFO into RAM, made before its RTL, added
DR16 to DR21. DR22 came from a directed test of the bus error rule on the
complete design.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR1
     - A counter read-and-clear token between two hits on one rule read the
       RAM before the first hit's write-back, and that write-back then
       overwrote the clear.
     - high
     - Counter tokens use the update queue and the read-modify-write
       pipeline, read through the forwarding path and write back like an
       update.
     - ``counters`` top-level test, ``dv/unit/act`` hit, token, hit at spacings 0 to 4 in one lane and across lanes, Murphi ``gec_cnt``
   * - DR2
     - A 9,000-byte frame reached the counters before its EOP, so its byte
       count was unknown.
     - high
     - Counters are updated at release from the record length, in release
       order.
     - ``jumbo`` top-level test (6,000 to 9,600-byte and oversize frames at line rate)
   * - DR3
     - A frame lost at a full record FIFO left its result in the result
       FIFO, and every later descriptor joined the previous frame's result.
     - high
     - The outcome is decided once at release and a result is pushed only
       with its record. The join compares low sequence bits in an assertion.
     - ``backpressure`` and ``dflt_stall`` top-level tests to demotion and loss, join assertions in ``gec_out``
   * - DR4
     - One passed flag per stage could not order the two microcode read
       points of a stage, so a frame next to a microcode write token read
       the wrong word.
     - medium
     - ``gec_ptb`` compares the token position with each of the 21 read
       points of a lane and serves passed points from the shadow entry.
     - ``inband`` top-level test, ``dv/unit/prs`` writes with a frame in every stage, Murphi ``gec_lane``
   * - DR5
     - The host staged the next rule while a rule command was in flight and
       the committed rule mixed the two.
     - medium
     - Acceptance copies DATA into a holding register, and read data returns
       into a separate RDATA buffer.
     - ``stage_next`` top-level test, Murphi ``gec_cmd``
   * - DR6
     - The parse stage did not fit 3.0 ns with TCAM compare, priority select
       and microcode read in one cycle.
     - high
     - Three cycles per stage: shifter and microcode read, extraction with
       scale multiply and TCAM compare, priority select with bias and cursor
       add.
     - ``make synth-gec_parse`` at full size (two ten-stage lanes with
       ``gec_ptb``, hierarchical), worst setup slack at the slow corner in
       the README
   * - DR7
     - With two valid bitmaps for three stores, a hit in lane 0 marked a
       counter valid that lane 1's bank had never written.
     - high
     - Three bitmaps: actions and one per counter bank.
     - ``cnt_reset`` top-level test from random initial state, ``dv/unit/act``
   * - DR8
     - Behavioral RAMs and large indexed arrays would be refused by the flow
       as inferred memories over 4,096 bits.
     - medium
     - Actions and counters sit behind ``gec_ram_sp`` and ``gec_ram_1r1w``,
       every other array is packed per-entry registers.
     - ``make elab``
   * - DR9
     - A banked one-read one-write record store could not take four SOP
       writes, four EOP writes and four release reads in one cycle.
     - medium
     - The record store is flops and lengths are read only at release.
     - ``burst4`` top-level test, ``dv/unit/ing`` four frames in one cycle
   * - DR10
     - AH was given the IPv6 extension rule of scale 8, putting the cursor
       16 bytes into TCP.
     - low
     - AH uses scale 4 and bias 8.
     - ``std_stacks`` top-level test (IPv6, AH, TCP), checked against tshark
   * - DR11
     - Frames on both sides of a default-action or counter token were
       released in one cycle, so the later frame took the old default or
       was counted before a clear.
     - high
     - Release groups are split at the token's sequence position.
     - ``dflt_split`` top-level test, ``dv/unit/out``
   * - DR12
     - A bypassed or demoted frame waiting in the record FIFO during a stall
       took a default action written after its release.
     - high
     - The default action is selected at release and stored with the
       record.
     - ``dflt_stall`` top-level test, ``dv/unit/out``
   * - DR13
     - A length or next-protocol byte past the end of a short frame was read
       from stale window bytes, so the same frame gave different
       descriptors.
     - high
     - Every used key and length byte is checked against the captured
       length first, raising truncation or window overrun.
     - ``tcp_doff`` top-level test, ``dv/unit/prs``
   * - DR14
     - The IPv6 Fragment header was given scale 8 and bias 8, so a non-zero
       reserved byte moved the cursor past the upper-layer header.
     - medium
     - The Fragment header has the constant length 8.
     - ``frag_rsvd`` and ``std_stacks`` top-level tests
   * - DR15
     - Criteria had no valid bit, so a criterion left from before a reset
       matched a rule written after it.
     - high
     - Each criterion has a valid bit, cleared by reset and part of the
       match, and an invalid criterion reads as zero.
     - ``crit_unwritten`` top-level test
   * - DR16
     - A record was placed in the flop head only while the RAM body was
       empty. After a four-cycle stall at line rate one record spilled into
       the body, every later release followed it there, and every later
       descriptor came out at t + 74.
     - high
     - Records are placed by position. A release within twelve positions of
       the oldest record goes into the head, and a body record is read in
       the cycle its position enters that window, so it is in the head
       before it is among the four oldest.
     - ``stall_short`` top-level test, ``line_rate_stall`` and
       ``handover_levels`` in ``dv/unit/out``, load assertion in
       ``gec_out_rec``
   * - DR17
     - A RAM read rule that ignored the pops of the same cycle drained at
       8/3 records a cycle and, after a full stall with one beat taken,
       lost the frames of the wrong cycle.
     - medium
     - RAM reads follow the window of DR16. Loss is decided on the count
       held at the start of the cycle, as the specification words it.
     - ``stall_beat`` top-level test, ``loss_sequence`` in ``dv/unit/out``
   * - DR18
     - A consumer stall longer than the record store loses frames, which
       then get no descriptor, and no finite store avoids this because
       nothing can push back on the MAC.
     - medium
     - The specification states the stall within which every frame gets one
       descriptor (about 576 cycles at 64-byte line rate, 258 at four
       frames a cycle) and counts the loss beyond it.
     - ``stall_edge`` and ``stall_loss`` top-level tests,
       ``stall_recovery`` in ``dv/unit/out``
   * - DR19
     - A reset during a drain left RAM reads in flight, which would write
       stale records into the emptied head.
     - low
     - The read-in-flight bits are reset, and no read is issued in reset.
     - ``reset_drain`` top-level test, ``reset_mid_drain`` in
       ``dv/unit/out``
   * - DR20
     - The documents still described a 128-entry record FIFO in flops and
       did not say that no RAM row is read and written in one cycle.
     - low
     - The output section, the unit contract and the storage table give the
       new store, and each bank asserts that no row is read and written in
       one cycle.
     - Bank assertions in ``gec_out_rec``, run by every test of
       ``gec_out``
   * - DR21
     - With 1,032 records held, neighbouring classified frames can be about
       1,000 sequence numbers apart, so a join check on 8 sequence bits
       could miss a slipped result pointer.
     - low
     - The join check compares the whole 16-bit sequence number.
     - Join assertion in ``gec_out``, ``backpressure`` and ``stall_beat``
       top-level tests
   * - DR22
     - A frame opened in segment 3 was closed by the SOP in segment 0 of the
       next cycle, which started four single-segment frames, so five frames
       had one ready time. The specification allowed at most four, and
       release takes four a cycle, so the fifth frame could not be released
       at t + 70.
     - low
     - No RTL change, because no frame is lost or reordered. The
       specification states the case, releases a frame at t + 71 when four
       earlier frames are released at t + 70, and bounds the delay to one
       cycle. The reference model releases at most four frames a cycle.
     - ``ready_five`` top-level test (small, full), with a ready consumer,
       random ``tready`` and stalls to demotion

Payload signature scanner
-------------------------

The scanner's plan was reviewed in the same way before its RTL was written.
The fixes are part of the scanner's specification and its microarchitecture
document.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - PS1
     - Frame F0 opened with an SOP in segment 3 and had no EOP. The next
       cycle carried four single-segment frames, and the SOP in segment 0
       closed F0 by a bus-rule error, so five results formed in one cycle
       while the accumulator, counters and queue took four. One result was
       lost with the consumer ready.
     - high
     - The accumulator, the counters, the statistics and the queue take five
       results a cycle in order. The queue has eight RAM banks and pops four
       a beat. The closed frame's latency counts from its closing cycle, and
       the one-cycle slip of later results after a five-result cycle is
       stated.
     - ``ps1_five`` top-level test, repeated and under backpressure,
       ``dv/pss/unit/acc`` and ``dv/pss/unit/ing`` five-close cycles,
       record store proof at five pushes and four pops
   * - PS2
     - A 9,600-byte frame on bank A was open across a commit and ended in
       segment 0 of the cycle in which three short frames on bank B ended.
       With one epoch advanced at completion, all four results carried the
       same epoch although two tables were used.
     - high
     - Each bank has its own epoch. At the switch the new bank's epoch is
       the old one's plus one, and each result carries its own bank's
       epoch.
     - ``ps2_epoch`` top-level test, ``dv/pss/unit/tbl`` epoch and copy
       checks
   * - PS3
     - A commit was accepted while a frame was open and the MAC then sent
       nothing. The frame never closed, so every later shadow write and
       commit was refused until reset.
     - high
     - A frame is closed for scanning at EOP, at its 16,384th byte, 128
       cycles after its SOP, or by an SOP while open. Time-out and oversize
       are flagged and later segments ignored, so a commit completes within
       140 cycles.
     - ``ps3_timeout`` top-level test, assertion ``a_pending_bound`` in
       ``gec_pss_tbl``
   * - PS4
     - A 20,000-byte frame held a 4-byte signature at bytes 17,000 to
       17,003 with window 0 to 16,383. With the segment offset saturated at
       16,383 the end-position bound allowed only positions 0 to 3 of that
       segment, and the match was missed.
     - medium
     - Only the first 16,384 bytes of a frame are scanned, so no offset
       saturates, and the result flags oversize.
     - ``ps4_window`` top-level test (a signature ending at byte 16,383,
       one crossing it, a 20,000-byte frame), ``dv/pss/unit/cmp`` window
       edges at every segment offset
