# Salado-HN

Salado-HN is a snoop-filtered coherent home node for four caching CPU clusters
and three I/O-coherent masters, written in SystemVerilog. It serializes every
shareable line, keeps an inclusive snoop filter of 32,768 entries in SRAM
macros, snoops the holders it finds there and reaches memory through two
128-bit AXI4 master ports. The target is ASAP7 at 425 MHz with one clock.

## Release

This is release 1.0. The ID register reads 0x5341_0100: block code 0x5341,
major version 1 and minor version 0, as `include/sal_regs.h` and Table 31 of
the interface specification give them. Every feature below is built and
tested, and no data corruption or hang is known. The sign-off checks of the
release stand as the table below gives them, and each miss is in the known
issues.

| Check | State | Measured by |
|---|---|---|
| Lint, elaboration, the whole test list with coverage, mutants and proofs | Pass | `.ci/run` |
| Protocol and pipeline models | Pass, each within five minutes on two cores | `make model` |
| Layout of every unit, routed with no DRC violation and no negative slack at WC and BC | sal_regs, sal_mbd, sal_mem_port, sal_snoop_engine, sal_ingress and sal_snoop_filter pass. The line data buffer is routed with no DRC violation and misses WC setup by 2.6 ps at a flop-driven output. The tracker table was stopped in detailed routing | `make pnr` |
| One top-level test on the synthesized netlist, and reset from X with every control output known | Pass on the layout-size netlist of the final RTL | `make gate` |
| Full-size design synthesized and timed | Synthesized from the final RTL under the clock uncertainty, worst setup slack -938.9 ps before placement | `make synth SIZE=full` |

## Block diagram

```
   C0..C3 (AR AW W | R B | AC CR CD RACK WACK)     IO0..IO2 (AR AW W | R B)
        |                                                  |
   +----v--------------------------------------------------v----+
   | sal_ingress: port registers, checks, age-ordered admission |----> sal_mbd
   +----+-----------------------------+-------------------------+     barriers, DVM
        | one request per cycle       | W beats                          |
   +----v-------------------+   +-----v--------------------------+      |
   | sal_tracker_table      |   | sal_data_buffer                |<-----+ R
   | 64 trackers, line CAM, |-->| one line per tracker, 4 banks, |--> R to requesters
   | line queues, ID chains |   | merges, R streams              |
   +--+--------+--------+---+   +-----^-----------------^--------+
      |        |        |             | CD data          | fill / drain
      |  +-----v-----+  |       +-----+----------+  +----+----------+
      |  | sal_snoop |  +------>| sal_snoop      |  | sal_mem_port  |x2 --> AXI4
      |  | _filter   |  jobs    | _engine        |  | IDs, ordering |
      |  | 2 banks   |          | AC, CR, CD     |  +---------------+
      |  +-----------+          +----------------+
      +--> B to requesters                       sal_regs: APB, modes, error log
```

## Features

The features below are built and exercised by the tests that `make test` runs.

| Feature | State |
|---|---|
| Seven requester ports, every request of the interface specification | Built and tested, with refused requests answered in full (ARLEN + 1 error beats, B after the last W beat) |
| Tracker table with line queues, same-ID chains, reserved classes and victim placement | Built and tested |
| Admission in handshake order on each line, one address request per port, and requests over the I/O per-line limit admitted at the tail once their port's earlier request releases the line (rules R6 and R7) | Built and tested |
| Two-bank snoop filter with read-modify-write pipelines, victims and clear after reset | Built and tested |
| Snoop engine with eight snoops in flight per cluster, a slot freed by a CR without data refilled in the next cycle, room checked per target cluster, DVM jobs taken within two line jobs, and CD bypass to R | Built and tested |
| Line data buffer with masked merges, a tracker held until every fill and CD beat of its line is written, bank slots with a fixed owner so that every writer and reader waits a bounded time, READY outputs from flops, credited R streams in arrival order, and an early R start only for a response alone in its port's queue | Built and tested |
| Two AXI4 memory ports with same-line write-before-read order, where other lines may pass, W beats that do not wait for AWREADY, and RREADY and W driven from flops | Built and tested |
| Barriers, DVM forwarding and DVM Sync collection, with one request register per port and a queue of four DVM Complete responses per cluster in sal_mbd | Built and tested, with random DVM traffic from all four clusters across a drain |
| APB register file, error log, drain and broadcast mode | Built and tested, with mode switches under traffic |
| Proof harness at proof size, with its properties bound into every simulation | Built; bounded proofs pass at the depths of `doc/verification.rst`, none unbounded (known issues) |
| Line, branch and cover-point coverage of the RTL | Measured in CI by `make coverage` |

