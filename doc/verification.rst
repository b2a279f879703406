Verification
============

The block is verified at the top level against one transaction-level
reference model. The model and the tests were written from the interface
specification and the microarchitecture's unit contracts, without the RTL
bodies. The model sees only the top-level ports. It computes every field of
every descriptor, the cycle in which each descriptor must appear, the read
data of every table command, the per-rule counters and the statistics. The
scoreboard compares every output beat with the model, so order, the one
descriptor per frame and the latency are checked to the cycle. The outputs
that reset holds low are checked in every cycle of reset, the first included.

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
     - small, full
     - Consumer stalls to demotion and loss, then recovery
   * - ``counters``
     - small, full
     - Hit, read-and-clear, hit on one rule at spacings 0 to 4, one lane and both
   * - ``jumbo``
     - small
     - 6,000 to 9,600-byte and oversize frames at line rate, byte counters
   * - ``cnt_reset``
     - small, full
     - Counters and actions after reset from random RAM contents, both lanes
   * - ``reset_mid``
     - small, full
     - Reset in mid-traffic, frame and host access in the first cycle after it
   * - ``dflt_split``
     - small, full
     - Default action and counter clear whose token falls inside one release group
   * - ``dflt_stall``
     - small
     - Default action written while unclassified frames wait in the record FIFO
   * - ``stall_edge``
     - full
     - Full consumer stalls at 64-byte line rate that fill the record FIFO to within a few records of its capacity, with demotion and no loss
   * - ``stall_loss``
     - full
     - A stall two cycles longer than the longest of ``stall_edge``, and one well past the capacity, lose frames. Every handle comes back in a descriptor or is missing from the stream, the missing ones equal ``STAT_LOST`` and ``IRQ_LOST`` is set
   * - ``stall_cmd``
     - full
     - Default action writes and counter read-and-clears that complete inside long stalls, held frames keeping the default in force at their release
   * - ``stall_short``
     - full
     - Stalls of four cycles at 64-byte line rate, and one-cycle stalls on bursts of four frames a cycle. Every frame released 10 or more cycles after ``i_axis_tready`` returns is shown at t + 72
   * - ``stall_beat``
     - full
     - At four frames a cycle, a stall that fills the record FIFO, one beat taken (or two, in a row or two cycles apart) and a second stall. The sequence numbers missing from the stream equal the model's lost frames, and the backlog then drains in beats of four descriptors, one a cycle
   * - ``reset_drain``
     - full
     - Reset while a filled record FIFO drains to a ready consumer. No descriptor is presented before the first new frame's t + 72, and frames and a host access in the first cycle after reset are handled normally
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
     - small, full
     - 10,000 table writes under traffic paced at 400GbE, every counter against the model. At full size most of the 256 rules are hit, with 64-byte frames for the first half of the writes and the 64 to 1,518-byte mix for the second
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
   * - ``ready_five``
     - small, full
     - A frame opened in segment 3 and closed by the SOP in segment 0 of a cycle of four single-segment frames, so that five frames share one ready time, often in consecutive cycles, with a ready consumer, random ``tready`` and stalls to demotion. Every frame gets one descriptor in order, none is lost, and with a ready consumer no latency exceeds 73 cycles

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

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL and counts
the cover points of the test plan. It builds instrumented copies of the unit
testbenches and of the top-level builds in ``build/cov`` with Verilator
(``--coverage-line --coverage-user``, no toggle coverage), runs them, merges
the data with ``verilator_coverage`` and summarizes it with ``lcov``. It
prints the figures of every unit and of the whole RTL and the count of every
cover point, and writes an HTML report to ``build/cov/html``.

The runs are every unit testbench, with the seeds and parameter sets of its
own make target, which both take from the unit's ``params.mk``, and every
top-level test of ``make test`` except ``target_64b``, ``target_mix``,
``target_counters`` on the full build and the ``stall_`` tests. These long
runs are left out to keep the CI time down, and the figures below do not
include them. A run that ends but fails
its own check still counts, and the target names it.

A line is covered when a statement on it has been executed. The branches are
Verilator's coverage points (each arm of an ``if`` or ``case`` and each
statement block), which ``verilator_coverage --write-info`` hands to lcov per
line and per instance. A branch is covered when its point has been counted
at least once. The target fails when a unit or the total is below 90% of
lines or of branches, when a run leaves no coverage data, or when a file of
``rtl/gec.f`` has not been measured. ``gec_top`` and ``gec_pkg`` are the
exception, because they contain only instances and declarations, which
line coverage does not count.

