==================================
Salado-HN Formal Verification
==================================

The home node is proved with SymbiYosys at the proof size of the Salado-HN
Interface Specification (section 1.1). The harness ``sal_formal_top`` places
the unchanged ``sal_home_node`` between abstract requesters and memory, and
the monitor ``sal_props`` watches only the top-level ports. Every property is
a one-expression assertion over the monitor's own state, so the properties
need no change when the RTL behind the ports changes. The same monitor is
bound into the simulation testbench as concurrent SVA (section 5).

1 Proof environment
===================

1.1 Design size
---------------

Table 1 gives the parameters of the design under proof. Where the
specification leaves a value free at proof size, the value below is used.

.. list-table:: Table 1. Design parameters at proof size
   :header-rows: 1
   :widths: 30 14 56

   * - Parameter
     - Value
     - Note
   * - ``NUM_CLUSTERS``
     - 2
     -
   * - ``NUM_IO_PORTS``
     - 1
     -
   * - ``NUM_TRACKERS``
     - 4
     -
   * - ``NUM_RESERVED``
     - 2
     -
   * - ``NUM_VICTIM_RESERVED``
     - 1
     -
   * - ``SF_SETS``
     - 4
     - Two sets per bank, so the filter clear takes 2 cycles
   * - ``SF_WAYS``
     - 2, or 1
     - One way in the tasks that must force filter victims. The same
       direct-mapped filter is linted and runs the test victim_one_way.
   * - ``SNOOPS_IN_FLIGHT``
     - 2
     -
   * - ``MEM_READ_IDS``, ``MEM_WRITE_IDS``
     - 2, 2
     - Fewer than the 32 and 16 of the specification, to keep the model small.
       A memory access that finds no free ID waits, and the proofs cover that
       wait.
   * - ``WRITEBACK_LIMIT``
     - 1
     - Rule R4 has no effect above ``NUM_TRACKERS - NUM_RESERVED - 1``
   * - ``IO_LINE_LIMIT``
     - 1
     - As at full size (rule R6)

1.2 Requesters and memory
-------------------------

Each cluster port is driven by ``sal_formal_cluster``, an abstract cache that
holds a real line state for each watched line. It issues only the requests
that Table 15 of the specification allows from that state, has at most one
request per line (requester rule 2), answers every snoop with one of the
answers of Table 16 (requester rules 3 and 4 included), and may store to a
UniqueClean line or drop a SharedClean line at any time when it has no
request on the line (requester rule 11). It sends W beats, snoop answers and
acknowledges without waiting on its own requests (requester rule 1). The I/O
port is driven by ``sal_formal_io``, which keeps up to two requests
outstanding, may send both to one line, and also sends opcodes that an I/O
port may not use. Each memory port is a ``sal_formal_memory`` that answers
reads in order and completes writes once their last W beat is in. Data is not
modelled.

The environment was checked against rules R1 to R7 of the specification
(section 6, with rule R2 in section 4 and rule R5 in section 10). None of them
constrains a requester, and the environment leaves room for each to act. The
I/O port can send both its requests to one line, which rule R6 with
``IO_LINE_LIMIT`` 1 must hold at the ingress, and every port can offer AR and
AW together, which rule R7 takes in the same cycle. Writebacks can meet a
request that waits for a tracker (rule R4) in the coherence and races tasks,
and WriteUnique reaches the filter update of rule R2 in the ordering,
coherence and races tasks. Rule R3 needs two IDs and is reached only in the
ordering task. Rule R5 needs an APB write, which no task makes.

Every choice of the environment (issue, opcode, line, beat, length, snoop
answer, stalls) is a free input in each cycle. Every wait the environment
can impose is limited to ``MAX_WAIT`` cycles, after which the answer, the
READY or the acknowledge is forced. Table 2 lists the environment
parameters that the tasks set.

.. list-table:: Table 2. Environment parameters
   :header-rows: 1
   :widths: 26 74

   * - Parameter
     - Meaning
   * - ``NUM_LINES``
     - Lines in use, out of 0x0, 0x4, 0x8 (filter set 0, memory port 0) and
       0x1 (the other bank and memory port)
   * - ``MAX_WAIT``
     - Longest stall of any answer, READY or acknowledge in cycles. At 0
       every answer comes at the earliest cycle.
   * - ``CLUSTER_REQUESTS``, ``IO_REQUESTS``
     - Requests each requester may issue in the whole run, 0 for no limit
   * - ``CLUSTER_READ_OPS``, ``CLUSTER_WRITE_OPS``
     - Opcode masks. Bit n of the read mask enables opcode n, and bit n of
       the write mask enables opcode 0x10 + n.
   * - ``IO_READ_OPS``, ``IO_WRITE_OPS``
     - Masks over the pick tables of ``sal_formal_io``. A mask of 0 keeps the
       port idle.
   * - ``FREE_IDS``
     - When 0, every request uses ID 0, so all responses are ordered
   * - ``RESET_CYCLES``
     - Cycles of reset at the start
   * - ``SCRIPT``
     - When not 0, a fixed sequence of choices replaces the free inputs
       (section 4.3)

