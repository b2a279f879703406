Payload signature scanner interface specification
=================================================

The payload signature scanner looks for up to 32 programmable byte
signatures at every byte offset of the first 16,384 bytes of every frame on
one 400GbE port. It takes the same 2,048-bit segmented MAC bus as the
classifier and gives every frame exactly one 128-bit result on an
AXI4-Stream port, in arrival order, a fixed 10 cycles after the bus cycle
that closes the frame. The signature table is written through AXI4-Lite into
a shadow bank and committed between frames, so that every frame is scanned
entirely with one table version. The block stands alone. Its top level is
``gec_pss_top`` and its file list is ``rtl/gec_pss.f``.

The block has one clock (``i_clk``) and one synchronous active-low reset
(``i_rst_n``). Cycle numbers below count clock cycles, and an input sampled
at the rising edge that ends cycle c is said to be on the port in cycle c.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 14 50

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_seg_valid``
     - in
     - 4
     - Segment k carries frame bytes
   * - ``i_seg_data``
     - in
     - 4 x 512
     - Segment data, byte j of segment k is bits ``512k + 8j + 7`` to ``512k + 8j``
   * - ``i_seg_sop``
     - in
     - 4
     - Segment k holds the first byte of a frame at its byte 0
   * - ``i_seg_eop``
     - in
     - 4
     - Segment k holds the last byte of a frame
   * - ``i_seg_empty``
     - in
     - 4 x 6
     - Unused bytes at the end of an EOP segment (0 to 63), valid with EOP
   * - ``i_seg_err``
     - in
     - 4
     - MAC error for the frame, valid with EOP
   * - ``i_seg_handle``
     - in
     - 4 x 16
     - Buffer handle of the frame, valid with SOP
   * - ``o_axis_tvalid``
     - out
     - 1
     - Result beat valid
   * - ``i_axis_tready``
     - in
     - 1
     - Consumer ready
   * - ``o_axis_tdata``
     - out
     - 512
     - Four result slots, slot i in bits ``128i + 127`` to ``128i``
   * - ``o_axis_tkeep``
     - out
     - 64
     - 16 bytes per valid slot
   * - ``o_axis_tlast``
     - out
     - 1
     - High on every beat
   * - ``i_axil_awvalid`` ``o_axil_awready`` ``i_axil_awaddr``
     -
     - 12
     - AXI4-Lite write address
   * - ``i_axil_wvalid`` ``o_axil_wready`` ``i_axil_wdata`` ``i_axil_wstrb``
     -
     - 32, 4
     - AXI4-Lite write data
   * - ``o_axil_bvalid`` ``i_axil_bready`` ``o_axil_bresp``
     -
     - 2
     - AXI4-Lite write response
   * - ``i_axil_arvalid`` ``o_axil_arready`` ``i_axil_araddr``
     -
     - 12
     - AXI4-Lite read address
   * - ``o_axil_rvalid`` ``i_axil_rready`` ``o_axil_rdata`` ``o_axil_rresp``
     -
     - 32, 2
     - AXI4-Lite read data
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, any enabled status bit set

All outputs are driven from flops. The AXI4-Lite ready and valid outputs,
``o_axis_tvalid`` and ``o_irq`` are also gated by ``i_rst_n``, so that they
are low in every cycle of reset, the first included.

Ingress bus
-----------

The bus follows the classifier's rules. The MAC delivers four 64-byte
segments per cycle and segment 0 carries the earliest bytes. A frame starts
at byte 0 of a segment and occupies whole segments, the last one shortened
by ``i_seg_empty``. A segment holds at most one frame, so up to four frames
can start in one cycle. The segments of one frame follow each other in bus
order, with invalid segments and idle cycles allowed between them. Nothing
can push back on the MAC.

Every frame gets a 16-bit sequence number at its SOP, one more than the
previous frame's in bus order, counting from zero after reset and wrapping.
A frame *arrives* in the cycle of its SOP. Its handle is taken from the SOP
segment and its MAC error from the EOP segment.

Signatures
----------

A signature is 1 to 16 bytes long. Each byte has a value and a mask, and a
mask bit of one compares that bit. A signature also has an enable bit, a
case-insensitive flag and an offset window ``[start, end]`` of two 14-bit
frame offsets. The bytes are stored right-aligned: byte slot 15 holds the
signature's last byte and a signature of length n uses slots ``16 - n`` to
15. Slots below ``16 - n`` are ignored whatever their mask.

