Greeneye-CLS microarchitecture
==============================

The block is eight units joined by name in ``gec_top``. Frames flow from
``gec_ing`` through two lanes of ``gec_prs``, then ``gec_crt``, ``gec_rul`` and
``gec_act``, and leave through ``gec_out``. ``gec_ptb`` serves both parse
lanes, and ``gec_csr`` issues the table commands that every owning unit
applies. Types and sizes are in ``gec_pkg``. The table and descriptor formats
are fixed at the full sizes, and the module parameters (``STAGE_NUM``,
``JT_NUM``, ``UC_NUM``, ``CRIT_PER_BANK``, ``RULE_NUM``, ``HQ_NUM``) only
reduce the number of entries or stages built, for unit tests and layout.

Lane timing
-----------

Cycle t is the bus cycle of a frame's last captured byte, D its dispatch
cycle and L = D + 2 the cycle in which ``gec_ing`` presents it on
``o_lane_in``. Every unit output is registered and every lane section has a
fixed latency, so a frame appears at each boundary at a fixed offset from L.

.. list-table::
   :header-rows: 1

   * - Boundary
     - Cycle
   * - ``gec_ing.o_lane_in``, ``o_lane_window``
     - L, with t + 5 <= L <= t + 28
   * - ``gec_prs.o_meta``, ``o_cont``
     - L + 30
   * - ``gec_crt.o_meta``, ``o_crit``
     - L + 32
   * - ``gec_rul.o_meta``, ``o_rule_hit``, ``o_rule``
     - L + 37
   * - ``gec_act.o_res``
     - L + 41, at most t + 69
   * - ``gec_ing.o_rel_valid``, ``o_rel_rec``
     - t + 70
   * - ``gec_out.o_axis_*``
     - t + 72 with an idle output

A build with fewer than ten parse stages pads ``gec_prs`` with delay so that
the lane keeps its latency. A token travels the lanes as a cycle with
``valid`` clear and ``tok`` set, with ``seq`` holding the sequence number of
the first frame after it.

Unit contracts
--------------

``gec_ing`` registers the bus, assigns sequence numbers, takes header queue
entries and writes frame records in cycle s + 1 for a SOP in bus cycle s. It
receives ``i_tok_req`` in cycle a + 1 for a command accepted in cycle a, and
gives the token the sequence number that follows the frames it allocated in
that cycle. It releases records in sequence order in cycle t + 70, valid
slots packed from slot 0. Every frame gets exactly one record and every
record is released once, so ``gec_out`` tracks the release position by
counting.

``gec_ptb`` answers microcode reads (``i_uc_idx`` to ``o_uc_word``) in the
same cycle, and jump lookups one cycle after the key (``i_jt_key`` to
``o_jt_hit`` and ``o_jt_next``). It watches the token on ``i_lane_in[0]`` and
serves each of the 21 read points of a lane from its shadow entry or from the
table according to the token's position.

``gec_crt`` and ``gec_rul`` apply a write or sample a read at the end of
their compare cycle (L + 30 in ``gec_crt``, L + 32 in ``gec_rul``) when the
token is there in lane 0, and pulse their done output one cycle later. Their
outputs are zero in cycles without a frame. The rule pipeline is a segment
compare at L + 32, the AND stage with the first four-way priority level at
L + 33 and three more four-way levels up to L + 36.

``gec_act`` reads each lane's action copy at the action read cycle and writes
both copies when the token reaches it. It takes counter queue entries from
``gec_out`` (up to five per lane per cycle, packed from slot 0, in release
order) and completes a counter command when both banks have passed its
token.

The action read cycle is L + 38. RAM data arrives at L + 39, the action is
gated with its valid bit at L + 40 and ``o_res`` is registered at L + 41. An
action command completes at the token's L + 41. Each counter bank is a
32-entry queue and a four-stage pipeline (read address, RAM data, add,
write-back) that takes one entry a cycle and forwards from the write-back
stage, from the previous cycle's write (which the RAM read missed) and, at
the add stage, from the entry directly ahead. A counter token writes back
like an update, so it leaves its entry valid. A counter command completes a
few cycles after the later lane's token leaves the add stage. Per lane, at
most one counted frame is dispatched a cycle and every frame is released at
most 23 cycles after its dispatch window opens, so a queue never holds more
than 24 entries.

The RAM wrappers hold behavioral models. With ``GEC_ASAP7_MACROS`` defined
they instantiate the ASAP7 ``fakeram_256x64`` and ``fakeregfile_128x64``
macros instead, which the synthesis configuration sets.

``gec_out`` keeps one pending FIFO of lane results per lane, joins each
released record with its lane's head result, decides the outcome, applies
default action commands at their place in the release order, and feeds the
counter queues. A record's lane result must be in the pending FIFO by the
cycle before its release. It decodes a token's table from ``i_cmd`` when the
token arrives, while its command is still in flight, and keeps only default
action and counter tokens. A token that arrives after its position has been
released is applied in the next cycle. Counter entries leave at t + 72, one
register after release, and a token entry has rule and length zero. The
result FIFO and the two pending FIFOs (``gec_out_fifo``) are four flop banks
by position, so that four entries can be pushed and four popped in one
cycle. Bank b holds positions b, b + 4 and so on, and each of its rows is
written only from that bank's own write-data bus. The record FIFO is
``gec_out_rec``, described below. A stream slot joins a classified record
with a result by comparing the whole 16-bit sequence number in an assertion,
because the two can be about a thousand sequence numbers apart after a
stall. The comparison bits have no other load and are removed by synthesis.

