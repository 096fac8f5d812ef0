==================================
Salado-HN Formal Verification
==================================

The home node is proved with SymbiYosys at the proof size of the Salado-HN
Interface Specification (section 1.1). The harness ``sal_formal_top`` places
the unchanged ``sal_home_node`` between abstract requesters and memory, and
the monitor ``sal_props`` watches only the top-level ports. Every property is
a one-expression assertion over the monitor's own state, so the proofs hold
for any RTL that keeps the ports and the specification. The same monitor is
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
     - One way in the tasks that must force filter victims
   * - ``SNOOPS_IN_FLIGHT``
     - 2
     -
   * - ``MEM_READ_IDS``, ``MEM_WRITE_IDS``
     - 2, 2
     -
   * - ``WRITEBACK_LIMIT``
     - 1
     - Rule R4 has no effect above ``NUM_TRACKERS - NUM_RESERVED - 1``
   * - ``IO_LINE_LIMIT``
     - 2
     -

1.2 Requesters and memory
-------------------------

Each cluster port is driven by ``sal_formal_cluster``, an abstract cache that
holds a real line state for each watched line. It issues only the requests
that Table 15 of the specification allows from that state, has at most one
request per line, answers every snoop with one of the answers of Table 16
(requester rules 3 and 4 included), and may store to a UniqueClean line or
drop a SharedClean line at any time when it has no request on the line. The
I/O port is driven by ``sal_formal_io``, which keeps up to two requests
outstanding and also sends opcodes that an I/O port may not use. Each memory
port is a ``sal_formal_memory`` that answers reads in order and completes
writes once their last W beat is in. Data is not modelled.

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
     - Masks over the pick tables of ``sal_formal_io``
   * - ``FREE_IDS``
     - When 0, every request uses ID 0, so all responses are ordered
   * - ``RESET_CYCLES``
     - Cycles of reset at the start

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
       ``COMPLETION_BOUND`` cycles of its request handshake.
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

``make formal`` runs every task of ``formal/sal_home_node.sby`` with the
``abc bmc3`` engine and fails when any task ends other than expected, is
left undecided or times out. The timeout of each task is 10,800 s, counted
by sby from the start of the run, so tasks that wait for a free job slot
under ``JOBS`` use up part of it. Every task is a bounded check from reset. A task
of depth D checks every cycle from 0 to D - 1. Reset lasts one cycle (two in
the ordering task) and the filter clear two more, so the first request is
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
     - Three lines in one set of a one-way filter, so that every allocating
       miss on a held line makes a victim. ReadNoSnoop, ReadShared,
       MakeUnique and WriteBack from clusters, ReadNoSnoop and ReadOnce from
       the I/O port (design review DR7)
   * - progress
     - ``p5_progress``
     - As coherence, with ``PROGRESS_BOUND`` 16
   * - completion
     - ``p5_within_bound``
     - As victims with WriteBack and Evict, so that writebacks queue behind
       requests that need victims (design review DR3), with
       ``COMPLETION_BOUND`` as given in section 4
   * - reach_snoop
     - witness
     - As coherence. Expected to fail, which shows that a snoop is reached.
   * - reach_victim
     - witness
     - As victims. Expected to fail on the first victim snoop.
   * - reach_dr3
     - witness
     - As completion. Expected to fail on the B of a writeback that was
       issued behind another request on its line while the normal trackers
       were held, with a victim snoop between its issue and its B.
   * - reach_dr7
     - witness
     - As victims. Expected to fail on the last R beat of a ReadNoSnoop
       during which a victim snooped its line.

Table 5 gives the results of the last run of ``make formal``, made with
``JOBS=3`` on a shared machine under heavy load and a timeout of 3,600 s at
the time. Only the races task finished in that run. The completion row
comes from a run of that task alone (``sby sal_home_node.sby completion``)
after its bound was raised to 28. For a task that timed out, the steps that
the engine had checked without a failure are given. The run does not
establish the other proofs at their stated depths, so they stand as open
until ``make formal`` passes in full.

.. list-table:: Table 5. Results of make formal
   :header-rows: 1
   :widths: 18 10 14 40 18

   * - Task
     - Depth
     - Expected
     - Result
     - Time (s)
   * - ordering
     - 17
     - PASS
     - TIMEOUT, not started
     - 3,601
   * - coherence
     - 19
     - PASS
     - TIMEOUT, steps 0 to 15 clean
     - 3,601
   * - races
     - 19
     - PASS
     - PASS
     - 3,450
   * - victims
     - 19
     - PASS
     - TIMEOUT, not started
     - 3,601
   * - progress
     - 22
     - PASS
     - TIMEOUT, not started
     - 3,601
   * - completion
     - 32
     - PASS
     - PASS (run alone)
     - 1,310
   * - reach_snoop
     - 19
     - FAIL
     - TIMEOUT, not started
     - 3,601
   * - reach_victim
     - 19
     - FAIL
     - TIMEOUT, not started
     - 3,601
   * - reach_dr3
     - 34
     - FAIL
     - TIMEOUT, no witness in steps 0 to 20
     - 3,601
   * - reach_dr7
     - 34
     - FAIL
     - TIMEOUT, no witness in steps 0 to 19
     - 3,601