## Use

CI runs `make lint elab coverage mutants` and `make formal`, which `.ci/run`
calls after it installs what it needs. `make coverage` runs and checks the
whole test list as `make test` does, so the list runs once. With six cores or
more every target starts at once, with the proofs three tasks at a time at
normal priority and the builds below them, and on fewer cores the targets run
one after the other with the proofs last.
The RTL file list is `rtl/sal_home_node.f` and the testbench list is
`dv/sal_tb.f`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design at full and layout size and with a one-way filter (`SF_WAYS` 1), and the testbench, side by side |
| `make elab` | Yosys reads the design and fails on a latch, loop, initial value, undriven or multiply driven net, or on a path from a requester VALID to AR or AW READY |
| `make test` | Builds the testbench with Verilator, and once more for each set of testbench parameters that a line of `dv/tests/testlist` names, and runs every test of the list |
| `make coverage` | Builds the testbench with line, branch and cover-point coverage, runs and checks every test of the list as `make test` does, merges the databases and fails below 90% of the RTL's lines or branches, on a missed cover point or on an exclusion of `dv/coverage/exclusions.tsv` that matches nothing |
| `make mutants` | Applies each row of `dv/mutants/table.tsv` to a copy of `rtl/`, builds the testbench and runs the row's test, or proves the row equivalent from reset with SymbiYosys, and fails unless every row is killed, proved equivalent, waived or a listed known issue |
| `make formal` | Runs every task of `formal/sal_home_node.sby`, each in its own sby call with its own timeout, and fails on a task that fails, times out or is undecided |
| `make model` | Runs the two Murphi models in `model/` (outside CI) |
| `make synth SIZE=full` or `SIZE=layout` | OpenROAD flow synthesis on ASAP7 at 425 MHz |
| `make pnr` or `UNIT=<module>` | Layout of each unit at layout size with the OpenROAD flow, checked for routing, DRC and slack at both corners, and the gate-level simulation of the units that have one (outside CI) |
| `make gate` | Simulates the layout-size netlist of `make synth SIZE=layout` the test gate_mixed in Verilator on the netlist flattened to the cells' Liberty functions, and the reset check from X in Icarus with the platform's cell models (outside CI) |
| `make budget` | Synthesizes every unit and the block at layout size, times the composed block with the reserve on every crossing between units and writes the connection budgets of `syn/budget_table.tcl`, and fails on a composed path that misses or on logic in the top level (outside CI) |

The mutant table holds deliberate test bugs, one line each, drawn by
`dv/mutants/draw.sh` with a fixed random source. A unit gets its share of the
30 mutants by logic lines, and half of the rows sit on control lines. Every
unit has been drawn, and the rounding of the shares gave 31 rows (16 control,
15 data). Row M12 left the table when the line buffer no longer had its line,
so 30 rows remain. The memory port's share counts the lines of `sal_mem_queue` with
those of `sal_mem_port`. A later draw only adds rows. The rows that name a
test share one testbench, built from a copy of `rtl/` in which the statement,
`if` condition or continuous assignment of each row holds both its original
and its mutated text, and `+SAL_MUTANT=<number>` selects the row at run time.
The copy exists only in the build folder. Every test of these rows must also
pass on that build with no row selected, or the run fails, so that a fault
of the copy cannot pass for a kill. A row whose construct cannot be placed in
the copy builds its own testbench. A row that survives and is neither proved
nor waived is marked in its reason column as a known issue. It still runs in
every `make mutants`, is listed in the known issues and does not fail the run.
No row is so marked. M01 is killed by dvm_complete_queue_full, and M08 by
readshared_random, since stress_mixed_stalled no longer reaches it once a
tracker waits for its last fill beat.

