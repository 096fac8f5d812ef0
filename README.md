# Salado-HN

Salado-HN is a snoop-filtered coherent home node for four caching CPU clusters
and three I/O-coherent masters, written in SystemVerilog. It serializes every
shareable line, keeps an inclusive snoop filter of 32,768 entries in SRAM
macros, snoops the holders it finds there and reaches memory through two
128-bit AXI4 master ports. The target is ASAP7 at 425 MHz with one clock.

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
| Snoop engine with eight snoops in flight per cluster, room checked per target cluster, DVM jobs taken within two line jobs, and CD bypass to R | Built and tested |
| Line data buffer with masked merges, one output bus per bank and credited R streams | Built and tested |
| Two AXI4 memory ports with same-line write-before-read order, where other lines may pass, and W beats that do not wait for AWREADY | Built and tested |
| Barriers, DVM forwarding and DVM Sync collection, with one request register per port in sal_mbd | Built and tested, with random DVM traffic from all four clusters across a drain |
| APB register file, error log, drain and broadcast mode | Built and tested, with mode switches under traffic |
| Proof harness at proof size, with its properties bound into every simulation | Built; bounded proofs pass at the depths of `doc/verification.rst`, none unbounded (known issues) |
| Line, branch and cover-point coverage of the RTL | Measured in CI by `make coverage` |

## Use

CI runs `make lint elab coverage mutants` and `make formal`, which `.ci/run`
calls after it installs what it needs. `make coverage` runs and checks the
whole test list as `make test` does, so the list runs once. With six cores or
more the proofs run beside the simulations, three tasks at a time, and on
fewer cores they run last.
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
| `make budget` | Synthesizes every unit and the block at layout size, times the composed block with the reserve on every crossing between units and writes the connection budgets of `syn/budget_table.tcl` (outside CI) |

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
every `make mutants`, is listed below and does not fail the run.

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
the run of the whole test list under `make coverage`, which checks every test
as `make test` does. Each names the test that measured it. Progress figures
run from the first cycle in which the requester drives VALID to the response
handshake, as section 6 of the interface specification counts them, with the
time from the address handshake in parentheses. The slowest request from its
first VALID in the hammer runs is one of the first requests after reset,
whose wait includes the filter clear.

| Figure | Measured | Target | Measured by |
|---|---|---|---|
| Unloaded filter miss, request handshake to ARVALID | 5 cycles | 6 | `make coverage`, latency |
| Unloaded filter hit, request handshake to ACVALID | 5 cycles | 5 | `make coverage`, latency |
| First forwarded CD beat to RVALID | 2 cycles | 3 | `make coverage`, latency and forward_offsets |
| Broadcast mode: miss, hit, CD to R | 11, 5, 2 cycles | reported | `make coverage`, latency |
| Read bandwidth of both memory ports, 32-cycle memory, cold, warm, single ID | 100%, 93%, 100% | 90% | `make coverage`, bandwidth |
| Read bandwidth, 32-cycle memory, one line in eight written back by a cluster and read by another | 93% | 90% | `make coverage`, bandwidth_with_writebacks |
| Read bandwidth, 120-cycle memory | 83% | reported | `make coverage`, bandwidth |
| Read bandwidth, broadcast mode | 100% | reported | `make coverage`, bandwidth |
| Seven ports on eight lines, slowest cluster, I/O and held I/O request | 1,135 (341), 1,092 (174), 861 (659) cycles | 2,000 cycles | `make coverage`, hammer |
| I/O requests held by the per-line limit with clusters joining the line, slowest cluster, I/O and held I/O request | 566 (566), 293 (293), 1,163 (872) cycles | 2,000 cycles | `make coverage`, hammer_held_io |
| Seven ports on eight lines, broadcast mode, slowest cluster, I/O and held I/O request | 1,188 (461), 1,145 (260), 1,014 (846) cycles | reported | `make coverage`, hammer_broadcast |
| Three I/O ports with eight requests each, half on one hot line, slowest cluster, I/O and held I/O request | 1,116 (348), 1,086 (63), 1,304 (718) cycles | 2,000 cycles | `make coverage`, hot_line_io_storm |
| Request of IO0 behind its own held request | 1,264 cycles, 647 before the handshake, against 2,922 for the terms of the test | section 6.2 | `make coverage`, held_port_wait |
| Wait of a ready response behind responses waiting for collation | 13 cycles against 72 | section 6.2 | `make coverage`, collation_holds_r |
| DVM Complete of a cluster while an I/O request of its line is held, first VALID to handshake | 7 cycles against 12 | section 6.2 | `make coverage`, dvm_complete_behind_held |
| DVM message behind a stream of line snoops | 351 cycles against 1,791 | section 6.4 | `make coverage`, review3_dvm_behind_snoop_stream |
| Barrier half, Sync R beat and Sync end of other ports beside back-to-back DVM messages of C0 | 13, 40, 137 cycles against 48, 387, 689 | section 6.4 | `make coverage`, mbd_port_independence |
| Synchronization barrier of IO0 beside a stream of posted writes | 180 cycles against 4,652 | section 6.4 | `make coverage`, sync_barrier_write_stream |
| Sync of C1 while C0 sends its DVM Complete during its own barrier, R beat and end | 49, 81 cycles against 387, 689 | section 6.4 | `make coverage`, dvm_complete_during_barrier |
| RTL lines and branches covered, 6 points excluded | 99.6% (552 of 554), 99.7% (796 of 798) | 90% | `make coverage` |
| Test plan cover points hit | 139 of 139 | every point | `make coverage` |
| Mutants, killed, proved or waived | 26 killed, 3 proved equivalent, 2 waived of 31 | every row | `make mutants` |
| Proofs at proof size | 5 bounded proofs pass at depths 16 to 30, 3 witnesses found, 612 s beside the simulations | every property | `make formal` |
| Message model, states and run time on two cores | 4,412,630, 229 s (load average about 30) | 300 s | `make model` |
| Pipeline model, states and run time on two cores | 1,461,912, 131 s (load average about 30) | 300 s | `make model` |

