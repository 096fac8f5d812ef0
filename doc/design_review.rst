=========================
Salado-HN Design Review
=========================

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They tried to break it by working concrete cases
through it step by step and recomputing its budgets, and each fault below was
shown with its failing case and fixed in the plan. Section numbers in the fix
column refer to the Salado-HN Interface Specification.

1 First review
==============

Table 1 lists the faults found in the first review.

.. list-table:: Table 1. Faults found in the first review
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR1
     - C0 and C1 hold line X shared. A ReadUnique from C2 gets the data of C0
       and completes while the invalidating snoop to C1 is still queued. C2
       writes X, and after a barrier C1 still reads its old X although it
       has seen a newer Y.
     - High
     - The last R beat, a dataless R and a B wait until all snoop responses
       of the request are collated. The first beats are still forwarded
       early (section 4.1).
     - readunique_slow_snoop (make test), with one snoop queue full and
       slow CRs, and the assertion p1_response_after_snoops, which holds in
       every test of make test and in the races task of make formal.
   * - DR2
     - C0 holds A shared and has a CleanUnique queued. A ReadShared snoop
       picks C0, which drops to Invalid and stays marked. The CleanUnique
       then completes without data to a cluster that has no copy.
     - High
     - Requester rule 4: a cluster with a CleanUnique outstanding keeps its
       copy on snoops that do not invalidate (sections 3 and 7).
     - cleanunique_lost_copy and cleanunique_lost_copy_queue with its
       one-holder variant (make test), and the message model (make model).
   * - DR3
     - A WriteBack holds the only reserved tracker and waits behind the
       active request of its line. That request and the normal trackers all
       miss in full sets and need victims, and no tracker ever frees.
     - High
     - ``NUM_VICTIM_RESERVED`` trackers (two, one at proof size) are kept for
       victims alone, and victims may also take any free tracker
       (section 1.1).
     - victim_reserve (make test) and the pipeline model (make model). The
       completion and reach_dr3 tasks (make formal) have not yet passed in
       full.
   * - DR4
     - Seven ports stream reads, each with a single ARID. Holding same-ID
       requests at ingress gives about 10 bytes per cycle against the 32 the
       memory ports deliver.
     - Medium
     - Same-ID requests are admitted at once and put back in order at the
       response (section 5.3).
     - same_id_order, and bandwidth with single-ID streams (make test).
   * - DR5
     - The enable of C1 is cleared while a DVM Sync waits for its DVM
       Complete. The DVM Complete is refused because C1 is disabled, and the
       Sync and the drain both hang.
     - High
     - CR, CD, acknowledges and DVM Complete from a draining or disabled
       cluster are always accepted (section 10.3).
     - dvm_sync_drain and dvm_sync_target_drain (make test).
   * - DR6
     - The enable of C0 is cleared while its WriteBack of A is still in its
       input buffer. Drained reads 1, C1 reads a stale A from memory, and the
       WriteBack lands afterwards.
     - High
     - The drain has two phases. The cluster stays a snoop target until its
       input buffers and trackers are empty, and leaves the domain only then
       (section 10.3).
     - drain_writeback and drain_reenable_stale (make test).
   * - DR7
     - A ReadNoSnoop that makes no filter op has issued its AR. A victim for
       its line is placed ahead of it as if it had not started, and two
       requests are active on the line.
     - Medium
     - A request has started once it has issued anything, and one that
       makes no filter op starts when it becomes active (section 5.6).
     - victim_nosnoop (make test). The victims and reach_dr7 tasks (make
       formal) have not yet passed in full.
   * - DR8
     - Fifty-six requests to one hot line each wait for the requests ahead,
       about 56 service times, which is past 2,000 cycles.
     - High
     - A cluster has at most one request per line, an I/O write releases
       its line once posted, and the bound is stated as a formula
       (sections 3, 4.1 and 6.2). A per-line admission limit was rejected,
       because it only moves the wait into the input buffer, where the
       request's time still runs.
     - hammer (make test).
   * - DR9
     - With stale entries filling the filter, each miss needs a victim.
       Eight reserved trackers, each held about 37 cycles per victim, cap
       misses near 43% of the memory ports. With warm caches, fills and
       evictions need 0.9 filter ops and 0.9 admissions per cycle.
     - High
     - Victims may take any free tracker, and the budget counts evictions.
       The bandwidth target is tested with cold and with warm caches
       (section 11).
     - bandwidth with cold and with warm caches (make test).
   * - DR10
     - At layout size the line buffer in flops, the 128-bit input and output
       registers and the filter rows come to 45,000 to 55,000 cells, past
       the 40,000 cells of a whole-block layout.
     - High
     - The line buffer uses register-file macros at layout size too. make
       synth reports cells per unit, and above 40,000 cells make pnr runs
       unit by unit from one config and SDC.
     - make synth SIZE=layout gives 159,286 cells with every unit below
       40,000, and make pnr lays the units out one at a time.
   * - DR11
     - A ReadOnce of beat 3 from a UniqueDirty holder receives CD beats 0 to
       3 in order, so its beat reaches R five cycles after the first CD
       beat.
     - Medium
     - AC names the first beat the requester wants, and CD wraps from it
       (section 2.8).
     - latency and forward_offsets, every beat offset (make test).
   * - DR12
     - In broadcast mode each coherent request snoops four clusters. Eight
       snoops in flight and 32-cycle answers hold coherent traffic to about
       a quarter of a request per cycle, and memory reads wait for all
       responses.
     - Medium
     - The latency and bandwidth targets name filter hits and misses, so
       they are measured in filter mode. Broadcast figures are reported
       beside them (section 11).
     - latency and bandwidth (make test) report the broadcast figures
       beside the filter-mode ones, and hammer_broadcast (make test) reports
       the slowest request in broadcast mode beside hammer.