2 Properties
============

Table 3 lists the properties. Each is checked in every cycle outside reset.
The monitor keeps, per port, channel and ID, the outstanding requests in
order, the responses that await an acknowledge, the snoops in flight per
cluster, the memory accesses in flight per AXI ID, and for each cluster and
watched line what the cluster may hold (Invalid, SharedClean, SharedDirty or
unique), updated from requests, responses and snoop answers.

.. list-table:: Table 3. Properties
   :header-rows: 1
   :widths: 12 30 58

   * - Group
     - Assertions
     - Statement
   * - P1
     - ``p1_snoop_alone``, ``p1_snoop_same_op``, ``p1_snoop_after_ack``
     - At most one request is active per line. A cluster never gets a
       second snoop for a line while one is outstanding, snoops in flight
       for one line all carry one opcode, and no line is snooped while a
       response on it awaits its acknowledge.
   * - P1
     - ``p1_read_after_snoops``, ``p1_read_after_ack``,
       ``p1_read_after_write``, ``p1_write_alone``
     - Memory is read for a line only when no snoop, acknowledge or memory
       write is outstanding for it, and written only when no earlier write
       to it waits for its B.
   * - P1
     - ``p1_response_after_snoops``
     - The last R beat or the B of a request is sent only after every snoop
       on its line has been answered (design review DR1). I/O writes, which
       release the line before their B, and refused requests are left out.
   * - P2
     - ``p2_r_expected``, ``p2_b_expected``, ``p2_r_whole``, ``p2_r_beats``
     - Every R and B belongs to an outstanding request of its port, channel
       and ID, the oldest one first. A read gets exactly the beats it asked
       for (four for a CleanUnique performed as ReadUnique, one for a
       refused read), and the beats of two responses are not interleaved.
   * - P2
     - ``rule_rack``, ``rule_wack``, ``rule_cr``, ``rule_cd``,
       ``rule_snoop_limit``
     - Every acknowledge, CR and CD matches an outstanding response or
       snoop, and no more than ``SNOOPS_IN_FLIGHT`` snoops are outstanding
       per cluster. That the block takes exactly one acknowledge per
       response shows in P1, because the line stays closed until its
       acknowledge, and in P5, which fails when an acknowledge is never
       taken.
   * - P3
     - ``p3_grant_alone``, ``p3_invalidate_alone``, ``p3_unique_alone``,
       ``p3_clean_unique``
     - The filter covers every copy. A unique state, a completed
       CleanInvalid or MakeInvalid, or the B of a cluster WriteUnique or
       WriteLineUnique is given only when no other cluster may still hold
       the line, and a dataless CleanUnique goes only to a cluster that
       holds the line.
   * - P3
     - ``cache_unique_alone``, ``shadow_consistent``
     - Over the abstract caches themselves, a unique copy is the only copy,
       and the monitor's view covers every cache state.
   * - P4
     - ``p4_one_owner``, ``cache_one_owner``, ``p4_r_state``, ``p4_b_state``
     - At most one cluster owns a line dirty, in the monitor's view and in
       the abstract caches. IsShared and PassDirty are set only for the
       requests that may carry them, and responses are OKAY or SLVERR.
   * - P5
     - ``p5_within_bound``
     - Every request gets its last R beat or its B within
       ``COMPLETION_BOUND`` cycles of the first cycle in which its VALID
       was driven.
   * - P5
     - ``p5_progress``
     - While any request is open, some handshake happens at a port at least
       once every ``PROGRESS_BOUND`` cycles.
   * - Memory
     - ``mem_read_format``, ``mem_write_format``, ``mem_read_response``
     - Memory accesses use the port of their line, reads are whole lines,
       writes stay within a line, and IDs are in range and never reused
       before their response.
   * - Reset
     - ``reset_quiet``, ``clear_ends``
     - No port offers or accepts a transfer in reset, and the requester
       READY signals rise within ``SF_SETS / 2 + 4`` cycles of reset.

3 Tasks and results
===================

