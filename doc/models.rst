===========================
Salado-HN Coherence Models
===========================

Two Murphi models check the coherence protocol of the home node ahead of its
RTL. The message model follows the messages of one line between three
clusters, an I/O requester, the home and memory. The pipeline model follows
the tracker table and one snoop filter bank cycle by cycle. Both are checked
with Rumur (Debian package ``rumur``) by ``make model``. The rules and section
numbers cited are those of the Salado-HN Interface Specification.

1 Message model
===============

1.1 Contents
------------

The model (``model/sal_message.m``) holds one line, three clusters (C0 to C2)
and one I/O requester. Clusters are a symmetric set, so the checker merges
states that differ only by a permutation of clusters. Table 1 lists the parts
of the model.

.. list-table:: Table 1. Parts of the message model
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Contents
   * - Cluster
     - Line state (Invalid, UniqueClean, UniqueDirty, SharedClean,
       SharedDirty), at most one outstanding request, and the W data of an
       outstanding WriteBack or WriteClean. A cluster issues requests from
       the states of Table 15, stores to a unique line when it has no
       request outstanding, and answers snoops as Table 16 and requester
       rules 3 and 4 allow.
   * - I/O requester
     - One outstanding ReadOnce or WriteUnique.
   * - Channels
     - One slot per cluster for each of snoop, snoop response (CR with its
       CD data), response (R or B) and acknowledge. Only the active request
       snoops and it collates every answer before it completes, so one slot
       is enough, and a message sent into a full slot is an error.
   * - Line queue
     - Requesters in arrival order, up to four. A cluster that has taken its
       response may issue again while its previous request still waits for
       the acknowledge at the head. A requester does not issue while the
       queue is full.
   * - Filter entry
     - Three presence bits and the unique hint, updated at lookup as
       sections 4.2 to 4.6 give, with the one-holder rule. The holder
       snooped first is left free.
   * - Active request
     - Targets pending, deferred holders, forwarded data, PassDirty,
       IsShared, the CleanUnique performed as ReadUnique, the posted write
       and the acknowledge.
   * - Memory port
     - Up to two writes owed by requests and not yet taken, and one taken
       write on its way to memory. A read waits until every taken write has
       reached memory (section 5.4).

Every copy of the line, in a cache, in memory, in a message or in the memory
port, carries one bit that says whether it equals the latest write. A store,
the completion of a MakeUnique and the post of a WriteUnique make a new latest
value and clear the bit everywhere else. A partial WriteUnique takes the bit
of the line it is merged into, so a merge into old data is caught at the next
read. Unlike a version counter, the bit cannot wrap.

1.2 Checks
----------

Table 2 lists the properties checked in every reachable state.

.. list-table:: Table 2. Properties of the message model
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Exact form
   * - At most one dirty owner
     - No two clusters hold UniqueDirty or SharedDirty at once.
   * - A unique copy is the only copy
     - A cluster in UniqueClean or UniqueDirty is the only valid copy.
   * - Presence bits cover every copy
     - Every cluster that holds the line is marked, except while an
       invalidating snoop (``SNP_CLEAN_INVALID``, ``SNP_READ_UNIQUE`` or
       ``SNP_MAKE_INVALID``) to it sits in its snoop channel, and except
       while its own WriteBack, WriteEvict or Evict is the active request
       after lookup. Both windows exist because the bit is cleared at lookup,
       before the copy goes.
   * - Unique hint
     - When set, exactly one presence bit is set.
   * - Every copy holds the latest value
     - Every valid copy is current, except the writer's own copy between the
       post of its WriteUnique and the B that merges the write into it. The
       line is locked in that window, so no request can read the old copy.
   * - Reads return the latest value
     - A cluster's read data is current when the cluster takes it. A
       ReadOnce returns a value that was latest at some moment after its
       lookup, because a holder may keep a unique copy across the ReadOnce
       snoop and store at once.
   * - Dirty data is never lost
     - When no request or message is in flight and no cluster is dirty,
       memory holds the latest value.
   * - Unexpected messages
     - A response with no request outstanding, a data response to a cluster
       that holds the line, a dataless CleanUnique response to a cluster
       without a copy, a B to a read, a snoop response with no snoop
       outstanding, an acknowledge with nothing outstanding and data on
       ``SNP_MAKE_INVALID`` are errors.
   * - Deadlock
     - No reachable state has only enabled rules that leave it unchanged.
       Every requester can always issue unless it waits, so a request that
       can never complete leads to a state in which all requesters wait and
       nothing moves.