No test can kill M02 or M30, which change a reset value that is written
before it is read. Each of these rows is proved instead by its own
SymbiYosys file in `dv/mutants/`, which joins the unit and its mutated copy
in a miter, asserts reset in the first cycle and proves with ABC (scorr,
then pdr) that every output matches in every cycle. A bounded result counts
as not proved. The proofs hold for copies whose registers without reset
start at zero. The input rules they assume come from the unit's own input
checks and the AXI4 valid and ready rules.

Two rows are waived. M04 changes only the address of `SNP_DVM_COMPLETE`,
which the cluster ignores. M06 removes the filter bank's closed-set check,
which repeats a guard of the tracker table (every filter op of a line whose
victim waits is cancelled, and other lines of the set read a row that is
already written), so only the timing of a lookup changes.
victim_wait_set_reads drives such lookups and the mutant passes it.

Interface, registers and rules are in `doc/interface.rst`. The design review
table is `doc/design_review.rst`, the proofs and the coverage are described in
`doc/verification.rst` and the models in `doc/models.rst`. Software sees the
register map in `include/sal_regs.h`.

## Results

The simulation figures below were measured on the design at full size, in
a run of the whole test list under `make test`. Each names the test that
measured it. Progress figures run from the first cycle in which the
requester drives VALID to the response handshake, as section 6 of the
interface specification counts them, with the time from the address
handshake in parentheses. The slowest request from its first VALID in the
hammer runs is one of the first requests after reset, whose wait includes
the filter clear. Every bound that a test checks is computed in
`dv/tests/sal_bound_pkg.sv` from the terms and formulas of sections 6.2 to
6.4, which must first reproduce the values of Tables 27 and 28.