The reviewers also worked through these cases and found them sound: the
writeback race against invalidating and non-invalidating snoops, a single
dirty owner through each read type with PassDirty, the unique hint against
the granted states, ReadClean hitting UniqueDirty, a partial WriteUnique over
SharedDirty in either arrival order, a posted write followed by a read of the
same line, mode changes with traffic in flight, re-enabling a cluster with
stale presence bits, the first request after reset, full snoop queues and
exhausted memory IDs.

2 Second review
===============

The plan as fixed was reviewed again in the same way. Table 2 lists the
faults found. Each fix is a decided rule of the interface specification.

.. list-table:: Table 2. Faults found in the second review
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR13
     - C0 holds A UniqueDirty. A ReadClean from C1 gets the data clean, and
       the home owes a posted write of the dirty data. The RACK of C1
       releases the line before the memory port has taken that write, so a
       following ReadOnce of A, finding no cached data, reads the stale line
       from memory.
     - High
     - Rule R1: no request releases its line until the memory port has
       taken the writes it owes (section 4.1).
     - posted_write_before_release (make test) and the message model
       (make model).
   * - DR14
     - C0 holds A SharedClean and writes part of it with WriteUnique,
       keeping its updated copy. The filter entry is freed, so C0 is no
       longer marked. A ReadUnique from C1 then misses, C1 writes A, and C0
       still reads its old copy.
     - High
     - Rule R2: WriteUnique and WriteLineUnique clear the other presence
       bits and the unique hint and leave the requester's bit as it was
       (section 4.5).
     - writeunique_keeps_copy (make test) and the message model
       (make model).
   * - DR15
     - C0 sends reads A, B and C with one ID. A waits in its line queue
       while B and C start, and lookups of other requests evict the entries
       of their lines. The victims take the victim-only trackers and wait
       behind B and C, which wait for the response of A. A then needs a
       victim, and with the normal trackers full nothing frees.
     - High
     - Rule R3: a request may not start before its same-ID predecessor has
       started (section 6.1).
     - same_id_victim (make test). The pipeline model cannot reach the
       case at its size, and the completion proof is not yet run.
   * - DR16
     - The four clusters stream WriteBacks with warm caches. Writebacks may
       take trackers down to the victim-only reserve, so the free count
       stays at the ordinary reserve and an older ReadShared at ingress is
       never admitted while younger writebacks keep coming in.
     - High
     - Rule R4: while an older request waits for a tracker, younger
       writebacks are admitted only while fewer than ``WRITEBACK_LIMIT``
       hold trackers (section 6.1).
     - writeback_flood (make test).
   * - DR17
     - C1 has a DVM Sync of its own outstanding when its enable is cleared. Its
       input buffers are empty and no tracker holds its request, so it
       leaves the domain and Drained reads 1. C1 is powered down, and the
       DVM Complete for its Sync is then sent to a cluster that cannot
       answer.
     - High
     - Rule R5: a draining cluster stays in the domain while a barrier, DVM
       message or Sync that it issued is outstanding, up to its CR to the
       DVM Complete (section 10.3).
     - dvm_sync_drain (make test), with the Sync issued by the draining
       cluster.
   * - DR18
     - Three I/O ports stream writes to one hot line. Nothing limits their
       requests per line, so they fill the normal trackers on it, and a
       cluster request behind them waits about 50 service times, past
       2,000 cycles.
     - High
     - Rule R6: an I/O port has at most ``IO_LINE_LIMIT`` requests in one
       line queue. Requests to one line are admitted in handshake order, so
       a request held by R6 keeps its place, and rule R7 keeps each port to
       one request at the ingress. The bound then holds for every request
       (sections 5.2 and 6.1 to 6.3).
     - io_line_limit, hammer and hammer_held_io (make test).