Exclusions are ``coverage_off`` entries in ``dv/cover/exclusions.vlt``, each
with its reason on the line above, and every instrumented build reads that
file. No line is excluded.

.. list-table:: Coverage by unit (``make coverage``)
   :header-rows: 1

   * - Unit
     - Files
     - Lines
     - Branches
   * - ``gec_ing``
     - ``gec_ing``, ``gec_ing_hq``, ``gec_ing_rec``
     - 100.0% (591 of 591)
     - 96.8% (2,417 of 2,498)
   * - ``gec_prs``
     - ``gec_prs``, ``gec_prs_stage``, ``gec_ptb``, ``gec_ptb_port``
     - 99.6% (232 of 233)
     - 97.0% (1,663 of 1,714)
   * - ``gec_crt``
     - ``gec_crt``, ``gec_crt_bank``
     - 100.0% (46 of 46)
     - 99.2% (234 of 236)
   * - ``gec_rul``
     - ``gec_rul``, ``gec_rul_bank``, ``gec_rul_prio``
     - 100.0% (54 of 54)
     - 100.0% (318 of 318)
   * - ``gec_tcam``
     - ``gec_tcam_store``
     - 100.0% (14 of 14)
     - 100.0% (189 of 189)
   * - ``gec_act``
     - ``gec_act``, ``gec_act_table``, ``gec_act_cnt``
     - 100.0% (184 of 184)
     - 100.0% (446 of 446)
   * - ``gec_out``
     - ``gec_out``, ``gec_out_fifo``, ``gec_out_rec``, ``gec_out_ptr``
     - 100.0% (381 of 381)
     - 100.0% (1,180 of 1,180)
   * - ``gec_csr``
     - ``gec_csr``
     - 99.5% (190 of 191)
     - 98.9% (453 of 458)
   * - ``gec_ram``
     - ``gec_ram_sp``, ``gec_ram_1r1w``
     - 100.0% (14 of 14)
     - 100.0% (48 of 48)
   * - ``gec_top``
     - ``gec_top``
     - no statements
     - no statements
   * - Total
     - every file of ``rtl/gec.f``
     - 99.9% (1,706 of 1,708)
     - 98.0% (6,948 of 7,087)

The uncovered lines are the failing arm of a function that only an
assertion in ``gec_prs`` calls, and the default arm of the register read
decode in ``gec_csr``.

Cover points
~~~~~~~~~~~~

Each cover point is a ``cover property`` in a checker module of
``dv/cover``, bound to the ports of ``gec_ing``, ``gec_prs``, ``gec_act`` or
``gec_out`` as they are wired in ``gec_top``, so that the points do not
depend on the insides of the units. They are bound into the top-level builds
only. ``make coverage`` reports the count of each point summed over its
instances, and a point with no count as missed. A missed point does not fail
the target. The queue points are observed on the events of ``gec_ing``, the
exception, window, IPv6 and MPLS points on the lane input, jump keys and
lane output of ``gec_prs``, the rule points on the counter queue inputs of
``gec_act``, and the token, demotion and loss points on the release inputs
and events of ``gec_out``.

The IPv6 and MPLS points recognize the layers of the standard program
(``dv/tests/cases/std_program.py``): parse state 3 with key masks 0x00 and
0xFF for an IP next header, and parse state 2 with masks 0x01 and 0xF0 for
a label. Only ``std_stacks`` loads that program.