1.3 Left out
------------

The model leaves out the following, to stay within five minutes or because
another check covers it:

- ReadNotSharedDirty, which takes the same path as ReadClean in the home.
- WriteLineUnique. Its filter update and requester handling equal those of
  WriteUnique, and MakeUnique covers its ``SNP_MAKE_INVALID`` snoop.
- ReadOnce from a cluster, which is served as the I/O ReadOnce is.
- Clean lines dropped without an Evict. Stale presence bits still arise from
  snoops that leave a cluster Invalid.
- Cache maintenance, non-snooping requests, barriers, DVM, the drain, the
  broadcast mode, errors and reset.
- Beats and strobes, since data is one bit per copy.
- More than one line, and with it same-ID order and filter victims, which
  the pipeline model covers.
- A fifth request in the line queue. All three clusters and the I/O
  requester can be queued together, but a cluster that has taken its
  response cannot then issue again until an entry leaves. The queue had
  five slots until the run grew past five minutes on a loaded machine, and
  four slots take about two thirds of the states.

2 Pipeline model
================

2.1 Contents
------------

The model (``model/sal_pipeline.m``) has the tracker table of the proof size
and one filter bank. One clock rule advances every unit by one cycle. Each
unit reads the table as it was at the clock edge, so nothing freed or started
in a cycle is seen before the next one. Between two edges, requests arrive
and snoops, memory accesses and acknowledges finish in any number and order.
Trackers, lines and ports are symmetric sets. Table 3 lists the parts of the
model.

.. list-table:: Table 3. Parts of the pipeline model
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Contents
   * - Ingress
     - Two requests in age order, each from one of two ports, with at most
       one request of a port waiting (rule R7). A request is ordinary
       (allocates in the filter, as ReadShared does), a writeback (looks up
       without allocating) or non-snooping (no filter op), on one of three
       lines. Each port sends with one ID, so the port of an ordinary or
       non-snooping request also names its ID chain. Writebacks are not
       chained.
   * - Tracker table
     - Four trackers, two of them reserved and one of those for victims
       only. A tracker holds its kind, line, port, phase, age rank, line
       queue link and ID predecessor link.
   * - Admission
     - One request per cycle, the oldest admissible. Ordinary and
       non-snooping requests need more than two free trackers, writebacks
       more than one, within rule R4 with ``WRITEBACK_LIMIT`` set to 1. An
       ordinary or non-snooping request is held while a tracker of its port
       holds its line (rule R6 with a limit of one). A held request keeps no
       place and is admitted like a new arrival once that tracker frees. A
       request that is not held is not admissible while an older request of
       its line that is not held waits at the ingress (section 5.2). The
       hazard CAM appends the tracker to the tail of its line queue, or makes
       it the head of an idle line.
   * - Filter bank
     - One set of one way, so every allocating miss on a valid entry needs a
       victim. A row is read in one cycle, compared and decided in the next,
       and written at the first free RAM cycle after that, a pending write
       going ahead of any read. A set is not read while an earlier op on it
       has not written. A hit that leaves the row unchanged writes nothing.
   * - Victims
     - A victim takes a tracker at the decision that makes it, either an
       unreserved free tracker or the one its retry claim holds. It is linked
       in the next cycle through the admission slot, behind a head that has
       started and ahead of one that has not. The set is closed to reads
       until then.
   * - Retry claim
     - An op that finds no tracker for its victim writes nothing and
       retries. Claims are served in retry order, each taking the next
       released tracker before admission or another victim can.
   * - Completion
     - A started tracker responds once its ID predecessor has responded and
       frees at its acknowledge. Victims and writebacks free when their
       outside work is done. A freed head passes the line to its successor.

2.2 Checks
----------

Table 4 lists the properties checked in every reachable state.

.. list-table:: Table 4. Properties of the pipeline model
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Exact form
   * - One active tracker per line
     - No two started trackers hold the same line.
   * - Arrival order per line
     - No request is admitted while an older request of its line that is not
       held waits at the ingress. The check is made in the admission step.
   * - One request of a port per line queue
     - No two trackers other than victims and writebacks hold the same port
       and line.
   * - Admission order per line
     - A tracker other than a victim starts only when no older tracker
       other than a victim waits on its line.
   * - Same-ID response order
     - An ordinary or non-snooping tracker responds only when every older
       one of its port has responded.
   * - Victims leave no stale miss
     - An allocating lookup never misses on a line that a cluster may still
       hold. The checker marks a line when a lookup allocates or hits it and
       clears the mark when its victim frees or a writeback removes its last
       holder.
   * - Deadlock
     - As in the message model. Arrivals stop once the ingress is full, so a
       stuck tracker leads to a state in which only clock edges that change
       nothing are enabled.