``make formal`` runs every task of ``formal/sal_home_node.sby`` in its own sby
call, three at a time with ``JOBS=3``, and fails when any task ends other than
expected, is left undecided or times out. Each task has its own timeout,
counted from the start of its own sby call. Every task is a bounded check from
reset with the ``smtbmc`` engine on yices. A task of depth D checks every
cycle from 0 to D - 1 of the environment. Reset lasts one cycle (two in the
ordering task) and the filter clear two more, so the first request is
accepted in cycle 3 (cycle 4 in the ordering task). Table 4 gives the
environment of each task.

.. list-table:: Table 4. Task environments
   :header-rows: 1
   :widths: 14 20 66

   * - Task
     - Properties
     - Environment
   * - ordering
     - P1, P2, memory, reset
     - Four lines, two-way filter, stalls of up to one cycle, no request
       budget, every line opcode including those refused on the I/O port,
       two IDs
   * - coherence
     - P3, P4
     - Three lines, no stalls, two requests per cluster and one I/O
       request, all with ID 0. ReadOnce, ReadShared to MakeUnique, WriteBack
       and Evict from clusters, ReadOnce, CleanInvalid and WriteUnique from
       the I/O port
   * - races
     - P1, P3, P4
     - Two lines, no stalls, the same budgets. ReadShared to MakeUnique and
       WriteBack to Evict from clusters, CleanInvalid and WriteUnique from
       the I/O port, so writebacks and CleanUnique meet snoops (race rules 1
       and 2)
   * - victims
     - P1, P3, P4
     - Lines 0x0 and 0x4 in one set of a one-way filter, so that an
       allocating miss on one line makes a victim of the other. One request
       per requester: ReadNoSnoop and ReadShared from clusters, ReadNoSnoop
       from the I/O port (design review DR7)
   * - completion
     - P5
     - Lines 0x0 and 0x4 in a one-way filter, one MakeUnique or ReadOnce per
       cluster and an idle I/O port, with ``COMPLETION_BOUND`` 27 and
       ``PROGRESS_BOUND`` 12
   * - reach_snoop
     - witness
     - As coherence. Expected to fail, which shows that a snoop is reached.
   * - reach_dr7
     - witness
     - As victims, with the DR7 script. Expected to fail on the last R beat
       of a ReadNoSnoop during which a victim snooped its line.
   * - reach_dr3
     - witness
     - Lines 0x0 and 0x4 in a one-way filter, MakeUnique, ReadShared and
       WriteBack from clusters, ReadOnce from the I/O port, with the DR3
       script. Expected to fail on the B of a writeback that was issued
       behind another request on its line while both normal trackers were
       held, with a victim snoop between its issue and its B.

Table 5 gives the results of ``make formal`` with ``JOBS=3`` in a run of
``.ci/run`` on a clean clone on an eight-core machine, where the proofs ran
beside ``make coverage`` and ``make mutants`` and beside layouts and a
synthesis of other work, at a load average of about 12. The time is the wall
time of each task from the start of its sby call, and the whole run took
506 s. The line buffer now takes the first W, snoop data and fill beat a
cycle later, which moved the DR3 case from step 54 to step 57 and the DR7
case from step 37 to step 39, so the depth of reach_dr3 was raised from 56
to 60 and its timeout from 300 to 600 s. The timeouts leave 1.5 to 3 times
the time measured, because the run time grows with the load of the machine.
A reach task fails at the step given. The traces were checked by hand in the
VCD that sby writes when the scripts were written, and the traces of the
present design were not.

.. list-table:: Table 5. Results of make formal
   :header-rows: 1
   :widths: 16 10 12 24 14 14

   * - Task
     - Depth
     - Expected
     - Result
     - Time (s)
     - Timeout (s)
   * - victims
     - 20
     - PASS
     - PASS
     - 252
     - 900
   * - completion
     - 30
     - PASS
     - PASS
     - 315
     - 1200
   * - coherence
     - 17
     - PASS
     - PASS
     - 138
     - 900
   * - races
     - 17
     - PASS
     - PASS
     - 119
     - 600
   * - ordering
     - 16
     - PASS
     - PASS
     - 140
     - 600
   * - reach_dr3
     - 60
     - FAIL
     - FAIL at step 57
     - 170
     - 600
   * - reach_snoop
     - 22
     - FAIL
     - FAIL at step 17
     - 83
     - 300
   * - reach_dr7
     - 40
     - FAIL
     - FAIL at step 39
     - 111
     - 300
   * - formal:
     - all
     - 8
     - tasks
     - as
     - expected

4 Depth and what is not proved
===============================

4.1 Depth
---------

