# ============================================================================
# sal_home_node.sby : bounded proofs of the home node at proof size
# ============================================================================

# make formal runs each task in its own sby call, so that every timeout counts
# from the start of its own task, and starts them in the order below, longest
# first. Reach tasks must fail. Each shows that its environment reaches the
# case it names, and the step of the failure is the depth the case needs.

[tasks]
victims
completion
coherence
races
ordering
reach_dr3
reach_snoop
reach_dr7

[options]
mode bmc
completion:  depth 30
coherence:   depth 17
victims:     depth 20
ordering:    depth 16
races:       depth 17
reach_dr3:   depth 60
reach_dr7:   depth 40
reach_snoop: depth 22
reach_dr3:   expect fail
reach_dr7:   expect fail
reach_snoop: expect fail
completion:  timeout 1200
coherence:   timeout 900
victims:     timeout 900
ordering:    timeout 600
races:       timeout 600
reach_dr3:   timeout 600
reach_dr7:   timeout 300
reach_snoop: timeout 300
multiclock off
vcd_sim on

[engines]
smtbmc yices

[script]
# Environment per task. Bit n of a cluster read mask enables opcode n and bit n
# of a cluster write mask opcode 0x10 + n. The I/O masks index the pick tables
# of sal_formal_io. Budgets cap the requests of each requester, and MAX_WAIT 0
# makes every answer arrive at the earliest cycle. The victims and completion
# environments use two lines of one set in a one-way filter, so that an
# allocating miss on the second line makes a victim of the first. SCRIPT
# replaces the free choices by the fixed sequence of sal_formal_top that leads
# to the case.
ordering:    read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G MAX_WAIT=1 -G IO_READ_OPS=8'hFF -G IO_WRITE_OPS=4'hF
coherence:   read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G MAX_WAIT=0 -G NUM_LINES=3 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h00F2 -G CLUSTER_WRITE_OPS=8'h48 -G IO_READ_OPS=8'h0A -G IO_WRITE_OPS=4'h2 -G FREE_IDS=0
races:       read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G MAX_WAIT=0 -G NUM_LINES=2 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h00F0 -G CLUSTER_WRITE_OPS=8'h78 -G IO_READ_OPS=8'h08 -G IO_WRITE_OPS=4'h2 -G FREE_IDS=0
victims:     read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G SF_WAYS=1 -G MAX_WAIT=0 -G NUM_LINES=2 -G CLUSTER_REQUESTS=1 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h0011 -G CLUSTER_WRITE_OPS=8'h00 -G IO_READ_OPS=8'h01 -G IO_WRITE_OPS=4'h0 -G FREE_IDS=0
reach_snoop: read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G MAX_WAIT=0 -G NUM_LINES=3 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h00F2 -G CLUSTER_WRITE_OPS=8'h48 -G IO_READ_OPS=8'h0A -G IO_WRITE_OPS=4'h2 -G FREE_IDS=0
reach_dr7:   read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G SF_WAYS=1 -G MAX_WAIT=0 -G NUM_LINES=2 -G CLUSTER_REQUESTS=1 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h0011 -G CLUSTER_WRITE_OPS=8'h00 -G IO_READ_OPS=8'h01 -G IO_WRITE_OPS=4'h0 -G FREE_IDS=0 -G SCRIPT=1
completion:  read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G SF_WAYS=1 -G MAX_WAIT=0 -G NUM_LINES=2 -G CLUSTER_REQUESTS=1 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h0082 -G CLUSTER_WRITE_OPS=8'h00 -G IO_READ_OPS=8'h00 -G IO_WRITE_OPS=4'h0 -G FREE_IDS=0 -G COMPLETION_BOUND=27 -G PROGRESS_BOUND=12
reach_dr3:   read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G SF_WAYS=1 -G MAX_WAIT=0 -G NUM_LINES=2 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h0090 -G CLUSTER_WRITE_OPS=8'h08 -G IO_READ_OPS=8'h02 -G IO_WRITE_OPS=4'h0 -G FREE_IDS=0 -G SCRIPT=2
prep -top sal_formal_top
flatten

# Memories become flip-flops, so that a trace shows every entry
memory_map

# Properties per task
ordering:    select -set keep */*p1_* */*p2_* */*mem_* */*rule_* */*monitor_* */reset_quiet */clear_ends
coherence:   select -set keep */*p3_* */*p4_* */*cache_* */*shadow_* */*monitor_*
races:       select -set keep */*p1_* */*p3_* */*p4_* */*cache_* */*shadow_* */*monitor_*
victims:     select -set keep */*p1_* */*p3_* */*p4_* */*cache_* */*shadow_* */*monitor_*
completion:  select -set keep */*p5_within_bound */*p5_progress */*monitor_*
reach_snoop: select -set keep */reach_snoop
reach_dr7:   select -set keep */reach_dr7
reach_dr3:   select -set keep */reach_dr3
chformal -remove @keep %n

[files]
rtl ../rtl
formal ../formal