2.3 Left out
------------

The model leaves out the following:

- The second bank and further sets and ways. With one set, every op on the
  bank is served oldest first, and a younger request can start ahead of an
  older one only when the older one waits in its line queue.
- Forwarding of a written row to a read of the same set. The model stalls.
- Data, snoop targets and memory. A tracker's snoops and memory access are
  one event that ends at any time.
- The difference between cluster and I/O ports. The hold of rule R6 applies
  to the ordinary and non-snooping requests of every port, which adds only
  behaviour, because a cluster never sends a second request to a line
  (requester rule 2) and an I/O port sends no writebacks. The release of an
  I/O write at the post of its memory write is left out, so a tracker holds
  its line until it frees.
- Barriers and DVM.
- Waits before the handshake. Rule R7 appears only as a limit on arrivals,
  because nothing in the model waits for a port to take a request.
- Fairness. Murphi checks safety and deadlock, so rules R4 and R7 and the
  bound of section 6.2 are only checked not to cause a deadlock.

3 Rules
=======

3.1 Decided rules confirmed
---------------------------

Each model keeps a constant for each decided rule it depends on. Table 5
gives what the model finds with the rule removed. The counterexamples are
described in section 5.

.. list-table:: Table 5. Decided rules with the rule removed
   :header-rows: 1
   :widths: 30 26 44

   * - Rule
     - Model constant
     - Without the rule
   * - Rule R2, the writer of a WriteUnique keeps its presence bit
     - ``KEEP_WRITER_PRESENCE``
     - Presence coverage fails (writeunique_keeps_writer_bit).
   * - Rule R1, no release before the memory port has taken the owed writes
     - ``RELEASE_AFTER_TAKE``
     - A read returns an old value (io_writeunique_then_read).
   * - Requester rule 4, a CleanUnique keeps its copy
     - ``CLEAN_UNIQUE_KEEPS_COPY``
     - A dataless CleanUnique response reaches a cluster without a copy
       (cleanunique_keeps_copy_on_readonce).
   * - Acknowledge hold (section 5.5)
     - ``HOLD_UNTIL_ACK``
     - Presence coverage fails and a write merges old data
       (ack_holds_line).
   * - Victim ahead of a head that has not started (section 5.6)
     - ``VICTIM_AHEAD_OF_IDLE``
     - A lookup misses while a holder still has the line
       (victim_ahead_of_idle_head).
   * - Victim behind a head that has started (section 5.6)
     - ``VICTIM_BEHIND_STARTED``
     - Two trackers are active on one line (victim_behind_started_head).
   * - Rule R3, no start before the same-ID predecessor has started
     - ``START_AFTER_PREDECESSOR``
     - No deadlock at this size. An ordinary request is admitted only while
       at most one tracker is in use, so at most two ordinary trackers
       exist. The deadlock of DR15 (Salado-HN Design Review, Table 2) needs
       a victim behind the younger same-ID request, made by the lookup of a
       third ordinary request, and that request cannot hold a tracker beside
       the two. The rule stays, and the same_id_victim test at full size
       must cover it.
   * - Rule R4, writebacks capped while an older request waits
     - ``CAP_WRITEBACKS``
     - No deadlock, and the same states are reachable. A writeback admitted
       past a waiting request leaves a state that a later arrival of that
       request also reaches. The rule bounds the wait of an ordinary
       request, which is a fairness property.
   * - Requests of one line that are not held admitted in handshake order
       (section 5.2)
     - ``ADMIT_IN_LINE_ORDER``
     - A writeback is admitted ahead of an older request of its line that
       waits for a tracker (writeback_behind_waiting_read).
   * - Rule R6, a request over the per-line limit held at the ingress
     - ``HOLD_OVER_LINE_LIMIT``
     - A port has two requests in one line queue (io_line_limit).
   * - Rule R7, one address request per port at the ingress
     - ``ONE_REQUEST_PER_PORT``
     - No error. The rule only limits arrivals here. Its purpose, to keep
       one request per port ahead of any request at the admission register,
       concerns the bound, which the model does not check.
   * - Set closed until its victim is linked
     - ``CLOSE_SET_FOR_VICTIM``
     - No change at this size. The victim is linked in the cycle in which
       the write-back occupies the RAM, so no read can reach the set
       earlier. The rule is needed once a link can wait more than one
       cycle or a read takes a written row by forwarding.