Synthesis runs the OpenROAD flow on ASAP7 at 425 MHz, timing data pins only
before placement at the slow corner. The table below gives the cells per unit
and the worst setup slack at both sizes. The layout size has 16 trackers and
a 4,096-entry filter, and every unit must stay below 40,000 cells there so
that the layout can run unit by unit. The layout-size column comes from the
present design. The full-size column comes from an earlier design, before the
memory port stopped holding W beats for AWREADY, before the ingress hold
register for the AW of a pair (rule R7), and before the barrier and error
count changes of design review DR26 to DR30, and the full size was not
synthesized again. At layout size the total went from 153,753 to 159,286
cells with these changes. Units whose RTL is unchanged differ by a few
hundred cells between runs of the flow.

| Unit | Layout size | Full size |
|---|---|---|
| sal_tracker_table | 35,980 | 163,326 |
| sal_data_buffer | 38,407 | 70,004 |
| sal_ingress | 20,607 | 19,013 |
| sal_mem_port, two instances | 21,483 | 23,913 |
| sal_snoop_engine | 18,475 | 24,026 |
| sal_snoop_filter | 14,021 | 21,702 |
| sal_mbd | 8,907 | 10,180 |
| sal_regs | 1,397 | 1,357 |
| Top-level glue | 9 | 8 |
| Total | 159,286 | 333,529 |
| Worst setup slack before placement | +456.9 ps | +340.0 ps |

At full size the worst path runs from the snoop engine into the read strobe
register of a line buffer bank, and the shortest clock period is 2,013 ps
against 2,353 ps.

### Layout

The whole block has about 159,000 cells at layout size, far above the 40,000
cells at which a layout is split, so `make pnr` lays the design out unit by
unit. Every unit is built with the stock OpenROAD flow on ASAP7 from
`syn/config.mk` and `syn/constraint.sdc`, with the parameters that the top
level passes it at layout size and the same SRAM macros. Only the first
memory port is laid out, because the second differs from it in `PORT_INDEX`
alone.

Units laid out alone must compose into a block that meets timing, so every
port delay comes from one boundary budget. On each connection the driving
unit keeps a share of the 2,353 ps period from the clock edge to its output
port, and the receiving unit keeps the rest, less a reserve, from its input
port to a flop. The output max delay of the driver plus the input max delay
of the receiver is then the period plus the reserve. The table below gives
the reserve and the default split, which the block's own ports take, so a
requester, memory or APB master outside the block is given the driver's or
receiver's share of it.

| Item | Value |
|---|---|
| Reserve for the wire between units | 150 ps |
| Reserve for the skew between the clock trees of two units | 50 ps |
| Reserve for clock uncertainty | 50 ps |
| Default driver's share, clock edge to output port | 1,050 ps |
| Default receiver's share, input port to flop | 1,053 ps |
| Output max delay, block outputs | 1,303 ps |
| Input max delay, block inputs | 1,300 ps |
| Shortest clock to output that every output must hold (output min delay -60 ps) | 60 ps |
| Input min delay, every unit and block input | 10 ps |