| Figure | Measured | Target | Measured by |
|---|---|---|---|
| Unloaded filter miss, request handshake to ARVALID | 5 cycles | 6 | `make test`, latency |
| Unloaded filter hit, request handshake to ACVALID | 5 cycles | 5 | `make test`, latency |
| First forwarded CD beat to RVALID | 3 cycles | 3 | `make test`, latency and forward_offsets |
| Broadcast mode: miss, hit, CD to R | 11, 5, 3 cycles | reported | `make test`, latency |
| Read bandwidth of both memory ports, 32-cycle memory, cold, warm, single ID | 100%, 91%, 100% (warm 89.2% to 91.2% over 40 seeds, known issue) | 90% | `make test`, bandwidth |
| Read bandwidth, 32-cycle memory, one line in eight written back by a cluster and read by another | 89% (87.0% to 89.8% over 40 seeds) | 90% (known issue) | `make test`, bandwidth_with_writebacks |
| Read bandwidth, 120-cycle memory | 79% | reported | `make test`, bandwidth |
| Read bandwidth, broadcast mode | 100% | reported | `make test`, bandwidth |
| Seven ports on eight lines, slowest cluster, I/O and held I/O request | 1,111 (464), 1,113 (180), 945 (686) cycles | 2,000 cycles | `make test`, hammer |
| I/O requests held by the per-line limit with clusters joining the line, slowest cluster, I/O and held I/O request | 572 (572), 296 (296), 1,174 (879) cycles | 2,000 cycles | `make test`, hammer_held_io |
| Seven ports on eight lines, broadcast mode, slowest cluster, I/O and held I/O request | 1,185 (487), 1,171 (227), 1,051 (937) cycles | reported | `make test`, hammer_broadcast |
| Three I/O ports with eight requests each, half on one hot line, slowest cluster, I/O and held I/O request | 1,113 (373), 1,138 (115), 1,327 (836) cycles | 2,000 cycles | `make test`, hot_line_io_storm |
| Request of IO0 behind its own held request | 1,273 cycles, 872 from the handshake, against 5,738 for the terms of the test | section 6.2 | `make test`, held_port_wait |
| Wait of a ready response behind responses waiting for collation | 17 cycles against 212 | section 6.2 | `make test`, collation_holds_r |
| Wait of a ready response behind responses started before their last beat (DR37), memory beats spread over 32 cycles | 46 cycles against 212, never more than one started response ahead | section 6.2 | `make test`, review4_ready_behind_started |
| Line buffer with up to 7 writers and 4 readers at once (DR38), slowest request from first VALID | 1,089 cycles against 4,130 | section 6.2 | `make test`, review4_line_buffer_storm |
| DVM Complete of a cluster while an I/O request of its line is held, first VALID to handshake | 8 cycles against 12 | section 6.2 | `make test`, dvm_complete_behind_held |
| DVM message behind a stream of line snoops | 359 cycles against 1,888 | section 6.4 | `make test`, review3_dvm_behind_snoop_stream |
| Barrier half, Sync R beat and Sync end of other ports beside back-to-back DVM messages of C0 | 15, 42, 138 cycles against 61, 540, 572 | section 6.4 | `make test`, mbd_port_independence |
| Synchronization barrier of IO0 beside a stream of posted writes | 402 cycles against 11,823 | section 6.4 | `make test`, sync_barrier_write_stream |
| Sync of C1 while C0 sends its DVM Complete during its own barrier, R beat and end | 51, 82 cycles against 540, 572 | section 6.4 | `make test`, dvm_complete_during_barrier |
| Requests of other ports while C0 owes four DVM Complete beats with RREADY low and two more DVM Completes wait: DVM message of C1, barrier halves of C2, ReadNoSnoop of IO0 and ReadShared of C3 | 21, 12 and 13, 136 and 133 cycles against 540, 61 and 4,130 | section 6.4 | `make test`, dvm_complete_queue_full |
| C3 answering every snoop after 32 cycles without data: share of the window with eight snoops in flight, and requests of C0 and C1 completed against a run with C3 answering at once | 76.4% of 8,000 cycles, 1,686 against 1,677 requests (0.5%) | 75%, within 5% | `make test`, snoop_slow_cluster |
| RTL lines and branches covered, 6 points excluded | 99.5% (619 of 622), 99.9% (887 of 888) | 90% | `make coverage` |
| Test plan cover points hit | 139 of 139 | every point | `make coverage` |
| Mutants, killed, proved or waived | 26 killed, 2 proved equivalent and 2 waived, of 30 | every row | `make mutants` |
| Proofs at proof size | 5 bounded proofs pass at depths 16 to 30, 3 witnesses found, 377 s beside the simulations and mutants | every property | `make formal` |
| `.ci/run` on a clean clone with an empty HOME and CI=true, eight cores and two cores (taskset, JOBS=2) | 9.6 min on eight cores, alone on the machine (lint and elab 163 s, coverage 575 s, mutants 476 s, proofs 377 s, side by side), and 34.0 min on two cores while layouts ran on the other cores (lint and elab 162 s, coverage 916 s, mutants 453 s, proofs 508 s, one after the other) | 30 min, 90 min | `.ci/run` |
| Message model, states and run time on two cores | 4,412,630, 229 s (load average about 30) | 300 s | `make model` |
| Pipeline model, states and run time on two cores | 1,461,912, 131 s (load average about 30) | 300 s | `make model` |

Synthesis runs the OpenROAD flow on ASAP7 at 425 MHz, timing data pins only
before placement at the slow corner. The table below gives the cells per unit
and the worst setup slack of the final RTL at layout size, which has 16
trackers and a 4,096-entry filter, and at full size, which has 64 trackers
and a 32,768-entry filter. Every unit must stay below 40,000 cells at layout
size so that the layout can run unit by unit.

At full size every tracker slot and every table-level part of
sal_tracker_table (alloc, place, sched, issue, ack, buffer and error) is kept
as its own module, so ABC maps each of them alone and logic is not optimized
across their boundaries. The flat table has about 200,000 cells at full size,
and ABC did not finish it in over an hour. The layout size keeps the flat
table that `make pnr` lays out. `make synth SIZE=full` took 26 minutes on two
cores of a machine at a load average of about 9, of which 18 were Yosys and
7 the flow's timing reports.