Every result above is bounded, and the depth is limited by the solver time,
which grows by a factor of about 1.3 to 1.6 with each further cycle. The
depths in Table 5 were chosen so that each task passes within its timeout in
a run of all tasks. The ordering task at depth 17 timed out at 600 s in such a
run. The first request is accepted in cycle 3, so a
depth of 17 covers the first 14 cycles of traffic. In the coherence
environment the first snoop can only come after a first request has been
answered and acknowledged and a second one has looked up the filter, which
is cycle 17 (reach_snoop), so the coherence and races tasks at
depth 17 cover only the first snoop of a run and not a second round of
snoops on one line.

The engine used before, ``abc bmc3``, and ``smtbmc`` on yices reach about the
same depth in the same solver time. ``smtbmc`` needs about 30 s to prepare
its model where the AIGER flow needs about two minutes, so ``smtbmc`` is used
in every task. ``abc pdr`` was tried on the coherence task for an unbounded
proof and ran for 15 minutes without a result, with its frames timing out on
single properties. The monitor state is tied to the design state only through
the ports, so no inductive invariant can be stated without the design's
internal signals, and k-induction fails for the same reason. No property is
proved unbounded.

4.2 Completion
--------------

The completion task checks ``p5_within_bound`` with ``COMPLETION_BOUND`` 27
to depth 30, counted from the first VALID of each request. The check is not
empty, because a request first valid in cycle 2, the cycle before AR and AW
READY rise after reset, must have completed by cycle 29, the last cycle
checked. The bound was not
lowered further. The task runs where memory and clusters answer at the
earliest cycle (``MAX_WAIT`` 0). There a cluster answers a snoop with CR in
the cycle after AC and sends its CD beats back to back, memory starts a read
burst in the cycle after AR and returns B in the cycle after the last W beat,
and acknowledges follow each response by one cycle. The same task checks
``p5_progress`` with ``PROGRESS_BOUND`` 12: while any request is open, some
handshake happens at least once every 12 cycles.

The two clusters meet on one line with MakeUnique and ReadOnce. A MakeUnique
allocates the line and invalidates the other cluster, and a ReadOnce snoops a
holder for its data or reads memory, so the bound covers a snoop with data
forwarding, a memory read and a line handed on at an acknowledge. With
ReadShared in place of ReadOnce, a second ReadShared whose snoop returns no
data reads memory only after the snoop, and a bound of 24 fails at step 28.
That environment passed with a bound of 33 at depth 37 in 1,451 s, which is
too long for the run time of ``make formal`` in CI. The I/O port is idle in
this task, because as a third requester on the line it adds a whole service
time to the worst case.

The bound is far below the bound of the specification (section 6.2), which
at proof size allows a request to wait for up to three others on its line,
each served in full. That case needs a depth of several service times and is
left to the hammer test.

4.3 Design review cases DR3 and DR7
-----------------------------------

The free environments do not reach either case within the depth that the
solver gets through in its budget. A search of the victims environment from
reset had found no DR7 case by step 26 after 10 minutes, and a search of the
DR3 environment none by step 24, nor at step 30 alone after 15 minutes. The
reach_dr7 and reach_dr3 tasks therefore replace the free inputs by a fixed
sequence of choices (``SCRIPT``), which is one trace of the free environment
of the same parameters. With one trace the solver only has to follow it, and
the failing step shows where the case lies.

In the DR7 trace, cluster 0 sends ReadShared to line 0x0 and the I/O port a
ReadNoSnoop to the same line in cycle 3, and cluster 1 sends ReadShared to
line 0x4 in cycle 4. The ReadShared of cluster 0 misses and becomes the head
of line 0x0, and the ReadNoSnoop waits behind it. The lookup of line 0x4
finds the one way of set 0 taken by line 0x0 and makes a victim, which is
placed behind the started head and ahead of the ReadNoSnoop. After the
acknowledge of cluster 0 the victim snoops it with CleanInvalid, and only
then does the ReadNoSnoop read memory. Its last R beat, with the victim seen on
its line, is the failure, now at step 39.

In the DR3 trace, cluster 0 sends MakeUnique and the I/O port ReadOnce to
line 0x0 in cycle 3. After its acknowledge, cluster 0 holds the line dirty and
sends WriteBack to it, while the ReadOnce is the head of the line and cluster
1 holds the other normal tracker with a ReadShared to line 0x4. The WriteBack
takes the reserved tracker and waits behind the ReadOnce. The ReadShared
misses in the full set and makes a victim of line 0x0, which takes the
victim-only tracker and is placed ahead of the WriteBack. The victim snoops
cluster 0 with CleanInvalid once the ReadOnce has released the line, takes
its dirty data and writes it to memory. The WriteBack then finds the presence
bit of cluster 0 clear and completes as stale (race rule 1), and its B is the
failure, now at step 57. The head of the line in this trace hits in the filter,
so the trace shows one of the two misses of the review case, the one that
takes the victim-only tracker.