3.2 Rules decided by the models
-------------------------------

The following rules were fixed while the models were written. The checks pass
with them, and the specification must state them.

1. A cluster does not store to a line while it has a request outstanding on
   it.
2. The requester of a WriteUnique merges its write into its own copy when the
   B arrives. The copy is older than the latest write between the post and
   the B, and the line lock keeps every other request out of that window.
3. A ReadOnce returns a value that was latest at some moment between its
   lookup and its data, because a holder may keep a unique copy across
   ``SNP_READ_ONCE`` and store at once. A golden-memory check of ReadOnce
   must accept that value.
4. The presence coverage invariant holds in the exact form of Table 2. A
   formal property or assertion that leaves out either window fails on
   legal traffic.
5. When a WriteBack, WriteEvict or Evict clears the last presence bit, the
   unique hint is cleared with it.
6. A filter victim is linked into its line queue through the admission slot
   in the cycle after the decision that made it, and no ingress request is
   admitted in that cycle.
7. A tracker freed in a cycle can be given out from the next cycle.
8. A victim takes its tracker at the decision. An op that finds no unreserved
   free tracker and holds no met claim retries.
9. Retry claims are served in retry order. A claimant that a victim moves
   back keeps its claim, and the tracker held for it stays reserved until it
   repeats its op.
10. The ID predecessor is the youngest valid tracker with the same port,
    channel and ID at admission. The link is dropped when the predecessor
    frees. Victims have no predecessor and start as soon as they head their
    line.
11. ``WRITEBACK_LIMIT`` must be at most
    ``NUM_TRACKERS - NUM_RESERVED - 1``, otherwise rule R4 cannot make room
    for a waiting ordinary request. At the proof size that is 1, while
    Table 1 gives 6, which leaves rule R4 without effect there. The model
    uses 1.

4 Results
=========

Table 6 gives the results of ``taskset -c 0,1 nice make model``, which keeps
the whole target on two cores. The two models run on two threads. The
counterexample runs use one thread, so that each stops at the same first
error every time. Each run is limited to 300 s. The whole target took 503 s
on a machine shared with other builds (load average about 30 on eight
cores). On an idle machine the message model took 132 s and the pipeline
model 59 s, before the cuts and rules of this version.

.. list-table:: Table 6. Model results
   :header-rows: 1
   :widths: 40 16 16 10 18

   * - Run
     - States
     - Rules fired
     - Time
     - Outcome
   * - Message model
     - 4,412,630
     - 12,906,042
     - 229 s
     - No error
   * - Pipeline model
     - 1,461,912
     - 4,410,684
     - 131 s
     - No error
   * - Message model without ``KEEP_WRITER_PRESENCE``
     - 56,442
     - 103,671
     - 1 s
     - Counterexample
   * - Message model without ``RELEASE_AFTER_TAKE``
     - 12,957
     - 24,932
     - 1 s
     - Counterexample
   * - Message model without ``CLEAN_UNIQUE_KEEPS_COPY``
     - 555,997
     - 1,155,682
     - 17 s
     - Counterexample
   * - Message model without ``HOLD_UNTIL_ACK``
     - 9,415
     - 18,304
     - 0 s
     - Counterexample
   * - Pipeline model without ``VICTIM_AHEAD_OF_IDLE``
     - 352,155
     - 910,845
     - 23 s
     - Counterexample
   * - Pipeline model without ``VICTIM_BEHIND_STARTED``
     - 68,346
     - 134,256
     - 3 s
     - Counterexample
   * - Pipeline model without ``ADMIT_IN_LINE_ORDER``
     - 6,378
     - 8,782
     - 0 s
     - Counterexample
   * - Pipeline model without ``HOLD_OVER_LINE_LIMIT``
     - 71
     - 145
     - 0 s
     - Counterexample

The message model with a line queue of five slots reached 6,490,000 states
in 300 s on the same loaded machine and was stopped there, which is why the
queue now has four. The pipeline model with a port of its own in every
tracker, beside the ID stream, passed 3,650,000 states in 300 s without
ending. Each port now sends with one ID, which gives the 1,461,912 states
above.

Table 7 gives the runs with a rule removed that find nothing, made with
``make -C model relaxed`` on one thread and two cores of the same loaded
machine, with the time limit raised (``LIMIT=1200``). Without rule R7 two
requests of one port may wait together, and the state count almost doubles.