A signature of length n matches a frame when the frame has an occurrence of
it at some start offset Q (frame byte offsets count from zero at the SOP
segment's byte 0) with all of these true:

- ``start <= Q <= end``
- ``Q + n <= S``, where S is the frame's scanned length
- for every used slot i, with frame byte ``b = frame[Q + i - (16 - n)]``,
  ``((f(b) ^ f(value[i])) & mask[i]) == 0``

For a signature without the case-insensitive flag f is the identity. With
the flag, f maps the ASCII capitals ``A`` to ``Z`` (0x41 to 0x5A) to the
corresponding small letters and leaves every other byte unchanged, so a
letter matches either case of the signature's letter and ``@`` never
matches a back quote. A disabled signature never matches.

The scanned part of a frame is its first 16,384 bytes, or fewer bytes when
the frame closes earlier (see Closing a frame). An occurrence never extends
into bytes that were not scanned and never into another frame. Occurrences
may cross segment boundaries, cycle boundaries and idle gaps inside a frame.
A frame shorter than a signature never matches it.

The match is found at its *end offset* ``E = Q + n - 1``. The *first match*
of a frame is the occurrence of any enabled, matching signature with the
smallest end offset, and among signatures that end at that offset the one
with the lowest index.

Closing a frame
---------------

A frame is closed for scanning by the first of these events. Events are
taken in bus order, and a time-out counts at the start of its cycle, ahead
of every segment of that cycle. An oversize close in one segment and an SOP
in a later segment of the same cycle therefore give an oversize result, and
the SOP then counts as a bus-rule error as described below.

.. list-table::
   :header-rows: 1

   * - Event
     - Closing cycle and scanned length
     - Result flags
   * - Time-out: no EOP in the 128 cycles from the SOP cycle s to s + 127
     - Cycle s + 128. The scanned length is the bytes received up to s + 127,
       and segments of the frame in cycle s + 128 or later are ignored
     - ``timeout``
   * - SOP in a later segment while the frame is open
     - The cycle of that SOP. The scanned length is the bytes received, and
       the new frame starts at that segment
     - ``bus_err``
   * - The segment that carries frame byte 16,383 without EOP
     - The cycle of that segment. The scanned length is 16,384 and later
       segments of the frame, its EOP included, are ignored
     - ``oversize``
   * - EOP
     - The cycle of the EOP segment. The scanned length is the frame length
     - ``mac_err`` from ``i_seg_err``

A frame of exactly 16,384 bytes closes at its EOP and is not oversize. An
oversize or timed-out frame carries no MAC error. Ignored segments are not
counted as discards. An SOP that arrives while the previous frame is closed
for scanning but has had no EOP (after an oversize or a time-out close)
starts the new frame and counts a bus-rule error in ``STAT_BUS_ERR`` and
``IRQ_BUS_ERR``, but forms no second result for the old frame.

A valid segment without SOP while no frame is open, and not belonging to an
oversize or timed-out frame, is discarded, counted in ``STAT_DISCARD`` and
sets ``IRQ_DISCARD``. So is every segment that continues a frame whose SOP
came before the end of reset.

Results
-------

Each frame's result is presented on the stream in cycle c + 10, where c is
its closing cycle, when the consumer has been ready and the result queue
was empty. Latency is measured from the closing cycle to the first cycle in
which ``o_axis_tvalid`` is high with that result in a slot, and it is exactly
10 cycles for every frame on a bus that keeps its rules.

Up to four results form in one cycle on a legal bus. A fifth forms when an
SOP in segment 0 closes the open frame by a bus-rule error in a cycle that
also carries four single-segment frames. All five are kept in order. The
stream carries four results a beat, so after a cycle with five results the
later results may leave one cycle late until a cycle in which three or fewer
results form.

A beat carries one to four results in slots 0 upwards. ``o_axis_tkeep`` has
16 ones for each valid slot and zeros above. Results leave in sequence
order. ``o_axis_tlast`` is high on every beat. ``o_axis_tdata`` and
``o_axis_tkeep`` hold their values while ``o_axis_tvalid`` is high and
``i_axis_tready`` low.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - seq
     - Sequence number
   * - 31:16
     - handle
     - Buffer handle from the SOP segment
   * - 46:32
     - length
     - Scanned length in bytes, 1 to 16,384
   * - 47
     - found
     - The frame has a first match
   * - 79:48
     - match
     - Bit i set when signature i matches the frame
   * - 84:80
     - first_sig
     - Signature of the first match, zero when found is clear
   * - 87:85
     - reserved
     - Zero
   * - 101:88
     - first_end
     - End offset of the first match, zero when found is clear
   * - 103:102
     - reserved
     - Zero
   * - 111:104
     - epoch
     - Epoch of the table bank that scanned the frame
   * - 112
     - mac_err
     - MAC error at EOP
   * - 113
     - bus_err
     - Closed by an SOP while open
   * - 114
     - oversize
     - Closed at byte 16,383
   * - 115
     - timeout
     - Closed 128 cycles after its SOP
   * - 116
     - scanned
     - ``SCAN_ENABLE`` was set for the frame
   * - 127:117
     - reserved
     - Zero

A frame that arrives while ``SCAN_ENABLE`` is clear still gets a result,
with ``scanned``, ``found``, ``match``, ``first_sig`` and ``first_end`` zero.

Result queue and loss
---------------------

Results wait in a queue of 1,024 entries in RAM behind a small flop head.
A result that finds the queue full is lost. It is counted in ``STAT_LOST``
and sets ``IRQ_LOST``, and later results still leave in order. Results that
form in one cycle are decided in sequence order, each seeing the space left
by the earlier ones. The queue holds 1,032 results. A stall of N cycles
(``i_axis_tready`` low from cycle S to S + N - 1 after steady traffic) loses
no result exactly when at most 1,032 results form in the N + 2 cycles from
S - 1 to S + N. At four results a cycle that is a stall of 256 cycles, and
257 cycles lose four results. At 64-byte line rate (25 results in every 14
cycles) a stall of 575 cycles loses nothing at any phase of the frame
pattern, and 577 cycles always lose.

Table
-----

The table has two banks of 32 signatures. New frames use the *active* bank,
and the host writes the *shadow* bank. The bank is chosen for a frame at its
arrival together with ``SCAN_ENABLE``, and the frame is scanned with that
bank to its last scanned byte.

A write of one to bit 0 of ``COMMIT`` accepted in cycle a (the write
handshake cycle) makes the shadow the active bank. Every frame whose SOP is
in cycle a or earlier is scanned with the old bank, and every frame whose
SOP is in cycle a + 1 or later with the new one. ``STATUS.COMMIT_PENDING``
is set from cycle a + 1 until the commit completes. It completes in the first
cycle in which no frame on the old bank is still being scanned, which is at
most 140 cycles after a because a frame closes at most 128 cycles after its
SOP. At completion the old bank is loaded with a copy of the new active bank
and its epoch, ``COMMIT_PENDING`` clears and ``IRQ_COMMIT_DONE`` is set. The
old bank then serves as the shadow.

Each bank has an 8-bit epoch, zero after reset. At a commit the new active
bank's epoch becomes the old active bank's epoch plus one, modulo 256. A
result carries the epoch of the bank that scanned its frame, so results of
frames scanned with different tables differ in epoch even when they leave in
one beat. ``STATUS.EPOCH`` reads the active bank's epoch.

While a commit is pending, a write to any table word and a write of one to
bit 0 of ``COMMIT`` are refused. They return SLVERR, change nothing and set
``IRQ_REFUSED``. A ``COMMIT`` write that leaves bit 0 clear, or whose
``wstrb`` bit 0 is low, does nothing and returns OKAY, also while a commit
is pending. Table reads return the shadow bank, and while a commit is
pending they return the new active bank, which is what the shadow will hold
after completion.

Registers
---------

All registers are 32 bits wide at byte addresses in a 4 KiB space. Writes
with a partial ``wstrb`` update only the enabled bytes. The low two address
bits are ignored. Unmapped addresses read zero and ignore writes, with an
OKAY response. ``o_axil_rresp`` is always OKAY.

The slave takes AW and W together. Its ready outputs rise in the cycle after
both valids are seen, and that handshake cycle is the write's acceptance
cycle. B follows in the next cycle. Reads work the same way, so at most one
write and one read are accepted every two cycles.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x50535331
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
   * - 0x008
     - CTRL
     - RW
     - Bit 0 SCAN_ENABLE, zero after reset. Bit 1 STATS_CLEAR, write only, reads zero
   * - 0x00C
     - COMMIT
     - WO
     - Bit 0 COMMIT, a write of one requests a commit. Reads zero
   * - 0x010
     - STATUS
     - RO
     - Bit 0 COMMIT_PENDING, bits 15:8 EPOCH of the active bank
   * - 0x014
     - IRQ_STATUS
     - RW1C
     - Sticky event bits
   * - 0x018
     - IRQ_ENABLE
     - RW
     - Enables for ``o_irq``
   * - 0x100 + 8k
     - STAT[k] low
     - RO
     - Bits 31:0 of statistic k, reading it latches bits 47:32
   * - 0x104 + 8k
     - STAT[k] high
     - RO
     - Bits 47:32 latched by the last read of the low word
   * - 0x200 + 8i
     - SIG_COUNT[i] low
     - RW
     - Bits 31:0 of signature i's frame counter, reading it latches bits
       47:32. A write clears the counter
   * - 0x204 + 8i
     - SIG_COUNT[i] high
     - RO
     - Bits 47:32 latched by the last read of the low word
   * - 0x800 + 0x40i + 4w
     - SIG[i] word w
     - RW
     - Table word w of signature i in the shadow bank, below

A ``CTRL`` write accepted in cycle a applies ``SCAN_ENABLE`` to the frames
whose SOP is in cycle a + 1 or later, as a commit does.

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - 0 to 3
     - VALUE, byte slot 4w + j in bits 8j + 7 to 8j
   * - 4 to 7
     - MASK, byte slot 4(w - 4) + j in bits 8j + 7 to 8j
   * - 8
     - CTRL: bit 0 ENABLE, bit 1 NOCASE, bits 11:8 length minus one
   * - 9
     - WINDOW: bits 13:0 start, bits 29:16 end
   * - 10 to 15
     - Reserved, read zero, writes ignored (refused like table words while a commit is pending)

Unused bits of words 8 and 9 read zero. After reset every table word of both
banks reads zero, so no signature is enabled.

Statistics and counters
~~~~~~~~~~~~~~~~~~~~~~~

Statistics and signature counters are 48 bits and wrap. An event is counted
within 12 cycles of the port cycle in which it occurs. Each has its own
high-word latch, which reset clears and STATS_CLEAR leaves alone.
STATS_CLEAR clears every statistic and every signature counter. A clear in
the same cycle as an event clears first and then counts the event.

.. list-table::
   :header-rows: 1

   * - k
     - Statistic
     - Counts
   * - 0
     - FRAMES
     - Results formed, lost ones included
   * - 1
     - MATCHED
     - Results formed with at least one match bit set
   * - 2
     - LOST
     - Results lost at a full queue
   * - 3
     - BUS_ERR
     - SOPs that arrived while a frame had had no EOP
   * - 4
     - DISCARD
     - Segments discarded outside a frame
   * - 5
     - MAC_ERR
     - Results formed with ``mac_err`` set

Signature counter i counts the results formed with match bit i set, lost
ones included.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - IRQ_STATUS event
   * - 0
     - COMMIT_DONE, a commit completed
   * - 1
     - REFUSED, a write returned SLVERR
   * - 2
     - LOST, a result was lost
   * - 3
     - BUS_ERR, an SOP arrived while a frame had had no EOP
   * - 4
     - DISCARD, a segment was discarded

Bits 4:0 of ``IRQ_STATUS`` and ``IRQ_ENABLE`` are implemented and the
others read zero. A status bit is set within 12 cycles of its event, like the
statistics. An event in the same cycle as a write of one to its bit leaves
the bit set. ``o_irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is
non-zero.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A frame and a commit
     - Ordered by the frame's SOP cycle against the commit's acceptance cycle, as above
   * - A frame and a ``CTRL`` write
     - Ordered in the same way
   * - A table write or commit while a commit is pending
     - Refused with SLVERR, nothing changes
   * - A table write or commit in the cycle of completion
     - Refused, because ``COMMIT_PENDING`` is still set in that cycle
   * - AXI4-Lite read and write of one register in one cycle
     - The read returns the value before the write
   * - Two frames closed in one cycle
     - Results in sequence order, up to five
   * - STATS_CLEAR or a counter clear and an event
     - Clear, then count
   * - IRQ_STATUS clear and an event on the same bit
     - Bit stays set

Reset
-----

Reset clears all control state, both table banks and their epochs,
``SCAN_ENABLE``, the statistics, the signature counters, their high-word
latches and the interrupt status and enables. Sequence numbers restart at
zero. While ``i_rst_n`` is low, ``o_axil_awready``, ``o_axil_wready``,
``o_axil_arready``, ``o_axil_bvalid``, ``o_axil_rvalid``, ``o_axis_tvalid``
and ``o_irq`` are low and the result queue is emptied. Frames whose SOP came
before the end of reset get no result, and their remaining segments are
discarded and counted. A frame or a host access in the first cycle after
reset is handled normally.