The victims task proves P1 to depth 20 and the completion task P5 to depth
30, both short of the steps at which the DR7 and DR3 cases lie.
Neither proof therefore covers its design review case. The witnesses show that
the environments contain the cases, and the directed tests named in the
design review cover them in simulation.

5 Properties in simulation
==========================

``dv/tb/sal_tb_bind.sv`` binds ``sal_props`` into every ``sal_home_node`` of
the testbench at full size, and ``make test`` runs every property of Table 3
as concurrent SVA in every test, with these exceptions:

* ``p5_within_bound`` and ``p5_progress`` are left out, because the
  testbench models give no latency bound (memory answers in 120 cycles by
  default, and tests stall snoops and channels on purpose). A run can turn
  them on with ``+SAL_COMPLETION_BOUND=n`` and ``+SAL_PROGRESS_BOUND=n``.
* ``cache_unique_alone``, ``cache_one_owner``, ``shadow_consistent``,
  ``clear_ends`` and ``reset_quiet`` belong to the proof harness, which has
  the abstract caches. The testbench cluster models check the same rules on
  their own caches, and the testbench checks the reset outputs.
* ``rule_rack``, ``rule_wack``, ``rule_cr`` and ``rule_cd`` check requester
  rules, not the design. The error tests send stray acknowledges, CR and CD
  on purpose to reach their rows of the error table, so the bind leaves these
  four out (parameter ``CHECK_RULES``).
* ``p2_r_beats`` counts the beats of an OKAY response only. A refused read
  returns ARLEN + 1 error beats, up to 256, and the reference model of the
  testbench checks that count.

The monitor in simulation watches the first 64 lines requested after each
reset, because it cannot hold state for every address. A line is watched
from its first request, when no cache holds it, and keeps its slot until the
next reset. Requests to later lines are checked only by the assertions that
need no line state (P2, ``p4_r_state`` and ``p4_b_state``).

6 Coverage
==========

6.1 Measurement
---------------

``make coverage`` builds the testbench with Verilator line and branch
coverage (``--coverage-line``) and the cover points of section 6.3
(``--coverage-user``). Toggle coverage is not collected. Every test of
``dv/tests/testlist`` runs with its seed, known issues included, and each run
writes its own database. ``verilator_coverage`` merges them, and
``dv/coverage/report.py`` prints the line and branch figures per RTL file and
in total, the exclusions with the points each removed, and every cover point
with its count. The annotated sources and the list of missed points are
written to ``coverage/annotated`` and ``coverage/holes.txt`` in the build
folder.

Only files under ``rtl/`` are counted. A line point is a block of statements
as Verilator counts it, and a branch point is one arm of an ``if``, a
``case`` or a conditional operator. A point is counted once per source
position and is hit when any instance of its module hits it.

The target fails when the total line or branch figure is below 90%, when a
cover point is missed, when an exclusion matches no point, when a test that is
not marked known-issue fails, or when a passing run leaves no database. Each
test passes or fails by the same rule as in ``make test``, and the figures the
tests measure are printed after the list in both targets, so CI runs the list
once, under ``make coverage``. A line of the test list may name testbench
parameters after its seed (``SF_WAYS=1``), and the tests that share them share
one build in each target. ``PROOF_SIZE=1`` builds the design at the size of
Table 1, with the models of C0, C1 and IO0 on its ports and the other models
idle.

6.2 Exclusions
--------------

Exclusions are kept in ``dv/coverage/exclusions.tsv``, one per line with the
file, the kind of point, a pattern and the reason. The pattern is matched
against the source line of the point joined with the line below it, so that
one ``default`` arm can be told from another. Table 6 lists the exclusions.

.. list-table:: Table 6. Coverage exclusions
   :header-rows: 1
   :widths: 24 10 66

   * - File
     - Points
     - Reason
   * - ``sal_mbd.sv``
     - 1 line
     - Default arm of the barrier state case, which lists every state. The
       state register is only loaded with listed states.
   * - ``sal_mbd_dvm.sv``
     - 3 lines
     - Default arms of the DVM message, Sync and Complete state cases, each
       of which lists every state.
   * - ``sal_regs.sv``
     - 2 branches
     - Saturation of the 32-bit error count, which takes 2^32 errors. The
       normal arm sits on the same line and is excluded with it.

6.3 Cover points
----------------

