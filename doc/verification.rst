Verification
============

The block is verified at the top level against one transaction-level
reference model. The model and the tests were written from the interface
specification and the microarchitecture's unit contracts, without the RTL
bodies. The model sees only the top-level ports. It computes every field of
every descriptor, the cycle in which each descriptor must appear, the read
data of every table command, the per-rule counters and the statistics. The
scoreboard compares every output beat with the model, so order, the one
descriptor per frame and the latency are checked to the cycle.

Expected values for the standard protocol stacks come from tshark, which
evaluates a display filter equivalent to each rule on the same frames
(``dv/scripts/gen_std_cases.py``). The reference model must agree with tshark
on every frame that tshark can judge. Frames on which the parser raises an
exception are checked against the model only.

Testbench
---------

The testbench (``dv/tb``) holds behavioral models of the devices around the
block.

.. list-table::
   :header-rows: 1

   * - Model
     - Behavior
   * - MAC
     - Paces frames at 400GbE (frame plus 20 bytes at 150 bytes a cycle), or sends up to four frames a cycle, with optional gaps inside and between frames
   * - Handle allocator
     - Checks that every handle comes back exactly once, in a descriptor, as a lost frame or dropped by reset
   * - Consumer
     - Always ready, random ``tready``, or scripted stalls
   * - Host
     - AXI4-Lite reads and writes, table commands, statistics reads

Every build runs with assertions on and from random initial state
(``--x-initial unique``, ``+verilator+rand+reset+2`` and a seed per test).
Tests use fixed seeds. The *small* build has 4 parse stages, 16 jump entries,
16 microcode words, 4 criteria per bank and 16 rules. The *full* build has
the shipped sizes. The *hq64* build has ten stages, small tables and 64
header queue entries, so that legal traffic can reach the age limit.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Purpose
   * - ``smoke``
     - small
     - One program, a few frames
   * - ``random``
     - small, full
     - Random frames and random microcode programs, random table accesses under traffic, gaps
   * - ``burst4``
     - small, full
     - Four frames a cycle with SOP and EOP in one segment, queue-full bypass
   * - ``inband``
     - small, full
     - Every table written and read under traffic, frame by frame against the model
   * - ``stage_next``
     - small
     - Host stages the next entry while a command is in flight
   * - ``slverr``
     - small
     - Commands refused while busy or malformed
   * - ``backpressure``
     - small
     - Consumer stalls to demotion and loss, then recovery
   * - ``counters``
     - small
     - Hit, read-and-clear, hit on one rule at spacings 0 to 4, one lane and both
   * - ``jumbo``
     - small
     - 6,000 to 9,600-byte and oversize frames at line rate, byte counters
   * - ``cnt_reset``
     - small
     - Counters and actions after reset from random RAM contents, both lanes
   * - ``reset_mid``
     - small
     - Reset in mid-traffic, frame and host access in the first cycle after it
   * - ``dflt_split``
     - small
     - Default action and counter clear whose token falls inside one release group
   * - ``dflt_stall``
     - small
     - Default action written while unclassified frames wait in the record FIFO
   * - ``tcp_doff``
     - small
     - TCP data offset past the end of a 64-byte frame, after stale window bytes
   * - ``frag_rsvd``
     - small
     - IPv6 Fragment header with a non-zero reserved byte
   * - ``crit_unwritten``
     - small
     - A criterion never written after reset does not match
   * - ``std_stacks``
     - full
     - Standard stacks up to ten layers against the model and tshark
   * - ``target_64b``
     - full
     - 200,000 frames of 64 bytes at line rate, stacks up to ten layers, all classified at 72 cycles
   * - ``target_mix``
     - full
     - 20,000 frames of 64 to 1,518 bytes at line rate (200,000 in ``make test-long``)
   * - ``target_counters``
     - small
     - 10,000 table writes under traffic, every counter against the model
   * - ``stats_irq``
     - small
     - MAC errors, bus errors, discards, demotion, loss and bypass against every statistic, STATS_CLEAR, IRQ_STATUS, IRQ_ENABLE and ``o_irq``
   * - ``reset_first``
     - small
     - A frame and each kind of host access in the first cycle after reset
   * - ``reset_cmd``
     - small
     - Reset at twelve points along a command's path, for every table
   * - ``reset_bp``
     - small
     - Reset during consumer stalls
   * - ``age_limit``
     - hq64
     - Dispatch age limit on a build with 64 header queue entries
   * - ``capture_late``
     - small
     - A MAC that breaks the capture rule inside a frame's first 256 bytes

Unit testbenches
----------------

Each unit also has a testbench of its own in ``dv/unit``, with expected
values worked out from the specification or a behavioral model in the
testbench. They are run by ``make -C dv/unit/<unit> test`` (``run.sh`` for
``gec_ing``). They are not part of ``make test``, but ``make mutants`` runs
each of them on an unmutated copy before it counts a kill, and ``make
formal`` runs four of them with the formal properties bound in as concurrent
assertions.

Models and mutants
------------------

``make model`` runs the Murphi models of ``dv/model`` (see its README). The
mutant table in ``dv/mutants`` lists deliberate one-line faults, each run on a
copy of the RTL against the test named in the table.