| Unit | Layout size | Full size |
|---|---|---|
| sal_tracker_table | 37,650 | 195,795 |
| sal_data_buffer | 40,658 | 74,943 |
| sal_ingress | 20,291 | 20,061 |
| sal_mem_port, two instances | 24,522 | 27,218 |
| sal_snoop_engine | 18,904 | 27,360 |
| sal_snoop_filter | 13,784 | 21,702 |
| sal_mbd | 13,280 | 19,463 |
| sal_regs | 1,346 | 1,461 |
| Top-level glue | 1 | 1 |
| Total | 170,436 | 388,004 |
| Worst setup slack before placement | +69.0 ps | -938.9 ps |
| Measured by | `make synth SIZE=layout` | `make synth SIZE=full` |

The full size misses the 2,353 ps period by 939 ps before placement (known
issues). The worst path starts at the valid flop of a tracker and runs
through the free tracker picks of sal_tracker_alloc to the admission tracker
number, through the compare of that number in a tracker slot to its claim
output, and through the count of the 64 claims back into the admission budget
flop of sal_tracker_alloc (`admit_budget_ok_r`).

### Layout

The whole block has about 170,000 cells at layout size, far above the 40,000
cells at which a layout is split, so `make pnr` lays the design out unit by
unit. Every unit is built with the stock OpenROAD flow on ASAP7 from
`syn/config.mk` and `syn/constraint.sdc`, with the parameters that the top
level passes it at layout size and the same SRAM macros. Only the first
memory port is laid out, because the second differs from it in `PORT_INDEX`
alone.

Units laid out alone must compose into a block that meets timing, so every
port delay comes from one boundary budget. On each connection the driving
unit keeps a share of the 2,353 ps period from the clock edge to its output
port, and the receiving unit keeps the rest, less a reserve for the wire and
the skew between the units, from its input port to a flop. The clock carries
its uncertainty on every path, inside a unit and at its ports. Both ends of a
crossing see it in their own checks, so the driver's output max delay gives
it back for setup and the receiver's input min delay for hold, and a composed
path pays it once. The table below gives the reserve and the default split,
which the block's own ports take, so a requester, memory or APB master
outside the block is given the driver's or receiver's share of it.

| Item | Value |
|---|---|
| Reserve for the wire between units | 150 ps |
| Reserve for the skew between the clock trees of two units | 50 ps |
| Clock uncertainty, setup and hold | 50 ps, 20 ps |
| Default driver's share, clock edge to output port | 1,050 ps |
| Default receiver's share, input port to flop | 1,053 ps |
| Output max delay, block outputs | 1,253 ps |
| Input max delay, block inputs | 1,250 ps |
| Shortest clock to output that every output must hold (output min delay -60 ps, plus the hold uncertainty) | 80 ps |
| Input min delay, every unit and block input | 30 ps |

Every connection between two units takes its split from a row of
`syn/budget_table.tcl`, which `make budget` generates. It synthesizes each
unit as `make pnr` does, places the units under the block's top module and
times the composed block at the WC corner with the clock uncertainty. Every
net that crosses between units is given the delay that brings its arrival to
the driver's share plus the 200 ps reserve, which is the receiver's input
delay. A port's share is the latest arrival at its driving unit's output,
every bit of a bus counted at the latest one, plus 100 ps for the driver's
own layout, and never less than 300 ps. A unit that passes an input on to an
output thus keeps 100 ps for its own layout on top of its driver's. The floor
comes from the output hold: every output must hold 80 ps at BC, so hold
repair puts buffers behind a flop that drives a port, and such an output of
sal_mbd measured 211 ps at WC after repair. Later arrivals feed forward
through paths that cross a unit from input to output, so the shares are
recomputed until none changes. The run fails if a composed path misses, or if
the top level holds a cell with an input, whose delay no row could count. A
receiver is left with the composed slack for its own layout. The table in the
repository was generated from the final RTL. It has 104 connections, the top
level holds no cell with an input, and the composed block meets with a worst
slack of +48.8 ps on a path from sal_ingress into sal_tracker_table
(`make budget`).