3 Review of the progress rules
==============================

Rules R6 and R7 and the bound of section 6.2 were reviewed by a reviewer who
had only the requirements and the specification. The terms of Tables 27 and 28
as they then stood were recomputed and agree (1,940 cycles, counted from the
handshake). Table 3 lists the faults found and the fix that section 6 of the
specification now gives for each.

.. list-table:: Table 3. Faults found in the review of the progress rules
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR19
     - IO0 has a request held by rule R6 on line A. Rule R7 keeps AR and AW
       READY of IO0 low, so a later request of IO0 to line B waits before
       its handshake for as long as the held request waits. The bound counts
       from the handshake and leaves that wait out.
     - High
     - Every bound now runs from the first VALID (section 6.2). The wait of a
       request behind a held request of its own port is a term of its bound,
       one ``t_A + (N + 1) x S`` for each request of the port it waits for,
       so the cost stays with the port that made the hold.
     - held_port_wait (make test) measures the request of IO0 to line B from
       its first VALID against ``T(1)`` of section 6.2 for the terms of the
       test. Before the fix it took 1,478 cycles, 641 of them before its
       handshake, against a bound of 1,460 counted from the handshake.
   * - DR20
     - C0 sends ReadUnique to line B. C1 returns data at once and C2 answers
       39 cycles after its AC. Beats 0 to 2 go out and the last beat waits
       for collation, so the R channel of C0 is held for about 37 cycles and
       a ReadShared of C0 to line A, with its data ready, waits behind it.
       The term 4 x O allows four cycles a response, and the bound becomes
       about 2,290 cycles.
     - High
     - A response whose snoops are not all collated starts on its port's R
       channel only while no other response of the port is ready. A ready
       response then waits behind at most one such hold, which is the term
       ``t_C`` of ``S`` (section 6.2).
     - collation_holds_r (make test) builds the case at the ports, with two
       holders of which one answers slowly and a second response of C0
       ready behind, and checks the wait of the second response against
       ``t_C``.
   * - DR21
     - IO0 has a write queued on line A and a second request held by rule
       R6. A ReadShared of C0 to line A waits at the ingress behind it, and
       rule R7 keeps AR READY of C0 low, so C0 cannot send the DVM Complete
       that the Sync of C1 waits for.
     - Medium
     - A request held by rule R6 keeps no place in the line order, so no
       request waits at the ingress behind it (section 5.2), and the ReadShared
       of C0 is admitted within ``t_A``. Section 6.4 gives the bounds of the
       Sync and the DVM Complete.
     - dvm_complete_behind_held (make test) checks that the DVM Complete of
       C0 is handshaken within ``t_A`` of its first VALID and that the Sync
       of C1 meets its section 6.4 bound. Before the fix the DVM Complete
       waited 322 cycles before its handshake.
   * - DR22
     - A victim placed ahead of a queued request, a writeback that passes a
       request waiting for a tracker, and a head waiting for the response of
       a same-ID predecessor on another line each add time that ``S`` does
       not count.
     - Low
     - The bound is claimed under the conditions of section 6.3, which have
       none of these cases.
     - hammer (make test).
   * - DR23
     - A request refused with SLVERR is neither admitted nor passed to the
       barrier and DVM unit, so rule R7 as written never releases its port.
     - Low
     - Rule R7 now states that a refused request is admitted to a tracker
       for its error response, which releases the port.
     - error_read_lengths and error_write_drain (make test).

4 Review of the memory ports, line buffer and ingress
=====================================================

Three changes were reviewed against the Salado-HN Interface Specification
(sections 2.4, 2.8, 5, 6 and 8), the requirements, the architecture and the
AMBA AXI and ACE Protocol Specification (sections A3.1.1 and A3.3.1). They are
the four-slot request queue of the memory ports, the replay register and
credited R streams of the line data buffer, and the ingress with one address
register per port. The RTL of sal_mem_port, sal_mem_queue, sal_data_buffer,
sal_data_r_stream, sal_ingress and sal_age_matrix was read in full, together
with the parts of sal_tracker_table, sal_tracker_alloc, sal_mbd and
sal_snoop_engine that drive these units (stream pick and room, port release,
sal_mbd streams, the data write of the first snoop response). The other common
blocks (FIFO, skid buffer, arbiter, RAM models) and the rest of the tracker
table were not read. Cases were worked cycle by cycle by hand, two
top-level tests were added, and one Yosys cone check was run on sal_ingress.