The cover points are covergroups in the monitors of ``dv/coverage/``, which
``sal_cover_bind.sv`` binds into the design in the coverage build only.
``sal_cover_points`` watches the block ports. It keeps each request from its
address handshake to its last R beat or its B, the snoops in flight per
cluster in AC order, the memory writes that await their B, and the mode and
enable registers as written over APB. Where the ports cannot show a case,
three small monitors read unit ports: ``sal_cover_victims`` on
``sal_tracker_place``, ``sal_cover_admission`` on ``sal_ingress`` and
``sal_cover_errors`` on the error inputs of ``sal_regs``. Table 7 lists the
groups.

.. list-table:: Table 7. Cover point groups
   :header-rows: 1
   :widths: 18 8 74

   * - Group
     - Bins
     - Cases
   * - ``request_cg``
     - 34
     - Each opcode at its handshake from a cluster (23) and each opcode that
       an I/O port may send (10), and a cluster-only opcode sent by an I/O
       port
   * - ``response_cg``
     - 19
     - Shared and unique grants for each read that may get them, PassDirty
       on ReadShared, ReadUnique and a CleanUnique performed as ReadUnique,
       SLVERR for each request class, and a refused read longer than a line
   * - ``snoop_cg``
     - 34
     - Each snoop opcode with each answer that Table 16 of the interface
       specification allows: no data, clean data, dirty data and Error
   * - ``race_cg``
     - 10
     - Race rule 1 for each of WriteBack, WriteClean, WriteEvict and Evict,
       stale (an invalidating snoop reached the requester while the request
       was open) and current (only a non-invalidating snoop did). Race rule
       2 both ways, a lost copy answered with four beats and a kept copy
       answered with one dataless beat.
   * - ``event_cg``
     - 19
     - The admission and ordering rules R1 to R7, barriers, DVM, modes and
       reset as Table 8 defines them
   * - ``victim_cg``
     - 4
     - A victim placed on an idle line, ahead of a head that has not started,
       behind a started head with requests queued after it, and behind a
       started head that is the last on its line
   * - ``admission_cg``
     - 3
     - An ordinary request that waits for a tracker while the writebacks are
       at ``WRITEBACK_LIMIT`` (rule R4), an I/O request over
       ``IO_LINE_LIMIT`` on its line (rule R6), and a refused request taking
       a tracker
   * - ``error_cg``
     - 16
     - Each of the 15 error kinds of Table 29 of the interface specification,
       and errors from two sources in one cycle

Table 8 gives the port events of ``event_cg``.

.. list-table:: Table 8. Events of event_cg
   :header-rows: 1
   :widths: 34 66

   * - Bin
     - Event
   * - ``r1_read_behind_posted_write``
     - A read of a line is taken while a memory write of that line awaits
       its B
   * - ``r2_cluster_write_unique_done``
     - The B of a WriteUnique or WriteLineUnique from a cluster
   * - ``r3_same_id_other_line``
     - A line request is taken with the port, channel and ID of an open
       request to another line
   * - ``r4_writeback_at_limit_trackers_full``
     - A writeback is taken while ``WRITEBACK_LIMIT`` writebacks and
       ``NUM_TRACKERS - NUM_RESERVED`` requests are open
   * - ``r5_disable_with_own_sync``
     - A cluster's enable is cleared while its own Sync is open
   * - ``r6_io_second_on_line``
     - An I/O port sends a request to a line on which it has one open
   * - ``r7_ar_and_aw_together``
     - AR and AW of a port are taken in the same cycle
   * - ``r7_aw_waits_for_w_room``
     - AW is held while four writes of the port wait for W beats
   * - ``barrier_behind_open_request``
     - A barrier half is taken while the port has a line request open on
       the same channel
   * - ``barrier_sync_behind_posted_write``
     - A synchronization barrier is taken while a memory write awaits its B
   * - ``barrier_from_io``
     - A barrier half from an I/O port
   * - ``dvm_sync_to_disabled_target``
     - A Sync is taken while another cluster's enable is clear
   * - ``mode_to_broadcast_in_traffic``, ``mode_to_filter_in_traffic``
     - The mode is switched either way while requests are open
   * - ``disable_in_traffic``, ``reenable``
     - An enable is cleared while requests are open, and set again
   * - ``reset_in_traffic``
     - Reset is asserted while requests are open
   * - ``reset_during_clear``
     - Reset is asserted again before the filter clear has ended
   * - ``reset_first_cycle_access``
     - A request is taken in the first cycle that READY is high after reset

6.4 Results
-----------

Table 9 gives the figures of the last run of ``make coverage``, made on the
design at full size in a CI run of the 122 runs of the test list, all passing
but the known issues ``bandwidth_with_writebacks`` and ``bandwidth`` seed
1009, with the exclusions of Table 6 applied. All 139 cover points were hit.