Every connection between two units takes its split from a row of
`syn/budget_table.tcl`, which `make budget` generates. It synthesizes each
unit as `make pnr` does, places the units under the block's top module, gives
every net that crosses between units the 250 ps reserve as a delay and times
the composed block at the WC corner. A port's share is the latest arrival at
its driving unit's output, every bit of a bus counted at the latest one,
plus 100 ps for the driver's own layout. Later arrivals feed forward through
paths that cross a unit from input to output, so the shares are recomputed
until none changes. The run fails if a composed path misses with the reserve
on every crossing. A receiver is left with the composed slack less the
100 ps margin of the connections that reach it.

Port delays are timed from the clock at a flop of the unit, not at its clock
port. All units sit on one balanced clock tree, so a delay counted from the
clock port would turn the whole insertion delay into hold margin to be
repaired with buffers. A receiver's input min delay is the driver's
guaranteed 60 ps less the skew reserve, so the receiver is hold-fixed for the
earliest arrival, and hold is repaired with a margin of 25 ps.

A unit passes when every net is routed,
detailed routing leaves no DRC violation and the worst setup and hold slack is
not negative at the WC and at the BC corner. `make pnr UNIT=<module>` runs one
unit, and `make pnr` runs them all in turn.

The reset paths are cut in the SDC until placement has buffered the reset net,
and are timed from CTS on. A unit with a testbench in `dv/gate` also has its
routed netlist simulated in Icarus with the platform's cell models, starting
from X. The register file must have every output known from the first cycle
after reset and must pass a register read and write test. sal_mbd must have
every control output known and idle after reset.

The table below gives the result of each unit after the final report. Cells
count every placed instance but fill and tap cells, area is their total in
µm² and utilization is that area over the core area. Slack is in ps. Run
time is the sum of the flow's stages on two or three cores of a shared
machine. These four rows were measured with the former port delays of 470 ps
on every input and output, which gave each side of a connection 1,883 ps and
so did not compose. They are not yet repeated under the boundary budget.

| Unit | Cells | Area | Utilization | WC setup | WC hold | BC setup | BC hold | DRC | Run time | Measured by |
|---|---|---|---|---|---|---|---|---|---|---|
| sal_regs | 1,703 | 196 | 47.3% | +1,121.3 | +24.9 | +1,545.8 | +46.2 | 0 | 6 min | `make pnr UNIT=sal_regs` |
| sal_mbd | 9,233 | 1,380 | 42.1% | +973.3 | +25.1 | +1,448.7 | +46.9 | 0 | 34 min | `make pnr UNIT=sal_mbd` |
| sal_mem_port | 11,485 | 1,591 | 42.7% | +784.7 | +22.6 | +1,342.0 | +48.4 | 0 | 54 min | `make pnr UNIT=sal_mem_port` |
| sal_snoop_filter | 16,710 | 13,137 | 40.8% | +419.2 | +101.8 | +1,063.7 | +9.0 | 0 | 62 min | `make pnr UNIT=sal_snoop_filter` |

### Gate-level test of the block

`make gate` reads the netlist of `make synth SIZE=layout` with the platform's
cell models and the simulation models of the RAM macros in `dv/gate`. The
test gate_mixed runs on it in Verilator with the reference model. It sends
traffic from every port to two filter sets of 20 lines each, one in each bank
and so on each memory port, and reads and writes a register, and it fails
unless both memory ports are read, a snoop forwards dirty data and a filter
victim is snooped. The Icarus check holds every input idle, releases reset
after 8 cycles from X and fails on any unknown VALID, READY, PREADY, PSLVERR
or interrupt, or on an asserted VALID, PSLVERR or interrupt, in the 400
cycles that follow. The macro models write where a mask bit is set, which is
the polarity the RAM wrapper assumes, so the run cannot confirm that
polarity.

The table below gives the results on the RTL of commit 67f9977.

| Check | Result | Measured by |
|---|---|---|
| Reset from X in Icarus, 400 cycles after reset | Passes, every control output known and idle | `make gate` |
| gate_mixed on the netlist in Verilator | Not yet run to completion | `make gate` |

## Known issues

Each line is a miss or a gap that is known and not yet closed.