``gec_csr`` drives ``o_cmd`` and ``o_cmd_data`` from the holding register,
stable from cycle a + 1 until completion, and pulses ``o_tok_req`` in cycle
a + 1. It takes the done pulse and read data of the unit that owns the
command's table, and completes the command once the done pulse and the
token's exit from ``gec_act`` (``i_tok_exit``, lane 0's ``o_res.meta.tok``)
have both been seen. Units decode a token from ``o_cmd``, so no second token
may enter the lanes while an earlier one is still in them. The parser tables,
criteria and rules report before the token leaves, and the exit condition
keeps the next command out until it has.

Record FIFO
-----------

``gec_out_rec`` holds 1,032 records of 114 bits (sequence number, handle,
length, cause, MAC error, oversize and the action chosen at release). The
classified bit is not stored, because it equals cause zero. Record position
p, counted from reset, is in bank p mod 4 of a flop head and of a RAM body.

.. list-table::
   :header-rows: 1

   * - Part
     - Size
     - Row of position p
   * - Head
     - 4 banks x 4 rows, flops
     - (p / 4) mod 4
   * - Body
     - 4 ``gec_ram_1r1w`` banks x 256 rows
     - (p / 4) mod 256

The window is the twelve positions that start at the oldest record held. A
released record whose position is inside the window is written into the
head, and any later one into the body. A body position is read in the first
cycle that starts with it inside the window, at most one read a bank, and
the registered read data is written into the head in the next cycle. The
window moves by at most four positions a cycle, so a record read in cycle c
is in the head from cycle c + 2, before it can be one of the four oldest
(three cycles of four loads cover the window). The read decision uses only
registered pointers and counts, so no path runs from ``i_axis_tready`` to a
RAM address.

The output register loads the four oldest head positions, as it would from a
FIFO of flops, so a record released into an empty FIFO with a free register
is presented at t + 72, and so is every record after a stall once the
backlog has drained. Each head bank has two write sources, the release data
and the RAM read data, and the two never meet on one row.

A body position is at least eight positions after the oldest record (the
window less one cycle of pops), and a record is lost when 1,032 are held.
The body therefore never holds more than 1,024 positions, and a RAM row read
in a cycle is never written in the same cycle, which would need 1,033
records. Assertions in ``gec_out_rec`` check both, and that every record the
register can load is already in the head. Reset clears the pointers, the
counts and the valid bits of reads in flight, and no read is issued in reset,
so no record from before reset reaches the head. RAM contents are never read
before they are written.

In the ASAP7 build each body bank is 2 x 2 ``fakeregfile_128x64`` macros, 16
in all.

The push, pop and bank counts are parameters (``PUSH_NUM``, ``POP_NUM`` and
``BANK_NUM``), four each in the classifier. The window is three cycles of
pops (3 x ``POP_NUM`` positions), and the capacity is the RAM depth plus the
window less one cycle of pops. The head has the fewest rows, a power of two,
that give each bank a row for every window position it can hold. A push and
a pop may each be at most ``BANK_NUM`` wide, so that the positions of one
cycle fall in different banks. The payload signature scanner builds the
store with five pushes, four pops and eight banks.

Each pointer and its per-bank rows sit in a ``gec_out_ptr`` instance, three
in the record store (write, read and fetch) and two in ``gec_out_fifo``. It
registers the pointer and rows chosen by a one-hot step among candidates
that are ready early in the cycle, because the push and pop numbers arrive
late. Its assertions check every row against the pointer.

The unit test (``make -C dv/unit/out test``) stalls the consumer for 577
cycles at 64-byte line rate. Two frames are lost, and demotion ends 425
cycles after the stall.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Storage
     - Unit
     - Size
     - Kind
   * - Header queue
     - gec_ing
     - 32 x 256 bytes
     - flops, four banks by entry index, the capture-end fields in eight
   * - Frame records
     - gec_ing
     - 296 x 46 bits
     - flops, eight banks by record index
   * - Jump TCAM, microcode
     - gec_ptb
     - 128 x 55, 64 x 119 bits
     - flops
   * - Criteria
     - gec_crt
     - 512 x 65 bits
     - flops
   * - Rules
     - gec_rul
     - 256 x 1,025 bits
     - flops
   * - Actions
     - gec_act
     - 256 x 64 bits per lane
     - ``gec_ram_sp``
   * - Counters
     - gec_act
     - 256 x 112 bits per lane
     - ``gec_ram_1r1w``
   * - Pending results
     - gec_out
     - 32 x 178 bits per lane
     - flops
   * - Record FIFO body
     - gec_out
     - 1,024 x 114 bits
     - ``gec_ram_1r1w``
   * - Record FIFO head
     - gec_out
     - 16 x 114 bits
     - flops
   * - Result FIFO
     - gec_out
     - 64 x 114 bits
     - flops

Parser table writes
-------------------

``gec_ptb`` counts the token's age from the cycle in which it is on
``i_lane_in[0]``. A read point at lane cycle p reads the shadow entry once the
age exceeds p. The table is written at the end of the cycle in which the
token sits at the last read point (age 3 x ``STAGE_NUM`` - 2), and
``o_cmd_done`` pulses in the next cycle. A read is sampled at that commit.
Commands to entries past ``JT_NUM`` or ``UC_NUM`` in a reduced build complete
with no effect and read zero.