The flow writes the port delays into the synthesized SDC of a unit once, when
it makes its first database, so `make pnr` makes that database and the layout
again for a unit whose synthesized SDC is older than the budget table.

Port delays are timed from the clock at a flop of the unit, not at its clock
port. All units sit on one balanced clock tree, so a delay counted from the
clock port would turn the whole insertion delay into hold margin to be
repaired with buffers. A receiver's input min delay is the driver's
guaranteed 80 ps less the skew reserve, so the receiver is hold-fixed for the
earliest arrival. Hold is repaired with a margin of 25 ps and setup with one
of 10 ps, because detailed routing moves the slack of a path repaired on the
global routes.

A unit passes when every net is routed,
detailed routing leaves no DRC violation and the worst setup and hold slack is
not negative at the WC and at the BC corner. Every input but the clock and
every output must also carry both a min and a max delay, and no timing endpoint
may be left unconstrained. `make pnr UNIT=<module>` runs one unit, and
`make pnr` runs them all in turn.

The reset paths are cut in the SDC until placement has buffered the reset net,
and are timed from CTS on. A unit with a testbench in `dv/gate` also has its
routed netlist simulated in Icarus with the platform's cell models, starting
from X. The register file must have every output known from the first cycle
after reset and must pass a register read and write test. sal_mbd must have
every control output known and idle after reset.

The table below gives the result of each unit after the final report. Cells
count every placed instance but fill and tap cells, area is their total in
µm² and utilization is that area over the core area. Slack is in ps. Run
time is the wall-clock sum of the flow's stages with two cores for a unit
(four for the line data buffer and six for the tracker table) on an
eight-core machine that ran up to five layouts at once. Detailed routes
waited for memory, and the snoop filter and the line data buffer were paused
in detailed routing for the same reason, so the run times are long. Every row
comes from the final RTL under the budget table, the SDC and the flow
settings in the repository, with all three port checks at zero.

| Unit | Cells | Area | Utilization | WC setup | WC hold | BC setup | BC hold | DRC | Run time | Measured by |
|---|---|---|---|---|---|---|---|---|---|---|
| sal_regs | 1,886 | 209 | 50.5% | +60.6 | +36.3 | +188.6 | +23.3 | 0 | 12 min | `make pnr UNIT=sal_regs` |
| sal_mbd | 14,291 | 2,051 | 42.9% | +17.4 | +51.5 | +180.6 | +22.2 | 0 | 87 min | `make pnr UNIT=sal_mbd` |
| sal_mem_port | 13,962 | 1,885 | 44.4% | +5.9 | +52.0 | +183.7 | +16.6 | 0 | 87 min | `make pnr UNIT=sal_mem_port` |
| sal_snoop_engine | 23,027 | 3,014 | 45.8% | +11.5 | +45.7 | +166.5 | +17.5 | 0 | 150 min | `make pnr UNIT=sal_snoop_engine` |
| sal_ingress | 27,532 | 3,542 | 48.5% | +15.2 | +40.4 | +173.8 | +17.6 | 0 | 116 min | `make pnr UNIT=sal_ingress` |
| sal_snoop_filter | 18,733 | 13,282 | 41.3% | +10.9 | +50.7 | +103.4 | +8.8 | 0 | 221 min | `make pnr UNIT=sal_snoop_filter` |
| sal_data_buffer | 48,400 | 7,131 | 45.2% | -2.6 (fails) | +34.6 | +96.0 | +2.6 | 0 | 221 min | `make pnr UNIT=sal_data_buffer` |
| sal_tracker_table | stopped in routing | | | | | | | | | `make pnr UNIT=sal_tracker_table` |

The tracker table was stopped in its second pass of detailed routing (about
4,200 violations left), when the time for the layouts ran out. After global routing and its repair, its worst WC setup
slack was +9.2 ps (i_sf_lookup_valid[0] to the claim budget flop of
sal_tracker_alloc) and its worst BC hold slack -0.02 ps (i_sf_response[16] to
o_mem_request[41]). The routed netlists of sal_regs and sal_mbd pass their
gate-level simulations from X.

### Gate-level test of the block