.. list-table:: Table 9. Line and branch coverage per file
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines hit
     - Branches hit
   * - ``sal_data_buffer.sv``
     - 67 of 68
     - 66 of 66
   * - ``sal_data_r_stream.sv``
     - 13 of 13
     - 48 of 48
   * - ``sal_data_slot_arbiter.sv``
     - 5 of 5
     - 10 of 10
   * - ``sal_ingress.sv``
     - 61 of 61
     - 43 of 44
   * - ``sal_mbd.sv``
     - 66 of 66
     - 78 of 78
   * - ``sal_mbd_dvm.sv``
     - 32 of 32
     - 58 of 58
   * - ``sal_mem_port.sv``
     - 29 of 29
     - 48 of 48
   * - ``sal_mem_queue.sv``
     - 23 of 24
     - 20 of 20
   * - ``sal_regs.sv``
     - 19 of 19
     - 24 of 24
   * - ``sal_snoop_engine.sv``
     - 50 of 51
     - 88 of 88
   * - ``sal_snoop_filter_bank.sv``
     - 41 of 41
     - 66 of 66
   * - ``sal_tracker_ack.sv``
     - 9 of 9
     - 20 of 20
   * - ``sal_tracker_alloc.sv``
     - 32 of 32
     - 20 of 20
   * - ``sal_tracker_array.sv``
     - 19 of 19
     - 4 of 4
   * - ``sal_tracker_buffer.sv``
     - 10 of 10
     - 10 of 10
   * - ``sal_tracker_collate.sv``
     - 4 of 4
     - 58 of 58
   * - ``sal_tracker_entry.sv``
     - 16 of 16
     - 50 of 50
   * - ``sal_tracker_error.sv``
     - 5 of 5
     - 6 of 6
   * - ``sal_tracker_issue.sv``
     - 36 of 36
     - 34 of 34
   * - ``sal_tracker_pick.sv``
     - 3 of 3
     - 2 of 2
   * - ``sal_tracker_place.sv``
     - 22 of 22
     - 20 of 20
   * - ``sal_tracker_reply.sv``
     - 5 of 5
     - 32 of 32
   * - ``sal_tracker_sched.sv``
     - 15 of 15
     - 10 of 10
   * - ``sal_tracker_slot.sv``
     - 8 of 8
     - 28 of 28
   * - ``sal_tracker_table.sv``
     - 6 of 6
     - 0 of 0
   * - ``common/``, six files
     - 23 of 23
     - 44 of 44
   * - Total
     - 619 of 622 (99.5%)
     - 887 of 888 (99.9%)

``sal_home_node.sv``, ``sal_snoop_filter.sv`` and the packages hold no
statement blocks of their own and do not appear. Table 10 lists the points
that no test reaches. The condition of each was read from the annotated
source of the hole line and its neighbours only.

.. list-table:: Table 10. Points not reached
   :header-rows: 1
   :widths: 18 8 37 37

   * - File
     - Kind
     - Condition
     - Why no test reaches it
   * - ``sal_data_buffer.sv``
     - Line
     - A reader of the line buffer (an R stream or the W data of a memory
       port) that has waited at least one cycle for its bank slot asks for
       another beat before it is granted. The wait count that the bank wait
       check keeps for the reader (``wait_r``) then restarts.
     - Every reader in the tests keeps asking for the same beat until its
       slot comes, as section 6.2 expects of a burst read in increasing beat
       order.
   * - ``sal_ingress.sv``
     - Branch
     - The barrier and DVM register of the ingress holds a request while
       sal_mbd is not ready to take it, and no new request is loaded.
     - No test of the list finds sal_mbd not ready. ``dvm_complete_queue_full``
       keeps a DVM Complete waiting in the sal_mbd register of C0 while other
       ports send barriers and DVM messages, and does not reach it either.
   * - ``sal_mem_queue.sv``
     - Line
     - A request in a memory port queue waits behind a queued write of its
       line in a slot that issues in that cycle, so its wait moves to the B
       of the issued write.
     - ``memport_write_chain`` chains two I/O writes and a read of one line
       behind a held B, but the second write keeps its line until it leaves
       the port, so the read never queues behind it.
   * - ``sal_snoop_engine.sv``
     - Line
     - A snoop job reaches the engine with no target left and is done at
       once, as when its only target leaves the domain between the decision
       and the issue (interface specification, section 10.3).
     - No test clears the enable of the only holder in the few cycles
       between the filter lookup of a request and its snoop job.

7 Mutant equivalence proofs
===========================

7.1 Miter
---------

