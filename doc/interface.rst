Greeneye-CLS interface specification
====================================

Greeneye-CLS classifies every frame of one 400GbE port. It captures the first
256 bytes of each frame from a 2,048-bit segmented bus, parses up to ten
protocol layers in one of two lanes, matches the sixteen extracted 32-bit
containers against 512 ternary criteria and the resulting 512-bit criteria
vector against 256 ternary rules, and emits exactly one 256-bit descriptor per
frame on an AXI4-Stream port. Descriptors leave in arrival order, 72 cycles
after the cycle that carried the frame's last captured byte. All tables are
written and read through AXI4-Lite, and every such access is ordered with the
frames.

The block has one clock (``i_clk``) and one synchronous active-low reset
(``i_rst_n``). Cycle numbers in this document count rising edges of
``i_clk``. A signal "in cycle c" is the value sampled at the edge that ends
cycle c.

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
     - Descriptor beat valid
   * - ``i_axis_tready``
     - in
     - 1
     - Consumer ready
   * - ``o_axis_tdata``
     - out
     - 1024
     - Four descriptor slots, slot i in bits ``256i + 255`` to ``256i``
   * - ``o_axis_tkeep``
     - out
     - 128
     - 32 bytes per valid slot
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
are low in every cycle of reset, the first included. The AXI4-Lite
``awprot`` and ``arprot`` signals are not present, because the block has one
security domain.

Ingress bus
-----------

The MAC delivers four 64-byte segments per cycle. Segment 0 carries the
earliest bytes of the cycle. A frame starts at byte 0 of a segment and
occupies whole segments, the last one shortened by ``i_seg_empty``. A segment
holds at most one frame, so up to four frames can start in one cycle. The
segments of one frame follow each other in bus order. Invalid segments and
idle cycles may sit between them, because the MAC paces a long frame at the
line rate of about 150 bytes a cycle. Nothing can push back on the MAC.

The block relies on two bus rules. The first 256 bytes of a frame arrive no
later than two cycles after its SOP cycle. A frame ends (EOP) before the next
one starts. A segment that breaks the second rule is handled as an error, as
described under Errors.

Frame length is the sum of the frame's segment lengths. A frame longer than
9,600 bytes is oversize, and its length is reported as 9,600.

Frame order, ready time and latency
-----------------------------------

Every frame gets a 16-bit sequence number at its SOP, incremented by one per
frame in bus order, counting from zero after reset. A frame *arrives* in its
SOP cycle. Its *ready time* t is the cycle that carries its last captured
byte, which is byte 255, or the frame's last byte for a frame of 256 bytes or
fewer. Ready times never decrease along the sequence. At most four frames
share one, with one exception. When a SOP in segment 0 closes an open frame
(Errors) in a cycle whose four segments all start frames, the closed frame
and the four new ones share a ready time.

Frames are released in sequence order, at most four in a cycle, each in
cycle t + 70 or, when four earlier frames are released in that cycle, in
cycle t + 71. A frame is therefore released late only after five frames have
shared a ready time, and never by more than one cycle. At most one frame is
open across a cycle boundary, so no n consecutive cycles hold the ready
times of more than 4n + 1 frames.

The descriptor of every frame, classified or not, is presented on the stream
port two cycles after its release, in cycle t + 72 (t + 73 for a frame
released late) when the consumer has been ready and the output queues were
empty. Latency is therefore measured from the bus cycle that carries the last
captured byte to the first cycle in which ``o_axis_tvalid`` is high with that
descriptor in a slot, and it is exactly 72 cycles for every frame that is not
released late while ``i_axis_tready`` stays high.

Internally the time from t to the descriptor splits as follows. The figures
are part of this specification, because the dispatch age limit and the token
position depend on them.

.. list-table::
   :header-rows: 1

   * - Section
     - Cycles
   * - Bus register, capture and queue write
     - 3
   * - Header queue wait
     - 0 to 23
   * - Queue read and lane input
     - 2
   * - Parse, ten stages of three cycles
     - 30
   * - Criteria
     - 2
   * - Rules
     - 5
   * - Action read
     - 4
   * - Wait in the pending buffer
     - at least 1
   * - Release and stream register
     - 2
   * - Total
     - 72