.. list-table:: Cover points (``make coverage``)
   :header-rows: 1

   * - Point
     - Condition
     - Result
   * - ``cp_sop4``
     - Four SOPs in one bus cycle (``gec_ing`` events)
     - hit (9 tests)
   * - ``cp_sop4_queue_nearly_full``
     - Four SOPs in one cycle with room in the header queue for one to three of them
     - hit (``burst4``, ``stats_irq``, ``age_limit``, ``ready_five``)
   * - ``cp_bypass_age``
     - A frame bypassed at the dispatch age limit
     - hit (``age_limit``)
   * - ``cp_exc_overrun``
     - A frame leaves a lane with window overrun
     - hit (4 tests)
   * - ``cp_exc_trunc``
     - A frame leaves a lane with truncation
     - hit (22 tests)
   * - ``cp_exc_zero_len``
     - A frame leaves a lane with zero length
     - hit (6 tests)
   * - ``cp_exc_layers``
     - A frame leaves a lane with too many layers
     - hit (4 tests)
   * - ``cp_header_crosses_window``
     - Window overrun on a layer that starts at or below byte 192, so that its key and length bytes lie in the window and only its end or a field lies past it
     - hit (4 tests)
   * - ``cp_ipv6_ext_chain``
     - IPv6 extension headers (next header 0, 43, 44, 51 or 60) at the keys of two consecutive stages of one frame
     - hit (``std_stacks``)
   * - ``cp_mpls_bottom_of_stack``
     - A label without bottom of stack followed in the next stage by a label with it
     - hit (``std_stacks``)
   * - ``cp_rule_b2b_lane``
     - Two updates for one rule next to each other in one lane's counter queue, pushed in one cycle or in consecutive cycles
     - hit (31 tests)
   * - ``cp_rule_b2b_cross``
     - Updates for one rule in both lanes, in one cycle or in consecutive cycles
     - hit (29 tests)
   * - ``cp_rule_hit_token_hit``
     - An update, a counter token for the same rule and another update, next to each other in one lane's queue
     - hit (``dflt_split``, ``target_counters``)
   * - ``cp_token_split_release``
     - A default action or counter token released in a cycle that also releases frames before it and after it
     - hit (6 tests)
   * - ``cp_demoted``
     - A frame demoted at release
     - hit (8 tests)
   * - ``cp_lost``
     - A frame lost at release
     - hit (3 tests)
   * - ``cp_demoted_and_lost``
     - Demotion and loss in one release cycle
     - hit (``backpressure`` on the full build)

Payload signature scanner
-------------------------

The scanner has its own reference model (``dv/pss/env``), written from its
specification, and its own testbench (``dv/pss/tb``) with a paced MAC, a
handle allocator, a result consumer with random backpressure and an
AXI4-Lite host that records the acceptance cycle of every write. The model
predicts every result field, the closing cycle of every frame, the latency
and the one-cycle slip after a five-result cycle, the statistics, counters
and interrupts, and the window in which a commit must complete. The
``std_payloads`` test also checks every match vector against tshark's
(``dv/pss/scripts/gen_pss_cases.py``, cases in ``dv/pss/tests/cases``).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``target_64b``, ``target_mix``
     - 64-byte frames at 400GbE and 64 to 9,600-byte frames at line rate with 32 signatures planted across segment and cycle boundaries and at window limits, latency 10 for every frame
   * - ``target_commit``
     - Commits under line-rate traffic, matches and epoch of the table active at each SOP
   * - ``ps1_five``
     - Five results in one cycle, repeated and under backpressure
   * - ``ps2_epoch``
     - A long frame open across a commit ends with short frames of the new bank in one cycle
   * - ``ps3_timeout``
     - A commit during a frame that never ends completes within 140 cycles, and the frame times out
   * - ``ps4_window``
     - Signatures ending at byte 16,383 and crossing it, a 20,000-byte frame
   * - ``slverr``, ``scan_enable``, ``nocase``, ``stats_irq``
     - Refused writes, scan enable ordered with frames, case folding, statistics, counters and interrupts
   * - ``bus_rules``, ``burst4``, ``backpressure``, ``random``
     - Bus rule errors and discards, four frames a cycle, stalls to loss and recovery, random traffic and tables
   * - ``reset_mid``, ``reset_commit``, ``reset_first``
     - Reset in traffic, with a commit pending, and accesses in the first cycle after reset
   * - ``std_payloads``
     - HTTP, DNS and TLS client hello payloads with exact and case-insensitive signatures against tshark
   * - ``smoke``
     - One frame of each kind

Each unit has its own testbench with a model in it: ``dv/pss/unit/ing``
(closing rules, views, five closes), ``dv/pss/unit/cmp`` (every end position
and window edge at every segment offset), ``dv/pss/unit/tbl`` (commit
ordering, completion, refusals, registers) and ``dv/pss/unit/acc``
(accumulation, the queue and the stall figures). ``make pss-coverage`` runs
them and thirteen top-level tests with coverage and the cover points of
``dv/pss/cover`` (four frames in one cycle, five results, each kind of close,
a first match in the first 15 bytes of a segment, a commit while the old
bank is busy, a lost result and a refused write). Ten mutants of the
scanner's units (m44 to m53) are in ``dv/mutants/mutants.tsv``.