.. list-table:: Table 7. Runs with a rule removed and no error
   :header-rows: 1
   :widths: 40 16 16 10 18

   * - Run
     - States
     - Rules fired
     - Time
     - Outcome
   * - Pipeline model without ``START_AFTER_PREDECESSOR``
     - 1,456,991
     - 4,398,539
     - 133 s
     - No error
   * - Pipeline model without ``CAP_WRITEBACKS``
     - 1,461,912
     - 4,410,684
     - 118 s
     - No error
   * - Pipeline model without ``CLOSE_SET_FOR_VICTIM``
     - 1,461,912
     - 4,410,684
     - 114 s
     - No error
   * - Pipeline model without ``ONE_REQUEST_PER_PORT``
     - 2,767,713
     - 8,345,295
     - 215 s
     - No error

5 Counterexamples
=================

Each counterexample below is named so that a directed test at the top level
can repeat it on the full design. Table 8 gives the stimulus, the expected
outcome with the rule in place and the outcome the model shows without it.

.. list-table:: Table 8. Counterexamples
   :header-rows: 1
   :widths: 18 34 24 24

   * - Name
     - Stimulus
     - Expected
     - Seen without the rule
   * - writeunique_keeps_writer_bit
     - C1 reads the line by ReadShared and gets UniqueClean. An I/O
       ReadOnce snoops C1, which keeps SharedClean. C1 then issues a partial
       WriteUnique.
     - C1 stays marked, so a later ReadUnique from C0 snoops C1.
     - The entry is freed at the lookup of the WriteUnique while C1 holds
       SharedClean.
   * - io_writeunique_then_read
     - No cluster holds the line. An I/O WriteUnique is followed by a
       ReadShared from C2. The I/O write is merged and owed to the memory
       port.
     - The ReadShared waits for the write at the memory port and returns
       the I/O data.
     - The line is released before the port takes the write, and the
       ReadShared reads memory ahead of it and returns the old line.
   * - cleanunique_keeps_copy_on_readonce
     - C1 reads the line by ReadShared and gets UniqueClean. An I/O
       ReadOnce leaves C1 SharedClean. C1 issues CleanUnique behind a second I/O ReadOnce,
       whose one-holder snoop goes to C1.
     - C1 keeps its copy on the ReadOnce snoop, and the CleanUnique
       completes with one dataless beat.
     - C1 drops to Invalid and stays marked, and the dataless CleanUnique
       response reaches a cluster without a copy.
   * - ack_holds_line
     - C1 issues MakeUnique with a ReadUnique from C2 queued behind it. C1
       is slow to take its response.
     - The ReadUnique waits for the acknowledge of C1, and its snoop then
       takes the dirty line from C1.
     - The line is released at the response. The snoop reaches C1 before
       the response does, C1 answers from Invalid and then holds
       UniqueDirty unmarked, so C2 reads old data from memory.
   * - victim_ahead_of_idle_head
     - A ReadShared of line A completes and fills the set. A ReadShared of
       B and then one of A arrive. The lookup of B evicts A while the A
       request heads its line and has not looked up.
     - The victim of A is placed ahead of the A request, which looks up
       after the back-invalidation.
     - The victim is placed behind, and the A request misses in the filter
       while the holder still has A.
   * - victim_behind_started_head
     - A ReadShared of B allocates and starts its memory read. A ReadShared
       of C then evicts B.
     - The victim of B waits behind the B request.
     - The victim is placed ahead, and it and the B request are active on
       B at once.
   * - writeback_behind_waiting_read
     - Two trackers are in use, so an ordinary request of line A waits at
       the ingress for a tracker. A writeback of A from another port
       arrives behind it.
     - The writeback waits behind the ordinary request of its line.
     - The writeback takes a reserved tracker and is admitted first.
   * - io_line_limit
     - A port sends an ordinary request to line A, and then a second one to
       line A while the first is still queued.
     - The second request is held at the ingress until the first frees and
       then joins the tail of the line queue.
     - Both requests are in the line queue at once.

6 Running the models
====================

``make model`` builds both models and checks them, then checks that each
counterexample of Table 8 is still found with its rule removed. Generated C and verifiers are placed
in ``build/model``, and each verifier writes its log beside it. The verifier C
is compiled with ``-O2 -mcx16``. A run fails when it finds an error or a
deadlock, when a counterexample is no longer found, or when it takes longer
than 300 s.

``make -C model relaxed MODEL=pipeline RULE=START_AFTER_PREDECESSOR`` runs one
model with one rule removed and reports what it finds without a verdict.