No fault was found in the request queue. The cases worked were a read or a
write arriving in the cycle in which an older write of its line leaves the
queue, a read and a write of one line chained behind a posted write, a write
retiring in the cycle a request of its line arrives, all four slots waiting
for B responses or for IDs, and the direct issue of an arriving request.
Same-line order holds in each, and every wait ends with a B or a fill, given
memory that takes an AW without waiting for its W beats (DR24). The test
review2_mem_same_line_stress puts all traffic on one memory port with most B
responses held back and passes on two seeds. Table 26 of the specification
gives the outcome "free" for requests of different lines, but that holds only
while fewer than four requests wait at the port. Section 5.4 states the
four-slot limit, so this is not listed as a fault.

No fault was found in the line data buffer. The cases worked were a bank read
returning while the output register is held, back-to-back drops, a CD beat
taken by bypass followed by beats read from the bank, a bank read and a data
write in one cycle, a gated last beat with a late snoop error, a refused read
of 256 error beats, and a table stream and a sal_mbd stream offered to one
port in one cycle. The replay register neither drops nor repeats a beat, and
stream room counts both offered streams, so no credit is lost or taken twice.

Apart from DR25 below, no fault was found in the ingress beyond DR19 and DR21.
The cases worked were a request refused by rule R6 with a younger request to
its line on another port, a request to the line of the request in the
admission register, W beats arriving before their AW and behind a held AR,
the W beats of a refused write, a barrier in the port register, and AR and AW
valid together on one port. Line order, the W job order and rule R7 hold in
each.

Table 4 lists the faults found, one in the memory port W channel and one in the
ingress.

.. list-table:: Table 4. Faults found in the review of the memory ports, line buffer and ingress
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR24
     - Memory holds AWREADY low until it sees WVALID, which AXI4 allows
       (A3.3.1). IO0 sends a WriteNoSnoop. The memory port keeps WVALID low
       until its AW handshake, so neither handshake ever happens and the B
       never comes. Later requests of the line wait for that B, and once four
       of them fill the queue the port takes nothing more.
     - High
     - W beats are offered as soon as they are drained, in AW order, without
       waiting for AWREADY. A posted write counts as taken once both its AW
       and its last W beat have been handshaken. Same-line order and the
       error path still follow from the B.
     - review2_mem_aw_after_w (make test).
   * - DR25
     - With the AW turn set, AWVALID of a port drops its ARREADY in the same
       cycle, and with the AR turn ARVALID drops AWREADY. That is a
       combinational path from an input to an output of a slave interface,
       which A3.1.1 forbids. A requester that derives AWVALID from ARREADY
       closes a loop.
     - Low
     - AR and AW READY come from flops and are high together while the port
       holds no request, so a lone request is still taken at once. Of an AR
       and an AW taken in one cycle, the AR enters the address register and
       the AW waits in a hold register (rule R7). A first version of this
       hung barrier_b_backpressure. The write taken with a barrier AR half
       reached a tracker before sal_mbd sampled the trackers of the port,
       either because it went first or because it moved up as the barrier
       left, so the AR half waited for the B of that write, which the test's
       memory holds until the AR half is answered. The AR now always goes
       first, and a request behind a barrier is admitted only once sal_mbd
       has taken the barrier. The wait in the hold register is part of the
       term ``W`` of the bound from the first VALID (section 6.2).
     - make elab runs a Yosys cone check of sal_ingress with every flop cut
       and fails on a path from any requester VALID to ``o_ar_ready`` or
       ``o_aw_ready``. It found the two cross paths before the change and
       none after. review2_ready_pair (make test) checks that an AR and an
       AW offered in one cycle on an idle port are both taken at that edge,
       on every port, that a barrier AR half is answered while the write
       taken with it waits for its B, and that a barrier AW half waits for
       the read taken with it.

5 Review of the tracker table, snoop engine, filter and barrier unit
=====================================================================

The RTL of sal_tracker_table, sal_tracker_alloc, sal_tracker_place,
sal_tracker_issue, sal_tracker_entry, sal_tracker_ack, sal_tracker_pick,
sal_snoop_filter, sal_snoop_filter_bank, sal_snoop_engine, sal_mbd,
sal_mbd_dvm and the error log and drain logic of sal_regs was read in full
and checked against the Salado-HN Interface Specification (sections 2.8, 4,
5, 6.1, 7, 8 and 10.3). Cases were worked cycle by cycle by hand, and each
fault below is shown by a top-level test that failed on the reviewed design.