Two rows of the mutant table (M02 and M30) differ from the design in no way
that a test can see, so ``dv/mutants/run.sh`` proves them equivalent
instead. Each row has its own SymbiYosys file in ``dv/mutants/``, named after
the row. It reads the unit twice, once from the mutated copy and once from
the design, flattens both and joins them on shared inputs with the Yosys
``miter`` command. A small harness asserts reset in the first cycle and
leaves it free afterwards, so that reset can also return in mid-operation,
and asserts that every output of the two copies matches in every cycle.

The copies must start from the same state. Reset sets every control
register, and every register that reset leaves alone, line RAMs included,
starts at zero in both copies (``zinit``). This zero start is a condition of
the proofs. They say nothing about copies whose unreset registers start
from other equal values.

The proof runs in prove mode with ABC. ``scorr`` first merges the registers
that match in both copies, and ``pdr`` then proves the miter on what is
left. ``run.sh`` reports the row as EQUIVALENT only when sby passes on a file
in prove mode. A failure, a time-out, an undecided result or a bounded check
is reported as NOT-PROVED and fails the run.

7.2 Rows
--------

Table 11 gives the size at which each row is proved, the assumptions on the
inputs and the result. Each assumption is an input check of the unit itself
or a rule of the interface specification. The times are wall-clock times of
``run.sh`` with two rows at a time on a shared eight-core machine under a
load of about 15.

.. list-table:: Table 11. Mutant equivalence proofs
   :header-rows: 1
   :widths: 8 26 46 20

   * - Row
     - Unit and size
     - Assumptions
     - Result
   * - M02
     - ``sal_mbd`` at proof size (``NUM_CLUSTERS`` 2, ``NUM_PORTS`` 3,
       ``NUM_TRACKERS`` 4, ``MEM_WRITE_IDS`` 2)
     - A valid request outside reset carries a barrier or DVM opcode and
       names a port below ``NUM_PORTS``, and a DVM request names a cluster
       (the input checks of ``sal_mbd``)
     - Equivalent, 114 s
   * - M30
     - ``sal_mem_port`` at full size
     - None
     - Equivalent, 44 s

At full size the M02 proof did not finish within 15 minutes. Row M12, proved
in the same way on ``sal_data_buffer``, left the table when the line buffer
no longer had its line.

7.3 Sensitivity
---------------

Each miter was also run by hand against a copy of the design with a change
that is visible at the outputs, to show that it finds a real difference.
Table 12 gives the change and the step of the counterexample.

.. list-table:: Table 12. Miters against visible changes
   :header-rows: 1
   :widths: 10 60 30

   * - Row
     - Change
     - Result
   * - M02
     - A barrier allocation clears ``trackers_r`` instead of setting it, so
       the barrier completes without waiting for its trackers
     - Fails at step 5
   * - M30
     - ``drain_beat_r`` advances by two beats instead of one
     - Fails at step 3

8 Stress settings
=================

Every test takes the command-line settings of Table 13 on top of its own. A
setting only makes the traffic harder than the test asks for, and it takes
effect at each reset release. Without any setting a test runs exactly as
listed. The settings serve seed sweeps outside CI. The tests
``stress_mixed_stalled``, ``stress_victim_mixed`` and ``stress_reset_mixed``
in the test list set the same conditions from their own code.

.. list-table:: Table 13. Stress settings
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Effect
   * - ``+STALL=p``
     - Caps every VALID and READY percentage of the requesters, the snoop
       channels and memory at ``p``
   * - ``+W_STALL=p``
     - Stalls the W channel of the requesters and of memory
   * - ``+SNOOP_DELAY_MAX=n``
     - Snoop answers take up to ``n`` cycles
   * - ``+ACK_DELAY_MAX=n``
     - RACK and WACK come up to ``n`` cycles late
   * - ``+W_EARLY=p``
     - Share of writes whose W data is sent before their AW
   * - ``+CLEAN_DATA=p``
     - How often a clean snoop answer carries data
   * - ``+LINES=n``
     - Keeps only the first ``n`` lines of each random line set
   * - ``+ONE_SET``
     - Moves every random coherent line into one filter set, so that
       allocations make victims
   * - ``+MEM_SLOW``
     - 120-cycle memory reads
   * - ``+MEM_WRITE_LATENCY=n``
     - Memory B up to ``n`` cycles after the last W beat
   * - ``+MEM_INTERLEAVE``
     - Read beats of different IDs interleaved
   * - ``+MEM_AW_WAITS_FOR_W``
     - AWREADY held low until the write's W data has arrived
   * - ``+MEM_B_REORDER``
     - B returned out of order across write IDs