Dispatch
--------

Each lane accepts one frame per cycle. A frame with SOP in bus cycle s takes
a header queue entry in cycle s + 1. Entries are freed in the cycle in which
their frame is dispatched or aged out, and a freed entry can be taken again in
the next cycle. Frames of one cycle take entries in segment order. A frame
that finds all 32 entries taken is bypassed with cause *queue full*.

A frame can be dispatched in a cycle D with t + 3 <= D. In every cycle D the
dispatcher does exactly one of two things.

1. If a table token is waiting, D is at least two cycles after the token's
   command was accepted, and every frame ahead of the token has left the
   queue before cycle D, the token is dispatched to both lanes in cycle D and
   nothing else happens in that cycle.
2. Otherwise it looks at the two oldest queued frames ahead of any waiting
   token, in sequence order, and stops at the first one that is neither aged
   nor ready. A frame with D > t + 26 is aged: it leaves the queue, is never
   parsed, and is bypassed with cause *age limit*. A ready frame that is not
   aged is dispatched, the first of the cycle to lane 0 and the second to
   lane 1.

The age limit makes every dispatched frame's lane result reach the output
section at least one cycle before the frame is released. With 32 queue
entries a frame waits at most 16 cycles plus one token cycle, so at the
shipped size the age limit is a safeguard that legal traffic never reaches.
A build with a deeper queue (``HQ_NUM``) can reach it.

Bypassed frames are never parsed. Each still gets one descriptor at t + 72, in
order, with the default action in force at its release, classified bit clear
and the cause set.

Table writes in band
--------------------

Every indirect access, read or write, is a *token* that is ordered with the
frames. A command accepted in cycle a (the cycle of the write handshake on
the ``CMD`` register) takes effect between the frames whose SOP is in bus
cycle a or earlier and the frames whose SOP is in bus cycle a + 1 or later.
Every frame whose SOP is in cycle a or earlier sees the old entry, and every
frame whose SOP is later sees the new one. A read returns the entry as the
first later frame would see it. The rule holds for bypassed frames too: they
take the default action that their place in the order gives them.

The token is dispatched to both lanes in one cycle with no frame. Each table
is applied or sampled at its own access point. The command completes, and
``STATUS.BUSY`` clears, once the owner has reported and the token has left
the lanes.

.. list-table::
   :header-rows: 1

   * - Table
     - Access point
   * - Start index, jump TCAM, microcode
     - The token's place in the lane, compared with each of the 21 read points of a lane
   * - Criteria, rules
     - Compare cycle, both lanes at once
   * - Actions
     - Action read cycle, each lane's copy
   * - Default action
     - Release, between the last frame before the token and the first after it
   * - Counters
     - Each lane's counter queue, between the counted frames before the token and those after it

The default action and counter accesses are split exactly at the token's
sequence position even where frames on both sides of it are released in the
same cycle. Each record that takes the default action stores the action value
selected at its release, so a default action written while the frame waits in
the output queue does not reach it.

Parser
------

A lane carries the frame's 256-byte window through ten layer stages. The
parse state is a cursor (the byte offset of the current header), the
microcode index of the current layer, sixteen 32-bit containers with valid
bits, the layer offsets and the exception flags. Stage 0 starts with cursor 0
at the microcode index held in the start index table.

The *captured length* is the frame length or 256, whichever is smaller. The
frame is *longer than the window* when it has more than 256 bytes. Window
bytes at or past the captured length are never used.

For each layer the stage reads microcode word u at the current index and
works on the 64-byte *view* that starts at the cursor. View byte j is window
byte cursor + j, and a view byte past byte 255 reads as zero. A byte is
*used* at offset j when it is needed for the layer's result, and a used byte
is out of range when cursor + j is not below the captured length.

1. If u is invalid, the parse ends before the layer, which is not counted.
2. Key. The next-protocol value is ``{view[key_off_hi] & key_mask_hi,
   view[key_off_lo] & key_mask_lo}``. A key byte is used when its mask is
   non-zero.