No fault was found in the line queues, victim placement or tracker reserves.
The cases worked were an admission in the cycle its line's tail releases, an
admission in the cycle a victim of its line is created and while that victim
waits for its place, a victim placed ahead of a head whose filter op waits in
the bank's hold slot, a victim placed behind a started head with and without
a successor and in the cycle the head releases, a ReadNoSnoop admitted in the
cycle a victim of its line is created, a refused request in an ID chain, two
victims and an admission in one cycle against the reserve, grant and claim
counts, and the acknowledge order at its wrap. A filter op on a line with a
victim not yet placed is always cancelled in the cycle after the bank takes
it, so no demoted tracker gets a filter response.

No fault was found in the filter banks. The cases worked were same-set ops in
consecutive cycles, an op cancelled in the hold slot and in the decide stage,
two sets closed in one bank with a third victim retried, a hit on an entry
whose marked clusters are all out of the domain, and a unique hint left by a
cluster that drained and came back.

No fault was found in snoop matching and collation. The cases worked were a
CR and the first CD beat of its burst in one cycle, two data responses for
one request in one cycle, dirty data in a later response than the forwarded
one, a second round of the one-holder rule whose target has left the domain,
a line snoop decided before its target left the domain, and the DVM slot and
job queue pointers at their wrap. The faults found are in the error counts
of sal_tracker_ack and sal_snoop_engine, in sal_mbd and sal_mbd_dvm, and in
the posted-write status that sal_mbd reads.

Table 5 lists the faults found. Every test named in it for a fault that is
not fixed is in the test list as a known issue. The last row is a case that
did not fail and is kept as a test.

.. list-table:: Table 5. Faults found in the review of the tracker table, snoop engine, filter and barrier unit
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR26
     - RACK of C0 and C1 and WACK of C2 arrive in one cycle, none with a
       response to acknowledge. These are three errors, and section 8 has the
       count go up once for each and the overflow bit set. sal_tracker_ack
       merges all stray acknowledges of a cycle into one report, and
       sal_regs counts one event per source and cycle.
     - Low
     - sal_tracker_ack passes the number of stray acknowledges of each
       cycle, and sal_regs adds the counts of all error sources.
     - review3_stray_ack_same_cycle (make test) passes, with ERROR_COUNT 3
       and the overflow bit set. error_count_every_event sends a stray RACK
       and WACK from every cluster in one cycle.
   * - DR27
     - C0 and C1 send a CR with no snoop outstanding in one cycle, and C1
       sends another in the next cycle. sal_snoop_engine reports one error
       flag per cycle and ORs the second CR of C1 into its flag, which is
       still waiting behind the report of C0, so one error is not counted.
       Unexpected CD and DVM snoop errors are merged the same way.
     - Low
     - sal_snoop_engine counts every unexpected CR, unexpected CD and DVM
       snoop error in the cycle it arrives and passes the count to sal_regs,
       so no event waits in a flag.
     - review3_stray_cr_repeat (make test) passes, with ERROR_COUNT 3.
       error_count_every_event repeats stray CR and CD from every cluster.
   * - DR28
     - C0 sends a DVM message that C2 answers 300 cycles later, and then a
       memory barrier. Tables 25 and 26 answer each barrier half only after
       all earlier requests of the port have responded, but sal_mbd waits
       only for the port's trackers, and DVM requests use none. Both halves
       were answered about 300 cycles before the DVM message.
     - Medium
     - sal_mbd keeps a flag per port for each kind of R beat it owes (DVM
       message, Sync, DVM Complete and error response), cleared at the R
       handshake, and each barrier half also waits for the flags that were
       set when it arrived. A message or Complete record is not reused
       before the R handshake of its beat.
     - review3_barrier_after_dvm (make test) passes. The halves are answered
       at edges 1,361 and 1,360, after the DVM message at 1,354.
   * - DR29
     - C0 holds RREADY low while its DVM Sync is completed, and answers the
       DVM Complete snoop. It then sends a second Sync before the R handshake
       of the first. Section 4.8 counts the first Sync until that R
       handshake and refuses the second with SLVERR. sal_mbd_dvm counts the
       Sync only until its R stream is handed to the line buffer, so it
       accepts and forwards the second Sync.
     - Low
     - A Sync counts against its cluster until both the CR of its DVM
       Complete snoop and the R handshake of its beat, so the second Sync
       is refused.
     - review3_sync_before_r (make test) passes.
   * - DR30
     - C1 and then C0 read a line with ReadClean from a dirty holder, so two
       posted writes of the line are owed, and memory answers B after 1,500
       cycles. The second write waits in memory port 0 behind the first and
       has no write ID. C0 then sends a synchronization barrier, which Table
       25 holds until the B of every posted write outstanding in the block.
       sal_mbd sees only posted writes that hold a memory write ID, so the
       barrier halves were answered just after the first B (edges 2,708 and
       2,709) and before the second B (edge 4,211). A posted write still in its tracker is missed
       the same way.
     - High
     - The tracker table gives sal_mbd the trackers that owe a posted write
       whose AW and W have not yet been sent to memory, which covers both
       cases. A synchronization barrier first waits for those writes to be
       sent and only then takes its snapshot of the posted write IDs. It can
       therefore also wait for posted writes owed after its own requests
       had responded.
     - review3_sync_barrier_queued_write (make test) passes. The halves are
       answered at edges 4,217 and 4,216, after the second B at 4,211.
   * - (none)
     - C1 holds 64 lines and answers snoops after 200 cycles, and the I/O
       ports keep ReadOnce requests to those lines outstanding. A DVM message
       of C0 needs room for two jobs in every cluster's snoop queue, while
       line jobs need room for one, so line jobs created after the message
       keep taking the space it waits for.
     - None shown
     - A DVM job that has waited a cycle withholds the queue room of its
       targets from new line jobs, and a line job needs room only in the
       snoop queues of its own targets. Section 6.4 bounds the message.
     - review3_dvm_behind_snoop_stream (make test) checks the message against
       the section 6.4 bound for its terms. Before the fix it waited 1,187
       cycles while C1 answered 63 line snoops, where the twelve snoops
       queued or in flight ahead of it take about 300.