`make gate` checks the netlist of `make synth SIZE=layout` in two
simulations. For the test gate_mixed, Yosys reads the cell functions from the
worst-case Liberty files that the flow uses, flattens the netlist and writes
it as plain gates and flip-flops. Verilator then builds this netlist with the
testbench and the reference model. The cells of this run therefore come from
the Liberty functions and not from the platform's Verilog models. The run is
two-state with random initial flop values, so it checks the logic of the
netlist but not the X behaviour or the timing of the cells. The RAM macros
stay black boxes and take the simulation models in `dv/gate`. gate_mixed
sends traffic from every port to two filter sets of 20 lines each, one in
each bank and so on each memory port, and it reads and writes a register. It
fails unless both memory ports are read, a snoop forwards dirty data and a
filter victim is snooped.

The reset check needs the X behaviour of the real cells, so Icarus reads the
netlist as synthesized with the platform's cell models. It holds every input
idle and releases reset after 8 cycles from X. It fails on any unknown VALID,
READY, PREADY, PSLVERR or interrupt, or on an asserted VALID, PSLVERR or
interrupt, in the 400 cycles that follow. The macro models write where a
mask bit is set, which is the polarity the RAM wrapper assumes, so the run
cannot confirm that polarity.

The table below gives the results on the layout-size netlist of the final
RTL, as `make synth SIZE=layout` writes it. The reset check compares every
READY output bit, each group of the port list in its own field.

| Check | Result | Measured by |
|---|---|---|
| Reset from X in Icarus, 400 cycles after reset | Passes, every control output known and idle (build 14 s, run 23 s) | `make gate` (reset check) |
| gate_mixed, seed 1, on the flattened netlist in Verilator | Passes with 176 and 188 memory reads by port, 763 snoops (154 with dirty data), 107 victim snoops and 858 completed transactions (run 1 s) | `make gate` |
| Build of the gate_mixed testbench | Flattening 79 s, Verilator build 883 s on two cores of a machine running three layouts | `make gate` |

## Known issues

Each line is a miss or a gap that is known and not yet closed.