3. Length field. ``field = (view[len_off] & len_mask) >> len_shift``, and the
   header length is ``field * len_scale + len_bias``. The field byte is used
   when ``len_scale`` is non-zero. With scale zero the length is the constant
   ``len_bias``.
4. Fields. Each enabled field f copies ``size + 1`` bytes starting at view
   offset ``off`` into container ``cont``, the first byte most significant
   and the value right-aligned and zero-extended to 32 bits, and sets the
   container's valid bit. A field that starts near the end of the view reads
   on into window bytes cursor + 64 to cursor + 66. A field is written only
   if all its bytes lie below the captured length. When two written fields of
   one layer name one container, the higher field number wins, and a field
   that is not written does not hide a lower one. A later layer overwrites an
   earlier one.
5. Checks, in this order, the first that applies ending the parse with its
   exception:

   a. a used key or length byte is out of range: *window overrun* if the
      frame is longer than the window, else *truncation*;
   b. the header length is zero: *zero length*;
   c. the header end (cursor + length) is past the captured length, or an
      enabled field has a byte out of range: *window overrun* if the frame is
      longer than the window, else *truncation*.

6. If u is marked last, or the jump TCAM has no match for the key
   ``{state, value}``, the parse ends normally after this layer.
7. If this was the tenth layer, the parse ends with *too many layers*.
8. Otherwise the cursor advances by the header length and the next layer
   uses the microcode index from the lowest-numbered matching TCAM entry.

Because a key byte with a non-zero mask is used, a layer whose key reads
past its own header (an MPLS label entry keyed on the byte after it, for
example) raises truncation when the frame ends exactly at the header end.

A layer that raises an exception still counts and still writes its in-range
fields. Its offset is recorded, modulo 256, so a layer that starts at byte
256 (and always faults) reports offset 0. The frame is classified on the
containers collected so far. At most one exception flag is set per frame.

The jump TCAM entry e matches when it is valid and ``((key ^ e.key) &
e.mask) == 0``. Only the lowest matching entry counts.

Standard protocol programs set IPv6 Hop-by-Hop, Routing and Destination
Options to scale 8 and bias 8, AH to scale 4 and bias 8, and the Fragment
header to the constant length 8, because its second byte is reserved.

Criteria, rules and actions
---------------------------

Criterion j of bank b (index ``32b + j``) matches when the criterion is
valid, container b is valid and ``((container ^ value) & mask) == 0``. Its
result is bit ``32b + j`` of the criteria vector.

Rule r matches when it is valid and ``((criteria ^ value) & mask) == 0`` over
all 512 bits. The matching rule with the lowest index wins. A frame with no
matching rule is classified, reports no rule, and takes the default action.
A frame whose rule has an action entry that is not valid takes the default
action and still reports the rule.

Output and backpressure
-----------------------

Every frame is *released* in cycle t + 70, or t + 71 as described under
Frame order, ready time and latency, in sequence order, up to four per cycle.
At release the outcome of each frame is decided once, in sequence order.

1. If the record FIFO (1,032 entries) is full, the frame is *lost*. It gets no
   descriptor, its lane result is discarded, ``STAT_LOST`` counts it and
   ``IRQ_LOST`` is set.
2. Otherwise its record is pushed. A bypassed frame takes the default action.
   A dispatched frame whose lane result finds the result FIFO (64 entries)
   full is *demoted*: it takes the default action, is marked unclassified
   with cause *demoted*, and carries no rule, layers or exceptions. Any other
   dispatched frame is classified and its result is pushed.

Fullness counts entries pushed earlier in the same cycle and does not count
entries popped in the same cycle. Only classified frames with a rule move the
rule's counters. The action of every frame is chosen at its release, so a
default action written while a frame waits in the record FIFO does not reach
that frame.

The output register holds one beat. In every cycle in which it is empty or its
beat is taken (``o_axis_tvalid`` and ``i_axis_tready``), it loads the oldest
records that were in the record FIFO at the start of the cycle, four of them
or all when fewer are held, each classified record joined with the head of
the result FIFO. Valid slots are packed from slot 0 and ``o_axis_tkeep``
marks them. A record released into an empty FIFO while the register is free
is therefore presented two cycles after its release, and that holds again
once the FIFO has drained after a stall.