| Item | Reason |
|---|---|
| Layout incomplete | No unit has yet passed `make pnr` under the boundary budget. The layouts of sal_regs, sal_mbd, sal_mem_port and sal_snoop_filter in the table were made under the former port delays, which did not compose. Under the budget sal_mem_port misses by 354 ps on the path from the line buffer's drain data (`i_drain_data`) to the AXI W output, which must be registered. The tracker table has input-to-output paths (admission to `o_admit_ready` and to the filter request, filter response to the snoop job and the memory request, among others) and the snoop engine has three (`i_enable` to the CR and CD READY), which the budget gives no time. The other units have not been analysed under the budget. |
| Gate-level test of the block incomplete | The layout-size netlist passes the reset check from X in Icarus, but the test gate_mixed has not yet run to completion on it in Verilator, so `make gate` has not passed. |
| Full size not synthesized again | `make synth SIZE=full` was started on the present RTL and stopped before it ended, while it mapped the tracker table, so the full-size column above is from an earlier design. The present RTL adds per-cluster snoop room and an oldest-job reserve to the tracker table's snoop pick and one request register per port to sal_mbd, whose full-size area and timing are not known. |
| Bounds above the requirement | Table 28 of the interface specification gives bounds from the first VALID above the 2,000-cycle requirement: 3,678, 5,503 and 14,628 cycles for the second, third and eighth of a run of requests of one I/O port to one line (design review DR31 and DR36), 2,644 cycles for a cluster request under DVM traffic, and 2,664 and 2,747 cycles for a memory and a synchronization barrier under DVM traffic. Cluster requests and I/O requests that are not held are bounded by 1,853 cycles without DVM traffic. Every measured request stayed below 2,000 cycles. |
| Waits outside the bound | A review of the rules as built (design review DR37 to DR46) found waits that section 6 does not count. The two High rows: a response whose snoops are collated may start on the R channel before its last beat is in the line buffer, so a ready response can wait behind several of them (DR37), and the line buffer banks serve 13 writers and 9 readers in turn, a wait that is not a term of the bound (DR38). Either can take the bound of a request that is not held to about 3,200 to 3,600 cycles. The other rows are Medium or Low gaps of the text (DVM Completes queued behind each other, the end of a Sync in rule 9 against section 4.8, DVM Complete matching, the memory port W channel, shared sal_mbd and ingress registers, the I/O barrier). |
| snoop_slow_cluster does not build its case | The test checks that C0 and C1 keep their rate while C3 answers snoops slowly, and it needs eight snoops in flight at C3 for 75% of its 8,000-cycle window. The block issues the next AC to a cluster about three cycles after the snoop that held the slot ends, and a slot is empty during that gap. When C3 answers with data, its CD bursts end at least four cycles apart and the gaps never overlap, so eight were in flight for only 2,725 cycles. C3 now answers without data at the 32-cycle limit, and eight were in flight for 5,261 cycles (66%), still short of the check, so the rate comparison has not been made. |
| Proofs are shallow | Every proof is bounded, at depths of 16 to 30 cycles from reset, which cover the first one or two transactions on a line. No property is proved unbounded, because the harness sees only the ports and can state no inductive invariant. |
| Completion bound is not the specification's | The completion task shows a 27-cycle bound, counted from the first VALID, to depth 30 with two clusters sending MakeUnique and ReadOnce, not the bound of the specification (section 6.2). |
| DR3 and DR7 not inside a proof | The DR7 case lies at step 39 and the DR3 case at step 57 of their scripted witnesses, beyond the victims proof (depth 20) and the completion proof (depth 30). |
| Mutant proofs start from zero | The proofs of M02, M12 and M30 hold only when the registers that reset leaves alone, line RAMs included, start at zero in both copies, not from every common start. M02 is proved at proof size and M12 with four trackers, for the reasons given in `doc/verification.rst` (section 7.2). |
| Coverage points not reached | Four of 1,352 counted points: a B of sal_mbd held by a stalled channel, a memory queue wait moved to a write of its line as that write leaves, a snoop job with no target left, and the branch of the ingress for a busy sal_mbd request input, which sal_mbd now holds ready. `doc/verification.rst` names the feature of the first three. |
| CI run time | CI runs the test list once, under `make coverage`, lints side by side and, on six cores or more, runs the proofs beside the simulations. A run of `.ci/run` on a clean clone with an empty HOME took about 60 minutes on eight cores shared with a full-size synthesis and other builds (load average 12 to 18): 9 minutes for the packages, lint and elab, 21 for `make coverage` with the proofs beside it (612 s), and about 30 for `make mutants`. Neither limit (30 minutes on eight cores, 90 minutes on two) has been shown, and no run on two cores was made. Every one of the 26 mutant rows that name a test still verilates the whole testbench, 190 to 250 s of CPU each, so the mutants alone take about 50 minutes on two cores. |