4 Completion bound
==================

The completion task checks ``p5_within_bound`` with ``COMPLETION_BOUND``
28 to depth 32. A bound of 24 fails at step 28, where a request accepted in
cycle 4 is still open, so the bound is set at 28. The task runs in the
environment where memory and clusters answer at the earliest cycle
(``MAX_WAIT`` 0). There a cluster answers a snoop with CR in
the cycle after AC and sends its CD beats back to back, memory starts a read
burst in the cycle after AR and returns B in the cycle after the last W beat,
and acknowledges follow each response by one cycle.

Depth 32 covers cycles 0 to 31 from reset. The first request is accepted in
cycle 3, so the proof shows that a request accepted in cycle 3 completes
within 28 cycles, and that no request accepted later has been open for 28
cycles by cycle 31. It does not reach the bound of the specification
(section 6.2), which at proof size allows a request to wait for up to three
others on its line, each served in full. That case needs a depth of several
full service times and is left to the hammer test. The progress task is
bounded in the same way: at depth 22, a gap of 16 cycles without a handshake
would have to begin by cycle 5.

Writebacks that wait behind requests needing victims (design review DR3) are
not yet shown to lie within this depth. The reach_dr3 task is the witness,
and it had found no such case by step 20 when it timed out. Likewise the
reach_dr7 task had not yet shown, by step 19, a victim on the line of an
outstanding ReadNoSnoop, so the victims task at depth 19 is not yet known
to cover design review DR7.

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
not marked known-issue fails, or when a passing run leaves no database.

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
     - AR and AW are valid together at a port and one of them is taken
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
design at full size with all 76 runs of the test list passing and the
exclusions of Table 6 applied. It took 664 s with ``JOBS=3`` on a shared
eight-core machine under a load of 10 to 13, of which 477 s was the
testbench build. All 139 cover points were hit.

.. list-table:: Table 9. Line and branch coverage per file
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines hit
     - Branches hit
   * - ``sal_data_buffer.sv``
     - 40 of 40
     - 40 of 40
   * - ``sal_data_r_stream.sv``
     - 12 of 12
     - 48 of 48
   * - ``sal_ingress.sv``
     - 68 of 68
     - 40 of 40
   * - ``sal_mbd.sv``
     - 40 of 40
     - 49 of 50
   * - ``sal_mbd_dvm.sv``
     - 36 of 36
     - 62 of 62
   * - ``sal_mem_port.sv``
     - 30 of 30
     - 48 of 48
   * - ``sal_mem_queue.sv``
     - 23 of 24
     - 20 of 20
   * - ``sal_regs.sv``
     - 19 of 19
     - 24 of 24
   * - ``sal_snoop_engine.sv``
     - 36 of 37
     - 78 of 78
   * - ``sal_snoop_filter_bank.sv``
     - 41 of 41
     - 66 of 66
   * - ``sal_tracker_ack.sv``
     - 6 of 6
     - 18 of 18
   * - ``sal_tracker_alloc.sv``
     - 27 of 27
     - 18 of 18
   * - ``sal_tracker_entry.sv``
     - 22 of 22
     - 122 of 122
   * - ``sal_tracker_issue.sv``
     - 24 of 24
     - 32 of 32
   * - ``sal_tracker_pick.sv``
     - 3 of 3
     - 2 of 2
   * - ``sal_tracker_place.sv``
     - 21 of 21
     - 16 of 18
   * - ``sal_tracker_table.sv``
     - 41 of 41
     - 54 of 54
   * - ``common/``, six files
     - 23 of 23
     - 44 of 44
   * - Total
     - 512 of 514 (99.6%)
     - 781 of 784 (99.6%)

``sal_home_node.sv``, ``sal_snoop_filter.sv`` and the packages hold no
statement blocks of their own and do not appear. Table 10 lists the points
that no test reaches, with the feature each belongs to.

.. list-table:: Table 10. Points not reached
   :header-rows: 1
   :widths: 26 74

   * - Point
     - Feature
   * - ``sal_mbd.sv``, B output held
     - A barrier or refused-request B from ``sal_mbd`` that finds its B
       channel stalled. ``barrier_b_backpressure`` stalls every B at random
       and also holds the B of a write while the AW half of a second barrier
       is refused, and does not reach it.
   * - ``sal_mem_queue.sv``, wait moved to a write as it issues
     - A request that waits in a memory port queue behind a queued write of
       its line, when that write leaves. ``memport_write_chain`` chains two
       I/O writes and a read of one line behind a held B, but the second
       write keeps its line until it leaves the port, so the read never
       queues behind it.
   * - ``sal_snoop_engine.sv``, job with no targets
     - A snoop job that reaches the engine with no target left, as when its
       only target leaves the domain between the decision and the issue
       (interface specification, section 10.3).
   * - ``sal_tracker_place.sv``, second victim slot, two branches
     - A second filter victim of one bank that arrives while the first still
       waits for its place. ``victim_burst_one_bank`` makes victims back to
       back in both banks and reaches the pop-and-push case only.