6 Review of the progress and layout budget change
=================================================

The progress rules were changed to count every bound from the first VALID, to
admit a request held by rule R6 at the tail of its line queue, and to bound
barriers and DVM requests. The layout was changed to give every unit port a
delay budget. Both changes were reviewed by a reviewer who had only the
requirements, the plan and the ordering and progress sections of the
specification. Table 6 lists the faults found.

.. list-table:: Table 6. Faults found in the review of the progress and layout budget change
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR31
     - IO0 sends A1, A2 and A3 to line A back to back. A2 is held until A1
       releases the line and then joins the tail behind a new request of
       every other port, and A3 waits behind A2 in the address register.
       Under the hammer conditions A2 and A3 take about 2,570 and 3,850
       cycles from their first VALID, past the 2,000-cycle requirement.
     - High
     - Kept, because the cost falls on the port that sends several requests
       to one line, while cluster requests and I/O requests that are not
       held keep the bound ``T(0)``. Section 6.2 gives the bound of an I/O
       request as a formula in the number ``m`` of its port's requests that
       it waits for, and Table 28 gives its values.
     - hot_line_io_storm and held_port_wait (make test) against the bounds
       of section 6.2, and hammer, hammer_held_io and hammer_broadcast
       measured from the first VALID.
   * - DR32
     - Two units that each meet a port budget of half a period with zero
       slack fail when joined, by the wire between them and the skew between
       their clock trees. An input minimum delay of half a period also
       leaves the receiving unit without hold buffers.
     - High
     - The driver's share and the receiver's share add up to one period
       less a reserve of 200 ps for wire and skew and the 50 ps setup
       uncertainty of the clock, which every unit path carries. One row per
       connection sets
       both sides, with the driver's share taken from the composed
       layout-size netlist timed with the reserve on every crossing (make
       budget). An input minimum delay is no larger than the shortest
       clock-to-output path of the driver, and port delays count from the
       clock at a flop of the unit.
     - make budget passes on the final RTL with no composed path missing.
       make pnr passes for sal_regs, sal_mbd and sal_mem_port. The other
       units are listed in the README known issues.
   * - DR33
     - Seven ReadUniques of C0 each wait about 30 cycles for a slow second
       holder after their first three beats and hold the R channel of C0
       for about 210 cycles in all, while the data of a ReadShared of C0 is
       ready. Counted in ``S``, the bound reaches about 2,600 cycles.
     - Medium
     - A response with snoops outstanding starts only while no other
       response of its port is ready, so at most one hold enters ``S`` as
       ``t_C``.
     - collation_holds_r (make test).
   * - DR34
     - Four lines of one memory port each have a read waiting behind a
       posted write that waits for its B, so all four slots are full. The
       head of a fifth line waits up to one memory latency for a slot, which
       ``S`` did not count.
     - Medium
     - The wait for a slot is the term ``t_Q`` of ``S``.
     - The derivation of section 6.2, and a memory port test that holds all
       four slots with B responses held back.
   * - DR35
     - C0 has a synchronization barrier outstanding and, by requester rule
       8, sends no further request, the DVM Complete that a Sync of C1 waits
       for included. The Sync of C1 then waits for the barrier of C0 and the
       requests ahead of it.
     - Medium
     - A cluster may send DVM Complete while its own barrier is outstanding
       (requester rule 8), and sal_mbd takes it.
     - dvm_complete_during_barrier and mbd_port_independence (make test).

