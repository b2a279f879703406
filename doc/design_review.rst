Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who received only the requirements and the plan. Each finding below is a
concrete case that the unfixed plan gets wrong. The fix is part of the
specification, and the last column names the test or run that would fail on
the unfixed design. A second review of the plan added DR11 to DR15.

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
     - ``make synth`` at full size, not yet run for the parse lanes and the
       rules, which do not fit this machine flat (README, Known issues)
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