Nothing can push back on the MAC, so the two FIFOs set how long the consumer
may stall. The limits below follow from the FIFO sizes for a stall that
starts with empty FIFOs.

.. list-table::
   :header-rows: 1

   * - Release rate
     - Stall before demotion
     - Stall before loss
   * - 64-byte frames at 400GbE (1.79 frames a cycle)
     - about 35 cycles
     - about 576 cycles
   * - Four frames a cycle
     - 16 cycles
     - 258 cycles

Within the loss limit every frame gets exactly one descriptor, in sequence
order. Frames released while the record FIFO is full are lost as described
above. After a long stall, demotion goes on until the record backlog has
drained, because the result FIFO fills again with the results of new frames
whose records wait behind the backlog. A stall of 576 cycles at 64-byte line
rate is followed by about 430 cycles of demotion.

Descriptor
----------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - handle
     - Buffer handle from the SOP segment
   * - 31:16
     - seq
     - Sequence number
   * - 45:32
     - length
     - Frame length in bytes, at most 9,600
   * - 46
     - classified
     - 1 when the frame was parsed and matched, 0 when bypassed or demoted
   * - 47
     - rule_hit
     - A rule matched
   * - 55:48
     - rule
     - Matching rule, 0 without a hit
   * - 57:56
     - cause
     - 0 classified, 1 queue full, 2 age limit, 3 demoted
   * - 58
     - mac_err
     - MAC error at EOP
   * - 59
     - oversize
     - Longer than 9,600 bytes, or no EOP by release
   * - 60
     - overrun
     - Window overrun
   * - 61
     - trunc
     - Truncation
   * - 62
     - zero_len
     - Zero length
   * - 63
     - layers
     - Too many layers
   * - 127:64
     - action
     - Action entry in force for this frame
   * - 131:128
     - layer_cnt
     - Layers parsed, 0 to 10
   * - 132
     - lane
     - Lane that parsed the frame
   * - 135:133
     - reserved
     - Zero
   * - 136 + 8k + 7 : 136 + 8k
     - layer_off[k]
     - Cursor at the start of layer k, k = 0 to 9, zero for layers not parsed
   * - 255:216
     - reserved
     - Zero

An unclassified descriptor has rule_hit, rule, exceptions, layer_cnt, lane
and offsets zero. Only the classified bit, the cause, the length, the handle,
the sequence number, mac_err, oversize and the action are meaningful there.

The action entry is 64 bits: tool-port mask in bits 31:0, slice length in
bits 45:32, queue in bits 53:46, flags in bits 61:54 and two reserved bits.
The block carries it without interpreting it.

Registers
---------

All registers are 32 bits wide at byte addresses in a 4 KiB space. Writes
with a partial ``wstrb`` update only the enabled bytes. Unmapped addresses
read zero and ignore writes, with an OKAY response.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x47454331
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
   * - 0x008
     - CTRL
     - WO
     - Bit 0 STATS_CLEAR, clears every statistic, reads zero
   * - 0x00C
     - STATUS
     - RO
     - Bit 0 BUSY, a command is in flight
   * - 0x010
     - CMD
     - RW
     - Bits 3:0 table, 5:4 op, 19:8 table address. A write issues the command
   * - 0x014
     - IRQ_STATUS
     - RW1C
     - Sticky event bits
   * - 0x018
     - IRQ_ENABLE
     - RW
     - Enables for ``o_irq``
   * - 0x100 + 4i
     - DATA[i]
     - RW
     - Write buffer, i = 0 to 32
   * - 0x200 + 4i
     - RDATA[i]
     - RO
     - Read buffer, i = 0 to 32
   * - 0x300 + 8k
     - STAT[k] low
     - RO
     - Bits 31:0 of statistic k, reading it latches bits 63:32
   * - 0x304 + 8k
     - STAT[k] high
     - RO
     - Bits 63:32 latched by the last read of the low word

Commands
~~~~~~~~