| Item | Reason |
|---|---|
| Layout incomplete | Under the final RTL, budget table and flow settings, six of the eight units pass `make pnr` with every port check at zero. sal_data_buffer is routed with no DRC violation but misses WC setup by 2.6 ps at o_drain_data[214], a flop-driven output with a 300 ps share. Its flop drives the port through four hold buffers (about 144 ps at WC) that hold repair needs for the 80 ps output hold at BC, and the share floor of 300 ps does not cover them. Its worst BC hold slack is +2.6 ps. The tracker table was stopped in its second pass of detailed routing (about 4,200 violations left) when the time for the layouts ran out, because it routes alone in the machine's memory and started last. After its global routing repair it showed WC setup +9.2 ps and BC hold -0.02 ps (i_sf_response[16] to o_mem_request[41], a path through four cells that hold repair left 0.02 ps short), so it may still miss. |
| Line data buffer above 40,000 cells | sal_data_buffer has 40,658 cells at layout size against the 40,000 at which a layout is split, after the bank slots of DR38 and the registered READY outputs of the budget. A stream queue depth of three, or a fill register moved into the memory port, would bring it below. |
| Full size misses timing | `make synth SIZE=full` completes with the tracker table's slots and parts kept as their own modules, and the worst setup slack before placement is -938.9 ps (total negative slack -585.9 ns with the 50 ps setup uncertainty on every path). The worst path is the admission budget loop of sal_tracker_alloc through the claim outputs of the 64 tracker slots, which meets timing at layout size. The failing paths have not been fixed in the RTL, and only the worst path was read. How much of the miss comes from the kept boundaries, across which ABC does not optimize, is not known. |
| Slot-step check of the line buffer removed | The assertion that the owner of bank b + 1 is the owner that bank b had one cycle earlier was removed when it failed in every test with its past value sampled from a signal. In a unit harness the owners step as section 6.2 assumes, and the failure came from `$past` returning the present value in the first cycle after reset. A check that keeps the owners of the previous cycle in its own flops was written there but is not in the design yet. The wait bound of every writer and reader is still checked. |
| Read bandwidth with writebacks | bandwidth_with_writebacks measures 89.1% on its listed seed, and 86.95% to 89.81% over 40 seeds (1 to 20 and 1001 to 1020, mean 88.6%), against the 90% of the requirement. A fill beat waits for its bank slot (DR38) and the memory port registers RREADY and W, so fills stall the memory port while writebacks and drains hold the banks. A bank slot kept for fills alone would cut the fill wait to 3 cycles but raise the W and CD wait from 13 to 22 cycles and `T(0)` to 4,643 cycles, and needs a design review first. The test is marked as a known issue. |
| Warm read bandwidth on some seeds | The bandwidth test measures warm read bandwidth of 89.24% to 91.16% over 40 seeds (1 to 20 and 1001 to 1020, mean 90.47%), and 7 of them (2, 5, 11, 13, 17, 1009 and 1018) fall below 90%, so the requirement's figure is not met on every seed. Its listed seed measures 90.7%. `bandwidth 1009` is in the test list as a known issue. The cause is the fill wait of the item above. |
| Erring clean data over a kept dirty copy | A holder that answers with Error and data but without PassDirty may keep a dirty copy (SharedDirty after `SNP_READ_SHARED`). When no other holder passes the line, section 8 of the interface specification takes the data from memory, which is then stale, and the kept filter update marks the requester present. The response is SLVERR, but the specification does not say whether a requester must discard the data of an SLVERR read. |
| Snoop after a refused request | Section 5.5 lets a snoop reach a cluster between the response of a refused request and its acknowledge, because a refused request holds no line. The cluster model of the testbench and the proof property P1 still treat such a snoop as an error. No test or proof sends one in that window, so nothing fails, but a test that did would fail where the design is right. |
| Bounds above the requirement | Table 28 of the interface specification gives bounds from the first VALID above the 2,000-cycle requirement for every line request and barrier row: 4,130 cycles for a cluster request or an I/O request that is not held, 4,935 under DVM traffic, 8,174, 12,218 and 32,438 for the second, third and eighth of a run of requests of one I/O port to one line, and up to 28,614 for an I/O barrier. The bank waits of the line buffer (DR38), counted for every beat of every predecessor, take most of the growth from 1,853. Every measured request stayed below 2,000 cycles. |
| One bound copy left | io_line_limit and the formula check of the review tests compute their bound with a former formula of their own in `dv/tests/sal_review_test_pkg.sv` (1,940 cycles for the hammer terms, against 4,130 in Table 28), which is stricter than the specification's. They do not yet use `dv/tests/sal_bound_pkg.sv`. |
| Files past 600 lines | sal_data_buffer.sv has about 850 lines with its assertions. sal_snoop_engine.sv and sal_mbd.sv have about 670 and 640 lines of logic before their assertions, past the 600 lines at which a file is split. |
| Proofs are shallow | Every proof is bounded, at depths of 16 to 30 cycles from reset, which cover the first one or two transactions on a line. No property is proved unbounded, because the harness sees only the ports and can state no inductive invariant. |
| Completion bound is not the specification's | The completion task shows a 27-cycle bound, counted from the first VALID, to depth 30 with two clusters sending MakeUnique and ReadOnce, not the bound of the specification (section 6.2). |
| DR3 and DR7 not inside a proof | The DR7 case lies at step 39 and the DR3 case at step 57 of their scripted witnesses, beyond the victims proof (depth 20) and the completion proof (depth 30). |
| Mutant proofs start from zero | The proofs of M02 and M30 hold only when the registers that reset leaves alone, line RAMs included, start at zero in both copies, not from every common start. M02 is proved at proof size, for the reasons given in `doc/verification.rst` (section 7.2). |
| Coverage points not reached | Four of 1,510 counted points: one line each in sal_data_buffer, sal_mem_queue and sal_snoop_engine and one branch in sal_ingress, which `make coverage` lists in `build/coverage/holes.txt`. Table 10 of `doc/verification.rst` gives the condition of each and why no test reaches it. No test has been added for them. |