The reviewer also worked through these cases and found them sound: the port
order of one port's requests to one line, the absence of a wait cycle through
rules R3 and R4 or through placed victims, at most six predecessors for a
request that is not held, ``t_A`` with woken held requests, the recomputed
terms ``t_L``, ``t_S`` and ``t_M``, and the tracker reserves.

7 Review of the progress rules as built
=======================================

The ordering and progress sections of the specification, as rewritten for the
bound from the first VALID, were reviewed by a reviewer who had only the
requirements and the specification. Every value of Tables 27 and 28 was
recomputed from its formula and agrees. The faults below are waits that the
derivation leaves out and rules that conflict. None of them was fixed in the
RTL when they were found, and each was entered in the known issues of the
README. Table 7 lists them with the rule that the specification now states
for each.

.. list-table:: Table 7. Faults found in the review of the progress rules as built
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR36
     - The hammer conditions let an I/O port keep eight requests on one
       line. The eighth waits through rule R6 for the seven ahead of it, so
       its bound is ``T(7)`` = 14,628 cycles, and Table 28 gave only
       ``T(1)`` and ``T(2)``.
     - High
     - Kept, as for DR31. Table 28 gives ``T(m)`` up to ``m = 7``.
     - hot_line_io_storm and hammer_held_io report the held requests
       against their own bound.
   * - DR37
     - A response whose snoops are collated may start before all of its
       beats are in the line buffer. IO0 sends eight ReadNoSnoop requests,
       memory returns beat 0 at once and beat 3 after 32 cycles, and a
       ready response of IO0 waits behind up to seven such starts, about
       224 cycles where ``4 x O`` counts 32. ``S`` reaches about 451 and
       ``T(0)`` about 3,200 cycles.
     - High
     - A response that does not yet have its whole line in the line buffer
       and its snoops collated starts only while it is the only response
       queued for its port's R channel. A ready response waits behind at
       most one such start, and the responses ahead of it that are not
       ready wait for their data at the same time. Section 6.2 counts the
       hold as ``t_C = max(t_S, L_M) + t_K + BEATS_PER_LINE x b_R``.
     - review4_ready_behind_started (make test) passes: 46 cycles against
       212, never more than one started response ahead.
   * - DR38
     - The line buffer banks serve 13 writers and 9 readers in turn, so an
       R beat can wait 8 cycles and a W beat 12. Section 6.2 leaves this
       wait out of the bound. Counted in full it takes ``S`` to about 515
       and ``T(0)`` to about 3,645 cycles.
     - High
     - Each side of each bank has an owner that moves one bank per cycle,
       and idle slots go round-robin. A W or CD beat waits at most
       ``b_W = NUM_WRITERS`` (13) cycles, a memory R beat 12 and a read
       ``b_R = NUM_READERS - 1`` (8). Section 6.2 counts them in ``t_K``,
       ``t_Q``, ``t_M``, ``t_C``, ``t_O`` and ``t_W``, and Table 28 gives
       the bounds that follow.
     - review4_line_buffer_storm (make test) passes: up to 7 writers and
       4 readers at once, slowest request 1,089 cycles against 4,130.
   * - DR39
     - C0 owes three DVM Completes, for Syncs of C1, C2 and C3. The second
       waits in the sal_mbd register of C0 until the R handshake of the
       first, so the third cannot leave the address register, and it takes
       about 360 cycles against ``T_DC``. A waiting DVM message of the
       cluster adds ``t_DVM`` more.
     - Medium
     - sal_mbd queues the R beats of up to ``NUM_CLUSTERS`` DVM Completes
       per cluster, so a DVM Complete is taken at once and only a DVM
       message of the cluster holds the register, ``D = j x t_DVM``
       (section 6.4). ``t_R`` counts the beats of two earlier DVM Completes
       ahead of a DVM Complete, and Table 28 gives ``T_DC`` and the Sync
       row with them.
     - None yet.
   * - DR40
     - The R beat of a Sync of C0 waits behind a started response while
       the DVM Complete of C1 arrives and the ``SNP_DVM_COMPLETE`` reaches
       C0, which answers its CR and sends a second Sync at once. Rule 9
       counts the first Sync as ended at that CR, but section 4.8 ends it at
       the later of the CR and the R handshake, so the second Sync gets
       SLVERR.
     - Medium
     - Requester rule 9 now ends a Sync at the later of the CR handshake of
       its ``SNP_DVM_COMPLETE`` snoop and its R handshake, as section 4.8
       does, so the cluster waits for both before it sends a second Sync.
     - review4_sync_behind_started (make test) passes.
   * - DR41
     - A DVM job does not hold back other DVM jobs. A Sync of C2 that waits
       for room at C0 can be passed by a Sync of C0, so C1 sees the Sync of
       C0, a message of C2 and then the Sync of C2. If a DVM Complete
       completes the oldest Sync by age, the Sync of C2 can complete before
       C1 has handled the message.
     - Medium
     - A DVM Complete completes the Sync whose ``SNP_DVM_SYNC`` reached that
       cluster first, in its AC order (Table 25), and a cluster sends its DVM
       Completes in that order (requester rule 9). The snoop engine takes one
       DVM job at a time into the snoop queues of all its targets, so no DVM
       job passes another at any target and the AC order is the order in
       which sal_mbd forwards the jobs, which sal_mbd_dvm uses.
     - review4_sync_passes_waiting (make test) passes. C1 receives the two
       Syncs in job order, and each Sync ends after every target's DVM
       Complete for it.
   * - DR42
     - A ReadClean of C0 hits UniqueDirty in C1 while all four slots of the
       memory port are held. C0 acknowledges and sends an Evict of the line,
       which then has its own port's request ahead of it, because rule R1
       keeps the line until the posted write is taken.
     - Low
     - The remaining time of the cluster's own previous request, at most
       ``t_Q``, is a term of ``T_E(m)`` and ``T(m)`` (section 6.2).
     - None yet.
   * - DR43
     - ``t_M`` counts one cycle for each other line in the memory port, but
       a write ahead holds the W channel for four beats. Three writes ahead
       give 48 to 52 cycles against 47.
     - Low
     - ``t_M`` counts every other line in the port queue as a write of
       ``BEATS_PER_LINE`` beats (section 6.2).
     - None yet.
   * - DR44
     - ``t_R`` counts the line responses of the port but not the other
       sal_mbd beats of the port (Sync and DVM Complete), up to two cycles
       more.
     - Low
     - ``t_R = t_O + t_C + 5`` counts the other R beats that sal_mbd can
       owe the port. A DVM Complete can find a barrier half, a message beat,
       a Sync beat and two earlier DVM Complete beats ahead of it
       (section 6.4).
     - None yet.
   * - DR45
     - Table 26 and section 6.4 say that a barrier or DVM request waits only
       for requests of its own port, but the DVM slots of the snoop engine
       (``t_J``), the barrier and DVM register of the ingress (``t_B``) and
       the error register of sal_mbd are shared by every port.
     - Low
     - Table 26 and section 6.4 name the three shared resources. The ingress
       register is within ``t_B`` and the DVM job slots within ``t_J``. A
       refused request waits for the error register at most
       ``(NUM_PORTS - 1) x (t_X + t_R)``, and no request is refused under the
       hammer conditions.
     - None yet.
   * - DR46
     - Section 6.4 says that no request waits at the ingress behind a held
       one, but a barrier of an I/O port waits behind its own port's held
       request (rule R7), and Table 28 gives no I/O barrier bound.
     - Low
     - A barrier of an I/O port behind held requests of its port takes
       ``T_MB(m) = W_B + T_E(m) + t_X`` and ``T_SB(m)``, with ``m`` as in
       section 6.2. Table 28 gives ``m = 1`` and ``m = 6``.
     - None yet.

The reviewer also worked through these cases and found them sound: the tracker
budget of the hammer test, the wake of a held request with one and with two
requests of its port ahead, an AR and an AW to one line in one cycle, an I/O
write that releases its line before its B followed by a read of the line from
the same port, a victim placed ahead of a request that has not started, the
acknowledge hold with victims, rule R4 under a writeback stream, a DVM Complete
during its own cluster's barrier, two clusters with crossed Syncs, the window of
section 4.8, the snoops in flight and the memory IDs under the hammer
conditions, and rule R3 with held requests.