A write to CMD with BUSY clear and a valid command is accepted. It copies
DATA into a holding register, so the host can stage the next entry at once,
sets BUSY, and returns OKAY. When the owning unit has applied or sampled
the entry, a read or read-and-clear writes it into RDATA, zero-extended,
while a write leaves RDATA unchanged. The command completes when, in
addition, its token has left the lanes (at the lane output, L + 41 in the
microarchitecture's lane timing). Completion
clears BUSY and sets ``IRQ_CMD_DONE``. A write to CMD while BUSY is set
returns SLVERR, is otherwise ignored and sets ``IRQ_CMD_REFUSED``. So is a
command with an unknown table, an address past the table (at the sizes
below, whatever the build), or op 2 on a table other than the counters. In a
reduced build a command to an entry that is not built completes with no
effect and reads zero.

.. list-table::
   :header-rows: 1

   * - Table
     - Id
     - Entries
     - Ops
   * - Start index
     - 0
     - 1
     - read, write
   * - Jump TCAM
     - 1
     - 128
     - read, write
   * - Microcode
     - 2
     - 64
     - read, write
   * - Criteria
     - 3
     - 512
     - read, write
   * - Rules
     - 4
     - 256
     - read, write
   * - Actions
     - 5
     - 256
     - read, write
   * - Default action
     - 6
     - 1
     - read, write
   * - Counters
     - 7
     - 256
     - read, write, read-and-clear

Op 0 is read, op 1 write and op 2 read-and-clear. Op 3 is refused. A CMD
write in the cycle of a completion is refused, because BUSY is still set in
that cycle. Only the table, op and address fields of CMD are stored, and a
partial ``wstrb`` merges into the stored value before the check. A refused
write leaves CMD unchanged.

The slave takes AW and W together. Its ready outputs rise in the cycle after
both valids are seen, and the acceptance cycle of a CMD write is that
handshake cycle. B follows in the next cycle. Reads work the same way, so at
most one write and one read are accepted every two cycles. The low two
address bits are ignored, and ``o_axil_rresp`` is always OKAY. Entry bit n is bit n mod 32
of DATA[n / 32] or RDATA[n / 32]. Reading an entry that is not valid returns
all zeros.

Table entries
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Table
     - Bits
     - Field
   * - Start index
     - 5:0
     - Microcode index of layer 0
   * - Jump TCAM
     - 15:0, 23:16
     - Key: next-protocol value, parse state
   * -
     - 47:24
     - Key mask, 1 compares the bit
   * -
     - 53:48
     - Next microcode index
   * -
     - 54
     - Valid
   * - Microcode
     - 12:0 + 13f
     - Field f = 0 to 3: bits 3:0 container, 9:4 view offset, 11:10 size in bytes minus one, 12 enable
   * -
     - 59:52
     - len_bias
   * -
     - 63:60
     - len_scale
   * -
     - 66:64
     - len_shift
   * -
     - 74:67
     - len_mask
   * -
     - 80:75
     - len_off
   * -
     - 88:81, 94:89
     - key_mask_lo, key_off_lo
   * -
     - 102:95, 108:103
     - key_mask_hi, key_off_hi
   * -
     - 109
     - last
   * -
     - 117:110
     - state
   * -
     - 118
     - Valid
   * - Criteria
     - 31:0, 63:32, 64
     - Value, mask (1 compares the bit), valid
   * - Rules
     - 511:0, 1023:512, 1024
     - Value, mask (1 compares the bit), valid
   * - Actions
     - 63:0, 64
     - Action entry, valid
   * - Default action
     - 63:0
     - Action entry
   * - Counters
     - 47:0, 127:64
     - Packets, bytes

Each lane keeps its own counter bank. A counter read returns the sum of both
banks as they stand after every counted frame before the token. Read-and-clear
returns the same sum and then sets both banks to zero. A write sets lane 0's
bank to the written packet and byte counts and lane 1's to zero. Counters wrap
at 48 and 64 bits. A frame adds one packet and its reported length.

Statistics and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - k
     - Statistic
     - Counts
   * - 0
     - FRAMES_IN
     - Frames given a sequence number
   * - 1
     - DESC_OUT
     - Descriptors taken by the consumer
   * - 2
     - CLASSIFIED
     - Frames released as classified
   * - 3
     - NO_RULE
     - Classified frames without a matching rule
   * - 4
     - BYPASS_QFULL
     - Frames bypassed, queue full
   * - 5
     - BYPASS_AGE
     - Frames bypassed, age limit
   * - 6
     - DEMOTED
     - Frames demoted at release
   * - 7
     - LOST
     - Frames lost at release
   * - 8 to 11
     - EXC_OVERRUN, EXC_TRUNC, EXC_ZERO, EXC_LAYERS
     - Classified frames released with each exception
   * - 12
     - DISCARD
     - Segments discarded outside a frame
   * - 13
     - MAC_ERR
     - Frames released with a MAC error
   * - 14
     - OVERSIZE
     - Frames released as oversize

Statistics are 64 bits and wrap. An event is counted within six cycles of
the port cycle in which it occurs, so a STATS_CLEAR separates events only to
that precision. Each statistic has its own high-word latch,
which STATS_CLEAR leaves alone and reset clears. A STATS_CLEAR in the same cycle as an event
clears first and then counts the event.

.. list-table::
   :header-rows: 1

   * - Bit
     - IRQ_STATUS event
   * - 0
     - CMD_DONE, a command completed
   * - 1
     - CMD_REFUSED, a CMD write returned SLVERR
   * - 2
     - LOST, a frame was lost
   * - 3
     - DEMOTED, a frame was demoted
   * - 4
     - BYPASS, a frame was bypassed
   * - 5
     - DISCARD, a segment was discarded
   * - 6
     - BUS_ERROR, a SOP arrived inside a frame

An event in the same cycle as a write of one to its bit leaves the bit set.
``o_irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A frame and a table access
     - Ordered by the frame's SOP cycle against the command's acceptance cycle, as above
   * - Two table accesses
     - Cannot meet, because one command is in flight at a time
   * - Write to DATA while a command is in flight
     - Stages the next entry, the command uses the holding register
   * - AXI4-Lite read and write of one register in one cycle
     - The read returns the value before the write
   * - Command completion and a read of RDATA in one cycle
     - The read returns the value before the completion
   * - Two frames counted on one rule in consecutive cycles, in one or both lanes
     - Both counted, in release order
   * - Counter token and frames on the same rule
     - Frames released before the token are in the value read or cleared, later ones are not
   * - Default action write and frames released in the same cycle
     - Split at the token's sequence position
   * - Four releases in one cycle
     - Decided in sequence order, each seeing the FIFO space left by the earlier ones
   * - STATS_CLEAR and an event
     - Clear, then count
   * - IRQ_STATUS clear and an event on the same bit
     - Bit stays set

Errors
------

A valid segment with SOP while a frame is still open closes that frame at
the previous segment with its MAC error flag set, sets ``IRQ_BUS_ERROR``, and
starts the new frame. The closed frame's ready time is the cycle of that SOP,
because only then is its end known, and its captured length is the bytes
received. When that SOP is in segment 0 and all four segments of its cycle
start frames, five frames share that ready time, and the last of them is
released and presented one cycle late, as described under Frame order, ready
time and latency. No frame is lost or reordered. A frame whose first 256
bytes have not arrived by two cycles after its SOP is closed for capture
then, with the bytes received, and treated as longer than the window. A
valid segment without SOP outside a frame is discarded, counted in
``STAT_DISCARD`` and sets ``IRQ_DISCARD``. A frame whose EOP has not arrived
by its release is reported as oversize, with the length counted over the bus
cycles up to t + 66 (at most 9,600), and its later segments are accepted and
ignored. A legal 9,600-byte frame ends by t + 64.

Reset
-----

Reset clears all control state, the valid bit of every table entry and of
every action and counter bank entry, the start index, the default action,
the statistics, DATA, RDATA and the interrupt status and enables. Every table then reads
as empty and every frame parses no layer and matches no rule. While
``i_rst_n`` is low, ``o_axil_awready``, ``o_axil_wready``, ``o_axil_arready``,
``o_axil_bvalid``, ``o_axil_rvalid``, ``o_axis_tvalid`` and ``o_irq`` are low.
Frames whose SOP came before the end of reset get no descriptor and are not
counted in FRAMES_IN, and their
remaining segments are discarded and counted. A frame or a host access in the
first cycle after reset is handled normally. Sequence numbers restart at
zero.
